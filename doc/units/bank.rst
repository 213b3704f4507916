Cache bank
==========

Each bank (``akm_bank``) holds 1 MiB in 1,024 sets of 16 ways (64 sets in the
reduced build), the matching slice of the snoop filter, 128 MSHRs, a 32-entry
write-back buffer and a replay queue. It is the home of every line that hashes
to it, so every coherence decision for those lines is made here. The host agent
only carries messages.

Pipeline
--------

One op enters per cycle and every op takes the same six stages. There is no
stall inside the pipeline. An op that cannot finish goes to the replay queue,
or back to its tracker, and comes back later as a new op.

.. list-table::
   :header-rows: 1

   * - stage
     - module
     - work
   * - S0
     - ``akm_bank_pick``
     - Pick one op: GoAck, then snoop result, then a fill whose data is in,
       then the scrub of a failed write-back, then a woken host request from
       the park array, then a woken replay, then a new request from ``req``.
   * - S1
     - ``akm_bank_tags``
     - Read the tag and snoop-filter sets (1R1W arrays).
   * - S2
     - ``akm_bank_lookup``
     - Compare 16 bank ways and 16 filter ways, choose both victims, compare
       the line against the 132 trackers, the 36 replay entries and the three
       buffer lines (own line, bank victim or probed line, filter victim).
       Read the fill data and the payload of a replay, park entry or fill.
   * - S3
     - ``akm_bank_fwd``, ``akm_bank_decide``, ``akm_bank_decide_op``
     - Correct the S2 compares for the decision made one cycle earlier, then
       decide. Write the tag and filter sets, allocate or free trackers,
       claim buffer entries, insert or release replay entries.
   * - S4
     - ``akm_bank_data``
     - Read the data array (hit, victim, line to be written back), or write a
       line that needs no read.
   * - S5
     - ``akm_bank_data``
     - Finish a read-modify-write, write the write-back buffer, push the
       grant and register the device answer.

Each stage holds one RAM access or one set of parallel compares, and the
longest path left is the S3 decision (see known limits).

Two ops of one set never enter back to back. S0 leaves a cycle empty
instead, because the second op would make its compares in S2 while the first
is still deciding in S3. With that rule, the set written in S3 only has to be
forwarded to the op two behind, and ``akm_bank_tags`` keeps the last write in
flops for it. A GoAck is the one exception, because its queue has no credit
and it must never wait. It only unlocks its own filter entry, which no other
op can move, and S3 gives it the set written one cycle earlier as its base.

Trackers and replay entries allocated in S3 are visible in the flops one cycle
later, so ``akm_bank_fwd`` registers the S2 compares and adds the previous
decision's tracker, replay entry and new buffer entry to them. A line has at
most one tracker and one replay chain tail, so S2 encodes the tracker and tail
it found with an OR of the indices and registers the index. The tracker is
corrected before it is registered. The register takes the tracker that the
decision of the same cycle allocates for the S2 line, and clears the hit when
that decision frees the tracker S2 found. The S3 tracker index therefore
comes straight from a flop, which matters because it selects every tracker
field the decision reads. For the chain tail, S3 checks that the entry is
still valid and takes the previous decision's entry instead when it was made
for the same line. A buffer entry found in S2 is checked again in S3, since
its B may have freed it in between.
The S3 decision is split in two. ``akm_bank_decide`` keeps the per-line
order and every wait (an older entry of the line, a sub-bank conflict, a busy
line, the fence), way probes and the fill of an op's own miss.
``akm_bank_decide_op`` decides everything that needs no wait: GoAck and snoop
results, the page-bias checks of a host request, and each op from the sets
and the free trackers and buffer entries. Both start from the same defaults,
and ``akm_bank_decide`` takes the whole result of ``akm_bank_decide_op`` when
the op gets that far. The decision leaves S3 as one ``akm_decision_t``.

``akm_bank_stages`` holds S1 to S3 up to the decision: the tag arrays, the
S2 compares, ``akm_bank_fwd`` and the registers between the stages.
``akm_bank_pipe`` connects it to the trackers, the replay queue, the buffer,
the decision and the data stages.

The round-robin searches over the trackers and the buffer are made a cycle
ahead of their use, from the flops alone, and registered as candidates. This
covers the fills that are ready to go back into S0 (132 trackers), the fill
reads for the lane and the buffer entries to write back. When a candidate is
used, the entry is checked again against the flops of that cycle, and the
search skips the candidates offered in that cycle, so an entry taken now is
not offered again next cycle. S0 learns late whether the grant queue has room
for a host op, so the tracker search keeps two candidates, one of any source
and one that is not a host request. A candidate that went stale costs one
cycle. The replay queue still picks in S0 from its 36 entries, because its
order rules are the ones the pipeline model checks. The number of free replay
entries is a counter updated on every insert and release, so the admission
check needs no count over the entries.

The fill and write-back searches skip entries whose tenant the lane reports
``busy`` (the tenant holds its full share of the lane's pending requests or
lookups), and a candidate of a tenant that turned busy after it was chosen is
not pushed. Those requests wait in their own tracker or buffer entry, where
other tenants' requests pass them, instead of in the lane request queue in
front of everyone. The bit drops once the tenant's lookups are answered,
which never waits on the bank, so the entry is delayed but never stuck.

The bank keeps its own copy of the way masks, MSHR minimums and limits and
the flush range in flops, so the victim choice and the quota check start from
a register. A register write reaches the pipeline one cycle later than it
reaches the bank's port.

Tenant hold
-----------

