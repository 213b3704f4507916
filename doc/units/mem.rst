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
A request is accepted when the queue it belongs to has room, so a source
whose backlog fills one port's queue can still send to the other ports, and
it never sits in front of another source. Reads and writes are queued apart
because they leave on different AXI channels.

Each port has a read arbiter and a write arbiter, round-robin over the seven
sources. The read arbiter issues one read per cycle when a read ID is free
and the two-entry AR output FIFO has room. The write arbiter issues one write
per cycle when a write ID is free and both the AW and the W output FIFO have
room. AW and W are pushed in the same cycle, so W beats leave in AW order, and
a W beat may be sent before its AW is accepted. A request accepted in cycle
0 can raise ARVALID or AWVALID in cycle 2. Every access is one 64-byte beat
(AxLEN 0, AxSIZE 6, INCR).

IDs
---

Read IDs have bit 7 clear and write IDs have it set, so IDs are unique among
all accesses of a port. Each channel has 128 IDs in a pool. After reset the
pool hands out IDs 0 to 127 from a counter and afterwards takes returned IDs
from a FIFO, so no clearing sweep is needed. An ID is taken at issue and
returned when its answer is handed to the source. It remembers its source in
flops and its tag in a small 1R1W RAM. With one access per cycle, 128 IDs
cover about 120 cycles of memory latency before issue stalls.

Answer path
-----------

RREADY and BREADY are high whenever ``rst_n`` is high. R and B are
registered on arrival. R data and RRESP go into the data RAM slot owned by
the ID (128 x 514 bits), which was reserved at issue, and BRESP goes into a
per-ID flop. The ID is then appended to the ready list of its source. The
ready lists are linked lists threaded through a next-ID array, so all seven
lists of a channel fit in 128 entries.

Every cycle each port offers one read answer and one write answer, each to
one source chosen round-robin among the sources with answers waiting. Each
source picks round-robin among the ports offering it a read and among those
offering a write, then takes the read or the write winner in turn when both
are there. An accepted offer pops the ready list, frees the ID and reads the
data RAM and tag RAM. The answer reaches ``src[s].rsp`` two cycles after the
accept. A source therefore gets at most one answer per cycle, and a port can
return a read and a write in the same cycle. Answers come back in whatever
order the memory gave them. SLVERR and DECERR are passed on in ``rsp.resp``.
Write answers carry ``rsp.write`` = 1 and zero data.

Each source has its own 524-bit answer register, written in a generate loop
rather than as one array. Yosys takes an array of seven such words as a
memory of 4,192 bits, and the layout flow refuses memories over 4,096 bits.

Sizes
-----

=================================  ============================================
Structure                          Size
=================================  ============================================
Request queues                     7 sources x 6 ports x (read, write), 2 each
AR, AW and W output FIFOs          2 entries each, per port
IDs                                128 read and 128 write per port
Read data RAM                      128 x 514 bits per port (``akm_ram_1r1w``)
Tag RAMs                           2 x 128 x 9 bits per port
Ready lists                        7 per channel per port, 128 links
Answer registers                   7 x 524 bits, flops
=================================  ============================================

Decisions
---------

The specification leaves these choices to the unit:

* Reads and writes of one source to one port are not ordered with respect
  to each other, because every unit keeps at most one access per memory line
  in flight.
* AR, AW and W VALID and RREADY and BREADY are gated with ``rst_n``, so no
  transfer completes on the clock edge that starts a reset.
* A request whose ``port`` field is 6 or 7 is never accepted and the bound
  checker flags it.
* A reset drops all accesses in flight. The memory controllers must be reset
  with the block, because an R or B for an ID issued before the reset would
  be routed to the wrong source. The checker flags such an answer.

Checks and tests
----------------

Bound checkers (``akm_mem_port_chk``, ``akm_mem_ports_chk``,
``akm_mem_id_pool_chk``, ``akm_mem_ready_lists_chk``) check AXI handshake
stability, single-beat format, AR, AW and W in issue order, ID uniqueness,
that every R and B matches an outstanding ID whose slot is free, that every
ready list behaves as a FIFO, and that every source request is held until
accepted.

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
=================  ============================================================

Synthesis at the reduced size (``make pnr PNR_TARGET=synth
PNR_UNITS=akm_mem_ports_pnr``) gives 787,738 standard cells, of which
115,743 are flip-flops, and 108 fakeregfile_64x64 macros (the six read data
RAMs). The worst setup slack before placement is 38.33 ps at the slow corner
and 656.32 ps at the fast corner. The worst path runs from a read ready list
count through the answer matching to the read tag RAM of port 4. Most of the
flops are the per-source request queues, whose write entries hold 623 bits
each (7 sources x 6 ports x 2 entries), so the unit is far above the size at
which full layout runs are kept.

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
