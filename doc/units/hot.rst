Hotness tracker
===============

The hotness tracker (``akm_hot``) counts every memory access that the lanes
report, per 4 KiB page, and turns pages that get hot while they sit in DDR5
into promotion candidates for the migration engine. The table has 16K
entries in four sub-tables (``akm_hot_sub``), each a 1R1W RAM of 512 sets of
8 ways. The sub-table of a page is ``hot_sub_of(page)``, its set is
``hot_set_of(page)`` and the tag kept in the way is the page bits above the
set. A way holds a valid bit, the tenant that allocated it, an 8-bit
saturating counter and the tag, 28 bits in all, so one set is a 224-bit RAM
word and a sub-table reads and writes whole sets.

Reports to updates
------------------

A lane can report one access per cycle and is never held up. Each lane's
report is registered and goes into a merge buffer (``akm_hot_merge``) that
holds one (page, tenant, tier, count). A report that repeats the held page,
tenant and tier adds one to the count. The held update leaves when a
different report arrives, when its count reaches 255, or after four cycles
without a report. A lane that streams a page therefore sends one update for
its 16 lines of the page instead of 16.

The combiner (``akm_hot_combine``) takes the four lanes' updates of a cycle,
compares every pair in its first stage, and in its second stage adds the
counts of equal updates into the lowest lane that holds one. The sum
saturates at 255, which is harmless because such an update saturates the
counter anyway. A page streamed on all four banks at once thus costs one
table update per 64 lines (the ``counting`` test sees 24 updates for 24
pages).

Every sub-table has a four-deep queue per lane. An update whose queue is full
is dropped and counted in UNTRACKED. Nothing upstream of the queues ever
waits.

Sub-table pipeline
------------------

Each sub-table runs one operation per cycle through six stages. An
operation is an update from a lane, a drop from the migration engine, or a
sweep of one set.

.. list-table:: Sub-table stages
   :header-rows: 1

   * - Stage
     - Work
   * - Pick
     - The sweep slot goes first, then the drop queue, then the four lane
       queues round robin.
   * - Read
     - The set is read from the RAM. An operation waits here while the
       compare stage holds its set, or while the update stage holds its set
       for a drop or an update that may cross its threshold. Drops behind
       drops never wait.
   * - Compare
     - The RAM data is replaced by the newest copy of the same set in the
       decide stage, the write stage or the register behind it. Then the 8
       tags are compared and the first free way is found. Three-level trees
       find the lowest entry of the own tenant, of tenants over their quota
       and of the whole set.
   * - Update
     - The quota grant comes back from the shared logic. The new set is
       formed with the summed counter, and the entry count events leave.
   * - Decide
     - The candidate answer comes back from the candidate queue. A drop, or
       a crossing without a place, sets the counter of its way to half the
       threshold.
   * - Write
     - The set is written to the RAM and the candidate is pushed.

The grant and the candidate answer are settled in two different stages,
because each ranks the requests of all four sub-tables and the two in
series with the set update did not fit in one cycle at 480 MHz. The limits
(HOT_QUOTA and HOT_THRESHOLD) are registered once in ``akm_hot`` for the
same reason, so a register write reaches the tracker one cycle later.

The waits in the read stage keep the later stages out of the compare
stage's timing path. The compare stage can take a set from the decide stage
only when nothing there is still open, so an update behind a possible
crossing, and any operation but a drop behind a drop, waits until that
operation reaches the write stage. A set updated back to back costs one bubble, or two when
the first update may cross. For example, a stream of updates to one set that
all cross their threshold runs at one per three cycles, and the ``drop_burst``
test spaces its setup that way. Drops are the exception, because a drop
changes no tag and needs no victim. A drop right behind a drop of the same
set goes on, and in the decide stage it takes the newer set from the write
stage or from the register behind it instead of its own stale copy, so the
engine's drops of one set are served at one per cycle. Two operations on one
set with two or more between them never wait. The RAM returns the old set
when a set is read in the cycle it is written, and the register behind the
write stage covers that case.

Allocation and quotas
---------------------

A page that hits counts into its entry, whatever the tenant of the access.
A page that misses looks for a way in this order: the lowest free way, the
lowest entry of another tenant that is over its own quota, the lowest entry
in the set. Lowest means the smallest counter and, among equal counters, the
lowest way number. When that way holds an entry of the same tenant it is
simply replaced. Otherwise the tenant needs a grant from the entry counts
(``akm_hot_quota``). Without a grant it takes its own lowest entry in the set
if it has one, and else the access is not tracked and counts in UNTRACKED.

