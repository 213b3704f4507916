Akimiski-TMC interface specification
####################################

Akimiski-TMC is the home agent and device cache for a 256 GiB flat range of
coherent device memory. Four accelerator ports and a two-port host link reach
four cache banks, and below the banks every 4 KiB page lives either at its DDR5
home or in an HBM frame. This document says what is seen at the block's ports
and registers, fully enough to write a testbench from it. Wherever two requests
can meet on one address or resource, it gives the outcome, or says that the
order is free.

The whole block is specified here, including the tiering units. The README's
known-issues list says which parts are not built yet.

Clock and reset
===============

The block has one clock, ``clk``, at 480 MHz, and one synchronous active-low
reset, ``rst_n``. There is one clock domain, so a reset of that domain is a
reset of the whole block.

Reset clears all on-chip state: cache tags and data, snoop filter, MSHRs,
write-back buffers, remap cache, credits, the fault queue, registers and
counters. It leaves memory contents alone, so the remap table and frame table
in HBM stay valid. Dirty lines held in the banks are lost, which is why
software flushes the range before a planned reset.

``rst_n`` is the ARESETn of every AXI port, so the HBM and DDR5 controllers and
the accelerator masters are reset with the block, and accesses outstanding at
reset are abandoned. While ``rst_n`` is low, no AXI ``READY`` or ``VALID`` is
high on any port, no host-link message is sent and no credit is given. After
``rst_n`` rises, each bank clears its tag and snoop-filter arrays, one set per
cycle. This takes about 1,030 cycles in the full build, and the hotness tracker
clears its table in 512 cycles alongside. When every bank and the tracker are
done, ``hl_link_up`` rises on both host ports.

The host answers by resetting its own credit counters for the link, making sure
it holds no line of the range, and raising ``hl_host_ready``. A host that still
holds lines drops them; their data is lost to the block, because the snoop
filter that tracked them was cleared. A planned reset is therefore preceded by
the host writing back its dirty lines and software flushing the banks.

Traffic is enabled once every bank has finished and ``hl_host_ready`` has been
seen high on both ports since reset (``STATUS.TRAFFIC_ENABLE``). Until then
every ``AWREADY``, ``ARREADY`` and ``WREADY`` stays low and the host receives
no credit. An access presented in the first cycle of traffic enable is
accepted in that cycle.

Ports
=====

All port groups are flat packed arrays whose first dimension is the port
index.

.. list-table:: Clock, reset, APB and interrupt
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB3 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address
   * - ``apb_pwdata`` / ``apb_prdata``
     - in / out
     - 32
     - write and read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - always ready; error for an unmapped address or a refused write
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of enabled interrupt status bits

.. list-table:: Device AXI4 slave ports (``s_axi_*``, four ports)
   :header-rows: 1

   * - Signals
     - Width
     - Notes
   * - ``awid``, ``arid``, ``bid``, ``rid``
     - 6
     -
   * - ``awaddr``, ``araddr``
     - 40
     - byte address; 2^38 and above is outside the range
   * - ``awlen``, ``arlen``
     - 8
     - up to 256 beats
   * - ``awsize``, ``arsize``
     - 3
     - 1 to 64 bytes per beat
   * - ``awburst``, ``arburst``
     - 2
     - FIXED, INCR or WRAP
   * - ``awlock``, ``arlock``
     - 1
     - exclusive access, served as a normal access
   * - ``awcache``, ``arcache``, ``awprot``, ``arprot``, ``awqos``, ``arqos``
     - 4, 3, 4
     - ignored
   * - ``awuser``, ``aruser``
     - 4
     - tenant
   * - ``wdata``, ``rdata``
     - 512
     -
   * - ``wstrb``
     - 64
     -
   * - ``wlast``, ``rlast``
     - 1
     -
   * - ``bresp``, ``rresp``
     - 2
     - OKAY, SLVERR or DECERR
   * - ``*valid``, ``*ready``
     - 1
     - one per channel

.. list-table:: Host link ports (``hl_*``, two ports)
   :header-rows: 1

   * - Signals
     - Dir
     - Meaning
   * - ``hl_link_up``
     - out
     - the block has finished its post-reset clear
   * - ``hl_host_ready``
     - in
     - the host has reset its credits and holds no line of the range
   * - ``hl_rx_req_valid``, ``_opcode`` (3), ``_line`` (32), ``_tenant`` (4)
     - in
     - host request channel
   * - ``hl_rx_req_credit``
     - out
     - one request credit per pulse
   * - ``hl_rx_rsp_valid``, ``_opcode`` (2), ``_dirty``, ``_line`` (32)
     - in
     - host response channel
   * - ``hl_rx_dat_valid``, ``_kind``, ``_line`` (32), ``_be`` (64), ``_data`` (512)
     - in
     - host data channel
   * - ``hl_rx_dat_credit``
     - out
     - one write-data credit per pulse
   * - ``hl_tx_rsp_valid``, ``_opcode`` (2), ``_line`` (32)
     - out
     - response channel to the host
   * - ``hl_tx_dat_valid``, ``_line`` (32), ``_data`` (512)
     - out
     - data channel to the host
   * - ``hl_tx_snp_valid``, ``_opcode`` (1), ``_line`` (32)
     - out
     - snoop channel to the host
   * - ``hl_tx_rsp_credit``, ``hl_tx_dat_credit``, ``hl_tx_snp_credit``
     - in
     - one credit per pulse for each channel to the host

.. list-table:: Memory AXI4 master ports (``hbm_axi_*`` four ports, ``ddr_axi_*`` two ports)
   :header-rows: 1

   * - Signals
     - Width
     - Notes
   * - ``awid``, ``arid``, ``bid``, ``rid``
     - 8
     - unique among the port's outstanding accesses
   * - ``awaddr``, ``araddr``
     - 38
     - byte address in that memory, line aligned
   * - ``awlen``, ``arlen``, ``awsize``, ``arsize``, ``awburst``, ``arburst``
     - 8, 3, 2
     - always 0, 6 and INCR
   * - ``wdata``, ``rdata``, ``wstrb``
     - 512, 64
     - ``wstrb`` is all ones except for remap-table and frame-table entry
       writes, which strobe the four bytes of each entry they write
   * - ``wlast``, ``rlast``
     - 1
     - ``wlast`` is always 1
   * - ``bresp``, ``rresp``
     - 2
     - anything but OKAY is an error
   * - ``*valid``, ``*ready``
     - 1
     - ``rready`` and ``bready`` are high whenever the block is out of reset

Address map
===========

Addresses are flat device-physical byte addresses of 38 bits. A line is 64
bytes and its line address is ``addr[37:6]``. A page is 4 KiB (64 lines) and
its page number is ``addr[37:12]``.

