Memory ports
============

The memory ports connect seven sources (the four lanes, the walker, the
migration engine and the frame allocator) to four HBM and two DDR5 AXI4
masters. A request names its port in ``req.port`` (0 to 3 HBM, 4 and 5
DDR5). Every port is an ``akm_mem_port`` instance, and ``akm_mem_ports`` routes
requests to them and answers back to the sources.

Request path
------------

Each (source, port) pair has a read queue and a write queue of two entries.
Reads and writes are queued apart because they leave on different AXI
channels. A read is accepted when its queue has room. A read queue entry
holds the address and the tag.

Writes keep their data once, in a write data RAM of the port (128 x 576
bits, ``akm_ram_1r1w``) indexed by write ID. Each port accepts at most one
write per cycle, round-robin over the sources whose write queue at the port
has room, and only while a write ID is free. The accepted write takes its ID
at once. Its strobes and data go into the RAM slot of that ID, its source and
tag into two 128-entry tables, and only the address and the ID go into the
source's write queue. A source whose writes wait behind six others at one
port therefore waits at most six cycles for its turn while its queue has
room, and a source whose queue at one port is full can still send to the
other ports. Because the acceptance looks at the requests of all seven
sources, ``req_ready`` of a write depends combinationally on the other
sources' requests in the same cycle, as every ``req_ready`` already depends
on the source's own ``port`` and ``write`` fields.

We keep that path short by not taking the ready from the grant. Each port
works out a ready for every source on its own: the source's queue has room,
a write ID is on offer, and no source that outranks it from the priority
pointer has a write with room at the port. ``akm_mem_ports`` selects that
ready by the request's ``port`` field, as it does for reads. The grant is
the ready ANDed with the request, and it is one-hot because only the
highest-ranked contender can be ready and requesting. The one-hot grant then
selects the accepted strobes, data and tag through an AND-OR, and its buffer
tree lies only on the way into the RAM and the queues. For example, with the
pointer at source 3 and writes with room from sources 1 and 5, source 5 is
outranked by nobody that requests and is accepted, while source 1 sees
source 5 and is not. The order of acceptance is the same as that of a
round-robin arbiter over the requests with room.

Each port has a read arbiter and a write arbiter, round-robin over the seven
source queues. The read arbiter issues one read per cycle when a read ID is
free and the two-entry AR output FIFO has room. The write arbiter issues one
write per cycle when the two-entry AW output FIFO and the W order FIFO (four
IDs) have room. The issued ID joins the W order, and the W stage reads the
slot of the oldest ID from the RAM. The RAM output is the W beat itself and
holds while no read is made, so the next slot is read only in the cycle the
current beat leaves. W beats therefore leave in AW order, and a W beat may be
sent before its AW is accepted. A request accepted in cycle 0 can raise
ARVALID or AWVALID in cycle 2, and the W beat of a write can raise WVALID in
cycle 3. Every access is one 64-byte beat (AxLEN 0, AxSIZE 6, INCR).

IDs
---

Read IDs have bit 7 clear and write IDs have it set, so IDs are unique among
all accesses of a port. Each channel has 128 IDs in a pool, kept as a bitmap
of free IDs. The lowest free ID is found one cycle ahead and held in an offer
register, so a take is answered from flops. A freed ID goes straight into the
offer register when the bitmap had none to give. After reset ID 0 is on
offer and every other ID is free, so no clearing sweep is needed. A read ID
is taken at issue and a write ID at acceptance. Both are released when the
answer is handed to the source and are free in the pool one cycle later,
because the released ID is registered on its way back. The popped ID is only
known late in the accept cycle, and the pool's bitmap update and refill do
not fit behind it. Every ID remembers its source and its tag in 128-entry tables.
With one access per cycle, 128 IDs cover about 120 cycles of memory latency
before issue stalls.

Answer path
-----------

RREADY and BREADY are high whenever ``rst_n`` is high. R data and RRESP are
written on arrival into the data RAM slot owned by the ID (128 x 514 bits),
which was reserved at issue, and in the same cycle the source of the ID is
read from its table. In the next cycle the ID is appended to the ready list
of that source. B is registered on arrival, its source is read the same way,
and BRESP goes into a 128-entry status table.

The ready lists are linked lists threaded through a link RAM indexed by ID,
so all seven lists of a channel fit in 128 entries. Each list keeps its head
and its second ID in flops, so a pop needs no RAM read in its own cycle. A
pop from a list of three or more reads the link of the second ID, which
becomes the new second one cycle later, straight from the RAM output if the
list pops again at once. Only one list of a channel pops per cycle, so one
read port is enough, and the link read is never the tail being written,
because the list is longer than two. For example, a list holding IDs 5, 9
and 2 pops 5, reads the link of 9 and has 9 and 2 as head and second in the
next cycle.

Every cycle each port offers one read answer and one write answer, each to
one source chosen round-robin among the sources with answers waiting. Each
source picks round-robin among the ports offering it a read and among those
offering a write, then takes the read or the write winner in turn when both
are there. An accepted offer pops the ready list, frees the ID and reads the
data RAM, the tag table and, for a write, the status table. The answer
reaches ``src[s].rsp`` two cycles after the accept. The port a source took
from is registered one-hot, and the answer register is loaded through an
AND-OR of the six read answers (tag, response and data) and the six write
answers (tag and response). A source therefore gets at most one answer per cycle, and a port can
return a read and a write in the same cycle. Answers come back in whatever
order the memory gave them. SLVERR and DECERR are passed on in ``rsp.resp``.
Write answers carry ``rsp.write`` = 1 and zero data.

