Akimiski-TMC microarchitecture
##############################

This is the design as a new colleague needs it: the units, how a request
moves through them, the rules that keep order and prevent deadlock, and the
budgets behind the targets. What the ports and registers do is in the
interface specification; this document is about how the block does it.

Overview
========

Four device ingress ports and the host link agent feed a request crossbar,
which feeds four cache banks. Each bank is the single point of order for the
lines it owns. Below every bank sits a lane, which translates the line's page
through the remap cache and sends the access to one of four HBM or two DDR5
memory ports. Control holds the registers and drives range flushes into the
banks as probes.

::

   s_axi[0..3] --> ingress x4 --+
                                +--> request crossbar --> bank x4 --> lane x4 --> memory ports --> hbm_axi[0..3]
   hl[0..1] <----> host agent --+                           |  ^        |                        \-> ddr_axi[0..1]
                        ^                                    |  |        v
                        +------ grants, snoops, GoAck -------+  |     remap cache + walker
                                                                |
   apb <----------> control ---------- probes, config ----------+

Everything runs on one clock at 480 MHz with one synchronous reset. Sizes
come from the package ``akm_pkg``, and the define ``AKM_CFG_REDUCED`` shrinks
the banks, the snoop filter, the remap cache and the hotness table for the
layout build without changing any logic.

A device read
-------------

An ingress port takes the ``AR``, splits the burst into one line request per
beat and reserves a slot for each beat in its reorder buffer, in the array
that belongs to the line's bank. The crossbar queues the request for its bank,
and the bank's round-robin arbiter takes it. The bank reads tags, the snoop
filter and the pLRU state, compares 16 ways and, on a hit, reads the data
array and writes the line straight into the port's reorder array. The port
releases beats in order per ID.

On a miss the bank takes an MSHR, charged to the tenant, and picks a victim
way within the tenant's way mask. A dirty victim moves to the write-back
buffer. The lane translates the page and sends the fill to a memory port.
When the data returns, the bank installs the line and answers every request
that merged into the MSHR.

A host read
-----------

The host agent checks the request against its credits and sends it to the
line's bank through the same crossbar. The bank serves it against the
snoop filter and its own copy, and the grant goes back through the agent on
the line's host port. The bank holds the line until the host's GoAck.

Rules against deadlock
======================

Every answer lands in room that was reserved when its request was issued. A
bank never waits for a port's ``RREADY``, because the reorder slot was taken
before the request left the port. A lane never waits for a memory port to
take an answer, and a memory port always accepts ``R`` and ``B``, because the
ID it issued with owns a slot for the data.

Snoop answers and their data have room reserved in the host agent when the
snoop goes out, and GoAck has room reserved with the GO. Host requests use
their own credits and can never take that room, so a host that is out of
request credits can still answer every snoop.

A request that meets a busy line goes to the bank's replay queue and sleeps
until the event that frees the line: a fill, a GoAck, a snoop answer or a
write-back slot. It does not spin in the pipeline. A request to a line that
already has a replay waiting joins the queue behind it, so requests to one
line keep their order.

A request that waits for an MSHR keeps a replay entry until one of its
tenant's MSHRs, or one of the shared pool, is free. So that one tenant's
waiting misses cannot fill a bank's replay queue and close the bank to the
other tenants, each bank holds a tenant at the crossbar once it has 8 such
entries, requests chained behind them on their lines included, or when all
tenants together have 16 (tenant hold in the cache bank section). The crossbar then skips that tenant's port queue heads for the
bank, and only those queues wait. The hold cannot deadlock, because the
entries behind it wait only for trackers, which are all freed in bounded
time, and host and probe requests are never held. A tenant below its minimum
never waits for an MSHR, so it is never held.

Device requests parked under a bias flip keep their replay entries until the
flip's wake, and the wake needs the flip's probes. A bank therefore never
faces a request at its input that it cannot take. It raises ``probe_only``
while its replay queue has room only for probes, the crossbar then loads
nothing but probes into that bank's output register, host requests included,
and the bank keeps two entries for a request loaded before the crossbar saw
the flag. Host requests that wait for a flip hold no replay entry, tracker or
MSHR. Each bank keeps them in a park array with an entry for every host
request that can be unanswered, so they can neither fill the replay queue nor
hold an MSHR that another request waits for. A woken host request goes back
into the pipeline only while the replay queue has room for a new request, so
it never takes the entries kept for probes or for the crossbar.

Tenant isolation
================