The block spreads lines over four banks with ``bank = line[1:0] ^ line[7:6] ^
line[13:12]``, so every bank holds 16 lines of every page. Inside a bank the
set is ``line[11:2]`` and the tag ``line[31:12]`` (the reduced layout build has
64 sets, set ``line[7:2]``). The snoop filter slice beside each bank uses the
same split. Sixteen lines with the same bank and set and different tags
therefore fill one cache set and one snoop-filter set.

Each line belongs to one host port, ``line[0] ^ line[2] ^ line[6]``. Every
message about the line travels on that port in both directions.

Memory layout
-------------

A page lives either at its DDR5 home or in one HBM frame. The DDR5 home of a
page is its own flat address, and DDR5 port ``line[0] ^ line[6] ^ line[12]``
serves it. HBM has 4M frames of 4 KiB. Line ``i`` of frame ``f`` is at HBM
byte address ``{f, i, 6'b0}`` on HBM port ``h[1:0] ^ h[7:6]``, where ``h =
{f, i}`` is the HBM line address.

Three regions in HBM belong to the block. Their bases are frame numbers held
in registers, so a region starts at byte address ``base << 12``.

.. list-table:: HBM regions
   :header-rows: 1

   * - Region
     - Size
     - Entry
   * - remap table
     - 256 MiB
     - 32 bits per page at ``4 * page``
   * - frame table
     - 16 MiB
     - 32 bits per frame at ``4 * frame``
   * - accessed bitmap
     - 512 KiB
     - one bit per frame

Entries are little-endian, so entry ``j`` of a 64-byte table line occupies
bytes ``4j`` to ``4j+3``.

.. list-table:: Remap table entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 21:0
     - frame
     - HBM frame that holds the page when ``in_hbm`` is set
   * - 22
     - in_hbm
     - the page lives in HBM
   * - 23
     - bias
     - 0 host bias, 1 device bias
   * - 27:24
     - tenant
     - tenant charged for the frame
   * - 31:28
     - reserved
     - zero

An all-zero entry means the DDR5 home with host bias, so a zeroed table is the
identity map. Software zeroes the remap table and the frame table before
traffic starts. An entry with ``in_hbm`` set whose frame lies outside the
usable frames is a fault, and an access that meets it fails as a fill error.

.. list-table:: Frame table entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 25:0
     - page
     - the page held in the frame
   * - 29:26
     - tenant
     - owner of the frame
   * - 31
     - valid
     - the frame holds a page; when clear, bits 21:0 link the free list

The usable frames are ``FRAME_FIRST`` to ``FRAME_FIRST + FRAME_COUNT - 1``.
The reset values place the remap table at frame 0, the frame table at frame
65,536, the bitmap at frame 69,632 and the usable frames from 69,760 to the
top of HBM. Tests may shrink ``FRAME_COUNT`` to a few hundred frames.

Device ports
============

Each device port is an AXI4 slave with 512-bit data. It accepts one ``AR`` and
one ``AW`` per cycle and moves one ``W`` and one ``R`` beat per cycle. The
tenant is taken from ``AWUSER`` or ``ARUSER``.

Every beat of a burst is one line access. Beat addresses follow AXI4 for
FIXED, INCR and WRAP bursts and every size from 1 to 64 bytes. The bytes
written by a beat are its ``WSTRB`` bits that fall within the beat's own byte
lanes. A read beat returns the whole 64-byte line on ``RDATA``, and the master
takes the lanes of its beat. ``W`` beats are accepted only after their ``AW``.

Order and completion
--------------------

``R`` beats of one ID come back in request order. Beats of different IDs may
interleave. ``B`` responses of one ID come back in request order, and
different IDs are independent.

A write burst gets its ``B`` once every beat has been applied at its bank. A
read that is issued after the ``B`` of a write has been received returns that
write's data or newer, whichever port or host issued the read. A read and a
write to the same bytes that overlap in time may meet in either order, and the
read returns the whole old or the whole new data of its line.

Beats of one burst to one line are applied in burst order. Requests from
different ports to one line are ordered by their arrival at the bank, which is
free.

Errors
------

.. list-table:: Device port responses
   :header-rows: 1

   * - Case
     - Response
     - Side effect
   * - address at or above 2^38
     - DECERR on every beat, ``RDATA`` zero
     - no bank access, one ``DECERR`` fault per burst
   * - exclusive access (``AxLOCK`` set)
     - OKAY
     - served as a normal access
   * - memory error on the fill of a read beat
     - SLVERR on that beat
     - ``FILL_ERR`` fault, line not installed
   * - memory error on the fill of a partial write
     - SLVERR in ``BRESP``
     - ``FILL_ERR`` fault, the beat is not applied
   * - remap walk error or bad frame on a fill
     - as a fill error
     - ``WALK_ERR`` or ``BAD_FRAME`` fault as well

A burst cannot cross 4 KiB, so it lies wholly inside or outside the range. A
write burst's ``BRESP`` is the worst response of its beats.

Host link
=========

The host link has two ports. Each carries three channels from the host
(request, response, data) and three to the host (response, data, snoop). Every
channel moves at most one message per cycle and keeps its order.

Messages
--------

.. list-table:: Host to block
   :header-rows: 1

   * - Channel
     - Message
     - Code
     - Fields and meaning
   * - request
     - RdShared
     - 0
     - read a shared copy
   * - request
     - RdOwn
     - 1
     - read an exclusive copy, also as an upgrade from S
   * - request
     - WrLine
     - 2
     - write bytes the host does not cache; data and byte enables follow
   * - request
     - DirtyEvict
     - 3
     - give back a modified line; a full data line follows
   * - request
     - CleanEvict
     - 4
     - give back a clean line
   * - response
     - RspI
     - 0
     - snoop answer, line now invalid at the host; ``dirty`` set when data follows
   * - response
     - RspS
     - 1
     - snoop answer, line kept shared; ``dirty`` set when data follows
   * - response
     - GoAck
     - 2
     - the host has installed a granted line
   * - data
     - WRITE
     - ``kind`` 0
     - data of a WrLine or DirtyEvict, in request order
   * - data
     - SNOOP
     - ``kind`` 1
     - dirty data of a snoop answer; it may arrive before or after the answer
       itself, because the two travel on different channels

.. list-table:: Block to host
   :header-rows: 1

   * - Channel
     - Message
     - Code
     - Meaning
   * - response
     - GO_S
     - 0
     - shared copy granted; the data beat goes out in the same cycle
   * - response
     - GO_E
     - 1
     - exclusive clean copy granted; the data beat goes out in the same cycle
   * - response
     - Cmp
     - 2
     - WrLine, DirtyEvict or CleanEvict complete
   * - response
     - GO_ERR
     - 3
     - the read or WrLine failed with a memory error; nothing is granted or
       written, no GoAck
   * - data
     - (read data)
     -
     - the line of a GO_S or GO_E
   * - snoop
     - BISnpInv
     - 0
     - back-invalidate: give up the line, with data if modified
   * - snoop
     - BISnpData
     - 1
     - downgrade to shared, with data if modified

Credits
-------

The block gives the host one request credit per ``hl_rx_req_credit`` pulse and
one write-data credit per ``hl_rx_dat_credit`` pulse. When traffic is enabled
it returns 16 of each per port, one pulse per cycle, and afterwards one pulse
per freed buffer entry. A request credit is held back while the request credits
the host holds and the port's unanswered requests add up to 32. Snoop answers
and their data need no credit, because the block reserves room for them when it
sends the snoop. GoAck needs no credit either, because room for it is reserved
with the GO. A message that needs a credit and arrives without one is dropped
and logged. A credit may be used from the cycle after its pulse, in both
directions.

The host gives the block ``hl_tx_rsp_credit``, ``hl_tx_dat_credit`` and
``hl_tx_snp_credit`` pulses. The block starts from zero after reset, and the
host sends its initial credits once it sees ``hl_link_up``. A GO_S or GO_E
takes one response and one data credit in the same cycle. Cmp and GO_ERR take
one response credit. Snoops travel on their own channel with their own
credits, so a snoop never waits behind responses, and a host request can
never take the room reserved for a snoop answer.

Host obligations
----------------

The host keeps at most one request in flight per line, from the request until
its Cmp or GO_ERR, or until the GoAck it sends after a GO. It sends the WRITE
data of a WrLine or DirtyEvict in the cycle of the request or later, in request
order. It answers every snoop at once and never waits on its own requests to do
so. If it holds the line modified, it answers with ``dirty`` set and sends the
data, and this includes a line whose DirtyEvict is still waiting for its Cmp.
It may drop clean lines silently.

Outcomes
--------

The snoop filter lists what the host holds, shared or exclusive. It is
conservative, because the host drops clean lines without telling the block. A
line is never E or M in a bank while the host holds it, and never exclusive at
the host while it is valid in a bank.

.. list-table:: Host requests
   :header-rows: 1

   * - Request
     - Outcome
   * - RdShared
     - A valid bank copy is downgraded to S and stays dirty in the bank. The
       host gets GO_S with the bank's data. On a bank miss the data comes from
       the write-back buffer or memory and the bank does not allocate. The
       snoop filter lists the host as shared.
   * - RdOwn
     - A dirty bank copy first moves to the write-back buffer. The bank copy
       is then invalidated and the host gets GO_E with the data. The snoop
       filter lists the host as exclusive.
   * - WrLine
     - A host copy listed in the snoop filter is back-invalidated first, and
       dirty snoop data is kept under the bytes the WrLine does not write. The
       bytes then merge into the bank copy, which becomes M, or the line is
       allocated like a device write, so a partial mask fills the rest of the
       line from memory. The host gets Cmp.
   * - DirtyEvict
     - The data is written to memory through the write-back buffer only if the
       snoop filter still lists the host as exclusive owner. The entry is
       removed and the host gets Cmp. Otherwise a snoop has already taken the
       data, and the DirtyEvict is completed with Cmp and dropped.
   * - CleanEvict
     - The entry is removed if present and the host gets Cmp.

The bank holds a line from its GO until the GoAck arrives. Other requests to
the line wait, so no snoop can overtake a grant. A GO_ERR grants nothing, takes
no GoAck and frees the line at once. A host that sent RdOwn from S and gets
GO_ERR drops its S copy, and the snoop-filter entry stays as it was, which is
safe because the filter is conservative.

A WrLine whose fill or whose page's bias read fails ends with GO_ERR instead
of Cmp, and none of its bytes are written, in the bank or in memory. The
block still takes the WrLine's WRITE data and drops it. The failure is logged
as for a failed fill, so ``FILL_ERR`` comes from the line's bank, with
``WALK_ERR`` or ``BAD_FRAME`` as well when the table walk failed. A host that
sent the WrLine from S drops its S copy, as after a failed RdOwn. A partial
WrLine that merges into a line the bank holds needs no fill and ends with Cmp.

The bank serves one transaction per line at a time. When a host request and a
device request to one line meet, either may go first.

.. list-table:: Device requests that involve the host
   :header-rows: 1

   * - Case
     - Outcome
   * - read miss, host holds the line exclusive
     - BISnpData. Dirty snoop data fills the bank as a dirty S line and
       memory is not read. The host keeps S.
   * - read miss, host holds the line shared
     - filled from memory, bank S
   * - read miss, host does not hold the line
     - filled from memory, bank E
   * - write, host holds a copy
     - BISnpInv first, then the write; the bank line becomes M and the
       snoop-filter entry is removed

Crossings
---------

.. list-table:: Requests that meet on one line
   :header-rows: 1

   * - Crossing
     - Outcome
   * - BISnpInv or BISnpData against a DirtyEvict of the same line
     - The host answers the snoop with the dirty data. The DirtyEvict waits at
       the bank until the snoop completes, finds the host no longer listed as
       owner, and is completed with Cmp and dropped.
   * - BISnpData against a DirtyEvict of the same line
     - The host answers RspI with the dirty data, because the line is on its
       way out, and the DirtyEvict is then dropped with Cmp as above.
   * - snoop against a CleanEvict
     - The host answers RspI with no data. The CleanEvict waits for the snoop
       and then gets Cmp.
   * - snoop against a RdOwn from S
     - The host answers the snoop, dropping its S copy. The RdOwn waits and
       then gets GO_E with the full line, so the host ends with valid data.
   * - snoop-filter eviction against a host write-back
     - A full snoop-filter set evicts a victim that has nothing in flight with
       BISnpInv. Every request to the victim waits until the snoop answer and
       its data are in the write-back buffer. A DirtyEvict of the victim that
       crossed the snoop is then dropped with Cmp, because the snoop took the
       data.
   * - host request against a device miss in flight on the line
     - The host request waits until the device miss has filled, then is
       served against the new bank state.
   * - WrLine with a partial mask over a dirty bank line
     - The bytes merge into the bank copy and the bytes outside the mask keep
       the bank's data.
   * - RdOwn over a dirty bank line
     - The dirty copy is written back before GO_E, so the data survives even
       if the host later drops the clean line.
   * - device requests to one line from several ports
     - ordered by their arrival at the bank, which is free
   * - failed write-back of a line the host holds
     - The bank back-invalidates the host copy before it logs ``WB_ERR``, and
       requests to the line wait for that snoop. A dirty answer is written
       back (see lost write-backs).
   * - host request to a device-biased page against device requests to the
       same line
     - The host request waits for its flip, and device requests that reach
       the line meanwhile are served first. Either order is allowed.

Unexpected messages
-------------------

A DirtyEvict while the snoop filter lists the host only as shared, a GoAck
with no GO waiting, a snoop answer with no snoop outstanding, a SNOOP data
beat for a line with no snoop outstanding, a second SNOOP data beat for one
snoop, a SNOOP data beat for a snoop that was answered clean, a WRITE data
beat with no request waiting for it, and any message that needs a credit and has none are dropped.
Each is logged in the fault queue as ``HOST_UNEXPECTED``. A request that is
dropped this way after it reached its bank is still completed, so the host
never waits for an answer: the unexpected DirtyEvict gets Cmp, its data is
discarded and the snoop-filter entry is removed.

Page bias
---------

Every page is host-biased or device-biased, as its remap entry says.
Device-biased pages never have snoop-filter entries and never see a snoop. A
host request to a device-biased page starts a bias flip to host bias, and the
request waits for it. Software can flip a page either way through control. A
flip drains the lines that the losing side holds and then writes the new bias
into the remap table.

Memory ports
============

The block has four HBM and two DDR5 AXI4 master ports with 512-bit data. Every
access is a single beat of 64 bytes (``AxLEN`` 0, ``AxSIZE`` 6, INCR). Each
port issues at most one ``AR``, one ``AW`` and one ``W`` per cycle. ``W``
beats carry their data in ``AW`` order, and as AXI4 allows, a ``W`` beat may be
presented before, with or after its ``AW``. IDs are unique among a port's outstanding
accesses, so the memory may return reads in any order. ``RREADY`` and
``BREADY`` are high whenever the block is out of reset.

The block never leaves the order of two accesses to one memory line to the
memory, unless both are reads. At most one access per memory line is in
flight from the banks. A remap-table write is never in flight beside another
access to its line. Reads of one table line by the remap unit, the frame
allocator and the migration engine may overlap. There is one exception: a
copy read still in memory when its page operation aborts is answered later
and its data dropped, so a lane write to the same source line may be in
flight with it, and either order is allowed.

An error response (SLVERR or DECERR) is returned to the unit that made the
access. On a fill, the line is not installed and the requester gets SLVERR or
GO_ERR. On a write-back, the data is lost, the line is scrubbed and a
``WB_ERR`` fault is logged (see lost write-backs below). On a table walk, the
access fails as a fill error and ``WALK_ERR`` is logged.

A dirty write-back needs its page's translation too, and when that walk fails
the write-back is dropped as if its memory write had failed. ``WB_ERR`` is
then logged beside the walk's ``WALK_ERR``. For example, a line that the
device wrote and that is flushed while its page's table line cannot be read
goes back to its value from before that write.

Lost write-backs
----------------

Every write whose data went into a failed write-back is lost with it. That
includes a newer write that was merged into the buffered line before the
write-back was sent. Copies of the lost data may still sit in the bank or at
the host, so before it logs ``WB_ERR`` the line's bank scrubs the line:

* A host copy that the snoop filter lists is back-invalidated with BISnpInv.
  Dirty data in the host's answer is newer than the lost data and is written
  back to memory like any other write-back.
* A clean bank copy is invalidated. A dirty bank copy holds a write that
  reached the bank after the lost one, and it stays.

The scrub waits until no transaction is in flight on the line, and requests
to the line that reach the bank once it has started wait for it. ``WB_ERR``
is logged, with the line and the tenant of the failed write, when the scrub
ends. A request of the line that is still unanswered at the memory port's
error response, or that reaches the block between that response and the
line's ``WB_ERR`` in the fault queue, may be served with the lost data, or
it may wait for the scrub and be served with what memory holds. A device
read, a partial device write or a host WrLine that misses in the bank after
the bank has seen the failed B always waits for the scrub, but the B reaches
the bank some cycles after the port's error response, so only the window as
a whole can be checked at the ports.
A read that reaches the block after the line's ``WB_ERR`` is
in the fault queue returns what memory holds, unless the scrub left a dirty
bank copy. That copy holds a later write merged over the line as the bank
then had it, so the bytes the write did not cover may be lost data. The host
and the device never read different values of the line at the same time.

For example, a device write makes line X dirty in the bank and a host RdOwn
takes it with GO_E, which writes X back. If that write-back fails, the bank
back-invalidates the host's clean copy and then logs ``WB_ERR``. Later device
reads and host reads of X both return the value from before the device
write. Had the host written its copy in the meantime, its answer would carry
that data, X would be written back again, and both sides would read the
host's data.

Registers
=========

The register file is an APB3 slave with 16-bit byte addresses and 32-bit
registers. ``apb_pready`` is always high, and an access to an unmapped address
completes with ``apb_pslverr``. So does a write that would break one of the
configuration limits below, which leaves its register unchanged. Reserved
bits read zero and ignore writes. A read of a WO register returns zero.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414B4D01
     -
   * - 0x004
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [2:1] HOST_READY seen per host port, [3]
       TRAFFIC_ENABLE, [4] FLUSH_BUSY
   * - 0x010
     - REMAP_BASE
     - RW
     - 0
     - [21:0] frame number
   * - 0x014
     - FRAME_TABLE_BASE
     - RW
     - 65,536
     - [21:0] frame number
   * - 0x018
     - BITMAP_BASE
     - RW
     - 69,632
     - [21:0] frame number
   * - 0x01C
     - FRAME_FIRST
     - RW
     - 69,760
     - [21:0] first usable frame
   * - 0x020
     - FRAME_COUNT
     - RW
     - 4,124,544
     - [22:0] number of usable frames
   * - 0x030
     - INT_STATUS
     - see fields
     - 0
     - [0] FAULT (RO, set while the fault queue is not empty), [1] FLUSH_DONE
       (W1C), [2] FAULT_OVERFLOW (W1C)
   * - 0x034
     - INT_ENABLE
     - RW
     - 0
     - same bit positions as INT_STATUS
   * - 0x040
     - FAULT_COUNT
     - RO
     - 0
     - [4:0] entries in the fault queue
   * - 0x044
     - FAULT_INFO
     - RO
     - 0
     - head entry: [3:0] type, [12:8] source, [19:16] tenant, [31] valid
   * - 0x048
     - FAULT_LINE
     - RO
     - 0
     - head entry line address
   * - 0x04C
     - FAULT_POP
     - WO
     -
     - any write removes the head entry
   * - 0x060
     - FLUSH_LO
     - RW
     - 0
     - first line address of the range
   * - 0x064
     - FLUSH_HI
     - RW
     - 0
     - last line address of the range, inclusive
   * - 0x068
     - FLUSH_CMD
     - WO
     -
     - [0] START, [1] INVALIDATE; ignored while FLUSH_BUSY

``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero.

Per-tenant registers sit at ``0x1000 + 0x40 * t`` for tenant ``t`` from 0 to
15.

.. list-table:: Per-tenant registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - WAY_MASK
     - RW
     - 0xFFFF
     - [15:0] ways the tenant may allocate in every bank; 0 acts as 0xFFFF
   * - +0x04
     - MSHR_MIN
     - RW
     - 0
     - [7:0] MSHRs reserved for the tenant in every bank
   * - +0x08
     - MSHR_MAX
     - RW
     - 128
     - [7:0] MSHR limit of the tenant in every bank
   * - +0x10
     - HITS
     - RW
     - 0
     - device and host hits in all banks; a write sets the value
   * - +0x14
     - MISSES
     - RW
     - 0
     - misses in all banks; a write sets the value
   * - +0x18
     - PROMOTIONS
     - RW
     - 0
     - pages promoted for the tenant; a write sets the value
   * - +0x1C
     - DEMOTIONS
     - RW
     - 0
     - pages demoted from the tenant's frames; a write sets the value
   * - +0x20
     - HOT_THRESHOLD
     - RW
     - 64
     - [7:0] counter value at which a DDR5 page becomes a candidate
   * - +0x24
     - HOT_QUOTA
     - RW
     - 1,024
     - [14:0] hotness table entries the tenant may hold
   * - +0x28
     - FRAME_QUOTA
     - RW
     - 0
     - [22:0] HBM frames the tenant may hold
   * - +0x2C
     - FRAME_MIN
     - RW
     - 0
     - [22:0] frames reserved for the tenant
   * - +0x30
     - INGRESS_RATE
     - RW
     - 0
     - [15:0] device line tokens per 256 cycles; 0 means unregulated
   * - +0x34
     - INGRESS_DEPTH
     - RW
     - 0
     - [15:0] bucket depth in lines
   * - +0x38
     - MIG_RATE
     - RW
     - 0
     - [15:0] migration line tokens per 256 cycles
   * - +0x3C
     - MIG_DEPTH
     - RW
     - 0
     - [15:0] migration bucket depth in lines

Counters wrap at 2^32. Every request that reaches a bank, host evictions
included, counts once as a hit or a miss at its first lookup.

The ingress and migration buckets work the same way. A bucket gains RATE
tokens every 256 cycles, spread evenly, and holds at most DEPTH tokens, where
a depth below 64 acts as 64. It starts full after reset and after every write
to either register of the pair, also one that writes the value the register
already holds. A rate of zero means the tenant is not regulated. A device
line request takes one ingress token, and a page operation takes 64
migration tokens when it starts, so over any window of ``n`` cycles a tenant
moves at most ``DEPTH + RATE * n / 256`` lines.

The refill takes effect in the cycle after the write's access phase. In that
cycle the bucket still follows the old rate and depth, and what it grants then
is taken from the refilled bucket. For example, a write of an unchanged
INGRESS_RATE to a tenant whose bucket of depth 200 is empty lets it admit 200
lines at once, and a page operation that starts in the cycle after a write of
MIG_DEPTH leaves ``max(DEPTH, 64) - 64`` tokens.

Configuration limits
--------------------

Control refuses a write that would leave some tenant unable to make progress,
whatever the other tenants do. The rules hold at every moment:

* MSHR_MAX of every tenant is at least 1.
* The MSHR_MIN values of all tenants add up to at most 128, and when they
  add up to exactly 128 none of them is 0.
* The FRAME_MIN values of all tenants add up to at most FRAME_COUNT.

A refused write completes with ``apb_pslverr``, leaves the register unchanged
and logs ``CFG_REFUSED`` in the fault queue with the written tenant (0 for
FRAME_COUNT) and the register's byte address in FAULT_LINE. The reset values
keep all three rules. Software that moves MSHRs or frames from one tenant to
another lowers the first tenant's minimum before it raises the second's.

The other per-tenant fields cannot stop another tenant:

* A WAY_MASK of 0 acts as 0xFFFF, so every tenant has a way to allocate.
* A small INGRESS_RATE or MIG_RATE holds its tenant's own requests, which
  can delay other tenants behind them on the same device port, in the flip
  slot, or on the same host port (Bias flips). The wait is bounded, because
  even a rate of 1 gains a token in 256 cycles and 64 tokens in 16,384.
  Requests waiting for MSHRs can delay other tenants on their device port in
  the same way (MSHR reservation).
* An MSHR_MIN above MSHR_MAX reserves MSHRs that its tenant can never use.
  They count in the sum of the minimums like any other.
* HOT_THRESHOLD, HOT_QUOTA and FRAME_QUOTA decide only which pages of their
  own tenant are tracked or promoted. A candidate that cannot start waits
  among its tenant's four places in the candidate queue, or is dropped
  (Frames), and the others are chosen round robin past it.

Fault queue
-----------

The fault queue holds 16 entries in arrival order. Every source may report one
fault per cycle, and all faults of one cycle enter the queue together one
cycle later, in order of their source number. Control itself is source 16,
and a refused write counts as its report in the write's access cycle. A
fault that finds the queue full is dropped and sets FAULT_OVERFLOW. An entry
popped in a cycle is free from the next cycle on. A register read returns the
value of its setup cycle, and a fault reported in cycle N is counted from
cycle N + 2.

.. list-table:: Fault types and sources
   :header-rows: 1

   * - Type
     - Code
     - Raised by
   * - DECERR
     - 1
     - device port (source 0 to 3), address past 256 GiB. The tenant is the
       burst's ``AxUSER`` and FAULT_LINE holds bits 37:6 of its ``AxADDR``.
   * - FILL_ERR
     - 2
     - bank (source 4 to 7), memory error on a fill
   * - WB_ERR
     - 3
     - bank, memory error or failed table walk on a write-back, logged when
       the bank has scrubbed the line
   * - WALK_ERR
     - 4
     - remap unit (source 13), memory error on a table walk. The tenant is 0
       and FAULT_LINE is the first line of the page whose walk failed.
   * - BAD_FRAME
     - 5
     - lane (source 9 to 12), entry names a frame outside the usable frames
   * - HOST_UNEXPECTED
     - 6
     - host link agent (source 8) for messages it cannot match; the bank for
       a DirtyEvict while the host is listed only as shared. From the host
       link agent, FAULT_LINE is the message's line, and the tenant is that
       of a request, or 0 for a response or data message.
   * - COPY_ERR
     - 7
     - migration engine (source 14)
   * - HOST_BIAS
     - 8
     - bank (source 4 to 7), a host request found its page device-biased and
       asked for a flip to host bias
   * - FLIP_ERR
     - 10
     - migration engine (source 14), memory error on a flip's table read or
       write; the bias is unchanged
   * - CFG_REFUSED
     - 11
     - control (source 16), a register write refused by the configuration
       limits (Configuration limits)
   * - FRAME_ERR
     - 9
     - frame allocator (source 15), memory error on a frame-table or bitmap
       access. FAULT_LINE is the HBM line address of the failed access, and
       the tenant is 0 except on a frame take, where it is the tenant the
       frame is taken for.

MSHR reservation
----------------

In every bank, tenant ``t`` may take an MSHR while it holds fewer than
``MSHR_MAX[t]`` and either holds fewer than ``MSHR_MIN[t]`` or a free MSHR
remains beyond the unused reservations of all tenants. The sum of the
minimums is at most 128 (Configuration limits). A tenant is never denied its
minimum and never exceeds its limit. Probes and snoop-filter evictions use
trackers of their own that no tenant can take.

A bank holds a device port's queue of requests to it while the queue's head
belongs to a tenant with too many requests waiting for MSHRs, so other
tenants' requests behind that head from the same device port wait too.

Every tenant that issues requests, from a device port or from the host, must
be able to take an MSHR, because a miss that can never take one waits at its
bank for good, and so does every later request of any tenant to the same line.
Control therefore refuses a write of MSHR_MAX 0, and a write of MSHR_MIN that
would make the minimums add up to 128 while some tenant's minimum is 0. For
example, with fifteen tenants at MSHR_MIN 8 the sixteenth may be set to 8 but
not to 9. Once all sixteen are at 8, one of them may be set back to 0, and the
others may then grow by at most 7 in all.

Range flush and invalidate
--------------------------

Writing FLUSH_CMD with START set begins a flush of the lines from FLUSH_LO to
FLUSH_HI, or an invalidate when INVALIDATE is set. A flush writes back a dirty
bank copy and invalidates it. An invalidate drops it. Host copies are not
touched.

The engine walks the range line by line when it has no more lines than the
cache has ways (4 × 1,024 × 16). Otherwise it visits every way of every set in
all four banks and acts only on lines inside the range. FLUSH_BUSY stays set
until every probe has retired and every write-back it caused has its ``B``.
FLUSH_DONE is then set.

Flushes run under traffic. A line that is written or read after its probe
passed may be cached again when the flush completes. A flush and a device
write to the same line may meet in the bank in either order.

A flush does not wait for requests that wait for a bias flip. Its probe of a
line passes every request of that line that is waiting at the bank, and
waits only for one that is being served (a fill, a snoop or a grant that has
not been acknowledged). The requests it passed are served later and may cache
the line again. For example, a host RdShared that reached its bank under the
fence of a flip of its page is answered only after that flip, while a flush
of its line that was started before the flip's drain completes first.

Tiering
=======

This section covers the hotness tracker, the migration engine, the frame
allocator and bias flips.

.. list-table:: Tiering registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - FLIP_PAGE
     - RW
     - 0
     - [25:0] page for a bias flip
   * - 0x084
     - FLIP_CMD
     - WO
     -
     - [0] START, [1] TO_DEVICE (1 device bias, 0 host bias), [7:4] TENANT
       whose migration bucket pays for the flip
   * - 0x088
     - FLIP_STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] ERROR (DONE and ERROR cleared by the next
       START)
   * - 0x0A0
     - TIER_CTRL
     - RW
     - 0
     - [0] PROMOTE_ENABLE, [1] DEMOTE_ENABLE
   * - 0x0A4
     - EPOCH_CYCLES
     - RW
     - 65,536
     - [23:0] cycles between halving sweeps
   * - 0x0A8
     - FREE_WATERMARK
     - RW
     - 16
     - [22:0] free frames below which the CLOCK hand demotes
   * - 0x0AC
     - ALLOC_STATUS
     - RO
     - 0
     - [22:0] free frames, [31] REBUILD_DONE
   * - 0x0B0
     - DROPPED_CANDIDATES
     - RW
     - 0
     - candidates dropped for a full tenant share, an exhausted quota or a
       revolution without a victim
   * - 0x0B4
     - UNTRACKED
     - RW
     - 0
     - hotness updates dropped for a tenant at quota or an overflow