Each source has its own 524-bit answer register, written in a generate loop
rather than as one array. Yosys takes an array of seven such words as a
memory of 4,192 bits, and the layout flow refuses memories over 4,096 bits.
The register loads in every cycle, so ``rsp`` is defined only while
``rsp_valid`` is high.

None of the RAMs and tables is read and written at one address in the same
cycle. A write slot is written at acceptance and read for W at least two
cycles later, a read slot is written when R arrives and read only once the
ID has reached a ready list, and a freed ID goes back to the pool in the
cycle of its accept and can be taken again only in a later cycle. The
checker asserts each of these.

Sizes
-----

=================================  ============================================
Structure                          Size
=================================  ============================================
Read queues                        7 sources x 6 ports, 2 x 47 bits each
Write queues                       7 sources x 6 ports, 2 x 45 bits each
AR and AW output FIFOs             2 entries each, per port
W order FIFO                       4 IDs per port
ID pools                           2 x 128-bit free bitmaps per port
Write data RAM                     128 x 576 bits per port
Read data RAM                      128 x 514 bits per port
Source tables                      2 x 128 x 3 bits per port
Tag tables                         2 x 128 x 9 bits per port
Write status table                 128 x 2 bits per port
Ready lists                        7 per channel, 2 x 128 x 7-bit link RAM
                                   per port
Answer registers                   7 x 524 bits, flops
=================================  ============================================

All RAMs and tables are ``akm_ram_1r1w`` instances. The source, tag,
status and link tables are far below the wrapper's 4,096-bit limit, and we set
``FORCE_MACRO`` on them so that the layout build places them in
fakeregfile_64x64 macros. In flops, one 128 x 7 array with its write enables
and its read multiplexer took 4,768 cells (the return FIFO of an earlier ID
pool, in an intermediate synthesis with the make target below).

Decisions
---------

The specification leaves these choices to the unit:

* Reads and writes of one source to one port are not ordered with respect
  to each other, because every unit keeps at most one access per memory line
  in flight.
* AR, AW and W VALID and RREADY and BREADY are gated with ``rst_n``, so no
  transfer completes on the clock edge that starts a reset.
* A write takes its ID when it is accepted, not when it is issued, because
  the ID is also the address of its data. A write waiting in a queue
  therefore holds an ID, and at most 14 of a port's 128 write IDs wait there.
* A request whose ``port`` field is 6 or 7 is never accepted and the bound
  checker flags it.
* A reset drops all accesses in flight. The memory controllers must be reset
  with the block, because an R or B for an ID issued before the reset would
  be routed to the wrong source. The checker flags such an answer.

Checks and tests
----------------

Bound checkers (``akm_mem_port_chk``, ``akm_mem_ports_chk``,
``akm_mem_id_pool_chk``, ``akm_mem_ready_lists_chk``) check AXI handshake
stability, single-beat format, AR, AW and W in issue order, that every W beat
carries the data accepted under its ID, ID uniqueness, that every R and B
matches an outstanding ID whose slot is free, that every ready list behaves
as a FIFO, and that every source request is held until accepted. For the
write acceptance they check that at most one write is accepted per cycle,
only from a requesting source with queue room and a free ID, and always when
one could be. For the RAMs they check that none is read and written at one
address in the same cycle, that W reads only slots of IDs in use, and that the
second ID of every ready list, from flops or from the link RAM, is the one
the list model holds.

The testbench ``tb_mem`` drives all seven sources with random requests (each
source keeps one access per line in flight) into six AXI memory models with
random ready on AR, AW and W, random latency, out-of-order R and B and
injected SLVERR and DECERR. The scoreboard matches every access at the memory
by port and address, checks the W data and strobes, and checks that every
answer reaches its source with its tag, response and data.

=================  ============================================================
Test               What it checks
=================  ============================================================
random             all sources to all ports, backpressure, errors, 20,000 cycles
fairness           seven backlogged sources share one port, a light source
                   waits at most 24 cycles beside a heavy one
answer_fairness    answers held at six ports reach one source in turn, reads
                   and writes alternate
saturate           one AR per cycle, one AW and W per cycle, both at once
id_exhaust         all 128 IDs of a channel outstanding at 300 to 400 cycles
reset              six resets in mid-traffic, requests in the first cycle after
write_fill         every source writes to every port with W ready 4 to 8% and
                   W after AW on odd ports until every port has held at least
                   12 writes short of memory (at least 6,000 cycles, at most
                   30,000), then 60% writes with W ready 5 to 20%, every W
                   beat is checked at the memory model against its source's
                   data
=================  ============================================================

Synthesis at the reduced size (``make pnr PNR_TARGET=synth
PNR_UNITS=akm_mem_ports_pnr`` at commit 6a5dead) gives 135,005 standard
cells, of which 17,867 are flip-flops, and 300 macros, against a budget of
150,000 cells. The worst setup slack before placement is 101.46 ps at the
slow corner and 454.74 ps at the fast corner, and the worst paths are
described in the layout document. Before the write data moved into the RAM
the unit held 787,738 cells, 115,743 of them flip-flops, mostly in write
queue entries of 623 bits each.

Results from ``make test SUITE=dv/unit/mem`` (60-cycle memory, 4,000 cycles
each, after a 500-cycle warm-up). The specification allows one AR, one AW
and one W per cycle per port.

=================================================  ==========================
Measurement                                        Result
=================================================  ==========================
Reads issued on port 0, seven reading sources      4,000 in 4,000 cycles
Writes issued on port 5, seven writing sources     4,000 in 4,000 cycles
Reads and writes issued on port 2 together         4,000 each in 4,000 cycles
Reads per source, seven backlogged sources         1,000 each of 7,000
=================================================  ==========================