A request that waits for an MSHR (its tenant is at MSHR_MAX, or above
MSHR_MIN with the shared pool empty) keeps a replay entry, and the bank takes
a new request only while 32 entries are free. Without a limit, one tenant
streaming misses into a bank would fill those entries and close the bank's
input to every tenant until its own fills returned. ``akm_bank_fair`` keeps
that from happening with a per-tenant hold to the crossbar
(``akm_bank_hold_if``, port ``hold``).

S3 marks a replay entry when it goes back to wait because the op could not
take an MSHR (its tenant is at MSHR_MAX, above MSHR_MIN with the shared pool
empty, or no tenant tracker is free), and clears the mark when the entry
decides again. ``akm_bank_decide_op`` says which resource the op waited for,
so a wait for the buffer alone (a full-line write with a dirty victim, for
example) is never marked, and a full buffer leaves the hold on. A request
that joins a line's chain behind a marked or charged entry is charged to that
entry's tenant, because it cannot go before that tenant's miss does. It keeps
the charge while it waits for the entry ahead of it and loses it when it
decides any other way. The bank counts the marked and charged entries per
tenant and in all, and registers the hold bits from the counts. Tenant ``t``
is held while it has a marked or charged entry and either holds 8 of them (a
quarter of the 32 entries that are not kept for probes) or all tenants
together hold 16. The crossbar then skips port heads of held tenants, so only
that tenant's own (port, bank) queues stop.

A tenant below its minimum never gets a mark, because the reservation rule
always gives it an MSHR, and with at most 16 marked or charged entries plus
the few requests already past the crossbar, every other tenant still finds
room in the queue.

For example, tenant 1 has its 4 MSHRs in use and two more misses, of lines X
and Y, waiting for one. Reads of X and Y that it sends next chain behind those
misses and are charged to tenant 1, so it is held once 6 of them have
arrived. A read of X by tenant 2 would be charged to tenant 1 as well, and
holds tenant 1, not tenant 2.

A marked entry also sleeps. It is woken by a freed tracker like any resource
wait, but the replay queue only issues it once its tenant could take an MSHR
by the reservation rule, and only one marked entry per tenant is in the
pipeline at a time. Without this, every freed tracker would replay every
waiting miss of the tenant at two slots each, which costs the other tenants
more than the hold saves. The registered copy of the rule can be up to two
cycles old. A stale yes costs one replay that waits again, and a stale no
only delays the entry by a cycle or two.

The hold cannot deadlock. A marked entry waits only for a tracker to be
freed, and trackers are freed in bounded time (fills return, the host answers
snoops and sends GoAck), so the tenant's count falls and its hold drops. A
charged entry waits for the entry ahead of it in its chain, which is marked or
charged itself, so the same bound holds down the chain.
Host and probe requests are never held, so they never wait behind a held
head. Note that a tenant with MSHR_MAX 0 can never take an MSHR, so its first
miss to a bank holds its port heads for that bank until the limit is raised.

.. list-table:: Measured by ``make test SUITE=dv/unit/bank TESTS=tenant_hold``
   :header-rows: 1

   * - victim reads to held lines
     - per cycle
     - victim miss latency (cycles)
   * - victim alone
     - 0.831
     - 195.0
   * - beside the aggressor
     - 0.731
     - 199.4
   * - beside the aggressor, without the hold (the same test on a copy with
       the bank RTL from before the hold, so no tenant is ever held)
     - 0.006
     - 862.8

In ``tenant_hold`` the aggressor (MSHR_MAX 4) keeps three port queues full of
read misses to one bank, and the victim (MSHR_MIN 8) reads from the fourth
port, one read in eight a miss. The aggressor's own served misses take about
13% of the pipeline slots (first pass, replay and fill), so the test asks the
victim for 95% of its rate alone in the slots that are left, and for its miss
latency to rise by at most 15%. The testbench offers requests as the crossbar
does, round-robin over four port queues and skipping a held head.

Data array
----------

The data array is four single-port sub-banks (``akm_ram_sp``), one per group
of four ways. A line that needs no read (a full-line write, or a fill into a
clean or free way) is written in S4 and takes one slot. A partial write, and
any install that first moves a dirty victim to the write-back buffer, reads in
S4 and writes in S5. S0 keeps the slot after a partial write, a fill, a
replay or a host request from the park array free of data ops (GoAck and
snoop results may use it). A full-line
write only learns in S3 that it has a dirty victim, so the op behind it checks
in S3 whether it would use the sub-bank that S5 writes, and goes back to the
replay queue once if it would.

.. list-table:: Measured by ``make test SUITE=dv/unit/bank_smoke`` (``write_rate``)
   :header-rows: 1

   * - stream
     - cycles for 32 accepted requests
   * - full-line write hits
     - 32
   * - partial write hits
     - 63

Trackers and order
------------------

Every transaction in flight on a line holds exactly one tracker, and a line
never has two. A tracker is a fill, a grant waiting for GoAck, a snoop for a
device or host request, or a snoop-filter eviction.

A miss takes a fill tracker, and the tracker keeps the request (op, source,
tag) and its payload in its own RAM. The request leaves the replay queue at
once. When the fill data is in (from the lane, from the write-back buffer, or
from a dirty snoop answer), the tracker offers the request to S0 again. That
pass installs the line and answers, and frees the tracker. If it has to wait
for a buffer entry, the tracker is blocked until a tracker or buffer entry is
freed. So all 128 MSHRs can be outstanding, and the replay queue only holds
requests that meet a busy line or a full resource.

