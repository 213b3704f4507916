Frame allocator
===============

The frame allocator (``akm_frame``) hands HBM frames to the migration engine,
keeps the per-tenant frame counts, gathers the accessed bitmap and runs the
CLOCK hand that picks demotion victims. After reset it rebuilds its counts from
the frame table before it grants anything. Everything it keeps in HBM (frame
table entries, the free list and the accessed bitmap) goes through its own
memory source, number 6.

The unit is split into six modules:

.. list-table:: Allocator modules
   :header-rows: 1

   * - Module
     - Job
   * - ``akm_frame_mem``
     - memory source shared by the other five, one access per line in flight
   * - ``akm_frame_quota``
     - per-tenant counts, the free count and ``avail``
   * - ``akm_frame_pool``
     - prefetch FIFO, free list, frontier, the writes of takes and frees
   * - ``akm_frame_bitmap``
     - write-combining cache of accessed-bitmap lines
   * - ``akm_frame_hand``
     - CLOCK hand and quota sweeps
   * - ``akm_frame_rebuild``
     - frame-table scan after reset

Memory source
-------------

The four clients (pool, bitmap, hand, rebuild) take turns into a head
register. The head leaves for the memory ports once no access to its line is
in flight, so a request that meets a busy line waits there and everything
behind it waits too. Each access holds one of 32 slots from issue to answer,
and the slot number is the memory tag. The slot remembers the client, the
line and a few bits of client context, so an answer goes straight back to the
client that asked. Answers are never refused, because the slot was taken at
issue.

Only HBM is touched. The port is ``hbm_port_of`` of the HBM line address, as
for every other HBM access.

Grants and counts
-----------------

``akm_frame_quota`` holds ``held[t]`` for every tenant and the free count,
which includes frames not yet reached by the frontier. ``avail[t]`` is high
when all of these hold:

* the prefetch FIFO has a frame, the rebuild is done and no take is in flight,
* ``held[t] < FRAME_QUOTA[t]``,
* ``held[t] < FRAME_MIN[t]`` or the free count exceeds the sum of every
  tenant's unused minimum.

The sum of unused minimums goes through a four-stage adder tree of 24-bit
adds, so ``avail`` is six cycles behind the counts. To keep every grant exact
we hold ``avail`` low for seven cycles after any count or limit changes.

A take is counted in its take cycle, and a failed take is uncounted when its
``B`` comes back. A freed frame stays counted for its tenant until its entry
write has its ``B``. It then becomes a free frame, or, if the write failed, a
frame counted neither free nor held. The old entry is valid in memory until
that write lands, so a frame whose promotion aborted cannot let its tenant
past its quota while the frame is on its way back.

The migration engine takes a frame whenever ``avail[t]`` is high, so ``avail``
may lag a change only on the safe side. It is never high in a cycle in which
the counts refuse tenant ``t``, counting a take, return, free or loss from the
next cycle on. A new ``FRAME_QUOTA`` or ``FRAME_MIN`` value counts from the
cycle after the one in which it reaches the unit, because the unit sees a
limit change by comparing with last cycle's value. A take in the cycle of a
register write is therefore judged on the old limits. On the slow side there is
no cycle bound beyond the grant rule of the testbench below.

Free frames
-----------

Frames leave through an eight-entry prefetch FIFO. It is refilled from the
head of the free list, and when the list is empty, from the frontier.

The free list is linked through the frame table. A listed frame's entry has
``valid`` clear and bits 21:0 naming the next listed frame. We keep the head
on chip, and its successor when we know it. The head pops into the FIFO once
its successor is known, otherwise the head's table line is read first. A
freed frame is pushed on the list only when its link write has its ``B``, and
pops wait while a free is in flight, so the list in memory is never broken.
One free is handled at a time, and ``free_ready`` is low while it is.

The frontier is the part of the usable range that the pool has not read since
the rebuild. It reads one table line at a time and queues every entry of it
with ``valid`` clear, so 16 frames cost one read. A frame that was kept by the
rebuild and is freed before the frontier reaches its line is written as an
all-zero entry and not listed, because the frontier will find it. The choice
between the two is made when the free's write is accepted, and the write
waits while a frontier read of the same line is out, so a frame is never both
listed and found.

A take pops the FIFO in its take cycle and writes the frame's entry
``{valid, tenant, page}`` with a 4-byte strobe. ``take_done`` (with
``take_err`` on an error answer) follows the ``B``.

