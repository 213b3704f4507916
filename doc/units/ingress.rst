Device ingress port
===================

Each of the four device ports is an AXI4 slave with 512-bit data. The port
turns every beat of a burst into one line request toward the crossbar and
returns the banks' answers on R and B in AXI order. An address and a burst
arrive on AR or AW, wait in a two-entry queue, and then enter a burst
sequencer that produces one beat address per cycle. Reads and writes share
one request register toward the crossbar and take turns when both have a
beat ready, so the port sends at most one line request per cycle.

Address sequencing
------------------

The sequencer keeps the page number fixed and steps only the 12-bit page
offset, because a burst never crosses 4 KiB. FIXED bursts repeat the start
address, INCR bursts step from the size-aligned address, and WRAP bursts wrap
inside a container of ``(AxLEN + 1) << AxSIZE`` bytes. The byte lanes of a
beat run from its address up to the end of its size-aligned window, so an
unaligned first beat (for example 4-byte size at offset 5) covers bytes 5 to
7. A write request carries ``WSTRB`` ANDed with these lanes in ``be``. A read
request carries zero ``be`` and ``data``, because the bank returns the whole
line.

Narrow bursts make one request per beat even when several beats fall in one
line. A 16-beat INCR burst of 4 bytes therefore sends 16 requests to the same
line, and the bank applies them in order because they travel through one
crossbar queue.

Read reorder buffer
-------------------

A read beat reserves a slot before its request is sent. The slot is taken in
the reorder array of the bank that owns the line, and the request ``tag`` is
the slot number inside that array. Each bank writes its returns for this port
straight into its own 1R1W array, so all four banks can return to one port in
the same cycle and no return is ever refused.

Slots of one AXI ID form a linked list in request order. The port keeps a
busy bit and a tail pointer per ID, and every slot keeps its ID, a next
pointer and head, tail, arrived and error flags. Only list heads can leave,
and a round-robin pick over the heads whose data has arrived chooses the next
beat. Since each ID has at most one head, the pick is fair over IDs, and
different IDs pass each other freely. The picked beat goes through three
stages: the pick register, the array read, and a three-entry output queue
that drives R. The pick stalls only when the output queue and the two stages
in front of it would overflow, so R carries one beat per cycle while RREADY
stays high, including back-to-back beats from different arrays. RLAST is
stored per slot when the beat is reserved.

A beat returned by its bank in cycle t can appear on R in cycle t + 4 at the
earliest (flag update, pick, array read, output queue). A read beat whose
bank array is full waits in the sequencer, and the beats behind it on this
port wait too.

Write tracking
--------------

A write burst takes one write slot when it leaves the AW queue, and all its
beats carry that slot as ``tag``. The slot counts the beats its banks have
not yet acknowledged (up to four acknowledgements per cycle) and keeps the
worst response. W beats are accepted only for the burst in the write
sequencer, so W never runs ahead of its AW. The beat count comes from AWLEN,
and WLAST is only checked by the bound checker. Write slots of one ID are
linked in AW order like read slots, and a finished list head is picked
round-robin into a two-entry B queue.

Errors and special cases
------------------------

An address at or above 2^38 gives a decode error. Such a burst still takes
its reorder or write slots, so it stays in order with the other bursts of its
ID, but it sends no line request. Its read beats are marked as arrived at
once and leave with RRESP DECERR and zero data. Its W beats are accepted one
per cycle and dropped, and its B carries DECERR. One FLT_DECERR fault per
burst is raised with the tenant and ``addr[37:6]``. When the read and write
sequencers both have a fault waiting, they take turns on the fault port, and
a second decode error burst on the same side waits until the first fault has
left.

A bank return with ``err`` set gives SLVERR on that read beat, or SLVERR on
the B of the write burst. Exclusive accesses are served as normal ones and
answered OKAY. AxCACHE, AxPROT and AxQOS are ignored. An AxSIZE above 64
bytes is treated as 64 bytes, and the bound checker flags illegal bursts.

Reset and enable
----------------

Every control flop is reset synchronously. AWREADY, ARREADY and WREADY are
low while ``rst_n`` is low and while ``traffic_enable`` is low, and RVALID and
BVALID are gated with ``rst_n`` so that they are low from the first cycle of
reset. An address presented before ``traffic_enable`` rises is taken in the
first cycle it is high.

Token buckets
-------------

The per-tenant token buckets sit in ``akm_ingress_regulator``, one block
shared by the four ports between their request registers and the crossbar.
Each tenant has one bucket, whichever port it uses. A line request that
reaches the request register asks its tenant's bucket for one token, and it
stays in the register until it gets one. While it waits, the port sends
nothing else, but the other ports are not held up unless they ask the same
tenant for tokens the bucket does not have. Decode-error beats never reach
the register and take no token. A tenant whose INGRESS_RATE is zero is not
regulated, and its requests pass in the cycle they arrive.