Hotness and candidates
----------------------

Every access below the cache, from the host or the device, counts for its page
in an 8-bit saturating counter. An access here is a fill, a write-back or
snoop data written to memory, so a hit in a bank never counts. The table has
16K entries, 8 ways in each of 2,048 sets, and an entry holds the page, the
counter and the tenant that allocated it. An access of any tenant to a
tracked page counts into the existing entry.

A page that is not tracked takes an invalid way of its set. A tenant may hold
at most HOT_QUOTA entries. A tenant at its quota replaces the entry with the
lowest counter among its own entries in the set, and when it has none there
the access is not counted and UNTRACKED is incremented. A tenant under its
quota with no invalid way takes the lowest entry of a tenant that is over its
own quota, or else the lowest entry in the set. Updates are merged per page
on their way into the table, and an update that still finds no room in the
table's input is dropped and counted in UNTRACKED, so the tracker never holds
up a lane.

A page whose counter reaches the HOT_THRESHOLD of the tenant that holds its
entry (the tenant that allocated it) while the access that raised it went to
DDR5 becomes a promotion candidate of that tenant, whichever tenant made the
access. For example, a page whose entry tenant 3 allocated, with a threshold
of 0 for tenant 3, never becomes a candidate, even when tenant 5 with a
threshold of 8 makes every later access. A threshold of zero means the pages
whose entries the tenant holds never become candidates. Crossing is counted once:
the counter must fall below the threshold again (halving, or a drop) before
the page can become a candidate again. The candidate queue holds 64
candidates, four per tenant in arrival order. A candidate that finds its
tenant's four places full is dropped and counted in DROPPED_CANDIDATES.

