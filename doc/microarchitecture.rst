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

Units
=====

.. include:: units/ingress.rst
.. include:: units/xbar.rst
.. include:: units/bank.rst
.. include:: units/host.rst
.. include:: units/lane.rst
.. include:: units/mem.rst
.. include:: units/ctrl.rst