Accessed bitmap
---------------

The bitmap cache holds eight 64-byte lines in flops (512 frames each). Every
lane report goes into a 512-deep queue of its own lane, kept in a RAM. A
report of the frame that the lane queued last is not queued again while that
report still waits, because the queued one is placed after both accesses.
A lane working through a page therefore costs one queue entry per frame.

Each cycle one queue head, picked round robin, is placed together with every
other queue head of the same bitmap line, so four lanes streaming through one
line place four reports a cycle. A head is placed in its line if the line is
on chip, and otherwise in a new entry. A new line is read from memory,
reports gather in it while the read is out, and the two are merged when the
data returns. The line is written back whole, with every byte strobe set,
once it has gained no new bit for 255 cycles or when its entry is wanted for
another line. A line that gained nothing new since its last write is not
written again, so a stream costs one write per line. In the ``bitmap`` test
a stream of 65,536 reports over 1,024 frames gave 3 writes to its 3 lines
(``make test SUITE=dv/unit/frame TESTS=bitmap``).

We chose the read-modify-write form because bits in memory may be set from
before a reset, and a whole-line write of only the bits seen on chip would
clear them.

The hand reads and clears bits in this cache too. It pins the line it is
working on, so that line is never evicted under it. A lane report of the
pinned line skips the queue and sets its bit in the next cycle, and a report
that sets a bit the hand is clearing in the same cycle wins. Before the hand
reads the line, every report that was queued before the line came on chip
has been placed. We count these down per lane from the queue's occupancy in
the cycle the line arrives, so the hand waits for nothing queued later.

The hand's clear is registered and reaches the line one cycle after the hand
decides it, to keep the line evaluation and the line update in separate
cycles. The registered mask leaves out the bits that reports set in the
deciding cycle, so those reports still win, and the line stays pinned until
the clear is applied.

Each cached line, with its sets, clears and fill merge, is a module of its
own (``akm_frame_bitmap_line``). Synthesis keeps the eight lines as separate
modules and maps each one alone, which is far quicker than mapping all
4,096 bits and their logic as one module (see the layout document).

Scattered reports cost a fill and a write per line, far more than the
lanes' rate, so the queues soak up a burst and drain at the rate the cache
can turn its entries over. In ``bitmap_burst`` 2,000 reports to random frames
over the whole range arrive at four a cycle, and every bit reaches memory
(the test prints how long after the last report, and allows at most 40,000
cycles).

A longer burst fills a queue, and then the lane is held back. ``ready`` of a
lane is registered. It falls in the cycle after the queue's count plus the
report registered at its input reaches 511, so the report taken in that
cycle still finds a place. The lane then holds its report, and with
it its next HBM accesses (see the lane document). The queues drain through
the cache, whose fills and write-backs use the allocator's own memory source,
so they never wait for a lane. ``ready`` is low in reset and in the cycle of
a restart. In ``bitmap_fill`` 8,000 reports to random frames arrive at four
a cycle, every queue fills and its lane is held for about 30,000 cycles, and
every bit reaches memory.

CLOCK hand
----------

While ``DEMOTE_ENABLE`` is set and the free count is below
``FREE_WATERMARK``, the hand walks the usable frames in order from where it
last stopped. It reads frame-table lines up to four ahead and evaluates one
line (16 frames) per cycle once the line and its 16 accessed bits are there.
Within the line it takes the frames from the hand position onwards and:

* clears the bit of an accessed frame and passes it,
* skips a free frame,
* skips a frame whose tenant holds ``FRAME_MIN`` or fewer frames, or whose
  ``tokens_ok`` is low,
* offers the first other frame on ``demote_*`` with the page and tenant from
  its entry.

Because its clear lands a cycle late, the hand never evaluates a line in the
cycle right after it evaluated the same line. That only happens when the
usable frames fit in one table line, and it costs a cycle per revolution.

After an offer is taken the hand restarts its window after the victim. The
entries it evaluates may be a few hundred cycles old, which only matters for
frames freed or taken meanwhile. The engine checks the page against the remap
table before it demotes, so a stale offer is dropped there.

A tenant ``t`` with ``quota_wait[t]`` high and ``held[t]`` at its quota gets a
sweep of its own, which takes priority over the watermark. It looks only at
frames whose entry names ``t`` and clears only their bits. It ends at the
first victim, or after one revolution plus the rest of its first line without
one, with a ``quota_drop[t]`` pulse. After a victim the tenant is not swept
again until it frees a frame, its ``quota_wait`` falls or the demotion slot is
free again. This holds from the cycle after the victim is taken, when the
engine's ``quota_wait`` is still high, and no sweep of any kind starts while
an offer waits to be taken.