Once every EPOCH_CYCLES cycles (zero disables it) a sweep halves every
counter, rounding down, and frees every entry whose counter becomes zero.
The sweep moves through the table in the background and finishes within
8 x 2,048 cycles under any load. An update that meets an entry the sweep has
not reached yet is halved with it later, and one that meets an entry already
swept is counted in full.

When a candidate is dropped for any reason and its page stays in DDR5, the
page's counter, if it is still tracked, is set to half the threshold of the
tenant that holds its entry (rounding down), so that further accesses make it
cross again.

Migration
---------

A promotion copies a page from its DDR5 home into a free HBM frame, and a
demotion copies it back. Up to eight page copies are in flight. One of the
eight copy slots is kept for demotions, so at most seven promotions run at
once, and bias flips run in a ninth slot of their own. A tenant runs at most
four promotions and demotions at once.

Promotions are taken from the candidate queue while TIER_CTRL.PROMOTE_ENABLE
is set, round robin across the tenants whose head candidate can start. A head
candidate can start when a promotion slot is free, its tenant is under its
slot cap, its tenant's migration bucket holds 64 tokens (128 while the tenant
has a flip pending, see Bias flips) and a frame is free for the tenant within
its FRAME_QUOTA (see Frames). The candidate then leaves
the queue. The engine reads the page's remap entry from the table in HBM, and
if the page is already in HBM or is in flight, the candidate is dropped and
counted. Otherwise the frame is taken and the 64 tokens are charged. The frame
table entry of the frame is written (valid, tenant, page) and its ``B``
awaited before the copy starts. A failed frame-table write logs
``FRAME_ERR``, drops the candidate and leaves the frame out of use until the
next rebuild.