A request whose line has a tracker, or already has requests in the replay
queue, is inserted in the replay queue behind the youngest request for that
line. Requests to one line form a chain, and an entry may issue only when the
entry before it is in the pipeline or gone. An entry stays in the queue, and
counts as pending for its line, from its issue until it decides again. If the
entry before it goes back to wait, every entry behind it does too. This keeps
per-line order across replays (for example, two same-ID writes to a line held
for GoAck stay in order when the GoAck frees it). Requests behind a miss wait
for the tracker to be freed, then replay and hit. A merged read is answered
from the filled line, and merged writes are applied in arrival order.

.. list-table:: Replay waits
   :header-rows: 1

   * - wait
     - woken by
   * - tracker
     - that tracker being freed
   * - resource
     - any tracker freed, any buffer entry freed or written
   * - previous
     - the entry before it issuing or leaving
   * - flip
     - the next ``flip.wake``, or the wake of the cycle it parks in (device
       requests only, host requests wait in the park array)
   * - ready
     - nothing, it may issue at once (sub-bank conflict, buffered fill data
       now written)

.. list-table:: Tracker kinds
   :header-rows: 1

   * - kind
     - holds
     - freed by
   * - fill
     - a miss and its payload until its data is in
     - the pass that installs or answers
   * - GO hold
     - a host line granted GO_S or GO_E
     - the GoAck
   * - snoop
     - a BISnpData or BISnpInv for a device request, a WrLine or a
       ``OP_PRB_FLIP_DEV`` probe
     - the snoop result
   * - filter eviction
     - a BISnpInv of a filter victim, kept for the request that evicted it
     - the snoop result
   * - scrub
     - a BISnpInv of a host copy of a line whose write-back failed, with the
       line's buffer entry
     - the snoop result, which ends the scrub

MSHRs, buffer and queues
------------------------

.. list-table::
   :header-rows: 1

   * - structure
     - size
     - notes
   * - tenant MSHRs
     - 128
     - misses, grants waiting for GoAck, snoops of device and host requests
   * - snoop-filter eviction trackers
     - 4
     - no tenant can take them, and scrubs use them too
   * - host park array
     - 64
     - host requests waiting for a flip, one entry for each host answer slot
       (32 per host port)
   * - replay queue
     - 36
     - 4 kept for probes, ``req.ready`` drops when the rest are taken, and
       ``probe_only`` rises 2 entries earlier
   * - write-back buffer
     - 32
     - one entry per line, kept until the write's B, and the last free entry
       kept for fills of buffered lines
   * - outstanding snoops
     - 4
     - also the depth of the snoop result queue
   * - grant queue
     - 6
     - a host op starts only with a slot free for its grant
   * - lane request queue
     - 4
     - fills and write-backs take turns, tenants the lane reports busy are
       skipped

A tenant may take an MSHR only while it holds fewer than its maximum, and
either fewer than its minimum or while more MSHRs are free than all tenants'
unused reservations. The sum of unused reservations is registered, and the
take and release of the cycle before are added back, so the rule is exact and
the shared pool is 128 minus the unused minimums.

The write-back buffer takes dirty victims, the dirty copy of a host RdOwn,
DirtyEvict data, flushed lines and the dirty snoop data of a write's snoop or
a filter eviction. Every entry keeps the tenant of its line, which goes to the
lane with the write (the allocating tenant for a bank line, the requesting
host tenant for a host line). An entry is claimed in S3 and written in S5. A
newer write to a line whose entry has not been sent replaces its data. A
newer write to a line whose entry has been sent waits until its B returns. A
read miss of a buffered line is filled from the buffer, which is pinned until
the fill is taken, and a pin in the cycle of the entry's B keeps the entry.

Entries go to the lane round-robin by index, starting after the entry issued
last. So while the lane takes every write it is offered, an entry that is
ready to issue never sees another entry issued twice before it. An offer
that is not taken (the lane refused it, or a claim or a buffer read held it
back) loses its turn, because the next search skips the entry offered in
that cycle (see Known limits).

The last free entry is kept for the dirty victim of a fill whose own line has
a buffer entry with its B in. Every other op that needs a new entry waits
while fewer than two are free. Without this rule the buffer could fill with
entries that are each pinned by a fill waiting for a victim entry, and none of
them would ever be freed. A fill that takes the kept entry frees its tracker
and its pin in the same decision, so its line's entry retires at once, or
after its scrub if the write failed. A B that leaves its entry in place (it is
pinned or its write failed) counts as a freed entry for the resource wakeups,
because it can make a waiting fill eligible for the kept entry.

For example, tenant 5 has one way in every set. Its dirty lines X0 to X30 have
gone to the buffer and their B are held, and the next eviction waits for an
entry. Reads of X0 to X30 miss, are filled from their entries, and each must
evict the dirty line that tenant 5 wrote into the way since. Once the B are
in, the fill of X0 takes the kept entry and the entry of X0 retires, so the
fill of X1 takes that entry, and so on down the list.

The kept entry alone lets one tenant lock out every other claimant. If each
of its fills pins its own line's entry before that entry's B is in, every
fill that takes the kept entry frees its line's entry in the same decision,
and the next miss pins an entry again long before its B, so the buffer stays
at exactly one free entry. A host DirtyEvict, a flush, a flip probe of a
host-E line and any other tenant's dirty eviction then wait until the
aggressor slips.

To avoid this, an op that goes back for want of a new entry while only the
kept entry is free sets the ``buffer_starved`` flop. The S3 wait is noted in
a flop first and sets the bit a cycle later, to keep it off the decision
path. While the bit is set, a device read, a partial device write or a host
WrLine that misses a line whose entry has no B yet waits in the replay queue
like a miss behind a failed write, holding no tracker and no pin. The fills
that already pin entries drain through the kept entry, and the next B of an
entry that nobody pins frees a second one. The bit clears when a new entry
is claimed by any op other than a fill that gives up its own pin, which is
normally the op that went short. Waits for a tracker or a snoop slot also
set the bit, which only holds such misses back until their entry's B. Host
RdShared and RdOwn misses still pin, because their fills need no victim
entry.

