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
that holds while the bank stalls, so the bank sees a registered request that
never changes under backpressure. The arbiter pointer moves only when the
register is loaded. Each bank therefore takes one request per cycle, and a
request reaches the bank two cycles after the port register offers it.

Requests from one port to one bank keep their order, and so do requests on
one host or probe channel. Requests from different sources to one bank are
ordered by the arbiter, and requests to different banks are not ordered.

=============================  ==========================================
Structure                      Size
=============================  ==========================================
Port queues                    16 (4 ports x 4 banks), 4 entries each
Host and probe queues          2 per bank, 2 entries each
Output registers               1 per bank
=============================  ==========================================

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

The bound checker asserts handshake stability on every channel, that port
requests carry their own port as source, that host requests sit on their own
bank's channel, and that every line request leaves on the bank its line maps
to. Way probes name a set and way rather than a line and are exempt from the
last rule.