Demotions are chosen by the CLOCK hand (see Frames). A demotion is charged to
the frame's tenant, needs the demotion slot and 64 tokens (128 while the
tenant has a flip pending), and is dropped
without a count if its page is in flight or its remap entry no longer names
the frame. Promotions that each need a quota-driven demotion first (Frames)
are paced by the one demotion slot and can stay below their tenants' budgets.

Each operation has 16 copy buffers. A copy reads the source line and writes it
to the destination, and a line counts as copied when the destination write's
``B`` returns with OKAY. Device and host accesses carry on during a copy and
see exact data:

.. list-table:: Accesses to a page in flight
   :header-rows: 1

   * - Access
     - Line state
     - Outcome
   * - read
     - copied
     - read from the destination
   * - read
     - not copied, or copy in flight
     - read from the source
   * - write
     - not copied
     - written to the source, and copied later
   * - write
     - copy in flight
     - waits until the copy is acknowledged, then is routed again
   * - write
     - copied
     - written to both, answered after both ``B`` responses
   * - write
     - every line copied
     - waits for the commit, then goes to the new home

A copy read of a line waits while the line's bank holds a write of that line
that has not had its ``B``, so a write issued before the operation started
always reaches the source before the copy reads it.

The commit happens when all 64 lines are copied and no write to the page is in
flight. It writes the remap entry, waits for its ``B``, and then invalidates
every cached translation of the page. The new entry of a promotion is
``{tenant, bias, in_hbm = 1, frame}`` and that of a demotion ``{tenant = 0,
bias, in_hbm = 0, frame = 0}``, where the bias is kept. PROMOTIONS or
DEMOTIONS of the tenant counts the commit. A demotion clears its frame-table
entry after the commit.