Every shared stage keeps one tenant from taking all of it. The ingress token
buckets limit each tenant's request rate, the way masks and MSHR minimums
split each bank, and the bank's tenant hold (above) keeps one tenant's waiting
misses from closing the bank's input. Host requests that wait for a flip sit
in the bank's park array, so a tenant whose flips wait for its migration
tokens cannot close a bank to the device requests of others. Below the bank
the misses of all tenants share one queue into each lane, so the lane gives
every tenant a share of its translation resources. A tenant may hold six of
the eight pending requests and six of the eight lookups of a lane, and once
the translation buffer is full, a tenant with 12 of its 16 entries replaces
its own. Across the four lanes one tenant then has at most 24 lookups out,
fewer than the walker's 32 walks, so its walks cannot fill the remap unit's
miss queues and stop the lookups of other tenants that hit in the remap cache.

A tenant that holds its share of a lane must not hold up the requests
behind it either. The lane reports such a tenant as busy to its bank, whose
fill and write-back searches then leave the tenant's requests in their own
MSHRs and buffer entries, where other tenants' requests pass them. A request
that was already queued when the tenant turned busy steps aside into the
lane's four-entry share wait queue, and the tenant stays busy for the bank
until its last such request is back in, so that a freed slot goes to the
queue and not to new requests that would be refused in turn. The memory ports still arbitrate round
robin over their seven sources and not over tenants (see the README's known
issues for the figures of ``iso_victim``).

Order rules
===========

The bank is the point of order for its lines. Requests reach it from the
crossbar in an order that the arbiter chooses freely, and from then on every
request to one line is served in that order, including replays.

Below the bank, the memory never orders two accesses to one line. The bank
keeps at most one access per line in flight: a fill waits while the line's
write-back is in the buffer (it is filled from the buffer instead), and a
write-back of a line waits for the ``B`` of the previous one. The remap unit
keeps at most one walk per table line.

Budgets
=======

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is met
   * - 3.6 lines per cycle of all-hit reads
     - four banks each take one request per cycle, fed from per-(port, bank)
       queues; each bank writes its own reorder array in every port, so
       returns never collide
   * - 512 MSHRs
     - four lines per cycle over about 110 cycles of miss latency
   * - 480 MHz on ASAP7
     - one RAM access or one 16-way compare per stage, no adder wider than
       about 24 bits in one stage
   * - promotion within 1,500 cycles
     - about 10 cycles to queue, 120 for a walk, 5 for a frame, 64 copies in
       four waves of 16 at about 110 cycles each, 100 for the last write's
       ``B`` and 120 for the commit, about 800 in all

Tiering
=======

Three units sit beside the lanes. The hotness tracker (``akm_hot``) counts the
lanes' memory accesses per page and queues promotion candidates. The
migration engine (``akm_mig``) runs up to eight page copies and one flip,
answers the lanes' lookups of pages in flight and commits through the remap
unit. The
frame allocator (``akm_frame``) hands out HBM frames, keeps the accessed
bitmap and runs the CLOCK hand. Each has its own memory source (the migration
engine source 5 and the allocator source 6), so copies and table traffic never
queue behind bank misses.

The interfaces below are the contract between these units. Every signal is
sampled on the clock edge, and every interface is idle in reset.

Lane and migration engine
-------------------------

``akm_mig_lookup_if``, one per lane.

* Lookup. In the cycle a request enters the lane's route stage the lane
  presents ``valid``, ``page``, ``line_in_page`` and ``write``. The answer
  comes in the next cycle and describes the in-flight table as it stood in the
  lookup cycle, so a commit whose shootdown is accepted in cycle *c* is
  ordered after every lookup of cycle *c*. The lane always uses the answer
  (its route stage never stalls), so the engine counts a hit as taken.
* Answers. ``hit`` is high when the page is in flight and visible. A read
  goes to ``dest`` when ``read_dest`` is set, otherwise to the lane's own
  translation. A write with ``write_wait`` is parked by the lane. A write with
  ``write_both`` goes to the translated home and to ``dest``. Any other write
  that hits goes to the translated home. ``dest`` is the destination entry.
* Write completion. For every write that hit and did not wait, the lane
  pulses ``wdone_valid`` with its slot and line once all of its ``B``
  responses are in, error or not. The engine keeps one bit per line of each
  slot for a lane write in flight (a bank never has two accesses to a line in
  flight, so a bit is enough).
* Wake. ``wake`` pulses in the cycle after a copy is acknowledged, a copy
  read is held back, a commit's shootdown is accepted or an operation aborts,
  which is the cycle in which the answers to that cycle's lookups arrive. On a
  wake every parked write goes back through the lane's translation, in any
  order, and is looked up again. A write whose ``write_wait`` answer arrives
  in a wake cycle goes back through translation at once instead of parking,
  because no later wake may come for it.