A held device read can meet a failed write-back of its line. It then waits
for the scrub like any miss after the failure and is filled from memory
instead of from the entry. The specification (Lost write-backs) allows
either answer for a request that is unanswered at the memory port's error
response, and the bank testbench's scoreboard accepts memory's data for such
a read.

For example, take the streams of tenant 5 again, each reading a line and
then writing it, at a write-back latency L. When a host DirtyEvict goes
short, every stream entry is pinned by a read whose fill waits for the B.
Within L those B are in, and each fill takes the kept entry for its victim
and lets its own entry retire. The streams' next reads find the victim
entries without their B and wait. Within another L the first of those B
arrives, nobody pins the entry, it retires, and two entries are free for the
DirtyEvict.

The bound that verification checks is this. Once the bit is set and only one
entry is free, two entries are free again within 2L + 250 cycles, where L is
the longest time any entry has waited for its B since its claim. The 250
cycles cover the wake-up and replay of the waiting fills. A scrub can wait
for the host, so the bound does not apply while an entry holds a failed
write. For the claimants themselves, with 31 streams of one tenant (one way
per set) that alternate partial writes between two dirty lines of their set,
a host DirtyEvict, a flush of a dirty line and the drain of a flip to device
bias of a page with a host-E line each finish within 2L + 250 cycles, with L
set as the lane model's write-back latency. The streams either write their
lines directly (``wbb_kept_starve``, L = 400) or read each line before the
write (``wbb_kept_starve_read``, L = 1,000).

Write-back errors
-----------------

When a write-back's B carries an error, the entry stays valid. It still
serves fills and answers ``busy`` to the migration engine, and it is not
writable, so every fill from it sees the same lost data until the line has
been scrubbed. The buffer offers its failed entries to S0 as scrub
ops, round-robin by entry and starting after the entry offered last. S0 takes
a scrub after the fills and before replays and new requests. The scrub needs
no data sub-bank, so it may also use the slot after a writer.

The scrub decides in S3 like any op of its line. If the line has a tracker,
the scrub goes back to its entry and is offered again after a tracker or
buffer entry is freed. That tracker can be a fill that takes its data from
this very entry and waits for a victim entry, and the kept entry lets such a
fill finish. With no tracker on the line, a clean bank copy is invalidated
(a dirty one is newer and stays) and the filter is checked. With no host copy listed, the
scrub ends at once and raises WB_ERR. With a host copy listed, it takes an
eviction tracker, locks the filter entry, claims its own buffer entry (so the
entry cannot issue its old data) and sends BISnpInv. Requests to the line then
wait on that tracker. When the snoop result comes in, the filter entry is
removed and WB_ERR is raised. A dirty answer is written into the same entry,
which then goes to the lane as a new write-back. A clean answer releases the
claim, and the entry retires. When no eviction tracker or snoop slot is free,
the scrub waits in its entry like a tracker wait.

A device read, a partial device write or a host WrLine that misses a line
whose write has failed waits for the scrub instead of taking a tracker,
because its fill would pin the failed entry and could then wait for a victim
entry while the scrub waits for it. It is woken when the entry is freed or
written, and then fills from memory or from the host's newer data. Host
RdShared and RdOwn misses still fill from the failed entry, since they
install nothing and need no victim entry.

For example, a host RdOwn of a dirty line X grants GO_E and moves the data to
entry 3. A device read of X then snoops the host with BISnpData and holds a
snoop tracker when the B of entry 3 returns an error. The scrub waits for that
tracker. The host answers clean, so the read fills from entry 3 and returns
the lost data, and the bank keeps a clean S copy. The scrub then sends BISnpInv
to the host, drops the clean bank copy and raises WB_ERR, and the next read of
X reads memory.

Buffer query
------------

The migration engine asks each bank whether its write-back buffer holds a
line, on ``akm_wbb_query_if`` (port ``wbb``). ``busy`` answers one cycle after
the query and is high if the buffer held an entry for the line in the query
cycle, whatever the entry's state: claimed and waiting for its data, waiting
to go to the lane, sent and waiting for its B, or kept for a pin or for the
scrub of a failed write.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``valid``
     - in
     - a query this cycle, one per cycle at most
   * - ``line``
     - in
     - the line asked about
   * - ``busy``
     - out
     - in the cycle after a query, the buffer held the line then; low in
       every other cycle

The buffer registers the query and a copy of its 32 valid bits, and compares
the registered line against the entry lines in the next cycle. This gives the
answer for the query cycle, because an entry's line is only written when a
free entry is allocated, and an entry that was free in the query cycle is
masked by the copied valid bits. For example, an entry whose B arrives at
the edge that ends the query cycle still answers busy. The compare stays out
of the pipeline, so a query never delays an op.

Coherence
---------

The bank follows the host-link block outcomes of the specification. These
points were left to the bank:

* A device read that finds the host exclusive sends BISnpData, and the
  snoop tracker takes the read. Dirty snoop data is kept with the tracker and
  installed as a dirty line, S when the host keeps a copy and M otherwise, so
  memory is not read. A clean answer turns the tracker into an ordinary fill,
  which looks up the write-back buffer again before it reads memory, because
  a host RdOwn may have left newer data there.
