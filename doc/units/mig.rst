Migration engine
================

The migration engine (``akm_mig``) moves pages between their DDR5 home and HBM
frames while traffic runs. It takes promotions from the hotness tracker's
candidate queue and demotions from the frame allocator's CLOCK hand, copies
the page line by line through its own memory source, and commits the new
remap entry through the remap unit. While a page is in flight, every lane asks
the engine where each access to the page must go, and the engine answers from
the page's line bitmaps.

Nine slots run page operations. Slots 0 to 6 promote and slot 7 demotes, so
up to eight page copies are in flight. Slot 8 (``akm_mig_flip``) flips a
page's bias, one page at a time, and keeps the pending flips. A demotion
never uses a promotion slot.

Each slot is an ``akm_mig_slot``. Around them, ``akm_mig_start`` starts
operations and makes the frame takes, ``akm_mig_copy`` issues the engine's
memory requests, ``akm_mig_retire`` serves commits, shootdowns, drops, faults
and frame returns, and ``akm_mig_lookup`` answers the lanes. Wherever several
slots ask for one port in one cycle, the lowest slot wins, so the flip slot
comes last.

Operation
---------

A slot walks the following steps. Each step is one state of
``akm_mig_slot``.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - What the slot does
   * - check
     - drops the operation after one cycle if another busy slot holds the page
   * - read
     - reads the page's table line and takes the entry
   * - take
     - waits for the frame port and a frame for its tenant (promotions only)
   * - take wait
     - waits for ``take_done`` (promotions only)
   * - copy
     - copies the 64 lines while the lanes see the slot
   * - commit, commit wait
     - table write through the remap unit, then its ``write_done``
   * - shoot
     - sends the shootdown and leaves the table in the cycle it is accepted
   * - drop
     - reports a dropped candidate and refunds tokens where owed
   * - abort
     - reports ``COPY_ERR`` and waits for its own copy traffic and lane writes
   * - drain wait, draining, free
     - waits for an epoch flip and drain, then returns the frame

A promotion starts when its tenant's head candidate can start: promotion
enabled, a promotion slot free, the tenant below four operations, its bucket
holding 64 tokens (128 while the tenant has a flip pending), ``frame.avail``
high for it, and no other promotion of the
same tenant still waiting for its frame. The last rule means that the frame
offered to a tenant is still free for it when the take is made. Eligibility
is computed per tenant into flops, and a round-robin pointer picks among the
eligible tenants. The pick pops the candidate and charges 64 tokens in the
same cycle. Because eligibility is one cycle old, no operation starts in the
cycle after a start.

The slot then reads the table line ``page >> 4`` (64 bytes at
``(remap_base << 12) + (page >> 4) * 64`` on ``hbm_port_of`` of that HBM line)
and takes entry ``page[3:0]``. A page that is already in HBM is dropped,
counted, reported on the drop channel and its tokens refunded. Otherwise the
slot waits at the frame port (one take in flight for the whole engine) until
``avail`` of its tenant is high, takes the frame, and starts the copy when
``take_done`` returns. A ``take_err`` drops the candidate (counted, reported,
tokens kept).

A demotion offered on ``frame.demote_*`` is accepted at the earliest in the
second cycle of the offer. The engine registers the offer in every cycle it
is valid, and accepts it when demotion is enabled, slot 7 is idle, the
frame's tenant holds 64 tokens (128 while it has a flip pending) and is below
its cap, and no flip runs on the page or waits for it with its tokens. These
checks are made on the registered copy in the cycle of acceptance, so the
allocator must hold the offer unchanged until it is taken or withdrawn, and
it does. In a cycle without an offer, ``demote_ready`` is high when demotion
is enabled, slot 7 is idle and no start blocks the cycle, and the CLOCK hand
reads this as the slot being free again. The 64 tokens are charged at
acceptance. If the page is in flight in
another slot, or its entry does not name the offered frame in HBM, the
demotion is dropped without a count or a report and the tokens are refunded.
Otherwise the page is copied from the frame to its DDR5 home.

Lookups
-------

Each lane's lookup is compared with the page of every visible slot in the
lookup cycle (``akm_mig_lookup``), and the answer is registered, so it reaches
the lane in the next cycle and describes the bitmaps as they stood in the
lookup cycle. A slot is visible from the cycle after ``take_done`` (promotion)
or after the table read (demotion) until its shootdown is accepted. Lookups of
the shootdown cycle still see the slot, and lookups of the cycle in which an
error is acted on still see an aborting slot. The memory answer is registered
before we act on it, so that is the cycle after the answer arrives.