A quota sweep's offer that waits for the demotion slot is withdrawn in the
cycle after its tenant's ``quota_wait`` falls or ``DEMOTE_ENABLE`` is
cleared, so a frame is never demoted for a candidate that has stopped waiting
(its quota was raised, promotion was disabled or a frame of its own came
back). The hand has already moved past the victim, so a later sweep of the
tenant finds it again only after a revolution. A watermark offer stays until
it is taken.

When ``DEMOTE_ENABLE`` is clear, a waiting tenant's candidate is dropped at
once, because no victim can come. The drop needs the tenant's ``quota_wait``
high in the cycle it is decided, not only in the cycle before. A write of
TIER_CTRL clears both enables together, and the engine's ``quota_wait`` falls
a cycle after ``DEMOTE_ENABLE``, so without this a tenant that had just
stopped waiting would be dropped. A watermark sweep that finds no victim in a
revolution rests for 4,095 cycles.

Rebuild
-------

Right after reset the rebuild scans the frame-table lines of the usable
frames, up to four lines in flight. The valid entries of the oldest line go,
one per cycle, into an eight-entry check ring. Each check needs the page's
remap entry, at ``remap_base << 12 + (page >> 4) * 64``, entry ``page & 15``.
A check whose remap line equals that of the check before it, while that one's
read is still out, shares the read. An entry is kept and counted for its
tenant when the remap entry has ``in_hbm`` set and names this frame, and
otherwise it is an orphan. When the last check of a line is done, the line's
orphans are cleared in one write with a strobe on each orphan's four bytes.
The free count starts at ``FRAME_COUNT`` and loses one per kept frame.

The rebuild does not build a free list. Every frame that is not kept is left
to the frontier, which reads the table again as frames are needed.

The remap reads bypass the remap unit, so they are kept apart from its table
writes (a bias flip can write the table during the rebuild). No remap read is
sent while the remap unit shows ``write_pending``, and ``reads_out`` tells the
remap unit to hold its write while any remap read is out
(``akm_remap_order_if``).

The rate depends on the table. An empty line costs one read, and with four
reads in flight and 100 cycles of memory latency that is about 0.6 frames per
cycle, or about 13 ms at 480 MHz for the full 4,124,544 usable frames. A
valid entry costs at least one cycle, and one remap read unless it shares
one, so a fully populated table of pages that share no remap line runs at
about eight frames per 100 cycles. Measured in the unit testbench with 10 to
60 cycles of memory latency (``make test SUITE=dv/unit/frame``): 600 free
frames in 481 cycles (``bitmap``), 300 frames with 220 valid entries in 1,261
and 1,326 cycles (``rebuild``).

Region changes
--------------

The state on chip is only good for the regions it was built from. When
``REMAP_BASE``, ``FRAME_TABLE_BASE``, ``BITMAP_BASE``, ``FRAME_FIRST`` or
``FRAME_COUNT`` changes, the allocator stops taking new memory requests, waits
until none is in flight, and restarts every part, the rebuild included.
Gathered bitmap bits that were not written back are lost. Software must not
change these registers while pages are being migrated.

Errors
------

Every error answer logs ``FRAME_ERR`` from source 15 with the HBM line
address ``{frame, line in page}`` in the line field. The tenant field carries
the tenant of a failed take and is zero otherwise.

.. list-table:: Error answers
   :header-rows: 1

   * - Access
     - What follows
   * - take entry write
     - ``take_err``, the tenant is uncounted, the frame stays out of use until
       the next rebuild
   * - free entry write
     - the frame stays out of use until the next rebuild and is not counted
       free
   * - list link read
     - the head is still used, the rest of the list is dropped from the free
       count until the next rebuild
   * - frontier read, rebuild table read
     - the read is sent again
   * - rebuild remap read
     - the entry is kept and counted, so a later free of it finds its tenant
       counted
   * - rebuild orphan clear
     - the orphans of that line are counted neither free nor held
   * - bitmap read
     - the line keeps the bits gathered on chip and is written back whole
   * - bitmap write
     - the bits of that write are lost
   * - hand table read
     - the hand restarts its window from the line it was evaluating

Sizes
-----