The entry counts are 16 flop counters. The grant is given in the update
stage, and the entry events leave with it, one cycle ahead of the table
write. A grant is given when the tenant's
count, plus the grants of the cycle before that have not reached the count
yet, plus the grants to lower-numbered sub-tables in the same cycle, is below
HOT_QUOTA. No tenant can therefore pass its quota, even with four
allocations in one cycle. An entry freed by replacement or by the sweep
leaves the count one cycle after its grant would have entered it, so for
that cycle its tenant is held to one entry less. The over-quota flags that
steer the victim choice are registered from the counts.

Candidates
----------

An update crosses when the counter of its entry goes from below the entry
tenant's HOT_THRESHOLD to at or above it, the threshold is not zero and the
update's ``in_hbm`` is low. A new entry starts from zero, so an allocation
with a large merged count can cross too. The candidate is the page, and it
goes to the queue of the entry's tenant.

The candidate queue (``akm_hot_cand``) keeps four places per tenant in flops
and shows every tenant's head on ``cand.head_valid`` and ``cand.head_page``
one cycle after the push. The decide stage asks for a place and gets its
answer in the same cycle, so a crossing reaches the head two cycles after
its update stage. A place is free when the tenant's queued
candidates, the pushes of the cycle before and the requests of lower-numbered
sub-tables in this cycle leave room. A pop makes room from the next cycle
on. Pushes of one cycle enter in sub-table order. A candidate without a
place is dropped, its counter is set to half the threshold (rounding down)
and DROPPED_CANDIDATES counts it.

A drop from the migration engine is registered, routed to the page's
sub-table and queued in a 16-deep drop queue. It sets the counter of a
tracked page to half the threshold of ``drop_tenant`` and changes nothing
for a page that is not tracked.

Epoch sweep
-----------

The epoch timer counts from the cycle ``stat.hot_ready`` rises and fires
every EPOCH_CYCLES cycles. A value of zero stops it and clears the count. An
epoch starts a sweep that offers one set to each of the four sub-tables in
every eighth cycle, all at the same index. The offer waits in the sub-table
until its pick stage takes it, which is at most three cycles later because
the sweep goes first and an operation waits in the read stage for at most
two cycles. The sweep halves every valid counter of the set and frees
the entries that reach zero, including entries at zero after a drop with a
threshold of one. A sweep ends within 512 x 8 + 16 cycles of its epoch, well
within the specification's 8 x 2,048. The ``sweep_load`` test saw 4,092 and
4,093 cycles under full load, counted to the last sweep operation's update
stage.

Because the sweep is one operation in the sub-table's stream, an update that
reaches the table before the sweep's operation on its set is halved with it
and one that comes after counts in full. An epoch that fires while a sweep
runs starts the next sweep right after the running one ends. Further epochs
in that time merge into that one next sweep.

Reset and control counters
--------------------------

Reset clears the pipelines, the queues, the entry counts and the candidate
queue. The table is then cleared one set per cycle in all four sub-tables at
once, which takes 512 cycles, and ``stat.hot_ready`` rises after that.
Reports and drops that arrive before are ignored and not counted.

``stat.untracked`` gives the number of UNTRACKED events of a cycle. Up to
four come from full lane queues and four from the update stages, so a
cycle can have eight. The output passes up to seven and carries the rest to
the next cycle. ``stat.hot_dropped`` gives the number of candidates dropped
for a full share in the cycle, at most four.

Decisions taken here
--------------------

The specification leaves these points open, and the tracker settles them as
follows.

* UNTRACKED counts updates, not accesses. A merged update that is lost counts
  once.
* Reports merge only when page, tenant and tier all match.
* A free way, a lowest entry and a tie are chosen as in "Allocation and
  quotas".
* The threshold that counts for a crossing is that of the entry's tenant, and
  the candidate goes to that tenant's queue.
* A drop uses the threshold of ``drop_tenant``.
* A pop frees its place for requests from the next cycle on.
* A freed entry returns to its tenant's quota one cycle after a new entry
  would have been counted.
* The first epoch fires EPOCH_CYCLES cycles after ``stat.hot_ready`` rises.

.. list-table:: Hotness tracker sizes
   :header-rows: 1

   * - Structure
     - Size
     - Notes
   * - Table
     - 4 x 512 x 224 bits
     - one ``akm_ram_1r1w`` per sub-table, 8 ways of 28 bits per word
   * - Lane queues
     - 16 x 4 x 39 bits
     - flops, one per (lane, sub-table)
   * - Drop queues
     - 4 x 16 x 30 bits
     - flops
   * - Candidate queue
     - 16 x 4 x 26 bits
     - flops, with a read and a write slot and a depth per tenant
   * - Entry counts
     - 16 x 15 bits
     - flops
   * - Merge buffers
     - 4 x 39 bits
     - flops, with a registered input

Tests
-----