A granted request keeps its token and stays valid toward the crossbar until
the crossbar takes it, so the crossbar sees the usual handshake. The grant
is combinational from registered state (the bucket, the request register and
the port's token flag), and it gates ``valid`` toward the crossbar and
``ready`` back to the port.

Several ports can ask for one tenant in the same cycle. They are ranked from
the tenant's round-robin pointer, and rank ``r`` is granted when the bucket
holds ``r + 1`` whole tokens, so up to four grants per tenant per cycle are
possible. When some are refused, the pointer moves to the first refused
port, which goes first next time.

The bucket level is kept in 256ths of a token, 24 bits, so RATE is simply
added once per cycle and a tenant gains exactly RATE tokens every 256
cycles. To keep the arithmetic to one 24-bit add per cycle, the grants of a
cycle are subtracted in the next one. Until then they are counted in a
pending field, and the grant decision compares the level's whole tokens
with the pending count plus 1 to 4, which only needs a 4-bit compare. The
update is

``level = min(level - 256 * pending + RATE, 256 * max(DEPTH, 64))``

with ``pending`` then set to this cycle's grants. Tokens taken in a cycle
therefore leave after that cycle's refill has been capped, which never lets
a tenant take more than an ideal bucket would. The testbench checks exactly
this against its own model of the bucket described in the register
specification.

The block keeps copies of INGRESS_RATE and INGRESS_DEPTH and loads them on
reset and on the tenant's refill strobe (``cfg.ingress_rate[t].refill``),
which control raises for one cycle after every write of either register,
also a write of the value already held. The load fills the bucket, so the
refill lands at the end of the strobe cycle. The strobe cycle's grants were
made from the old level under the old copies, and they become the pending
count of the full bucket, so they are still charged. A tenant that was not
regulated before the write is charged nothing for that cycle, because its
grants are never counted.

Sizes
-----

=============================  ==========================================
Structure                      Size
=============================  ==========================================
AR and AW queues               2 entries each
Reorder arrays                 4 arrays of ROB_SLOTS (32) x 512 bits
Read slot state                128 slots, 64 per-ID list ends
Write slots                    WR_SLOTS (32), 9-bit beat counts
R output queue                 3 entries
B output queue                 2 entries
Token buckets                  16 tenants x 24-bit level, 3-bit pending
=============================  ==========================================

Checks
------

The bound checkers assert handshake stability on AW, W, AR, R, B and the
request channel, quiet outputs in reset and before ``traffic_enable``, legal
bursts from the master, W only after its AW, that no reorder or write slot is
reserved twice, that bank returns land only in waiting slots, that an array
is never read and written at one slot in the same cycle, and that R beats and
B responses leave in request order per ID.

The write tracker's checker lists every burst under its ID from AW to B and
asserts that a B goes only to the oldest burst of its ID, only after the last
line of that burst was acknowledged by its bank, and with the worst response
of its lines. A finished burst must get its B within WR_SLOTS + 2 cycles with
BREADY high, because the round-robin pick serves at most 31 other finished
heads before it and the B queue holds two. Completions are matched to bursts
by slot and ID, never by a short burst number. A burst held up by a slow bank
acknowledgement can outlive hundreds of later bursts of other IDs on its port
(over 700 in the write stream test below), so an 8-bit number would wrap and
mark the slow burst done early. That is what made the checker fire falsely
under a full-rate write stream.

The regulator's checker asserts that a tenant's grants never exceed the
whole tokens left after the previous cycle's grants, that a bucket never
holds more than its depth, that unregulated tenants are never charged or
held, and that a granted request stays valid until the crossbar takes it.

Token bucket tests
------------------

The regulator has its own testbench in ``dv/unit/ingress/regulator``. Four
sources hold their requests the way the port's request register does, a
crossbar stand-in takes them with random ready, and a reference bucket per
tenant follows the register specification: it gains RATE 256ths of a token
every cycle up to ``max(DEPTH, 64)``, starts full after reset, and refills in
the cycle that shows a refill strobe, taking that cycle's admissions of a
tenant that was regulated from the full bucket. Every change of a rate or
depth in the testbench comes with a strobe, as it does from control. Every cycle in which a request first
shows valid toward the crossbar takes one token from its tenant's reference
bucket, and the test fails if the bucket did not hold it. Unregulated
tenants must pass in the cycle they arrive.

=====================  ======================================================
Test                   What it checks
=====================  ======================================================
rate                   three regulated tenants that always ask, one on two
                       ports, get between 99% of RATE and the bucket formula
                       over 25,600 cycles
rate_backpressure      the same with the crossbar ready 60% of cycles
depth                  a full bucket of depth 300 gives 300 lines at once to
                       three ports, and a depth of 10 gives 64
unregulated            rate-0 tenants on three ports pass every request at
                       once beside a regulated tenant
isolation              tenants on ports 1 to 3 move at least 97% as many
                       lines when port 0's tenant is throttled as when it is
                       free
shared                 one tenant on all four ports gets its rate in total and
                       each port 22% to 28% of it
refill_same            a tenant that drained its bucket of 200 gets no lines
                       from a write of another tenant, and 200 lines at once
                       from a write of its own unchanged rate and depth
random                 random tenants per request, rates, depths, demand and
                       ready, with the configuration rewritten 10 times
reset_midtraffic       five resets under random traffic, with requests in the
                       first cycle after each
=====================  ======================================================

Write stream tests
------------------

The testbench in ``dv/unit/ingress/wstream`` runs the four ports against the
regulator, the crossbar and the bank models for 40,000 cycles with 85% writes,
all single-beat full-line bursts on random IDs. Most pages belong to tenant 9,
whose bucket is set to INGRESS_RATE 256 and depth 64, so the bucket often
holds requests back. A delay stage between the banks and the ports holds 1% or
2% of write acknowledgements for 800 to 1,600 cycles, so some bursts stay open
while hundreds of others finish around them. The testbench
follows every burst from AW through its line requests and bank
acknowledgements using only the port pins and the bank returns, and fails a B
that arrives before the last acknowledgement of the oldest burst of its ID.
The masters check data, response and per-ID order as in the main testbench.

=====================  ======================================================
Test                   What it checks
=====================  ======================================================
write_stream           64 IDs, 2% slow acknowledgements, and some burst stays
                       open across at least 300 later bursts of its port
write_stream_few_ids   8 IDs and 1% slow acknowledgements, so a slow burst's
                       followers take every write slot and AW backs up
=====================  ======================================================