.. list-table:: Allocator sizes
   :header-rows: 1

   * - Structure
     - Size
   * - memory slots
     - 32, with a 28-bit line compare each
   * - prefetch FIFO
     - 8 frames
   * - bitmap cache
     - 8 lines of 512 bits (4,096 bits of flops)
   * - report queues
     - 4 of 512 frames each, in RAM, with a two-entry head in flops
   * - hand window
     - 4 frame-table lines (valid, tenant and page of 16 entries each)
   * - rebuild window and check ring
     - 4 frame-table lines, 8 checks
   * - avail pipeline
     - 6 stages, held low 7 cycles after a change

Decisions
---------

The specification leaves these to the unit, or says them loosely:

* Free frames after a rebuild are not linked. The frontier finds them, and a
  frame kept by the rebuild and freed ahead of the frontier is written as an
  all-zero entry rather than linked.
* The hand reads the bitmap through the cache. The specification says lines
  are written back before the hand reads them, and this gives the hand the
  same bits without the write and the read.
* A quota sweep with ``DEMOTE_ENABLE`` clear drops the candidate at once.
* A quota offer that has not been taken is withdrawn when its reason goes,
  which ``akm_frame_if`` otherwise treats as a held valid.
* Lane reports are queued deep and pushed back only when a queue is full.
  The queues spend 45,056 bits of RAM so that a burst of scattered reports
  does not hold the lanes.
* A failed remap read in the rebuild keeps the frame, and failed frontier and
  rebuild table reads are retried without limit. A line that always fails
  therefore stops the rebuild or the frontier, logging a fault for every try.
* A change of a region register restarts the unit.
* A failed remap read during the rebuild logs ``FRAME_ERR`` too, although it
  is neither a frame-table nor a bitmap access.

Tests
-----

Bound checkers (``rtl/frame/frame_chk.f``) assert that no take goes above its
tenant's quota or into another tenant's unused minimum, that no frame is
queued or granted while it is held, queued or failed, that nothing is granted
before the rebuild is done, that no two accesses to one line are in flight,
that every handshake holds, that a victim's tenant was above its minimum,
that a quota sweep's victim belongs to its tenant and that no quota sweep runs
while its tenant's victim is on its way out, that an offer is held until it
is taken unless it is a quota offer whose reason went, that no lane report is
lost to a full queue, that a lane keeps a refused report until it is taken,
that no bitmap line is cached twice, and that counts never wrap.

The testbench (``dv/unit/frame``) has a sparse HBM with random latency and
order, backpressure, injected errors and its own check of one access per line
in flight, a migration-engine model, lane report drivers and a reference model
of counts, frames, the frame table, the bitmap and the CLOCK hand. Every take
checks that ``avail`` agrees with the reference, in both directions: a take
the reference allows must be granted within 3,000 cycles, and ``avail`` may
never be high for one it refuses. In ``avail_limits`` the testbench also
checks ``avail`` in every cycle, against its own counts of that cycle and the
limits of the cycle before.