* Dirty snoop data of a device write or WrLine stays with the snoop tracker,
  which installs it as a modified line. The write waits on that tracker,
  replays and hits. No buffer entry is claimed for the snoop, so a write-back
  of the line that is still in flight (for example the one a host RdOwn
  started) does not hold the write up. A clean answer frees the tracker, and
  the write replays and fills from the buffer or memory.
* Dirty snoop data of a filter eviction goes to the write-back buffer, which
  holds the victim line until the snoop is done.
* Host RdShared and RdOwn take their filter way when they decide, even on a
  bank miss, so a fill never has to evict a filter entry. A full filter set
  first evicts an unlocked victim with BISnpInv. When that snoop is done, the
  freed way stays locked, tagged with the evicting request's line, so no
  other host request in the set can take it. The evicting request finds it
  as its own entry when it replays. Without this, two host requests in one
  full set could keep taking each other's freed way.
* A DirtyEvict while the filter lists the host as S is answered with Cmp, its
  data is dropped, the entry is removed and FLT_HOST_UNEXPECTED is logged.
* A GoAck or snoop result with no matching tracker is dropped and logged as
  FLT_HOST_UNEXPECTED.
* A fill error answers SLVERR (device) or GO_ERR (host) to the request that
  owns the fill. Requests merged behind it replay and miss again.
* A host request learns its page's bias before the filter lists the host
  (see page bias below), so a device-biased page never gets a filter entry.

Faults
------

Every fault of a bank carries source ``4 + BANK_ID``.

.. list-table::
   :header-rows: 1

   * - fault
     - raised when
     - line and tenant
   * - FILL_ERR
     - the request that owns a failed fill is answered (SLVERR or GO_ERR)
     - of that request
   * - WB_ERR
     - the scrub of a line whose write-back's B carried an error ends
     - of the buffer entry
   * - HOST_UNEXPECTED
     - a GoAck or snoop result finds no tracker, a DirtyEvict finds the
       host listed as S, or dirty snoop data arrives for a snoop that had no
       buffer entry
     - of the message
   * - HOST_BIAS
     - a host request finds its page device-biased, once per request
     - of the request

The fault port takes one report per cycle and has no ready. Every fault,
FILL_ERR and WB_ERR included, comes from the S3 decision, which decides one
op per cycle, so faults go straight into the output register and never
queue. No fault is dropped in the bank. Failed write-backs that wait together
start their scrubs round-robin by buffer entry, so an entry that fails again
waits behind every other failure, and a scrub that needs no snoop and meets
no tracker raises its WB_ERR as it passes S3. A write-back carries its buffer
entry in the low five bits of its lane tag, which is how the testbench
follows this order. A host that sends a stray GoAck every cycle keeps every
scrub out of S0, which delays the WB_ERR reports and keeps their entries busy
for as long as it does so.

Probes
------

A line probe stays out of the per-line chains, like a flip probe (see Page
bias and flips), so it never waits behind a request parked on its line. It
still waits for an unparked tracker on its line. A way probe acts on
its way at once if the way holds a valid line inside the flush range. A flush
of a dirty line claims a buffer entry and marks it, and ``stat.probe_done``
pulses when that entry's B returns. Every other probe reports when it passes
S3. A second flush of a line whose buffer entry is still marked waits.

Page bias and flips
-------------------

Every tag entry keeps two bits beside its state, ``bias_known`` and
``bias_dev``. Device requests never look at them. A host RdShared, RdOwn or
WrLine uses the bias only when it is known and host.

.. list-table:: Where the bias bits come from
   :header-rows: 1

   * - event
     - bias bits of the installed or touched line
   * - fill answered by the lane
     - known, as the answer's ``bias_dev``
   * - fill from a dirty host snoop answer
     - known host, because the host held the line
   * - device fill from the write-back buffer
     - unknown
   * - full-line device write that allocates
     - unknown
   * - ``OP_PRB_FLIP_DEV`` or ``OP_PRB_FLIP_HOST`` hitting the line
     - known, device or host

Every miss of a host request asks the lane. A fill from memory brings the
bias with the data. A fill from the write-back buffer, and a full-line WrLine
(which needs no data), send a ``bias_only`` read with the tracker's lane tag
instead, and the tracker waits for its answer as well as for the buffer data.
An error on that answer is handled like a fill error (GO_ERR and
FILL_ERR). A host request that hits a line of unknown bias invalidates it,
moving it to the buffer first when it is dirty, and comes straight back as a
miss. For example, a host RdShared of a line that a device wrote whole
writes the line back and gets its GO_S from the buffer after a ``bias_only``
read.

The migration engine raises the fence on ``akm_flip_if`` (port ``flip``).
S2 compares the op's page against ``fence_page`` and registers the match,
so an op decided one cycle after the fence rises is parked, and one decided
in the cycle after it drops is not. A parked device op waits in its replay
entry with the flip wait, a parked host op waits in the park array (below),
and an op that parks in the cycle of a wake is released by that wake. These
park:

* host RdShared, RdOwn and WrLine,
* device reads that miss, and device writes that miss or hit a line held S.

A fill, a host eviction, a probe and a device hit on an E or M line never
park. An op that meets a transaction in flight on its line waits for that
tracker first and decides again when it is freed, so requests behind a miss
that started before the fence drain with it.

SymbiYosys proves the device half of this rule, that a fenced device miss or
device write to an S line waits, on the S2 compare and the S3 decision
(``formal/fence``, described in the formal document under Flip fence). It
holds for any fence, and a second task drives the fence from the migration
engine's flip slot, so a device miss that is in S2 after the flip's start and
before its wake waits.
``akm_bank_fence_sva`` checks the same rule in every simulation.