* Epoch. The lane colours every access with the ``epoch`` value of its
  lookup cycle and raises ``epoch_busy[e]`` from that cycle, the route stage
  included, while it has any access of colour ``e`` without its memory answer.
  To free a frame the engine removes the page from its table and flips
  ``epoch`` in the same cycle, then waits until ``epoch_busy`` of the old
  colour is low in every lane and every copy read and copy write of the
  operation has been answered. Parked writes and failed accesses hold no
  colour. One drain serves every frame waiting at its flip, and the next flip
  waits until it has finished.

Bank and migration engine
-------------------------

``akm_wbb_query_if``, one per bank. The engine queries a line, and ``busy``
comes back in the next cycle, high if the bank's write-back buffer held an
entry for the line in the query cycle. The buffer keeps an entry until the
write's ``B``, so a clear answer means no write of the line is on its way to
memory, except one that reaches the lane's route stage after the query. The
engine marks the line's copy as in flight in the query cycle, so such a write
is parked, and when ``busy`` comes back high it clears the mark and wakes the
lanes.

Hotness tracker and migration engine
------------------------------------

``akm_candidate_if``. The candidate queue is one four-deep queue per tenant,
and the tracker shows every tenant's head. The engine pops one head per cycle.
A popped candidate that does not become an operation is reported on the drop
channel when its page stays in DDR5, and the tracker sets the page's counter
to half the threshold.

Frame allocator and migration engine
------------------------------------

``akm_frame_if``.

* ``avail[t]`` is high when a frame is on chip, ready to hand out, and free
  for tenant ``t`` within its quota and the other tenants' minimums. A
  ``take`` is only made when ``avail`` of its tenant is high, so it never
  fails for lack of a frame. The allocator writes the frame-table entry and
  pulses ``take_done`` with the frame, or with ``take_err`` when the write
  failed. One take is outstanding at a time.
* ``free`` returns a frame and its tenant once nothing routed to it is in
  flight. The allocator rewrites its frame-table entry as a free-list link.
* ``demote`` offers the CLOCK hand's victim with its page and tenant. The
  engine takes it when its demotion slot can hold it and checks the page
  itself. An offer made for a tenant's quota is withdrawn, without being
  taken, in the cycle after that tenant's ``quota_wait`` falls or
  DEMOTE_ENABLE is cleared, because its reason is gone.
* ``quota_wait[t]`` tells the allocator that tenant ``t``'s head candidate
  waits only for a frame and the tenant holds its full quota, which starts the
  hand on that tenant's frames. ``quota_drop[t]`` pulses after a revolution
  without a victim, and the engine drops the head candidate.
* ``tokens_ok[t]`` is high while tenant ``t``'s migration bucket holds the
  tokens of a demotion, 64 or, while ``t`` has a flip pending, 128. The hand
  skips the frames of other tenants.

Lanes and frame allocator
-------------------------

``akm_accessed_if``, one per lane. The lane offers the frame of every HBM
access as a valid and ready transfer, and keeps a refused report until it is
taken. The allocator drops ``ready`` only when its queue for that lane is
nearly full, and drains the queue without waiting on any lane, because the
bitmap traffic goes out on its own memory source. A lane with three reports
waiting queues no further memory access, to either tier, until one is taken.

Bias flips
----------

A flip runs in the migration engine's ninth slot, one flip at a time, beside
the eight copy slots. It is asked for by FLIP_CMD or by a bank whose host
request found its page device-biased. Every tenant has one pending flip for
its bank requests and control has one for FLIP_CMD. A request joins any
pending or running flip of the same page and direction, whatever its tenant.
Otherwise it fills its tenant's pending flip, and a bank request whose tenant
already holds another page is refused and asks again after the next wake.
The slot starts the pending flips round robin, each once no copy holds its
page and its tenant's migration bucket holds a page of tokens, which are
charged at the start like those of a promotion. A flip whose tenant has no
tokens just stays pending, so it never holds up other tenants' flips. While a
flip with its tokens waits for its page, no new promotion or demotion of that
page starts, and while a tenant has a flip pending its own copies need twice
the tokens, so neither other copies nor the tenant's own can hold the flip
off.