A failed remap-table write leaves the entry unchanged. A copy read or write
error, or an error on the remap entry read or write, aborts the operation and logs ``COPY_ERR`` from source 14 with the page's
first line and the tenant. The page stays at its source, and no access is
routed to the destination from the cycle of the abort. Accesses that were
already issued to it, by the lanes or by the engine, may still reach it. The tokens are not
returned. A promotion's frame, and a demoted frame after its commit, is
returned to the free list only after every access already routed to it has
completed. A promotion that aborts after taking its frame is not a drop, so
its page becomes a candidate again only once a halving takes its counter below
the threshold. One that aborts on its remap-entry read is a drop for the
hotness tracker, without a count in DROPPED_CANDIDATES.

Frames
------

Frames are handed out from a small on-chip queue that is refilled from the
free list in HBM and then from the never-used frontier. The free list is
linked through the frame table: a free frame's entry has ``valid`` clear and
bits 21:0 naming the next free frame. A frame returned to the allocator has
its entry rewritten this way and joins the list. ALLOC_STATUS gives the number
of free frames, counting the frontier.

A tenant may hold frames up to its FRAME_QUOTA, and FRAME_MIN frames are kept
for it. A frame is free for tenant ``t`` when ``t`` holds fewer than
FRAME_QUOTA, and either holds fewer than FRAME_MIN or a free frame remains
beyond the unused minimums of all tenants. The sum of the minimums is at most
FRAME_COUNT (Configuration limits).