The testbench (``dv/unit/hot``) drives four report lanes and plays the
migration engine. Its reference model (``tb_hot_model_pkg``) keeps the table
way by way, the entry counts and the candidate queues, and at the end of
every test the design's table is read through the RAM wrappers and compared
with it way by way, together with the entry counts and the candidate heads.
Every test also checks that the combiner passed on exactly the accesses that
were taken, that UNTRACKED equals the updates lost at full queues plus the
model's untracked pages, and that DROPPED_CANDIDATES equals the model's
drops.

The model is fed in one of two ways. The directed tests with quiet gaps
(``counting``, ``threshold``, ``share_full``) feed it the reports as they are
taken, so every expected value follows from the stimulus alone. The others
feed it the operations as they enter each sub-table's update stage, because
which updates meet the sweep first or get lost in a full queue depends on
the traffic. The values still come from the model, and the lane-to-table
path is covered by the combiner check above. These tests also check
expectations taken from the stimulus alone, as listed below.

.. list-table:: Hotness tracker tests (``make test SUITE=dv/unit/hot``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``counting``
     - 24 pages streamed on four lanes cost at most one update per 16
       accesses (24 updates were seen) and count exactly 64. Interleaved
       streams, a page counted past 255 and random reports at a rate the
       table keeps up with (checked to lose nothing) count exactly.
   * - ``threshold``
     - A page makes exactly one candidate at its threshold and none after.
       Pages in HBM, a page that crossed while in HBM and a tenant with
       threshold zero make none. A streamed page crosses once, and a page
       whose DDR5 report follows nine HBM reports back to back crosses on
       that report.
   * - ``quota``
     - A tenant at its quota replaces its own entry, and a page in a set
       without one is not tracked and counted once, also when another
       tenant's report of the page follows on the same lane and takes an
       entry. A tenant under quota
       takes the lowest entry of a tenant over its quota, else the lowest
       entry in the set. A quota of zero tracks nothing, and 64 new pages in
       a burst over four lanes leave exactly five entries for a quota of five.
   * - ``share_full``
     - Six crossings of one tenant queue four and drop two, whose counters
       drop to half the threshold. A second crossing with the share still
       full drops again. A pop and a drop from the engine halve the page, and
       the next crossing is queued. A drop of an untracked page does nothing.
   * - ``pop_order``
     - Every tenant queues one to four candidates. The engine pops one
       tenant first and then the others round robin downwards, and each
       tenant's pops come in the order it sent its pages. Then 400 pages
       cross while the engine pops at random.
   * - ``sweep_load``
     - Every lane reports every cycle, into eight sets per sub-table so that
       updates of one set follow each other. Pages outside those sets are
       unchanged just before the epoch and halved (or freed) by 8 x 2,048
       cycles after it. Then epochs every 1,000 cycles run three sweeps back
       to back.
   * - ``overflow``
     - Four lanes of distinct pages into two sub-tables. Updates are lost,
       and the counters in the table plus UNTRACKED equal the accesses.
   * - ``reset``
     - Reset under random traffic four times, once during the clear after
       another reset. Reports wait in the lanes from the first cycle after
       reset. Nothing is taken until ``stat.hot_ready``, which rises 513
       cycles after reset is released, no candidate is left, and the first
       reports after it count.
   * - ``random``
     - Random pages crowded into a quarter of the sets, random thresholds,
       streams, sweeps every 5,000 cycles, and an engine that pops and gives
       back candidates, first often and then rarely so that shares fill.
   * - ``dropped_burst``
     - Four candidates are dropped in every cycle for 25,000 cycles, and
       DROPPED_CANDIDATES must count them all.
   * - ``drop_burst``
     - The engine pops the 64 candidates of one set in 64 cycles and gives
       each back the cycle after, once without and once with sweeps running.
       No drop is lost and the counters match the model.

The bound checkers assert that no tenant's entry count grows past its quota,
that no tenant has more than four candidates and the queue no more than 64,
that pops only take a head that is there, that a sweep slot is taken before
the next one, that no set is in the compare and update stages at once and
none in the compare stage while the decide stage still changes it (both
unless they are drops), that
a page never sits in two ways, and that the drop queues never overflow.

Known limits
------------

* The drop channel has no ready, so a drop that finds its queue full would
  be lost. We rely on this bound instead. The candidates of a sub-table's
  pages are made only by that sub-table, at most 72 can wait (64 queued and
  8 in the engine), and a drop is served in every cycle except a sweep slot
  and at most two waits per other operation on its set, so a burst of drops
  leaves at most about ten in the queue. The checker flags every lost drop,
  and ``drop_burst`` drives the worst burst we know of.
* Timing has been measured only after synthesis at the reduced size
  (``make pnr PNR_TARGET=synth PNR_UNITS=akm_hot_pnr`` at commit 6a5dead),
  where setup is met with 143.33 ps to spare at the slow corner. The worst
  path is the quota grant in the update stage, from the tenant of the
  operation through the ranking of the four sub-tables' requests to the new
  set. The tracker has not been laid out.