.. list-table:: Lookup answers for a slot in flight
   :header-rows: 1

   * - Access
     - Line state in the lookup cycle
     - Answer
   * - read
     - copied
     - ``read_dest``
   * - read
     - anything else
     - source (``hit`` only)
   * - write
     - copy in flight, or every line copied
     - ``write_wait``
   * - write
     - copied
     - ``write_both``
   * - write
     - not copied
     - source (``hit`` only)

``dest`` is ``{tenant, bias, in_hbm = 1, frame}`` for a promotion and
``{0, bias, 0, 0}`` for a demotion, the bias taken from the table read. A
write that hit and did not wait sets the line's lane-write bit at the end of
its lookup cycle, and ``wdone`` clears it. If both happen to one line in one
cycle, the set wins.

``wake`` pulses two cycles after a copy write is acknowledged, a copy read is
held back, a shootdown is accepted or a slot aborts. The state change is seen
by lookups from the cycle after the event, and the answers of lookups that
saw the old state have reached their lanes by the wake cycle, so a write
parked on the old state is always woken after it was parked.

Copy
----

Each slot picks its next line with a find-first over the lines that are not
copied, not in flight, free of lane writes and not held back, and keeps it in
a register. The shared issue logic (``akm_mig_copy``) grants one request per
cycle, table reads first, then copy writes (round robin over slots), then
copy reads (round robin). The grant marks the line copy-in-flight and takes a
buffer. In the next cycle the engine queries the line's bank
(``wbb[bank_of(line)]``), and one cycle later the answer arrives. If the
bank's write-back buffer holds the line, the mark is cleared, the buffer
freed, the line held back and a wake sent. Otherwise the read goes into a
four-entry request queue.

A lane write of the line can be looked up in the grant cycle itself. It sees
neither mark and goes to the source. The slot then marks the read in the
cycle after the grant, and at the bank query the read is treated exactly
like one the write-back buffer holds: it never reaches the queue, its mark
is cleared, and the line is held back. We do not keep the read from being
granted instead, because that put the lanes' page compare in front of the
issue arbiter, which was the engine's slowest path. For example, if lane 2
looks up a write of line 9 in the cycle that slot 3's read of line 9 is
granted, the write goes to the source with its lane-write bit set, the read
is dropped two cycles later, and line 9 is copied after the write's
``wdone``.

Every grant reaches the queue exactly two cycles later, and a grant is made
only when the queue has room for it and for the grants still in the pipeline,
so the queue never refuses a push. Read data is written into the copy buffer
RAM (``akm_ram_1r1w``, 128 x 512 bits, 16 buffers per copy slot). A buffer is held
from the read grant until its write has been read out of the RAM into the
queue. A line counts as copied when its destination write returns OKAY.

The copy-in-flight mark is set in the grant cycle, one cycle before the bank
query, so any write looked up from the cycle after the grant is parked, and
a write looked up in the grant cycle drops the read. A write that was
looked up earlier either set the lane-write bit (and the line is not copied
until its ``wdone``) or missed because the slot was not visible yet, in which
case the bank still holds it and the query holds the copy back.

Memory tags are 9 bits. They are ``{slot, line}`` for a copy write,
``{slot, 0, buffer, 0}`` for a copy read and ``{slot, 1, 0}`` for a copy
slot's table read, with the 3-bit number of a copy slot. The flip slot's
number does not fit, so its table read is tagged ``{0, 1, 0, 1}``, a code no
copy slot uses. That is enough because at most one table read is in flight,
and ``akm_mig_chk`` asserts that every table answer goes to the slot its read
was granted to (``table_answer_to_owner``). A slot never has two accesses to
one data line in flight.
Reads of the source and writes of the destination are different memory lines.