A frame counts against its tenant's FRAME_QUOTA, and towards its FRAME_MIN,
from the take that allocates it until it is back on the free list, which is
when the write that marks its entry free has its ``B``. A frame whose
promotion aborted and a demoted frame therefore still count while the engine
waits for the accesses routed to them, and while their entries are rewritten.
If that write fails, the frame is out of use until the next rebuild and
counts for no tenant. For example, a tenant with FRAME_QUOTA 2 that holds one
frame and has a second whose promotion aborted is given no frame until the
second frame's entry write is answered.

The accessed bitmap holds one bit per frame number, bit ``f % 8`` of byte
``f / 8`` of the region. Every lane access to an HBM frame sets the frame's
bit. Bits are gathered on chip and written back as whole 64-byte lines, so a
bit may reach memory some time after its access. They are all written back
before the CLOCK hand reads the line. No bit is lost. When scattered HBM
traffic sets bits in new lines faster than they can be read and written back
for long, the lanes hold their memory accesses until the allocator catches
up, so memory requests from the banks can wait on the bitmap.

While TIER_CTRL.DEMOTE_ENABLE is set and fewer than FREE_WATERMARK frames are
free, the CLOCK hand moves through the usable frames in order. It clears the
bit of an accessed frame and passes it. It skips a frame that is free, in
flight, held by a tenant at or below its FRAME_MIN, or held by a tenant whose
migration bucket lacks the tokens of a demotion. The first other frame
becomes a demotion.

When a tenant at its quota has a head candidate waiting only for a frame, the
hand looks only at that tenant's frames, with the same rules, and demotes the
first cold one. After one revolution without a victim the candidate is
dropped and counted. With DEMOTE_ENABLE clear, such a head candidate of a
tenant at its FRAME_QUOTA is dropped and counted at once.

