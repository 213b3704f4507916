Lanes and remap cache
=====================

Every bank has its own lane (``akm_lane``), and the four lanes share one remap
unit (``akm_remap``). A lane takes fills and write-backs from its bank, finds
the page's remap entry, picks the tier, port and address, and hands the access
to the memory ports. The remap unit holds the 4,096-entry remap cache, walks
the remap table in HBM on a miss, and carries the migration engine's table
writes and shootdowns.

Lane pipeline
-------------

A request from the bank enters the translate stage, where the 16-entry
translation buffer is searched for its page. On a hit the request moves to the
route stage in the next cycle. On a miss it leaves the translate stage for a
pending slot in the miss unit (``akm_lane_miss``), so younger requests to
translated pages keep flowing behind it.

The miss unit keeps one lookup per page. A second request to a page that is
already being looked up shares that lookup instead of sending another. Lookups
go to the remap unit with their table index as the tag, and answers may return
in any order. An answer fills the translation buffer (unless it carries an
error) and makes every request waiting on it ready. Ready requests are replayed
into the route stage one per cycle, ahead of requests from the translate stage,
and each takes its entry from the lookup in the cycle it moves. Write data of a
pending request waits in a small 1R1W RAM.

In the cycle a request moves to the route stage we present its page, line and
direction to the migration engine, whose answer arrives with the request. The
route stage then decides, for a page that is not in flight:

* A walk error or an in-HBM frame outside ``frame_first`` ..
  ``frame_first + frame_count - 1`` fails the access. A bad frame also logs
  ``FLT_BAD_FRAME`` with the request's line and tenant. The destination entry
  of a migration answer is checked the same way when it is used.