The flip reads the page's remap entry and raises the fence, ``akm_flip_if``
to every bank, with the page. If the entry already has the wanted bias the
flip ends at once. Otherwise control's probe engine sends one probe per line
of the page (``OP_PRB_FLIP_DEV`` or ``OP_PRB_FLIP_HOST`` through
``akm_flip_ctrl_if``), the engine writes the entry with the new bias through
the remap unit, waits for its ``B``, and shoots the page down. The fence drops
and ``wake`` pulses in the cycle the shootdown is accepted. A flip whose table
read or write fails logs ``FLIP_ERR``, leaves the bias as it was and still
drops the fence with a wake, whose ``wake_failed`` and ``wake_to_device`` tell
the banks how the flip ended. A failed table write comes after the drain has
marked the bank copies with the new bias, so the flip first drains the page
again the other way, with the fence still up. For example, a flip of P to
host bias drains P with ``OP_PRB_FLIP_HOST``, its table write fails, and P is
drained again with ``OP_PRB_FLIP_DEV``, which takes back what the host may
have been granted meanwhile and marks the bank copies device-biased again.

The bank keeps the page's bias beside each line's state, with a bit that says
whether it is known. A fill brings it from the lane, a flip probe that finds
the line sets it, and a full-line write that allocates without a fill leaves it
unknown. A host request learns the bias from the hit line when it is known. On
a miss it learns it from its fill, and when the fill comes from the write-back
buffer, or a full-line WrLine needs no fill, the lane answers a ``bias_only``
request that never reaches memory. A
host request that hits a line of unknown bias first moves the line to the
write-back buffer, as a RdOwn of a dirty line does, and then runs as a miss.

In the bank these ops park while the fence names their page:

* every RdShared, RdOwn and WrLine from the host,
* a device read or write that misses,
* a device write to a line held shared.

Device hits on lines held E or M, host evictions and probes do not park, so
the drain can take back what the host holds. A parked device op waits in its
replay entry, which it held before it took anything. A parked host op moves
to the bank's host park array and gives up its replay entry, tracker, MSHR,
filter slot and buffer pin. A host request parks there when the fence names
its page, when it finds the bias device on a hit, and when it learns from its
fill that the page is device-biased. In the last two cases it also logs
``HOST_BIAS`` and asks for the flip. Each bank holds one flip request at a
time. A request that finds the register full parks without one and asks
again after the next wake, and so does a request that the engine refuses
(``req_refused``) because its tenant already has a flip of another page
pending. Every host request logs ``HOST_BIAS`` once, the first time it finds
its page device-biased, and not again when it asks again. Every wake releases
every parked op of the bank, and an op that parks in the cycle of a wake is
released with it. A woken host request goes through the pipeline again as a
new op, ahead of woken replays and new requests, and takes a replay entry
only if it then has to wait for something other than a flip.

The wake tells the banks whether the flip failed (``wake_failed``) and in
which direction it ran (``wake_to_device``), with ``fence_page`` naming its
page. When a flip to host bias fails, each parked host request of the page
that has logged ``HOST_BIAS`` is answered GO_ERR and does not ask again. All
other parked ops, and every op after a failed flip to device bias, go on
under the bias the table kept.

A flip probe waits like any other op for a transaction on its line that is
not parked, so requests that passed their lookup before the fence retire
first. ``OP_PRB_FLIP_DEV`` back-invalidates a host copy that the snoop filter
lists, with the dirty data going to the write-back buffer, removes the entry,
and marks a bank copy device-biased. ``OP_PRB_FLIP_HOST`` marks a bank copy
host-biased. The bank is the home for both sides, so a device-biased line in
the bank needs nothing more before the host may see it. Control's probe
engine serves flips and range flushes one at a time, so a flip waits behind a
running flush.

A line probe of a range flush stays out of the line's chain too, and waits
only for a transaction on its line. A parked op holds nothing on its line, so
the probe can pass it. If the probe queued behind a parked op, it would wait
for a wake that needs the flip's drain, and the drain would wait in the probe
engine for the flush to end (counterexample D1 of the flip model). A flush
still runs before a drain that was asked for later, so the order of the probe
engine stays as the specification gives it.

Control
-------

``akm_tier_stat_if`` carries event counts into the counters of control
(UNTRACKED, DROPPED_CANDIDATES, PROMOTIONS, DEMOTIONS) and the allocator's
free count and REBUILD_DONE. The configuration fields of the tiering
registers travel in ``akm_cfg_t`` like the others.

Units
=====

.. include:: units/ingress.rst
.. include:: units/xbar.rst
.. include:: units/bank.rst
.. include:: units/host.rst
.. include:: units/lane.rst
.. include:: units/mem.rst
.. include:: units/ctrl.rst
.. include:: units/hot.rst
.. include:: units/mig.rst
.. include:: units/frame.rst
