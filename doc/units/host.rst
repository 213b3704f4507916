Host link agent
===============

The host agent (``akm_host_agent``) carries every message between the two
host ports and the four banks. It makes no coherence decision of its own. It
checks each message from the host against its credits and against what is
outstanding, turns host requests into line requests for the bank that owns
the line, and sends the banks' grants and snoops to the port of their line
under the host's credits. Each port has its own request buffer, grant queues,
snoop tracker and GoAck tracker, and the ports meet only at the bank channels.

All rx inputs are registered once on entry. A data beat gets a second
register, so a WRITE beat sent in the same cycle as its request is looked at
after the request.

Every link valid and credit pulse leaves a flop, and these flops clear only at
the first clock edge in reset. The agent therefore gates each of them with
``rst_n``, as the AXI ports do, so a host that samples the link while
``rst_n`` is low sees neither a message nor a credit.

Requests
--------

A request with a credit and a known opcode takes the lowest free entry of the
port's 16-entry request buffer and joins the in-order queue of its bank
(``bank_of(line)``). A WrLine or DirtyEvict also joins the write-wait queue.
Each WRITE beat is paired with the oldest write in that queue. If the lines
match, the beat's byte enables and data go into the write-data RAM at the
request's entry. A beat for another line is dropped and logged, and the write
keeps waiting for its own beat.

Each cycle one request leaves the buffer, round-robin over the banks whose
queue head is ready. A read or an evict is always ready, and a write is ready
once its data is in. The request goes through a pending stage (where its data
is read from the RAM) into a two-entry output queue for its bank, and the
buffer entry is freed as it leaves. A bank that stalls fills only its own
output queue, so the port keeps sending to the other banks. A WrLine at the
head of a bank queue does hold back later requests to that bank until its data
arrives, which the host must send without waiting.

Each bank channel takes the output queues of both ports round-robin. Once a
request is offered to a stalled bank the choice is held, so the payload does
not change while ``valid`` is high without ``ready``. The request goes out as
an ``akm_line_req_t`` with ``src`` = SRC_HOST, ``tag`` zero, the tenant of the
host request, and for writes the ``be`` and ``data`` of the beat. A DirtyEvict
passes its beat's byte enables as they came (the host sends a full line).

Credits
-------

The agent counts the credits it has given and not yet seen used. A request
credit goes out when the buffer and the answer space both have room for every
credit the host holds plus the new one. A write-data credit goes out when the
write-data RAM has room in the same sense. Both need ``traffic_enable``, and
at most one pulse per channel leaves per cycle, so after ``traffic_enable``
rises the 16 initial credits of each channel take 16 cycles.

The host may use a credit from the cycle after it sees the pulse. A message
sent earlier (for example in the same cycle as the pulse) counts as sent
without a credit. The check leaves out the pulses that the host cannot have
used yet, so such a message is caught at once and not charged to a later
credit.

The tx credits from the host are counted in 6-bit counters. A pulse that would
take a counter past 63 is dropped and logged with line zero.

Grants
------

When a request is accepted it reserves one answer slot of its port. The slot
is freed when the answer leaves on ``hl_tx_rsp``. Each bank has a grant queue
per port with room for every slot, so a bank grant is taken in the cycle it is
offered and ``grant_ready`` stays high out of reset. The queues are 1R1W RAMs
whose read register is the head, and the head is refilled in the cycle it
leaves.

Each port sends one grant per cycle, round-robin over the banks. A GO_S or GO_E
needs a tx_rsp credit, a tx_dat credit and a free GoAck tracker entry, and
leaves on both channels in the same cycle. Cmp and GO_ERR need only a tx_rsp
credit, so a Cmp from another bank does not wait behind a GO that is short of
a data credit.

The GoAck tracker holds the line of every GO waiting for its GoAck. A GoAck
that matches marks the entry and joins the port's GoAck queue, and the entry
is freed once the GoAck has been handed to ``bank[bank_of(line)]``. A tracker
that is full holds back GOs only. GO_ERR expects no GoAck.

Snoops
------

Each bank's snoops enter a two-entry queue. The head goes to port
``host_port_of(line)`` and leaves when that port has a tx_snp credit and a free
snoop tracker entry, round-robin over the banks. A head waiting for one port
holds back that bank's snoops to the other port as well.

The tracker entry takes the answer (RspI or RspS with ``dirty``) and, after a
dirty answer, the SNOOP data beat. The two travel on different channels, so
they are accepted in either order, including the same cycle. The data goes
into the tracker's data RAM. An entry is finished by a clean answer, or by a
dirty answer together with its data. Finished entries queue for delivery, and
the entry is freed when ``snoop_done`` (``state_shared`` = RspS, ``dirty``,
``data``) has been handed to the bank. Answers and data need no credit because
the entry was reserved when the snoop went out.