Table reads and table writes (commits and flips) of one table line
(``page >> 4``) are kept apart, because a table write must be alone on its
line in memory. A table read is not granted while a table write of its line is
out, from the write's grant until its ``write_done``, and a commit is not
granted while a table read of its line is out, from the read's grant until
its answer, or is granted in the same cycle. A waiting commit goes first:
from the cycle after a commit asks, no new table read of its line is granted
until the commit has been granted. Without that rule a read granted just as
the previous one answers would hold the commit off again, and a stream of
operations on one table line could keep it waiting for ever. For example,
when sixteen pages of one line promote together, the slots that still have
to read the table wait for each commit of an earlier page on the line, and
each commit waits for at most the table read in flight and one read granted
in the cycle it asked. Other slots are not held up, because each request is
compared with the one read and the one write that can be out and with the
lines of the waiting commits. Only the commit requests are registered, which
is why a read can still start in the commit's first cycle. The pages are
compared as they are in the cycle of the read's request, because the flip
slot asks for its table read in the cycle after it loads its page.

Progress of a held-back line
----------------------------

A held-back line is retried only under one of two rules, and this is what
keeps a parked lane write and the copy from chasing each other forever:

* If a write to the line was parked on the copy-in-flight mark, the line is
  held until a ``wdone`` of that line arrives.
* Otherwise the line is held for 32 cycles.

In the first case the parked write is woken by the wake we send with the
hold. While the line is held, no copy of it is in flight and not every line
is copied, so the woken write cannot be parked again. It goes to the source
with its lane-write bit set, and the line is not copied before its
``wdone``. After that, the bank no longer holds the write. In the second
case no write of the line was parked by us. The write the bank holds has
either passed its lookup before the slot was visible, so it finishes on its
own, or it will be looked up later and then either sets the lane-write bit or
is parked in a later copy window, which is the first case. Each bank write of
the line can therefore cost at most two held-back reads, and the copy of the
line starts once the bank stops writing the line. A bank that writes one line
without pause can delay that line's copy for as long as it keeps doing so,
because the specification lets such writes reach the source first.

Commit and abort
----------------

A slot commits when all lines are copied, no lane-write bit is set and none
of its copy traffic is outstanding. Every write looked up after the last copy
waits, so a stream of writes cannot hold the commit off. The table write goes
to the remap unit (one in flight), and after ``write_done`` the shootdown is
sent. In the cycle the shootdown is accepted the slot leaves the table, a wake
is sent, and ``stat.promoted`` or ``stat.demoted`` pulses with the tenant in
the next cycle. A promotion is then done. A demotion waits for the epoch
drain and returns its frame on ``frame.free_*``, and the allocator clears the
frame-table entry.

A copy read or write error, a table read error or a table write error aborts
the slot: it is invisible from the next cycle, a wake is sent and one
``COPY_ERR`` fault is reported (source 14, the page's first line, the
tenant). The slot waits until its reads and writes have answered, its buffers
are free and its lane-write bits are clear. A promotion that holds a frame
then returns it after the epoch drain. A promotion aborted by a table read
error holds no frame and reports its candidate on the drop channel without a
count. A demotion frees nothing, and its page stays in the frame.

Epoch drain
-----------

When any slot waits to free a frame and no drain is running, the engine flips
``lookup.epoch`` and moves every waiting slot to draining. Slots that start to
wait later wait for the next flip. The engine ignores ``epoch_busy`` for four
cycles after the flip, and then waits until ``epoch_busy`` of the old colour
is low in every lane. The slot was invisible before the flip, so every access
routed to its frame was coloured with the old epoch.

Token buckets
-------------

``akm_mig_bucket`` keeps one bucket per tenant as whole tokens and an 8-bit
fraction. Every cycle the fraction gains ``RATE[7:0]`` and the tokens gain
``RATE[15:8]`` plus the fraction's carry of the previous cycle, so the bucket
gains RATE tokens every 256 cycles, spread evenly. The bucket stops at DEPTH
(below 64 acts as 64) and drops the fraction there. A start charges 64, a
refund adds 64, and both use the same adder. Reset fills the bucket, and so
does the refill strobe that control sends with the rate
(``cfg.mig_rate[t].refill``) for one cycle after every write of MIG_RATE or
MIG_DEPTH, whether or not the value changed. A start in the strobe cycle is
charged to the full bucket unless a refund meets it. A rate of zero keeps
the bucket full. ``tokens_ok`` is a flop of ``tokens >= 64`` and
``tokens_rich`` one of ``tokens >= 128``, which is also high at a rate of zero.