A host request also parks when its hit line is known device-biased, or when
its fill says device. Both raise HOST_BIAS and ask for a flip to host bias
when the bank's flip request register is empty. A request that finds the
register taken parks without asking and asks again after its next pass. It
raises HOST_BIAS only the first time, because the park entry, the replay
entry and the tracker keep a bit that says the request has logged.

.. list-table:: Flip port (``akm_flip_if.bank``)
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``fence_valid``, ``fence_page``
     - in
     - the page under a flip (ops decided from the next cycle on park)
   * - ``wake``
     - in
     - one-cycle pulse that releases every parked op of the bank, with
       ``fence_page`` still naming the flip's page
   * - ``wake_failed``
     - in
     - with ``wake``, the flip's table read or write failed
   * - ``wake_to_device``
     - in
     - with ``wake``, the flip was to device bias
   * - ``req_valid``, ``req_page``, ``req_tenant``
     - out
     - flip to host bias asked for by a host request, held until
       ``req_ready``
   * - ``req_ready``
     - in
     - the engine takes the request
   * - ``req_refused``
     - in
     - with ``req_ready``, the engine took the request without keeping it

Host park array
~~~~~~~~~~~~~~~

A host request that has to wait for a flip moves to the park array
(``akm_bank_park``) in S3 and gives up everything it held there: its replay
entry, its tracker and MSHR, a filter way kept for it by an eviction, and a
buffer pin. It evicts again after the wake if it still needs a filter way. A
fill pass that says device frees its tracker, which wakes the requests that
waited on it. The array has 64 entries, one for every host
request that can be at the bank unanswered, because the host agent answers at
most 32 requests per port. So a park is never refused, and ``probe_only``
never counts a parked host request. Each entry keeps the request and its
HOST_BIAS bit in flops and the payload (a WrLine's data and byte enables) in a
64-entry 1R1W RAM. S2 compares nothing against the array, so a parked request
holds no place on its line. A device write that reaches the bank while it is
parked is applied first, and the host request is served after it when it goes
again.

Every wake makes every entry ready, and an entry that parks in the cycle of a
wake is ready at once. The array picks the next ready entry a cycle ahead,
round-robin from the flops, and S0 takes it below fills and above woken
replays and new requests, once per cycle. S0 takes it only while the grant
queue has room and ``room_low`` is clear, and S1 to S3 count it like a new
request. If it must then wait for something other than a flip (a busy line,
an MSHR, a buffer entry), it takes a replay entry as a new request would,
and the entries kept for probes and for the crossbar stay free. While
``room_low`` is set a ready entry stays in the array and costs nothing. The
new pass is decided like a request from ``req``, except that it raises no hit
or miss count. If it has to wait for a flip again it stays in its own entry,
and otherwise its S3 frees the entry, whether the request took a tracker or a
replay entry or was answered. For example, a host RdShared that misses on a
device-biased page parks when its fill says device. After the flip to host
bias it misses again, takes a new MSHR and gets its GO_S from memory.

A wake with ``wake_failed`` and without ``wake_to_device`` ends the wait of
every request of the failed flip's page that has logged HOST_BIAS. Its entry
is marked, and its next pass answers GO_ERR without a lookup and frees the
entry. It raises no fault, because the migration engine logs FLIP_ERR. Every
other parked request goes again under the bias the table kept, and a failed
flip to device bias answers nothing. A request that is between S0 and S3 in
the wake cycle is not marked, so if it finds the page device-biased again it
asks for another flip.

A refused request (``req_refused``) frees the flip request register like a
taken one. Nothing else is needed, because the engine refuses only while the
request's tenant has a flip of another page pending, and that flip ends with
a wake. The parked request then goes again and asks again, as one that found
the register full does.

Device ops parked under a fence keep their replay entries until the wake, and
the wake needs the flip's probes, so the bank must never face a request at
``req`` that it cannot take. The bank registers ``probe_only`` (on
``akm_bank_hold_if``) high while the free replay entries, less the new
requests in S1 to S3, are 6 or fewer, and the crossbar then loads only
probes. The crossbar sees the bit a cycle late, so it can still load one
request after two more admissions, and the 2 entries above the probe reserve
are kept for that request. For example, of 40 device reads of a fenced page
about 30 park, the rest wait in the crossbar, and the flip's probes use the
free entries.

Flip probes arrive on the probe source and may use the replay entries kept
for probes. They stay out of the per-line chains, because a chain whose head
is parked waits for the wake of the flip that sent the probe. Flush and
invalidate probes do the same, because a flush that runs ahead of a flip in
control's probe engine would otherwise wait for that flip's wake. A flip probe
waits for an unparked tracker on its line like any other op. An
``OP_PRB_FLIP_DEV`` whose line the filter lists takes an eviction tracker
and sends BISnpInv, with a buffer entry claimed when the host holds the line
exclusive. Its ``stat.probe_done`` pulses when the snoop result frees the
tracker, after dirty data has gone to the buffer and the filter entry has
been removed. Every other flip probe reports as it passes S3. Both kinds set
the bias bits of a bank copy.

Checks and tests
----------------

``akm_bank_chk``, ``akm_bank_pipe_chk`` and ``akm_bank_data_chk`` are bound to
every bank. They check that a line is never E or M in the bank while the
filter lists the host, and never host-exclusive while valid in the bank (on
every set written in S3), the tenant MSHR limits, one tracker per line, that
only a GoAck follows an op of its own set, that every device request gets its
answers, that no never-refused queue overflows and no fault is dropped, the
single-port use of the data sub-banks, and the valid/ready rules on the
grant, snoop and lane channels. ``akm_wb_buffer_chk`` checks that the buffer
holds at most one entry per line and that ``busy`` matches the buffer as it
was in the query cycle. ``akm_bank_fwd_chk`` checks that the S2 matches are
one-hot and that the tracker and chain tail found through the registered
indices are the ones the full match vectors, corrected in S3 against the
valid bits, would give. It is bound to ``akm_bank_pipe``, which holds the
tracker valid bits that ``akm_bank_fwd`` no longer reads.
``akm_replay_queue_chk`` checks the free-entry counter against the valid
bits, and that every entry parked in the cycle of a wake is ready in the next
cycle. ``akm_bank_pipe_chk`` also checks that a GO_S or GO_E, which lists
the host in the filter, is only given with a known host bias, that a parked
op takes no tracker, filter lock, buffer claim or pin, that a host request
parked from its fill frees that tracker, and that no parked host request
holds a tracker or takes a replay entry while it stays parked.
``akm_bank_park_chk`` checks that the park array never overflows, that an
entry is freed or parked again only by its own pass, so exactly once, that no
entry stays issued longer than S1 to S3, and that every entry waiting in the
cycle of a wake is ready in the next one. ``akm_bank_chk`` checks that the
flip request is held until the engine takes it and that ``req_refused`` comes
only with ``req_ready``.
``akm_bank_fair_chk`` checks the per-tenant counts against the marked and
charged entries, that no entry is both, that only a tenant with counted
entries is held, and that no sleeping entry is issued. ``akm_wb_buffer_chk``
also checks that an entry whose write failed is freed only after its scrub has ended, that the scrub
ends once per failure, and that only failed entries are offered for a scrub.
``akm_bank_scrub_chk`` checks that no request to a line is decided while the
line's scrub tracker is valid (way probes, which compare no trackers, are left
out), that a scrub finds its line's buffer entry, and that WB_ERR is raised
exactly at a scrub's end. It also checks that the last free buffer entry goes
only to a fill of a buffered line whose B is in and which frees its tracker,
and that only a host read pins a failed entry again. While
``buffer_starved`` is set, it checks that no device read, partial device
write or WrLine miss pins an entry whose B is not in, and
``starved_buffer_drains`` checks the starvation bound given under the
write-back buffer. ``akm_wb_buffer_chk``
checks the two-free signal against a count of the free entries.