A snoop waits for a tracker entry when 16 snoops of its port are outstanding,
even if the host has tx_snp credits left. The host returns a snoop credit
before its answer reaches us, so no tracker size could rule this out. It
cannot deadlock, because the host answers every snoop without waiting.

Delivery to the banks
---------------------

``goack_valid`` and ``snoop_done_valid`` are never refused, but both ports can
have one for the same bank in one cycle. Each port offers the head of its
queue, and when both heads name the same bank the favoured port goes and the
favour swaps. The other port keeps its head for the next cycle. Its queue can
hold every tracker entry, so nothing from the host is lost while it waits.

Unexpected messages
-------------------

Every message below is dropped and reported as FLT_HOST_UNEXPECTED from
FSRC_HOST. The tenant is given only for requests and is zero otherwise.

.. list-table::
   :header-rows: 1

   * - Message
     - Case
     - Effect
   * - request
     - no credit, or an opcode above 4
     - dropped, a used credit is returned
   * - WRITE data
     - no credit, no write waiting, or a line other than the oldest waiting
       write
     - dropped, a used credit is returned
   * - GoAck
     - no GO of that line waiting on this port
     - dropped
   * - RspI or RspS
     - no snoop of that line waiting for an answer on this port
     - dropped
   * - RspS
     - answer to BISnpInv
     - reported, and delivered to the bank as given
   * - SNOOP data
     - no snoop of that line on this port, or its data already in
     - dropped
   * - SNOOP data and a clean answer
     - data before or with a clean answer
     - data dropped and reported, the snoop finishes as clean
   * - response
     - opcode 3
     - dropped
   * - tx credit
     - counter already at 63
     - dropped, reported with line zero

Note that SNOOP data that arrives before its dirty answer is normal and is
kept, because dropping it would lose the host's modified line.

Faults
------

The ports can raise up to eight reports in one cycle (request, response, data
and credit groups on each port). They go into a four-entry queue that sends one
report per cycle to control. When the queue is full the newest reports of the
cycle are dropped. Control counts overflow only in its own queue, so these
drops are not seen in FAULT_OVERFLOW.

Sizes
-----

=================================  ==========================================
Structure                          Size
=================================  ==========================================
Request buffer                     HOST_REQ_CREDITS (16) entries per port
Write-data RAM                     16 x 576 bits per port, 1R1W
Bank queues, write-wait queue      16 entries of 4 bits each, per port
Output queues                      2 requests per bank and port
Answer slots                       32 per port
Grant queues                       32 + 1 grants of 546 bits, 1R1W, per bank
                                   and port
GoAck tracker                      16 lines per port
Snoop input queues                 2 snoops per bank
Snoop tracker                      16 entries per port, data RAM 16 x 512
                                   bits, 1R1W
tx credit counters                 6 bits (at most 63 credits)
Fault queue                        4 reports
=================================  ==========================================

With 32 answer slots a port has at most 32 requests between acceptance and
answer, which limits host read bandwidth when grants take long.

Checks and tests
----------------

The bound checkers assert handshake stability on every bank channel and grant
queue, that a grant is never offered while ``grant_ready`` is low, a quiet
link at every edge in reset and quiet bank outputs from the second, no rx
credit before ``traffic_enable``, that a message sent without a credit is
reported, that no tx message leaves without a host credit, that GO and its
data leave together, the credit and occupancy bounds of the request buffer,
that no internal queue refuses a push, and at most one outstanding snoop and
one waiting GO per line and port.

``dv/unit/host`` drives the link with a host model and stands in for the banks
with models that answer requests after random delays, send random snoops and
check GoAcks and snoop results. Expected values come from the models.

=================  ===========================================================
Test               What it covers
=================  ===========================================================
``smoke``          light random traffic on both ports
``random``         heavy random traffic with bank backpressure
``starve``         windows without tx_rsp, tx_dat or tx_snp credits and with
                   stalled banks, so rx credits run out
``tight``          two host credits per tx channel and fast answers
``unexpected``     every case of the table above, two ports in one cycle, a
                   duplicate GoAck, requests past the last credit
``first_cycle``    a snoop in the first cycle of ``traffic_enable`` and
                   requests with the first credits
``reset``          four resets in mid-traffic, then traffic again
``reset_link``     twenty resets that fall between two edges while a port
                   sends a GO, a Cmp or a snoop or gives a request or
                   write-data credit, with the link checked right after the
                   fall and at every edge in reset
=================  ===========================================================