* An in-HBM entry goes to HBM byte address ``{frame, line_in_page, 6'b0}`` on
  port ``hbm_port_of({frame, line_in_page})``.
* Any other entry goes to the page's DDR5 home, byte address ``line << 6`` on
  port ``NUM_HBM_PORTS + ddr_port_of(line)``.

Pages in flight are covered under Migration answers below.

Requests are single full lines (``strb`` all ones). The memory tag is
``{bias_dev, bank tag}``, so the answer brings the page's bias back without a
table. Failed accesses are not reported on ``hot`` or ``accessed``.

Bias-only reads
---------------

A bank asks for a page's bias alone with a read that has ``bias_only`` set,
when the line's data comes from its own write-back buffer. The read is
translated like any other, through the translation buffer, the miss unit and
the remap unit, and the flag travels with it through the pending slots and
the replay register. It is never presented to the migration engine, so it
takes no lookup answer, no epoch colour and no completion. In the route
stage it goes to the error queue instead of memory and is answered from
there with its tag, ``write`` = 0, the page's ``bias_dev`` and zero data. A
walk error answers it with ``err``, and so does an in-HBM frame outside the
usable frames, which also logs ``FLT_BAD_FRAME`` as it would for a fill. It
sends nothing on ``hot`` or ``accessed``. A bias-only read of a page in
flight takes the bias of the lane's own translation, which a migration never
changes. Writes never carry the flag.

The route stage never stalls. The memory queue and the error queue both keep
room for whatever is in the route stage or waits to send a second write, so a
request only enters it when both queues can take it. Memory answers go to the
bank one cycle after they arrive. Failed accesses answer from the error queue
in cycles without a memory answer, because memory answers can never wait.

Nothing in the lane keeps requests in order. The bank has at most one access
per line in flight, so order between different lines is free.

Tenant shares
-------------

The lane serves all tenants from one request stream, so a tenant that
streams over many pages must not take every translation resource while its
walks are out. Each pending request remembers its tenant, each lookup the
tenant that opened it, and each translation buffer entry the tenant whose
lookup filled it. A request waits in the translate stage when its tenant already holds
``LANE_TENANT_PENDING`` (6) pending requests, or when it needs a new lookup
and its tenant already has ``LANE_TENANT_LOOKUPS`` (6) open. Sharing a lookup
that is already open needs no lookup share. When the translation buffer is
full and the installing tenant holds ``TLB_TENANT_ENTRIES`` (12) entries, the
install replaces that tenant's own next entry from the round-robin pointer
instead of the entry under the pointer. The others' entries then survive a
stream of fresh pages. Because 12 is more than half of 16 entries, at most one
tenant holds its share, and it owns one of the first five entries. The buffer
finds that tenant and its next own entry from the registered entries, so the
install cycle, which starts at the remap answer port, only compares the
installing tenant against it. The miss unit's checker asserts the pending and
lookup shares in every cycle, and the buffer's checker asserts the replacement
rule on every install into a full buffer.

For example, a tenant that reads one line of each of thousands of fresh
pages keeps six lookups waiting on walks in every lane and no more. A read of
another tenant whose entry is in the remap cache still finds a pending slot
and a lookup at once, and at most 24 lookups of one tenant are out in the
remap unit, below its 32 walks, so the sub-banks' miss queues drain and keep
taking lookups.

A tenant at its share must not hold up the others either, so the lane keeps
its waiting requests out of the shared path in two ways:

* The lane reports ``busy`` to its bank, one bit per tenant, from a
  register. The miss unit's own bit is registered from the shares as they
  stand after the cycle's allocation and release, so it is high from the
  cycle after the tenant takes the last slot of its pending or lookup share
  until the cycle after it frees one. The bank sees that bit, and also sees a
  tenant as busy while it has a request in the share wait queue, and in the
  cycle after one of its requests sat in the translate stage one slot short
  of a full share. The bank then leaves that tenant's fills in their MSHRs
  and its write-backs in the write-back buffer, where other tenants'
  requests pass them, and offers the next candidate instead (see the bank
  document). A candidate that was chosen before the bit rose is held back
  as well.
* A request that reached the translate stage before the bank saw its
  tenant as busy, and whose miss is refused only for its tenant's share,
  moves with its data into a share wait queue of ``LANE_ASIDE`` (4)
  entries. Returning parked writes go to the translate stage first, then
  the oldest entry of this queue whose tenant is below its shares, then the
  bank. A parked write and an entry of the queue both return only while
  their tenant is below its shares, and not while a request of the tenant
  in the translate stage is about to take the last slot. A request that is
  refused again on its way back goes to the tail. It looks up the
  translation buffer again each time, so the order rules at a shootdown
  below still hold, and a write in the queue keeps its park place.

We keep the bank off a tenant with a request set aside because the bank
queue and the search ahead make a gap of several cycles between the bit
falling and the first new request reaching the translate stage. While the
miss unit's bit alone told the bank, every freed slot let two to four
requests in, and only one of them could take the slot. The queue then filled
up and a refused request held the translate stage for the victims behind it.
With the queue counted, the rule for one busy tenant is this:

* While the tenant has a request in the share wait queue, the bank pushes
  none of its requests, so a slot it frees goes to a request from the queue
  and the queue does not grow.
* When the tenant has nothing set aside and frees a slot, the requests that
  the bank pushes before the first of them reaches the translate stage all
  arrive. That is at most five (three in the bank's lane queue, one pushed
  when the head leaves and the write-back that the bank is reading). One
  takes the slot and at most four step aside into the empty queue.

The requests already in the bank's lane queue when a tenant first turns busy
are bounded the same way. For example, a tenant streaming misses to fresh
pages holds six pending requests, and one of its lookups is answered. The bit
falls, the bank's next candidate is its fill F1, and F1 and the next two
fills are pushed before F1 takes the slot. The other two step aside. The
next two freed slots go to them, and only the one after that lets the bank
feed the tenant again.

A fifth refused request waits in the translate stage, with everything behind
it, until its tenant is below its share again. Two tenants cannot hold their
shares of one lane at once (6 and 6 is more than the 8 pending slots or
lookups), so the bank alone does not fill the queue past four.

Parked writes enter the translate stage ahead of the bank, so the bank's
busy gate never sees them, and the park applies the share rule itself. A
ready write is loaded into the return register only while its tenant is
below its shares, and it leaves the register only if that still holds. If
the tenant took its last slot in between, the register is emptied and the
write stays ready in its place. So a returning write is never refused for
its share. Without this rule, five or more parked writes of a busy tenant
whose page had just been shot down came back in a row after the commit's
wake. Four stepped aside, and the fifth held the translate stage with the
other tenants' reads behind it (design review C1).

The rule cannot hold a parked write for good. Each freed slot of its tenant
goes to a parked write before the share wait queue and the bank, and the
tenant's slots are freed by its lookups, which never wait on the bank. With
at most eight parked writes, a write is back within eight freed slots of its
tenant. For example, after a commit with six writes of a flooding tenant
parked, one write returns per answered walk of the flood, about one every
60 cycles with walks of 300 to 400 cycles.

One case is left. A parked write takes its tenant's last slot even when the
bank's lane queue already holds requests of the tenant. These are pushed
while the bit is low and the translate stage is held (another tenant's
request waiting for a pending slot, or a translated request waiting for
room at memory). Up to five of them can then arrive with no slot left, so
four step aside and the fifth waits in the stage. No test builds this.

The bits delay the busy tenant's own requests, and only until its lookups
are answered, which depends on the remap unit and memory alone, never on the
bank. They also delay what waits on such a request in the bank: another
tenant's request merged into the fill or waiting behind it on the same line,
a flush or flip drain probe of the line, and a page copy that waits for a
write-back of its line. Nothing is reordered that the specification orders,
because the bank has at most one access per line in flight.

At the top level, with the aggressor unregulated, the victim's mean miss
latency was 1.1543 times its solo figure on seed 1 before the fix, above the
limit of 1.15.
After it the four seeds give 1.1207, 1.1093, 1.1216 and 1.1093, and the
hit rate kept is 1.0003 to 1.0033 of solo (``make test SUITE=dv/top
TESTS=iso_victim_full``).

The miss unit's checker asserts that ``busy`` matches the shares of the same
cycle. The lane's checker asserts that only a share-refused request steps
aside, that one always does while the queue has room, that its tenant shows
as busy to the bank in the next cycle and for as long as it has a request in
the queue, that a request leaves the queue only when its tenant can take a
slot, and that a request back from the queue is never refused for its share
in its first cycle in the translate stage. It also asserts that a parked
write returns only while its tenant can take a slot and is never refused
for its share while it sits in the translate stage.

The checker keeps its own shadow of the share wait queue: the request tags
in age order, built from the loads and the share rule alone, without the
lane's select. In every cycle the lane's places must hold the same tags in
the same order. A take must pick the oldest entry whose tenant can take a
slot, that tag must be the one in the translate stage in the next cycle, and
a ready entry must be taken whenever the translate stage is free and no
parked write returns. A lost or doubled entry, or a take from the wrong
place, shows as a mismatch in the cycle after it.

.. list-table:: Lane sizes
   :header-rows: 1

   * - Structure
     - Entries
     - Notes
   * - Translation buffer
     - 16
     - flops, fully associative, first free entry or round robin, and a
       tenant with 12 entries replaces its own
   * - Lookups in flight
     - 8
     - one per page, tags 0 to 7, at most 6 per tenant
   * - Pending requests
     - 8
     - write data in an 8 x 512 RAM, at most 6 per tenant
   * - Share wait queue
     - 4
     - requests refused by their tenant's share, with their data, in flops,
       oldest first, and any entry can leave
   * - Memory queue
     - 3
     - full memory requests
   * - Error queue
     - 3
     - write and failure flags, bank tag, bias and completion
   * - Report queue
     - 3
     - frames of HBM accesses for the accessed bitmap
   * - Park places
     - 8
     - write data in an 8 x 512 RAM
   * - Write records
     - 32
     - second B due, error, completion slot and line
   * - Epoch counters
     - 2 x 9 bits
     - one colour bit per bank tag

Remap cache
-----------

Lookups from each lane wait in a two-entry queue. Each sub-bank picks one head
per cycle among the lanes whose head page maps to it (``remap_sub_of``), round
robin, so the four sub-banks take four lookups per cycle when the pages spread.

A sub-bank has ``REMAP_SETS_PER_SUB`` sets of 8 ways. The set is
``page[REMAP_SET_W+1:2]`` and the stored tag is the page bits above it, which
together with the sub-bank number give back the whole page. Each way is a 1R1W
RAM holding tag and entry (the reserved bits of the entry are not stored),
while the valid bits are flops. Layout builds place every way RAM in
fakeregfile macros (``FORCE_MACRO``), also at the reduced size, where a way
holds only 8 words and would otherwise be built from flops. The pipeline has
three stages: the RAM read, the tag compare against the valid flops, and the result. A hit goes to the
lane's lookup slot. A miss goes to the sub-bank's four-entry miss queue, and a
lookup is only admitted while that queue has room for every lookup in the
pipeline.

Installs use the RAM write port, so they never block a lookup. The victim is
the first invalid way of the set, else a round-robin pointer per sub-bank. A
write in the same cycle as a read of the same set would leave that way's read
data undefined, so the compare stage takes the written value instead.

The lookup slots (``akm_remap_slots``) are indexed by the lane's tag, 16 per
lane. A slot opens when the lane hands over a lookup, waits on a walk after a
miss, and holds its entry once answered. Ready slots answer the lane one per
cycle, round robin. A waiting slot keeps its walk number and entry index in
the low bits of the field that later takes the entry, because the two are
never needed at the same time. A slot is therefore 31 bits wide (state, error
flag and a 28-bit field).

.. list-table:: Remap unit sizes
   :header-rows: 1

   * - Structure
     - Size
   * - Cache
     - 4 sub-banks x 128 sets x 8 ways (8 sets in the reduced build)
   * - Way RAM
     - 128 x 45 bits (17-bit tag, 28-bit entry), 32 in all
   * - Lane queues
     - 2 per lane
   * - Miss queues
     - 4 per sub-bank
   * - Walks in flight
     - 32
   * - Lookup slots
     - 16 per lane, 31 bits each

Walker
------

The walker takes one miss per cycle from the four miss queues, round robin.
If a walk of the miss's table line (``page >> 4``) is open, the miss joins it.
Otherwise it opens a free walk, and when none is free it waits at the head of
its queue. A walk reads the 64-byte table line at HBM byte address
``(remap_base << 12) + (page >> 4) * 64`` on the port given by ``hbm_port_of``.
The address add is split so that no adder is wider than the 22-bit frame.

When the line returns, every slot waiting on the walk takes its own entry from
it in the same cycle. A miss that arrives in that cycle opens a new walk
instead of joining, to avoid waiting on a walk that has just closed. The
requested entries are then installed from a one-line buffer, one per sub-bank
per cycle. The 16 entries of a line fall four to a sub-bank, one per set, so a
line takes at most four cycles. A newer line replaces what is left in the
buffer. That only costs a later miss, because every waiting lookup has already
been answered.

A read that returns SLVERR or DECERR answers every waiting lookup with ``err``,
installs nothing, and logs one ``FLT_WALK_ERR``. The fault line is the first
line of the page that opened the walk, and the tenant is zero because lookups
carry none. Errors are not cached, so the next lookup walks again.

Shootdowns and table writes
---------------------------

A shootdown is accepted in every cycle once out of reset. In the cycle it is
accepted it passes to all four lanes, clears every valid bit of the page's set
in its sub-bank, drops the page's line from the install buffer, and marks
stale every walk of that line with a read in flight. A stale walk does not
answer when its line returns. It reads the line again and answers from the
second read. A line returning in the very cycle of the shootdown counts as
stale too.

Clearing the whole set is cheaper than a tag search and costs at most seven
unrelated entries per shootdown, which is rare next to lookups.

In the lane, a shootdown invalidates the translation buffer entry of its page
in the cycle it is seen. A lookup of that page that is in flight gets marked,
and its answer is dropped and the lookup sent again. A finished lookup still
held for replay is sent again as well. Together these give the order rule
below.

.. list-table:: Order at a shootdown in cycle *c*
   :header-rows: 1

   * - Event
     - Entry seen
   * - Lane lookup accepted in cycle *c* or earlier
     - old or new (the lane drops the answer and asks again)
   * - Lane lookup accepted after cycle *c*
     - new
   * - Bank request that moves to the route stage in cycle *c* or earlier
     - old, with the migration answer of the same cycle
   * - Bank request that moves to the route stage after cycle *c*
     - new

The migration engine must see the table write's ``write_done`` before it shoots
the page down, so that the memory already holds the new entry when the walk
refetches.

A table write is accepted when no other is in flight and is held until no walk
of its table line has a read out. It goes out as one 64-byte write with the
entry in every 4-byte slot and the strobe on the page's slot only. The
request register keeps just the entry and its index, and the line's data
and strobes are built from them after the register. Walks of
that line do not issue until its B returns, so the unit never has two
accesses of one table line in flight. ``write_done`` pulses with the B, and
``write_err`` is set when the B is not OKAY. No fault is logged for it, because the migration
engine decides what a failed commit means.

The remap checker follows every table access at the unit's memory port from
request to answer and fails when a read and a write of one line are out
together. It sees only this unit's accesses. The migration engine reads the
table on its own memory source, so it has to keep those reads apart from the
commits and flips that it writes through here.
The frame allocator's rebuild reads remap lines from its own memory source,
so the two units keep each other informed through ``akm_remap_order_if``.
The walker raises ``write_pending`` from the cycle after it accepts a write
until its B, and the rebuild sends no remap read while it is up. The walker
in turn holds the write while ``reads_out`` says the rebuild has a remap read
without its answer. For example, a bias flip's table write right after reset
waits for the few rebuild reads already out, and the rebuild then pauses for
the write's round trip. The rule is coarse (any line, not the same line)
because table writes are rare.

Migration answers
-----------------

The migration engine answers every lookup in the cycle the request sits in
the route stage, and the route stage acts on the answer at once:

.. list-table:: Route stage actions
   :header-rows: 1

   * - Request
     - Answer
     - Action
   * - read
     - ``hit`` and ``read_dest``
     - read from ``dest``
   * - read
     - anything else
     - read from the translated entry
   * - write
     - ``hit`` and ``write_wait``
     - park the write
   * - write
     - ``hit`` and ``write_both``
     - write to the translated entry, then to ``dest`` in the next cycle
   * - write
     - anything else
     - write to the translated entry

A write to both places holds the route stage entry for one cycle, so the
second write never meets another request at the memory queue. If the queue
is full the second write waits in its own register, and the route stage is
not loaded while it waits. Both writes carry the bank tag, and the lane keeps
a record for each write out at memory, indexed by the low five bits of the
tag (the bank's write-back buffer entry, so they are unique among writes in
flight). The record notes that a second B is due and the error seen so far.
The first B only updates the record, and the second answers the bank with
``err`` set if either failed. The cycle of the first B is free for an answer
from the error queue.

For every write that hit and did not wait, the record also holds the slot
and line of the answer, and ``wdone_valid`` pulses with them in the same
cycle as the answer to the bank. A write that hit and then failed in the
route stage (a walk error or a bad frame) answers from the error queue, and
its completion goes out with that answer.

A parked write keeps its line, tenant, tag and data in one of eight park
places, with the data in an 8 x 512 1R1W RAM. On ``wake`` every parked write
becomes ready, and the ready ones return one per cycle through a read
register into the translate stage, ahead of new requests from the bank,
while their tenant is below its shares (see Tenant shares). A place is
freed when its write enters the translate stage. The
translation buffer was already cleared by the commit's shootdown, so a write
that waited for a commit misses there and is looked up again in the remap
unit. A write that parks in a cycle with ``wake``, or one cycle after it, is
ready at once, because its lookup may have been answered before the event
that woke the lane. A returning write that still finds its line in flight
parks again.

Every write between the bank and the route stage holds a park place, and the
lane takes a write from the bank only while a place is free for it
(``req_ready`` depends on ``req.write``). Reads keep flowing. Reserving the
place at the route stage instead would let a write that found the park full
sit in the translate stage, where it would block the parked writes on their
way back, and nothing would make room.

Every access that leaves the route stage for memory carries the ``epoch`` of
its lookup cycle in a per-tag bit, and one counter per colour counts the
accesses out. ``epoch_busy[e]`` is high while the counter of colour ``e`` is
not zero, and also while the route stage or a waiting second write holds an
access of that colour, so an access counts from the cycle after its lookup
until the cycle after its answer. Failed and parked requests take no colour.

The hotness report carries ``in_hbm`` of the translated entry, whatever the
route, and is sent once per request that goes to memory. Every access to an
HBM frame is reported on ``accessed``, including the second write of a write
to both places and a read from a destination frame.

The frame allocator can refuse an accessed-bit report by holding ``ready``
low. A report enters a three-entry queue in the cycle its access enters the
memory queue, and the route stage is loaded only while the report queue, like
the memory queue, has room for the route stage and a waiting second write. A
second write to HBM also waits for room in it. So while the allocator holds
reports back, the lane stops sending new accesses to memory, and at most
three HBM accesses reach memory ahead of their reports. Memory answers keep
flowing, and the allocator drains its queues through its own memory source,
so the hold never waits on the lane.

Tests
-----

Both testbenches run against a sparse memory model with random latency,
out-of-order answers, random backpressure and SLVERR injection. The model also
checks the port hash of every request and that no source has two accesses to
one line in flight. Expected entries come from a reference page table in the
testbench, and expected routes, ports and data from the address map.

In the lane tests ``routing``, ``errors`` and ``bias_race``, 10% to 15% of
the reads are bias-only, and one run each of ``mig_routing``,
``mig_park_wake``, ``mig_epoch``, ``random``, ``reset`` and ``mig_reset``
makes 10% of its reads bias-only (``+BIAS_ONLY_PERCENT=10``), which must
answer at least one.

The testbench plays the frame allocator's side of ``accessed`` and counts a
report only when it is taken. In one run each of ``random``, ``mig_routing``,
``mig_epoch`` and ``reset`` it holds ``ready`` low for 1 to 200 cycles at a
time (a hold starts with a chance of 1% or 0.5% per cycle,
``+ACCESSED_HOLD``). It fails when more than three HBM accesses reach memory
ahead of their reports, and these runs must reach three. The exact count of
reports per frame is checked as in every other run. In the two reset runs the resets land in traffic that
mixes bias-only reads in, though no run checks that one is in flight at the
moment of a reset. The monitor fails a bias-only read that is looked
up in the migration engine, that causes any memory request, or whose answer
has the wrong ``write``, ``err`` or bias, and the exact counts of hotness,
accessed and bad-frame reports leave no room for a report from one.

The lane testbench also holds a model of the migration engine. It runs page
operations (promotions to fresh frames and demotions to the DDR5 home) with
per-line copy states, answers every lookup from its own table as the
contract asks, copies a line in memory when its copy completes, and commits
with a table write and a shootdown once every line is copied and no
completion is due. After a demotion commits it flips ``epoch`` and frees the
old frame when the old colour is quiet. The testbench records at every lookup
which memory accesses the answer calls for and checks each request against
that list, so a route that no answer asked for fails. It also checks that the
bank answer comes after every access, that each completion matches a
tracked write whose Bs are all in, and, in every cycle, that a colour with an
access out is busy and that a colour with nothing out for four cycles is not.
No access may reach a frame after it was freed.

.. list-table:: Remap unit tests (``dv/unit/remap``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``hit_rate``
     - 2,048 distinct random pages, then the same pages again one lookup per
       lane at a time. An answer within 20 cycles (below the 30-cycle minimum
       memory latency) counts as a hit, and at least 90% must hit. The second
       pass hit 97.95% and 98.49% with seeds 1 and 2.
   * - ``walk_merge``
     - 64 lookups over the 16 pages of one table line, from all lanes, cause
       exactly one memory read, and a second round reads nothing.
   * - ``shootdown_race``
     - The entry changes (in memory, or through the table-write port) while a
       walk of the page is in flight, then the page is shot down. Every answer
       is the entry current at the lookup or newer.
   * - ``walk_error``
     - Failing table lines answer ``err``, with one fault per failed read.
       Once the table reads fine, the same pages answer correctly.
   * - ``table_write``
     - Table writes under lookup traffic change exactly the entry's four bytes,
       and a failed write reports ``write_err`` and changes nothing.
   * - ``table_line_race``
     - 48 fresh table lines. On each, three table writes of random pages of
       the line go out back to back while every lane looks up pages of the
       same line, then every page of the line is looked up once more. The
       memory model fails any second access to a line in flight, every answer
       is checked against the reference table, and the test fails unless a
       write was held behind a walk read and a walk behind a write at least
       once.
   * - ``random``
     - Lookups, shootdowns, table writes and failing lines at random.
   * - ``reset``
     - Reset under traffic four times, with lookups offered in the first cycle
       after reset.

.. list-table:: Lane tests (``dv/unit/lane``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``routing``
     - Reads and writes over 12 pages in DDR5 and HBM. Ports, addresses, data,
       bias and reports are checked, and each page takes exactly one lookup.
   * - ``tlb_thrash``
     - The same over 48 pages, so translation buffer entries are replaced.
   * - ``errors``
     - Bad frames, failing table lines and memory errors answer ``err``, and
       bad frames log one fault each.
   * - ``shootdown``
     - Pages move between tiers under traffic, and every later access goes to
       the new place.
   * - ``bias_race``
     - The bias of busy pages flips 400 times with walks in flight. A request
       accepted after the shootdown must see the new bias.
   * - ``reset``
     - Reset under traffic four times, with requests offered in the first cycle
       after reset.
   * - ``random``
     - All of the above at random, with more backpressure.
   * - ``mig_routing``
     - Page operations on 16 pages under mixed traffic. Every answer kind
       (miss, read of the home, read of the destination, write to the home,
       write to both, wait for a copy, wait for a commit) must occur, with at
       least ten commits. 3% of destination lines fail writes, and at least
       one write to both places must answer with an error.
   * - ``mig_park_wake``
     - Slow copies and 70% writes to six pages, so writes park often. At
       least 50 writes park for a copy and 5 for a commit, and at least 5
       writes that waited for a commit reach the new home. Ten wakes come
       one cycle before the engine's table shows the copy done, each
       followed by 500 cycles without another wake, and every write parked
       up to a wake must be looked up again within 400 cycles.
   * - ``mig_epoch``
     - Promotions and demotions with memory latency up to 200 cycles. At
       least five epoch flips and five freed frames, with the frames reused
       by later promotions.
   * - ``mig_reset``
     - Reset four times with page operations, parked writes and writes to
       both places in flight, with requests offered in the first cycle after
       reset. A page whose shootdown was sent counts as committed, and every
       other operation is dropped. At least one write must be parked at a
       reset.
   * - ``bias_only``
     - A bias-only read as the first access of each of nine pages takes
       exactly one lookup and one walk read, and four more rounds take
       none. Pages whose table line fails answer ``err`` with a walk each
       time. Ordinary reads of the same pages make exactly one memory
       request each. Then 30% of the reads are bias-only among random fills
       and write-backs over 22 pages, one of them with a bad frame, and at
       least 500 bias-only answers and 6 failed ones must occur.
   * - ``tenant_share``
     - Tenant 9 reads random lines of 600 fresh pages, nearly every read a walk
       of 150 to 200 cycles, while tenant 3 reads 60 lines of four pages whose
       entries are in the remap cache. Every read of tenant 3 must reach
       memory within 40 cycles of the lane taking it. Without the shares
       the reads wait for a lookup behind the walks.
   * - ``tenant_busy``
     - ``tenant_share`` with a bank model that offers no request of a busy
       tenant, as the bank does. Each read of tenant 3 must reach memory
       within 40 cycles of its first offer to the lane, tenant 9 must be busy
       for more than 1,000 cycles and more than 100 of its offers must be held
       back.
   * - ``tenant_busy_queue``
     - ``tenant_busy`` with a bank model that works like the bank. It chooses
       a fill and a write-back a cycle ahead with that cycle's busy bits and
       checks the bits again when it takes one. A taken write-back is pushed
       in the next cycle whatever the bits say, fills and write-backs take
       turns, and the lane queue has four places. The flood offers a
       write-back in 20% of the cycles. Each read of tenant 3 must reach
       memory within 40 cycles of its first offer. While tenant 9 has a
       request in the share wait queue, the bank must not take another of
       its requests, and a share-refused request must never wait in the
       translate stage for want of room in the queue. Before the fix of the
       busy bits, with a three-entry model that sent no write-backs, seeds 44
       and 45 gave worst victim waits of 74 and 103 cycles, 93 and 88 pushes
       while a request waited, and 1,126 and 1,054 cycles with the stage
       held. Now they give 7 and 7 cycles, no take and no held cycle, with at
       most two requests set aside at once (``make test SUITE=dv/unit/lane
       TESTS=tenant_busy_queue``).
   * - ``tenant_park_busy``
     - Eight rounds on the bank model of ``tenant_busy_queue``. In each,
       six write-backs of tenant 9 park on a page of its own whose every line
       is being copied. Tenant 9 then floods the lane with reads of fresh
       pages, walks taking 300 to 400 cycles, until it holds its share. The
       promotion then commits, and in the 64 cycles after the wake tenant 3
       reads eight lines of pages whose entries are in the translation
       buffer. The victim's reads must reach memory within 15 cycles of
       their first offer in the mean and within 40 in the worst case. In
       the isolation test a victim miss takes at least the 100 cycles of its
       memory access, so the 15% rise that the isolation target allows is at
       least 15 cycles, and the worst case keeps the bound of the other
       share tests. No returning parked write may step aside or be refused
       for its share, the translate stage must never be held, the share
       wait queue must reach four entries, and every parked write must be
       looked up again within 4,000 cycles of the wake (eight periods of 500
       cycles, each the longest walk and 100 more). Before the fix seeds 46 and 47 gave mean
       waits of 74.2 and 79.4 cycles, worst waits of 170 and 160, 21 and 24
       writes set aside and 929 and 996 cycles with the stage held. Now they
       give mean waits of 5.1 and 5.1 cycles, worst waits of 6 and 7, no
       write set aside and no held cycle, and the return register dropped a
       write whose tenant had just taken its last slot 62 and 70 times
       (``make test SUITE=dv/unit/lane TESTS=tenant_park_busy``).

Known limits
------------

* Only one table write is in flight at a time.
* The lane testbench checks migration answers against its own engine model.
  The lane meets the real migration engine only in the top-level tests.
* A parked write can take its tenant's last slot ahead of up to five of the
  tenant's requests already in the bank's lane queue, and the fifth of them
  then waits in the translate stage with the requests behind it (see Tenant
  shares). No test builds this.
* No test takes an entry of the share wait queue from a place other than the
  first or loads the queue in the cycle of a take, because both need two
  tenants near their shares at once. The checker's shadow queue covers
  these cases whenever they occur.
* A busy tenant's skipped fill or write-back also delays whatever waits on
  its line in the bank (see Tenant shares), until the tenant's lookups are
  answered.
* Memory backpressure still holds every request of a lane behind its oldest:
  the output queue and the memory ports' per-source queues are first in,
  first out, whatever the tenant.
* While the frame allocator holds accessed-bit reports back, no request
  enters the route stage, including requests to DDR5 that send no report.
* While all eight park places are held, a write from the bank waits, and
  the bank's reads behind it in its own queue wait too, until a wake frees a
  place. A parked write of a busy tenant keeps its place after the wake
  until its tenant frees a slot, so eight parked writes of a busy tenant
  hold the park, and the other tenants' reads behind a write at the head of
  the bank's lane queue, for up to eight freed slots of that tenant. No
  test parks more than six writes of a busy tenant.
* An install can be dropped when walks return faster than the install buffer
  drains, and a page can sit in two ways of a set after such a race. Both only
  cost capacity.