The tenant limits are checked in ``akm_bank_pipe_chk``. A line is installed
only in a way of its tenant's mask as it stood at the victim choice (a mask
of 0 allows every way), every tenant's MSHR count equals the tenant trackers
it holds, a tenant takes an MSHR only below MSHR_MAX and outside the other
tenants' unused minimums, and a request of a tenant below both its minimum
and its limit always finds an MSHR it may take, as long as the minimums add
up to at most 128.

The bank testbench (``tb_bank``) adds two checks of its own. ``slot_after_writer``
asserts that no request enters S0 in the slot behind a fill, a replay or a
park pass, classing the op in S1 by its own flags. ``wb_round_robin`` follows
the buffer's issue order and fails when an entry that stayed ready while the
lane took every offer sees another entry issued twice before it. The test
``wbb_issue_order`` drives it: tenant 5 has one way, the lane refuses writes
for 400 cycles while full-line writes evict dirty lines, and then takes every
write with a B after 2 to 4 cycles while 480 more writes stream in, so freed
entries are claimed again while older ones wait.

``dv/unit/bank_smoke`` runs one bank against a lane memory and a host
stand-in. The constrained-random bank testbench is separate
(``dv/unit/bank``).

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``smoke``
     - hits, a read miss, full and partial write misses, merged misses,
       write-backs, host RdShared hit and miss with GoAck, a device write that
       snoops a host copy, host RdOwn of a dirty line, DirtyEvict, a fill
       error and a flush probe
   * - ``device_mix``
     - 4,000 concurrent device reads and writes to 48 lines in two sets, every
       read checked against a reference memory updated in acceptance order
   * - ``write_rate``
     - full-line write hits at one per cycle, partial ones at one per two
   * - ``many_misses``
     - 100 read misses in flight at once, and write-backs carrying the tenant
       that owned the line
   * - ``host_paths``
     - a device read of a host-modified line taking the snoop data without a
       memory read and keeping it dirty, a device read after a host RdOwn
       filled from the write-back buffer after a clean snoop answer, a device
       write merged over a host's dirty snoop data without a memory read, and
       two host reads in a full filter set evicting one entry each
   * - ``fault_burst``
     - eight failed fills and eight failed write-backs returned back to back
       while a stray GoAck arrives every cycle, each fault reported exactly
       once