The buckets have a small testbench of their own in ``dv/unit/mig_bucket``,
because the engine's testbench takes long to build. An engine stand-in
starts an operation for a tenant that asks whenever ``tokens_ok`` is high,
one per cycle in round robin, with random refunds, and a reference bucket
per tenant follows the register specification in 256ths of a token. Every
start must find 64 tokens in the reference, and ``tokens_ok`` may not stay
low while the reference holds 67 or more (the late carry lags by less).
``refill_same`` drains a bucket of depth 256 at rate 1, checks that a
write of another tenant gives it nothing and that a write of its own
unchanged values gives four starts within 12 cycles, twice. ``rate`` checks
that four tenants that always ask get their budget over 60,000 cycles, and
``random`` rewrites random tenants with new or unchanged values under random
demand and refunds, with resets.

Bias flips
----------

The flip slot keeps one pending flip per tenant (a page, always to host bias)
for the banks' requests (``flip[b].req_*``) and one more for control
(``flip_ctrl.cmd_*``, page, direction and tenant). Each cycle it takes one
bank request, round robin over the banks, and compares its page with every
pending flip and with the running one. A match of page and direction merges
the request, whatever the tenants. Otherwise the request fills its tenant's
pending flip, or is refused (``req_refused`` with ``req_ready``) when that
holds another page. A bank request merges into the running flip up to its
wake cycle. FLIP_CMD merges into the running flip while that is between its
table read and its table write's ``write_done``, before it has a software
request, because ``cmd_done`` must come with the wake. A FLIP_CMD to host
bias merges into a tenant's pending flip of its page, which then carries a
software bit, and otherwise fills control's pending flip. Control sends one
command at a time, so its pending flip is always free when a command comes.
In a cycle where a new FLIP_CMD to host bias is taken into control's pending
flip, no bank request is taken (``req_ready`` is low for every bank). A bank
request for the same page then merges into the command's flip a cycle later,
so the two never hold one page in two pending flips. ``cmd_ready`` depends
only on the command and the flip slot's own state, never on the bank
requests.

For example, tenant 3's bank asks for page P while tenant 5's flip of Q runs.
The request fills tenant 3's entry. A request of tenant 4 for P, a cycle
later, merges into it, and a second request of tenant 3 for R is refused. The
bank of R asks again after Q's wake, and is refused again until P's flip has
started.

A pending flip is eligible when its tenant's bucket holds 64 tokens and no
copy slot holds its page. The hold is a registered compare of every pending
page against every busy copy slot, so it is trusted from the second cycle
after the entry was written. While the slot is free, a round-robin pointer
over the 17 entries (tenants 0 to 15, then control) picks an eligible one, and
the start charges its tenant 64 tokens through the bucket's one charge port.
The tokens are never refunded, even when the flip finds nothing to do or
fails. A start blocks every promotion and demotion in its own cycle and, like
any start, in the next cycle. A pending flip whose tenant has no tokens is
never picked, so it holds nothing.

Copies of a page keep off while a flip of it is pending with its tokens or
running. The pending pages with their tokens (``claim_*``) are compared with
every tenant's head candidate into a register, and a head that matches is not
eligible and stays in its queue. The registered demotion offer is compared
with them in the cycle it would be accepted, and is not accepted while it
matches. The running flip's page
is compared with the heads and the offer as before. A copy that already holds
the page makes the flip wait, so each side waits for the other and both
complete. While a tenant has a flip pending (``tenant_pending``), its
promotions and demotions need ``tokens_rich`` (128 tokens) instead of
``tokens_ok``, and the allocator's ``tokens_ok`` follows the same rule, so
the CLOCK hand skips the tenant's frames.