.. list-table:: Frame allocator tests (``dv/unit/frame``)
   :header-rows: 1

   * - Test
     - What it checks
   * - ``grant_free``
     - 500 random takes and frees over 120 frames with quotas and minimums,
       then every tenant filled to its limit. Frames, entries in memory and the
       free count are checked.
   * - ``reuse``
     - All 40 frames taken, 12 freed, and the next 12 grants are exactly the
       freed frames.
   * - ``frontier``
     - Every usable frame of a range that starts and ends inside a table line
       is granted once, none outside it, and entries around the range are left
       alone.
   * - ``frontier_free``
     - 8 free frames and 152 held by tenant 0, so after the rebuild the
       prefetch FIFO is full and the frontier waits at a line that tenant 0
       holds. Tenant 0 frees its frames in order, one before every take of
       tenant 1, so frees land on the line the frontier reads next. Every
       frame must be granted exactly once, and tenant 1 ends with all 160.
   * - ``avail_limits``
     - 600 steps of takes and frees by tenants 0 and 1, quota changes around
       their held counts, and a minimum of tenant 2 that reserves every free
       frame or none. ``avail`` is checked in every cycle and must be high in
       more than 1,000 tenant-cycles.
   * - ``avail_raise``
     - Tenant 0 at its quota of 4 has its quota and minimum raised in one
       write, and its next take must be granted. The quota checker's
       ``minimum_offered`` assertion leaves out the cycle of the write,
       because ``avail`` follows a new limit one cycle later.
   * - ``bitmap``
     - A stream of 65,536 reports writes each bitmap line at most twice, bits
       already in memory survive, and every bit is exact afterwards. Then
       2,000 scattered reports, spaced out, all reach memory.
   * - ``bitmap_burst``
     - The same scattered reports at full rate on four lanes all reach
       memory within 40,000 cycles of the last one (10,600 on seed 17).
   * - ``bitmap_fill``
     - 8,000 scattered reports at full rate on four lanes. Every queue must
       reach at least 504 reports and every lane must be held back, and
       every bit must reach memory within 40,000 cycles of the last report
       taken (11,400 and 11,600 cycles on seeds 26 and 27, with each queue
       at 512).
   * - ``clock``
     - The first two victims of a watermark sweep match the reference hand,
       skipping a tenant at its minimum and one without tokens, and the bits
       passed are cleared in memory and no others.
   * - ``clock_one_line``
     - All ten usable frames sit in one table line and every bit is set. The
       hand passes them all and must offer the reference victim within 2,000
       cycles, which needs the line's second evaluation to see its own clears
       (116 cycles on seed 28). Exactly the passed bits are cleared in memory.
   * - ``quota_sweep``
     - A quota sweep demotes the first cold frame of its tenant and clears only
       that tenant's bits. A tenant at its minimum gets one ``quota_drop``
       after every table line was read, and no offer.
   * - ``quota_disable``
     - ``DEMOTE_ENABLE`` falls a cycle before the tenant's ``quota_wait``, at
       eight points of a sweep, and no drop follows. A tenant still waiting
       when demotion stops is dropped once.
   * - ``quota_withdraw``
     - A quota offer held up by a busy slot is withdrawn when its tenant's
       quota is raised and when demotion is disabled, and is never taken.
   * - ``quota_victim_wait``
     - The quota victim is taken and held in a busy demotion slot while the
       candidate keeps waiting. No second offer or drop comes in 3,000
       cycles, nor after the victim's frame is freed and the candidate takes
       a frame.
   * - ``rebuild``
     - A table of kept frames, orphans and stale links is rebuilt. Orphans are
       cleared, and each tenant then gets exactly its headroom.
   * - ``rebuild_free``
     - Half the kept frames are freed before the frontier reaches them, and
       every frame is then granted exactly once.
   * - ``region_change``
     - ``FRAME_COUNT`` shrinks after takes and commits. The unit restarts, the
       rebuild clears the frames the remap table does not name, and each
       tenant then gets exactly its headroom.
   * - ``take_error``
     - A failed entry write gives ``take_err`` and ``FRAME_ERR`` with the
       tenant, and the frame is never granted again. A frontier read that
       fails twice is retried.
   * - ``memory_errors``
     - Error answers on a rebuild remap read (the orphan is kept), an orphan
       clear (the line's orphans are lost), a rebuild table read (retried), a
       hand read (the same victim is found), a bitmap fill (the bit still
       reaches memory) and a list link read (the rest of the list is dropped).
       Fault counts and the frame table are checked after each.
   * - ``reset_traffic``
     - Reset three times under takes, frees, engine commits and lane reports.
       A take offered in the first cycle after reset is not granted, and the
       rebuilt state matches the reference. In every test no output of the
       unit is active during reset.
   * - ``random``
     - Takes, frees, failed entry writes, lane reports, demotion offers taken
       at random, quota sweeps and changing ``tokens_ok``. Every offer must
       name a frame and page once granted to its tenant.

Known limits
------------

* A free whose entry write fails ahead of the frontier leaves the entry as
  memory has it. If memory took part of the write, the frontier may find the
  frame free again, and the free count then stays one low until the next
  rebuild. The same holds for a failed orphan clear.
* The adds of the unused-minimum tree grow to 27 bits, a little over the
  24-bit guide. At the reduced size (``make pnr PNR_TARGET=synth
  PNR_UNITS=akm_frame_pnr`` at commit 6a5dead) the unit gives 148,116 cells,
  15,537 flops and 32 RAM macros and meets setup at the slow corner before
  placement with 134.80 ps to spare. That path runs from the CLOCK hand's
  frame register through the bitmap cache, the hand's memory request and
  the memory source's arbitration into the rebuild's issue.
* A take costs the round trip of its entry write, about 100 cycles with
  100-cycle memory, which the promotion budget of the microarchitecture does
  not list separately.