After reset no frame is granted until the allocator has rebuilt its state,
shown by ALLOC_STATUS.REBUILD_DONE. It scans the frame table of the usable
frames. A valid entry whose page's remap entry names the frame is kept and
counted for its tenant. Every other frame is free, and a valid entry that its
page does not name (an orphan left by a reset between a promotion's frame
table write and its commit, or after a demotion's commit) is cleared. A memory
error on any frame-table or bitmap access logs ``FRAME_ERR`` from source 15,
and a frame whose entry could not be written is never handed out.

Bias flips
----------

A flip changes a page's bias. It runs in a slot of its own, one flip at a
time, beside the eight copy slots. A software flip is charged to
FLIP_CMD.TENANT and a flip asked for by a host request to the request's
tenant. Writing FLIP_CMD with START while FLIP_STATUS.BUSY is set is ignored.
FLIP_STATUS tracks software flips only.

Flips wait as pending flips. Each tenant has one for the flips to host bias
that its host requests ask for, and control has one for FLIP_CMD. The engine
takes one bank request per cycle, round robin over the banks, so every
request is taken within four cycles of being asked. A request is handled in
this order:

* It is merged into a pending or running flip of the same page and direction,
  whatever that flip's tenant, and gets no flip and no charge of its own. A
  bank request is merged into a running flip up to and including the cycle of
  its wake. A FLIP_CMD is merged into a running flip when it is taken no
  later than the cycle in which the flip's last table access is answered (its
  table write, or its table read when the flip writes nothing), and is not
  merged when it is taken two or more cycles after that answer. In the cycle
  between, either may happen. A FLIP_CMD to host bias is merged into a
  tenant's pending flip of its page, and ``cmd_done`` answers it at that
  flip's wake.
* Otherwise a bank request becomes its tenant's pending flip if that is
  empty, and a FLIP_CMD becomes control's pending flip.
* A bank request whose tenant's pending flip holds another page is refused
  (``req_refused`` with ``req_ready``). The bank asks again after the next
  wake. A FLIP_CMD is never refused, because control sends one at a time.

For example, if tenants 1 and 2 ask for host bias of page P while another
flip runs, tenant 1's request becomes its pending flip, tenant 2's is merged
into it, and only tenant 1 is charged. A FLIP_CMD that asks for host bias of
P meanwhile is merged too, and its ``cmd_done`` comes with P's wake.

The slot starts the pending flips round robin, tenants 0 to 15 and then
control. A pending flip can start when the slot is free, no promotion or
demotion holds its page, and its tenant's migration bucket holds 64 tokens.
The 64 tokens are charged at the start, exactly once, even when the flip
fails or finds the bias already set. A pending flip whose tenant lacks the
tokens never holds the slot and never delays another flip. Once the engine
has taken tenant B's request, while no promotion or demotion holds B's page,
no range flush is running or queued ahead of it and B's bucket holds 64
tokens, B's flip starts after at most 16 other flips, and within 10 cycles of
``req_valid`` when no other pending flip can start. A flip raises its fence in
the cycle after its start. B's device requests to
pages that are not fenced are never held or refused because of another
tenant's flip.

A pending flip whose tenant holds 64 tokens keeps new promotions and
demotions off its page from the third cycle after it was taken, and a running
flip keeps them off from its start, so a run of copies cannot hold the flip
off. A copy that already holds the page makes the flip wait. While a tenant
has a flip pending, its own promotions and demotions start only when its
bucket holds at least 128 tokens, so that they cannot keep taking the tokens
its flip needs. A tenant with a RATE of zero is not limited by this rule, and
a tenant whose DEPTH is below 128 starts no copy while it has a flip pending.
A flip of a page that already has the wanted bias ends without touching
memory.

From the cycle a flip starts until it ends, every RdShared, RdOwn and WrLine
from the host, every device read or write that misses and every device write
to a line held shared, to that page, waits. Device hits on lines held
exclusive or modified, host evictions and flushes do not wait. Requests that
reached their bank before the flip started retire first. The flip then drains
the side that loses the page, line by line. To device bias it back-invalidates
every line the host holds (``BISnpInv``) and keeps dirty data. To host bias
nothing leaves the device side, because the block is the home of both. Then it
writes the new bias into the remap table, waits for the write's ``B`` and
invalidates every cached translation of the page, and the waiting requests go
on under the new bias.

A host request to a device-biased page logs ``HOST_BIAS`` with its tenant and
line, asks for a flip to host bias charged to its tenant, and is answered once
the flip has ended. Each host request logs ``HOST_BIAS`` once, even when it
asks for a flip again. A host request that reaches its bank while a flip of
its page runs waits, goes on under the bias that the flip leaves, and logs
``HOST_BIAS`` only if that bias is device. A memory error on the flip's table
read or write logs ``FLIP_ERR`` with the flip's tenant and the first line of
the page, leaves the bias unchanged and sets FLIP_STATUS.ERROR for a
software flip. A failed table write comes after the drain has changed the
bank's copies of the page, so the flip drains the page again in the other
direction before the fence drops. A failed flip to device bias drains with
the probes of a flip to host bias, and a failed flip to host bias with those
of a flip to device bias. A failed table read needs no second drain. The
wake that ends a flip carries ``wake_failed`` when the flip failed and
``wake_to_device`` with its direction, and ``fence_page`` still names the
page in that cycle. When a flip of a page to host bias fails, every host request
to that page that has logged ``HOST_BIAS`` and waits for the flip is answered
with GO_ERR, as when a fill fails, and does not ask again. ``FLIP_ERR`` is the
only fault logged for it. Other requests that waited under its fence go on
under the bias it leaves, and a failed flip to device bias answers no host
request with GO_ERR. A host request that its bank is deciding again in the
cycle the failed flip ends (for example because another flip ended a few
cycles before) is not answered then, and asks for a flip again if it still
finds its page device-biased.

A host request that waits for a flip holds none of its tenant's MSHRs and no
room in its bank's queues. Device requests of every tenant, the request's own
tenant included, that do not wait for a flip themselves go on while it waits,
however long its flip takes to start. It stays unanswered, though, so once 32
requests of one host port wait for flips, that port gives no request credit
(Credits), and host requests of every tenant on that port can wait until a
flip ends.

Device-biased pages never get snoop-filter entries, so no snoop is ever sent
for them. A range flush and a flip use one probe engine and run one at a time,
in the order they were started. A software flip started while a flush runs
waits until FLUSH_BUSY clears before it drains its page, and FLIP_STATUS.BUSY
stays set all that time. A flip that a host request asks for meanwhile stays
pending until the running flip has ended. A FLUSH_CMD START written while a
flip drains a page is kept, with FLUSH_BUSY set, and runs when the drain has
finished, and when both start in one cycle the flip drains first. The second
drain of a failed table write is asked for like any other drain, so it queues
behind a flush started meanwhile, and the fence stays up until it has
finished, so nothing changes under it.