Once B's request is taken, it is pending in the next cycle, its hold is known
one cycle later, and a start can be blocked for one cycle by a copy's start,
so with nothing else eligible B's flip starts at most 6 cycles after
``req_valid`` (3 cycles for the bank round robin, 1 to write the entry, 1 for
the hold compare, 1 after a copy's start). The specification gives 10 cycles.
With every entry eligible, the pointer passes each other entry at most once
before it reaches B's, so at most 16 flips start ahead of it.

.. list-table:: Flip states
   :header-rows: 1

   * - State
     - What the flip slot does
   * - idle
     - starts an eligible pending flip
   * - read
     - reads the page's table line, as the copy slots do, with the flip tag
   * - drain, draining
     - asks control to drain the page (``drain_*``) and waits for
       ``drain_done``
   * - commit, commit wait
     - writes the entry it read with the new bias, then waits for
       ``write_done``
   * - shoot
     - sends the shootdown
   * - fault
     - reports ``FLIP_ERR`` (source 14, the page's first line, the tenant)
   * - redrain, redraining
     - after a failed table write, drains the page the other way and waits
       for ``drain_done``
   * - end
     - one cycle that ends a flip without a shootdown

The fence (``fence_valid``, ``fence_page``) is up in every bank from the
cycle after the start. It drops, and ``wake`` pulses for one cycle, in the
cycle the shootdown is accepted, or in the end cycle when the flip found its
bias already set or failed. ``wake_failed`` and ``wake_to_device`` come with
the wake. A table read error goes through the fault state and then the end
cycle. A table write error goes through the fault state, the second drain
and then the end cycle, so the fence stays up until the bank copies carry the
old bias again. Both leave the table as it was. A flip with a software
request in it pulses ``cmd_done`` with the wake, and ``cmd_err`` with it when
the flip failed. The lanes never see the flip slot in their lookups, because
a flip does not change where a line lives.

The flip's table write and shootdown share the commit port with the copy
slots, and its fault shares the fault register. In each arbiter the flip slot
has the lowest priority. ``stat.promoted`` and ``stat.demoted`` never count a
flip.

Ports settled here
------------------

These points were open in the interface specification and are settled by this
design.

* A promotion that has popped its candidate waits at the frame port while
  ``avail`` of its tenant is low. ``quota_wait[t]`` is high while tenant
  ``t``'s head candidate could start except for ``avail``, or while a
  promotion of ``t`` waits at the frame port with ``avail[t]`` low.
* A ``quota_drop[t]`` pulse is kept until acted on. It drops the waiting
  promotion of ``t`` if there is one, else ``t``'s head candidate, and only
  while ``quota_wait[t]`` is still high. Otherwise it is ignored.
* Tokens are charged when the candidate is popped or the demotion accepted,
  and refunded for drops decided by the in-flight check, the table read or a
  ``quota_drop`` of a promotion waiting at the frame port. They are kept after
  a take error and after an abort.
* A candidate dropped because its page is in HBM, in flight, or because of a
  take error or ``quota_drop`` is counted in ``mig_dropped`` and reported on
  the drop channel. A promotion aborted on its table read is reported on the
  drop channel only. A dropped demotion is neither counted nor reported.
* A demotion is charged to the frame's tenant and counts toward that tenant's
  four operations.
* Every request and handshake valid of the engine is low while ``rst_n`` is
  low, including the first cycle, before any flop has been reset.
* A bank request for a page that a promotion or demotion holds is kept
  pending, and other pending flips start past it.
* A flip and a promotion or demotion never start in the same cycle, and the
  flip goes first.
* A FLIP_CMD is merged only into a flip that has no software request yet, so
  every ``cmd_done`` answers exactly one command.
* A pending flip blocks new copies of its page only while its tenant holds
  64 tokens, so a tenant without tokens cannot keep another tenant's page in
  place.

Structures and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Notes
   * - Slots
     - 9
     - 0 to 6 promote, 7 demotes, 8 flips
   * - Pending flips
     - 17
     - one page per tenant, and page, direction and tenant for control
   * - Line bitmaps per slot
     - 64 bits each
     - copied, copy in flight, lane write, parked, held (two kinds)
   * - Copy buffers
     - 16 per copy slot
     - one RAM of 128 x 512 bits behind ``akm_ram_1r1w``
   * - Request queue
     - 4
     - full memory requests, flops
   * - Table reads in flight
     - 1
     -
   * - Frame takes in flight
     - 1
     -
   * - Table writes and shootdowns in flight
     - 1 each
     -
   * - Token buckets
     - 16
     - 16-bit tokens, 8-bit fraction

Every wide compare sits in its own stage: the page compares of the lookups
feed only the registered answers, the slots' bitmap updates and the raced
mark of a copy read, the line pick of each slot is registered before the
grant, the commit requests that hold table reads back are registered (the
table-line compares between slots use the pages of the cycle, which come
straight from flops), and the copy addresses are formed in the stage after
the grant. The pending flips' pages are compared with the copy slots and with the
head candidates into registers. The bank intake compares the request of every
bank with the 17 pending pages and the running one before the round robin
picks one, and the registered demotion offer is compared with them in its
acceptance cycle, each a 26-bit compare ahead of a short OR. The offer is
registered because its compare from the port, through the start decision into
the token charge, missed setup at the slow corner by 33.37 ps. The intake
compares come ahead of the pick because ``req_refused`` waited for the pick,
the page select and the compares in series and missed by 31.24 ps, after
``cmd_ready`` had stopped waiting for the intake (it missed by 37.24 ps with
the registered offer). The widest adds are the 22-bit table line address and
the 18-bit bucket sum.

Proof
-----

``formal/mig_commit`` runs SymbiYosys on the copy side of the engine as
``akm_mig`` wires it: eight slots (``akm_mig_slot`` with four lines and two
buffers), the lookup (``akm_mig_lookup``, four lanes) and the retirement ports
(``akm_mig_retire``). Every input is free. Assumptions keep the neighbours
honest: one copy grant and one memory answer per cycle, answers only for
requests in flight, ``wdone`` only for a lane write that proceeded, a bank's
one access per line, and a table write done only after it was accepted. The
harness keeps its own record of lane writes in flight and of writes that went
to the source only, models the two-cycle bank query of the copy path (which
drops a read its slot marked as raced), and asserts:

* ``commit_after_copy``: a slot in commit, commit wait or shoot has every
  line copied and no lane write in flight;
* ``read_dest_copied``: a read is sent to the destination only if its line
  was copied in the lookup cycle;
* ``write_both_copied`` and ``write_source_uncopied``: a write that hit goes
  to both only for a copied line, and to the source only for a line that is
  neither copied nor being copied, so it never goes to the destination alone;
* ``copy_after_source_writes``: a copy read is granted only when no write to
  the source of its line is in flight;
* ``copy_read_raced_marked`` and ``copy_read_sent_alone``: a copy read
  granted in the lookup cycle of a write to its line is marked in the next
  cycle, and a copy read that passes the bank query has no lane write of its
  line in flight;
* ``no_write_lost``: no line is copied while a write that went only to its
  source is still in flight;
* ``hit_matches``: the answer's hit is the table as of the lookup cycle;
* ``commit_owned``, ``shoot_owned`` and ``free_owned``: the table write,
  shootdown and frame return in flight each belong to one slot in the
  matching state.

It is a full proof by k-induction at depth 2, so it covers every run from
reset, any number of operations in a row and a reset at any point. The
helpers that make it inductive (buffers, reads and writes at memory, busy
lines and the candidate line against each other) are listed in the formal
document (Migration commit). The same properties and helpers run as
concurrent SVA in ``akm_mig_slot_chk`` (``commit_after_copy``,
``issue_without_lane_write``, ``raced_read_marked``, ``raced_read_dropped``,
``no_write_lost`` and the helpers, at 64 lines and 16 buffers),
``akm_mig_lookup_chk`` (``hit_matches``, ``read_dest_copied``,
``write_both_copied``, ``write_source_uncopied``) and ``akm_mig_chk`` (the
ownership rules) in every simulation.

Known limits
------------

* One flip runs at a time. A tenant has one pending flip from the banks, and
  a second page it asks for is refused until the first has started.
* The commit proof runs at four lines and two buffers per slot, with the copy
  path, memory and flip slot modelled in its harness.
* A bank that writes one line without pause can hold that line's copy off,
  as described above.
* The promotion latency of ``promote_latency`` (917 cycles with seed 4,
  ``make test SUITE=dv/unit/mig TESTS=promote_latency``) starts at the
  candidate queue, so it leaves out the tracker's path from the threshold
  crossing to its queue. The frame take and the table write are models that
  answer after 102 and 104 cycles.
* The testbench reads the slots' busy bits through a hierarchical name to
  know when the engine is idle at the end of a test. Expected values come
  only from the models.

Tests
-----

The testbench (``dv/unit/mig``) surrounds the engine with models written from
the interface specification. Four lanes look pages up, follow every answer
(park and retry on wake, write to both, report ``wdone``, colour accesses with
the epoch), and check every read against a reference of each line's last
write, whatever migration is under way. Banks keep one access per line in
flight and answer write-back buffer queries for writes that have not had
their answer. The tracker keeps four candidates per tenant. The allocator
hands out frames within quotas, checks every free against the lane accesses
still routed to the frame, offers demotions and sends ``quota_drop`` after 50
cycles of ``quota_wait`` at quota. The remap port checks every table write
against the frame taken for the page and checks at every shootdown that the
new home holds the page's data. The memory model has random latency,
backpressure and error injection, checks port hashes and that the engine
never has two accesses to one line in flight, counting a table write from its
acceptance at the remap port until its ``write_done``. ``akm_mig_chk``
asserts the same for table lines at the engine's ports (``table_line_alone``).
It also asserts that a demotion starts with exactly the offer on
``frame.demote_*`` in that cycle, that the offer stays unchanged while it
waits, and that no demotion starts on the page of a running flip or of a
pending flip with its tokens (``demote_off_flip_page``).

For flips, each bank model holds a flip request until it is taken, asks
again after the next wake when it was refused, and checks that all four banks
see the same fence, wake and wake bits. The control model sends FLIP_CMD and
answers each drain after a random latency. A flip model keeps every pending
flip and the running one. It checks each take against the specification's
rules (merged, kept or refused), that every fence names a pending flip, and
at every wake the page, ``wake_failed``, ``wake_to_device`` and the outcome
from the table in memory: the wanted bias after a success, with a drain and a
table write exactly when the bias changed, the old bias after a ``FLIP_ERR``,
a second drain the other way exactly when the table write failed, and
``cmd_done`` and ``cmd_err`` for the software requests. A FLIP_CMD taken while
a flip of its page and direction runs may be merged or kept, and the model
learns which from ``cmd_done`` at that flip's wake. A flip's table write must
be the entry as read with only the bias changed, after ``drain_done``, and its
shootdown must come with the wake. No lane lookup may hit the flip slot.

``akm_mig_flip_chk`` is bound to the engine in every simulation. It asserts
that the fence is up exactly from the cycle after a start until the wake,
that a wake ends a started flip, that no copy slot holds the flipped page and
no promotion or demotion of it starts, that the flip writes the table only
after its drain is done, that a second drain follows only a failed table
write and goes the other way and comes before the wake, that a start comes
with its own charge of the flip's tenant and no other start, that no two
tenants hold pending flips of one page, that a refusal comes only with a
take, and that a tenant with a flip pending starts a copy only with 128
tokens.

``akm_mig_retire_chk`` asserts that each grant of the commit, shootdown,
drop, fault and frame-return ports goes to one requesting slot, that a commit
is never granted beside a table read of its line, and that no table read of a
line starts while a commit of that line has waited for a cycle
(``commit_first``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``promote_basic``
     - one promotion under lane reads and writes
   * - ``demote_basic``
     - one demotion, with the frame returned after the drain
   * - ``promote_latency``
     - prints the cycles from the candidate to the shootdown with 100-cycle
       memory, frame take and table write and idle lanes, at most 1,500
   * - ``copy_under_writes``
     - two promotions under 70% writes, which meet uncopied, copied and
       in-flight lines
   * - ``mig_wb_stall``
     - writes held in a bank buffer for 600 and 900 cycles when the copy
       starts, with at least one copy read held back
   * - ``mig_abort_drain``
     - a write to both whose destination part takes 1,500 cycles, then a
       copy read error, and the frame is freed only after the write
   * - ``copy_read_error``, ``copy_write_error``
     - one fault with the page's first line and the frame returned, then the
       page promotes once the memory is healthy
   * - ``tokens``
     - at 64 tokens per 256 cycles a tenant's four starts are 256 cycles
       apart, and an unregulated tenant is not held back
   * - ``round_robin_caps``
     - one tenant reaches four operations and another starts beside it, three
       tenants start in turn, at most seven promotions run, and a demotion
       starts beside seven promotions
   * - ``quota_drop``
     - a tenant with a quota of one frame gets one promotion and two dropped
       candidates
   * - ``demote_while_promote_queued``
     - a demotion and a promotion candidate of the same page together, where
       the candidate is dropped or promotes after the demotion's commit
   * - ``reset``
     - three resets in mid-operation, with homes and frames rebuilt from the
       table in memory, and a write lookup and a candidate head in the first
       cycle after each reset
   * - ``random``
     - candidates, demotions, lane traffic, read errors, a table write error
       and a take error at random
   * - ``flip_soft``
     - software flips to device and back to host, of a DDR5 page and an HBM
       page under lane traffic
   * - ``flip_unchanged``
     - a software flip and a bank flip that find the bias already set, with
       one table read each, no drain and no table write
   * - ``flip_merge``
     - two bank requests of one page together, a third and a software flip
       while it is fenced, all merged into one flip, and a request of another
       tenant for another page that is taken at once and kept pending
   * - ``flip_promote``
     - a flip and a promotion of one page asked for together, a flip asked
       for during a promotion's copy, a promotion asked for during a flip,
       and a flip beside a demotion of its page, where both operations
       complete and the table holds the new tier and the new bias
   * - ``flip_table_error``
     - a table read error and a table write error each give one
       ``FLIP_ERR`` and ``cmd_err`` and keep the bias, the write error with
       a second drain, and the flip succeeds afterwards
   * - ``flip_tokens``
     - at 64 tokens per 256 cycles a tenant's second flip and then its
       promotion each start about 256 cycles after the previous start
   * - ``flip_reset``
     - resets while draining, with the table write out and just after a
       flip's end, with a bank flip request in the first cycle after each
       reset
   * - ``flip_random``
     - software and bank flips of random pages and directions among
       candidates, demotions, lane traffic and a table write error
   * - ``table_line``
     - fifteen promotions of pages on one table line for four tenants, while
       the sixteenth page of the line flips to device bias and back, with
       every table read and table write of the line kept apart
   * - ``commit_first``
     - one promotion on a table line whose fifteen other pages are in HBM,
       while fifteen tenants keep asking to promote those pages, so five
       slots keep a table read of the line ready. The commit must reach the
       remap port within 500 cycles of asking, with 100-cycle memory and a
       104-cycle table write
   * - ``commit_first_start``
     - a promotion's commit waits for the 3,000-cycle table write of another
       line, and meanwhile a promotion and a software flip of two more pages
       on its table line start. Both ask for their table reads while the
       commit waits, and both reads must reach memory after the commit's
       table write was sent
   * - ``flip_bound``
     - two tenants without tokens hold pending flips, and a third tenant's
       flip starts at most 10 cycles after its request, then 15 tenants and
       FLIP_CMD pend while tenant 0 asks again just behind the round-robin
       pointer, and at most 16 flips start ahead of it
   * - ``flip_tokens_vs_promote``
     - three tenants keep the flip slot busy while a tenant at 64 tokens per
       256 cycles has a flip and four promotion candidates, and none of its
       promotions starts before its flip
   * - ``flip_merge_tenants``
     - two tenants ask for one page and a tenant and FLIP_CMD for another
       while a flip runs, every request is taken within four cycles, two
       flips run, and only the tenants whose flips started are charged
   * - ``flip_with_eight_copies``
     - seven promotions and a demotion in flight, then a software flip whose
       table read must come back to the flip slot
   * - ``round_robin_nine``
     - four tenants with four candidates each start in turn, at most seven
       promotions run, and a demotion and a bank flip run beside them
   * - ``flip_write_error_drain``
     - a failed table write in each direction, with the second drain held
       off for 400 cycles while the fence stays up
   * - ``flip_wake_bits``
     - ``wake_failed`` and ``wake_to_device`` for flips that succeed, find
       the bias set, fail their table read in each direction or fail their
       table write
   * - ``flip_refused``
     - a tenant without tokens asks for a second page, is refused, is refused
       again after another tenant's wake, and gets its flip once it has
       tokens

The last ``make test SUITE=dv/unit/mig`` ran the 43 runs of ``tests.txt`` with
the bound checkers on, and all 43 passed. In ``commit_first_start`` the
waiting commit's table write was sent about 2,580 cycles after the commit
asked, behind the other line's 3,000-cycle write, and both later reads of its
line reached memory after it. In ``flip_bound`` the flip started 2 cycles
after its request while two flips without tokens were pending, and 16 other
flips started ahead of the late request, none refused. In
``flip_merge_tenants`` the promotions of the two tenants whose requests were
merged started 2 and 4 cycles after their candidates, and those of the two
charged tenants did not start within 300 cycles. In ``flip_with_eight_copies``
the flip ended 1,170 cycles after its start, and in ``round_robin_nine`` the
first four starts came from tenants 0 to 3. The pending-flip tests were not
run on the RTL from before the pending flips and the ninth slot. The build of
this testbench takes about 15 minutes on a lightly loaded machine and took 79
minutes at a load of 20 to 29, almost all of it in one function, and the runs
take a few seconds.