The flip tests run in ``dv/unit/bank``, where a model of the migration
engine takes the bank's flip requests, raises the fence, sends one flip
probe per line of the page in the bank, writes the new bias into the lane
model and pulses the wake. It can also refuse a request while the request's
tenant has a flip of another page waiting, and fail a flip at its table read
(no drain) or its table write (the page is drained again the other way
before the wake), with ``wake_failed`` and ``wake_to_device`` set as the
flip ended.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``flip_host_hit``
     - host RdShared and RdOwn hitting device-biased bank copies, a flip
       asked for by the bank, and hits without a memory read after it
   * - ``flip_host_miss``
     - host RdShared, RdOwn and partial and full-line WrLine misses to a
       device-biased page parked after their fills, two memory reads (or two
       ``bias_only`` reads) each
   * - ``flip_host_wbb``
     - a miss filled from the write-back buffer on a device-biased page,
       and host hits on dirty and clean lines of unknown bias
   * - ``flip_park``
     - device misses, a full-line write miss and a write to a shared line
       parked under the fence until the wake, device hits on E and M lines
       answered under it, and the host's shared copy snooped away
   * - ``flip_probes``
     - a flip to device bias with a dirty host copy written back, and the
       flip back asked for by a host hit on the bank copy it marked
   * - ``flip_park_full``
     - fills held while reads of one line fill the replay queue, a host hit
       that starts a flip, and every request completing once the fills
       return
   * - ``flip_random``
     - device and host traffic on different lines of a few pages while
       software flips run both ways and host requests ask for more, checked
       against the reference model
   * - ``flip_reset``
     - resets a few cycles into a flip under traffic, then a read-back of
       every line
   * - ``flip_bias_error``
     - a failed ``bias_only`` read of a buffered line answered with GO_ERR
       and FILL_ERR, and the buffer entry written back after it
   * - ``flip_park_reserved``
     - a host request that parks under the fence after evicting a filter
       entry for itself, completing after a flip each way
   * - ``flip_park_overflow``
     - more fenced device misses than the replay queue holds, with the
       flip's probes loaded past them under ``probe_only``
   * - ``park_pass_slot``
     - eight parked host reads woken while 300 device reads of another tenant
       keep ``req`` busy, so that parked requests go again with requests
       waiting behind them
   * - ``flip_park_mshr``
     - two host reads of a tenant with MSHR_MAX 2 parked after their fills,
       a device read of that tenant served while their flip is held back,
       and 40 reads of other tenants to its line behind it
   * - ``flip_refence_full``
     - 16 host requests of one tenant woken by a flip to host bias while a
       flip of the page back to device bias raises the fence at once, 30
       device reads of another tenant parked in replay entries, and a device
       read of the host tenant (MSHR_MAX 15) served before the first wake
   * - ``host_park_iso``
     - 30 host hits on device-biased lines of a tenant whose flips are held,
       requests for its second page refused, and 200 device reads of another
       tenant served with ``probe_only`` never raised
   * - ``flip_error_host``
     - a host hit, a host miss and a partial WrLine miss whose flips to host
       bias fail at the table read, each answered GO_ERR after one flip
       request, with none of the WrLine's bytes written
   * - ``flip_error_other_dir``
     - a failed flip to device bias that wakes a host read waiting for host
       bias without GO_ERR, then a failed flip to host bias that answers one
   * - ``flip_write_error``
     - a failed table write in each direction, drained again the other way,
       then host and device hits on the page's lines served by the bias the
       table kept

Known limits
------------

* Partial writes, fills, replays and park passes take two pipeline slots.
* Reads and writes held while the buffer is starved are not marked for the
  tenant hold, and every resource event wakes them ahead of new requests.
  About 30 of them from one tenant can take the replay queue down to its
  reserve, and the bank then takes only probes, so other tenants' hits wait
  up to one write-back latency (design review D1). ``wbb_starve_victim``
  and ``wbb_starve_owner`` build this and fail (known issues). The drain checker
  ``starved_buffer_drains`` cannot see a B that never comes, and failed
  write-backs reset its count (D2, D3).
* A write-back whose offer the lane refuses loses its turn to the next ready
  entry. A lane that refused exactly at one entry's turns could hold that
  entry back without bound. ``wbb_offer_refused`` builds that pattern and
  fails (a known issue), and no bound on a write-back's wait under
  backpressure is checked.
* That the buffer always drains is argued, not proved. The argument assumes
  that the lane returns every B and every fill, and that the host answers
  every snoop and sends every GoAck. The buffer fills up only when a fill
  takes the kept entry, and that fill unpins an entry whose B is in. A good
  entry then retires at once. A failed one waits for its scrub, which S0
  offers ahead of every replay and new request. Device and WrLine misses of
  the line wait for the scrub, so apart from a fill that pinned the entry
  before its write failed (the case of ``wb_err_full_scrub``), which goes on
  through the kept entry, the scrub meets only trackers that the lane or the
  host ends. No formal proof covers the buffer, and the tests build only the
  cases of design review W1 and W2 and a miss behind a waiting scrub.
* The starvation bound on the buffer is asserted, but the bound on a
  claimant's own wait is measured only for the two stream patterns and is
  not proved. The bit does not name the op that set it, so an op that went
  short can lose the second free entry to another op that needs a new one,
  such as a fill from memory with a dirty victim, which S0 picks ahead of
  replays. It then goes short again and sets the bit once more.
* A device read whose snoop of the host turns into a fill from the buffer
  pins the entry even while the buffer is starved, because the snoop result
  cannot wait. That needs a host copy of a line whose write-back is still in
  the buffer, and no test builds it together with a starved buffer.
* ``starved_buffer_drains`` takes L as the longest wait for a B since reset,
  so one slow write-back loosens the bound for the rest of the run.
* A request is charged only when it joins a chain behind a marked or charged
  entry. Entries that joined before their head was marked (the head first
  waited for a tracker, then for an MSHR) are not charged while they wait
  behind it. No test covers this.
* Setup is not met yet. After synthesis at the reduced size the worst slack
  at the slow corner is -483.94 ps (``make pnr PNR_TARGET=synth
  PNR_UNITS=akm_bank_pnr`` at commit 1756db0, before placement, data paths
  only). The failing paths run from the S3 op code through the forwarding
  compare, the decision and a net of 17 loads without a buffer into the
  fairness unit's wait counts. ``req.ready`` misses its output budget by
  334.68 ps, from the S1 stage through the S0 pick, the retry offer check
  and the replay queue. The layout document lists both paths.
