Request crossbar
================

The crossbar moves line requests from the four device ports, the host agent
and the probe source into the four banks. Every (port, bank) pair has its own
queue of XBAR_QUEUE_DEPTH (4) entries. A port request is steered by
``bank_of(line)`` into one of its four queues, and the port stalls only when
the queue for the bank of its next request is full, so a busy bank does not
hold up the port's traffic to other banks. The host agent and the probe
source already present one channel per bank, and each of those channels
gets a two-entry queue.

Each bank has a round-robin arbiter over its six queues, in source order
(ports 0 to 3, host, probe). The winner is loaded into an output register
that holds while the bank stalls, so the bank sees a request that never
changes under backpressure. The arbiter pointer moves only when the register
is loaded. Each bank therefore takes one request per cycle, and a request
reaches the bank two cycles after the port register offers it.

Each bank also sends a hold bit per tenant (``akm_bank_hold_if``). A port
queue whose head request belongs to a held tenant takes no part in that
bank's arbitration and does not ask for its port's write buffer, so it stops
only itself. The other port queues of the bank, and the host and probe
queues, which are never held, go on as before. A request already in the
output register is offered to the bank whatever the hold, and the bank takes
it like any other. The hold is registered in the bank and drops once the
tenant's waiting requests get their MSHRs (see the bank's tenant hold).

The same interface carries ``probe_only``, which the bank sets while its
replay queue has room for probes alone. The arbiter then loads only the
probe queue. Requests parked under a bias flip keep their replay entries until
the flip's wake, and the wake needs the flip's probes, so a request in the
output register that the bank cannot take would stop the flip for good. The
bank sets the bit early enough that a request loaded before the bit arrives
still finds room.

Requests from one port to one bank keep their order, and so do requests on
one host or probe channel. Requests from different sources to one bank are
ordered by the arbiter, and requests to different banks are not ordered.

Write data
----------

Only the header of a port request (op, source, line, tenant, tag) goes into
the (port, bank) queues. A write's ``be`` and ``data`` are written once, when
the request enters its queue, into a write buffer of the port, and the queue
entry carries the slot number. The buffer is a 1R1W RAM
(``akm_ram_1r1w``) with one slot per queue entry of the port (16), so a
port never waits for a slot while the queue of its next request has room.
Reads carry no data, and the bank gets zero ``be`` and ``data`` with them,
as the port sent.

A port's buffer has one read port, so only one bank per cycle can take a
write from that port. Before the bank arbiters run, each port picks
round-robin among the banks that are ready to load and have a write from it
at the head of their queue, and a write takes part in its bank's arbitration
only if its port picked that bank. When the bank's arbiter grants the write,
the slot is read in the same cycle and freed.

The buffer output appears in the cycle after the read, which is the cycle
the output register presents the request, and the bank takes the data from
the buffer output. A port's next read can change that output one cycle
later, so a bank that does not take the write at once gets a copy of the
data in its output register at the end of that first cycle and presents the
copy from then on. Host requests keep their data in their own queue entry
and load it into the output register directly. Probe requests carry no data,
their queues hold only the header, and the bound checker flags a probe or a
port read that arrives with nonzero ``be`` or ``data``.

Sizes
-----

=============================  ==========================================
Structure                      Size
=============================  ==========================================
Port queues                    16 (4 ports x 4 banks), 4 headers each
Port write buffers             4, 16 slots x 576 bits (``be`` and ``data``)
Host queues                    1 per bank, 2 whole requests each
Probe queues                   1 per bank, 2 headers each
Output registers               1 per bank, header and 576 data bits
=============================  ==========================================

Results
-------

With all-hit bank models that take one request per cycle and answer after a
fixed four cycles, four ports of uniform random single-beat and burst reads
deliver the following on R.

=====================================  ========  ================
Measurement                            Target    Result
=====================================  ========  ================
Lines per cycle over 20,000 cycles     3.6       3.86
=====================================  ========  ================

The figure comes from the ``xbar_throughput`` test in ``dv/unit/ingress``
(seed 13), which fails below the target.

Synthesis at the reduced size (``make pnr PNR_TARGET=synth
PNR_UNITS=akm_req_xbar_pnr``) gives these figures. The earlier design held
every request, with its 576 data bits, in flops in every queue and output
register. Flip-flops are counted from the cell list of the synthesis report.

=============================  ==============  ==============
Figure                         Earlier design  This design
=============================  ==============  ==============
Standard cells                 275,128         76,501
Flip-flops                     52,700          11,632
Macros (fakeregfile_64x64)     0               36
=============================  ==============  ==============

At commit 6a5dead this design meets setup before placement with 387.54 ps to
spare at the slow corner and 659.20 ps at the fast corner. The worst path
starts at a bank's tenant hold input (``bank_tenant_hold[29]``) and runs
through 16 cells of the crossbar into its free-slot vector
(``slot_free[19]``), and one gate on it drives 11 loads (308 ps). The
crossbar is still above the 40,000 cells to which full layout runs are kept.
Most of the remaining flops are the host queues, which keep 576 data bits
for every host request (4,608 flops), and the output registers.

Checks
------

The bound checker asserts handshake stability on every channel, that port
requests carry their own port as source and only device read and write ops,
that port reads and probes carry no data, that host requests sit on their
own bank's channel, and that every line request leaves on the bank its line
maps to. Way probes name a set and way rather than a line and are exempt
from the last rule. For the write buffers it asserts that a pushed write
always finds a free slot, that only slots in use are read, and that at most
one bank takes a write from one port per cycle. It also asserts that no
bank takes a port head whose tenant that bank holds, and that only probes are
loaded while the bank sets ``probe_only``. In the ``xbar_hold`` test
of ``dv/unit/ingress`` the bank models flip random hold bits under random
read and write traffic, and each model fails the test if it takes a port
request of a tenant it held in the cycle the request was picked (a request
taken right after a cycle with ``ready`` high was picked in that cycle). The
test also fails if fewer than 1,000 requests were taken with a hold up. The
bank models of ``dv/unit/ingress`` never set ``probe_only``, so the rule is
exercised only in the bank testbench and at the top level.
