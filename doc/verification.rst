Verification plan
#################

The block is verified at the top level against one transaction-level
reference model. The testbench drives ``akm_top`` through its flat ports only
and is written from the interface specification, never from the RTL. Expected
data comes from the model alone. Unit testbenches under ``dv/unit`` cover the
library and the hardest units on their own.

Testbench
=========

The top-level testbench lives in ``dv/top``. It is class-based
SystemVerilog for Verilator 5.052, with plain classes and constructors. One
function per agent runs at every rising clock edge. It first samples the
handshakes of the edge and then drives the next cycle with nonblocking
assignments, so every agent sees the same cycle count. Stimulus uses
``$urandom``, seeded by ``+verilator+seed``. The test is chosen with
``+TEST=<name>``, and ``tests.txt`` lists the fixed seeds that ``make test``
runs.

.. list-table:: Components
   :header-rows: 1

   * - Component
     - File
     - What it does
   * - reference model
     - ``tb_ref_model.svh``
     - flat memory of the 256 GiB range, sparse and line-granular, holding
       the settled value of each line and the writes that may still be
       ordered either way
   * - device agents
     - ``tb_axi_master.svh``
     - four AXI4 masters with random FIXED, INCR and WRAP bursts of every
       size, strobes, shared and distinct IDs, tenants, DECERR addresses and
       random ``RREADY`` and ``BREADY``
   * - host agent
     - ``tb_host_agent.svh``
     - the host's own cache and every host obligation of the link, credits
       in both directions, the start-up handshake, and loads from its own
       copies
   * - memory models
     - ``tb_mem_slave.svh``
     - four HBM and two DDR5 AXI4 slaves over two sparse memories, with
       random latency, out-of-order return, backpressure, a write hold for
       one port, error injection, a fixed 100-cycle mode and backdoor access
   * - tiering tables
     - ``tb_mem_slave.svh``
     - the remap table, frame table and accessed bitmap inside the HBM
       model, laid out as the specification's memory layout; helpers place a
       page in a frame before traffic and read the tables back, and every
       table write the block makes is checked as it lands
   * - APB driver
     - ``tb_apb_driver.svh``
     - register reads and writes with ``PSLVERR`` checks
   * - protocol checkers
     - ``tb_axi_chk.sv``, ``tb_host_chk.sv``
     - concurrent assertions on every AXI channel and host-link port

How the model decides what a read may return
--------------------------------------------

Every write becomes a record with the cycle it was issued (``AW`` accepted,
request sent, or the store at the host) and the cycle it completed (``B``
received, Cmp received, or at once for a host store). A record is known to
come after another when it was issued after the other completed, when both
come from one AXI ID of one port in request order, when both are beats of
one burst in beat order, or when both are host stores. Completed records are
folded into the line's settled value as soon as their known order leaves one
result. Records whose order is open stay until a read issued after all of
them settles the line.

A read takes, when it is issued, the settled value and every record of its
line, and each write issued while the read is outstanding is added to it.
The read passes only if its whole line equals the settled value with some of
those records applied in some order that respects the known order, where
every record completed before the read was issued is applied. This is the
specification's rule that a read overlapping a write returns the whole old or
the whole new line. The model finds such an order by peeling records off the
returned line from the last applied backwards. When a peel gets stuck, it
leaves out stuck records that were still in flight, first all at once and
then in a search. A search that exceeds 50,000 steps or a line with more than
128 records is reported as an error, never as a pass.

For example, port 0 writes line X and gets its ``B`` at cycle 100. A read of
X issued at cycle 101 must return that data, unless another write of X was
still in flight. If port 1 writes all of X between cycles 95 and 120, the read
may return port 0's line or port 1's line, but never a line with some bytes
of each. If port 1 wrote only the low half, the read may return port 0's line
with or without port 1's half on top.

Host stores are model writes at the cycle they happen, because the host holds
the line exclusive and a snoop returns them. A host load reads its own copy of
a line it holds in S, E or M and is checked against the model like a read
issued and completed in that cycle. After a reset or an invalidate, a byte may
hold any value it has ever held, because dirty bank lines are lost. A write
still in flight when an invalidate of its line ends keeps its record, because
it can still land after a later write. It may also have reached the line
before the invalidate dropped it, so no read requires it, and a left-out
record of this kind does not take the writes ordered after it out too.

Checks outside the data
-----------------------

* Every R beat belongs to the oldest read of its ID, and ``RLAST`` marks its
  last beat. Every B belongs to the oldest write of its ID and comes after its
  last W beat.
* ``RRESP`` and ``BRESP`` are OKAY, except DECERR (with zero data) past 2^38
  and SLVERR where the test injected a memory error.
* No device access completes while the host has held its line exclusive
  since before the access was issued.
* GO_S answers only RdShared and GO_E only RdOwn, each with its data beat in
  the same cycle. Cmp answers only WrLine, DirtyEvict and CleanEvict. GO_ERR
  is allowed only for a line with an injected error. A WrLine completes only
  after the host's copy was back-invalidated.
* The block never sends on a host channel without a credit that was pulsed
  at least one cycle earlier, never holds more than 16 request or data
  credits out, and gives no credit and sets no device ``READY`` before both
  ports have raised ``hl_host_ready``.
* No snoop reaches a line of a device-biased page, other than the drain of a
  flip to device bias (see Bias flips), and every snoop arrives on the line's
  own host port.
* Memory accesses are single aligned lines on the port the hash names, IDs
  are unique among outstanding accesses, ``RREADY`` and ``BREADY`` stay
  high, and no memory line has a write in flight together with any other
  access. Two reads of one line may overlap, because they leave no order to
  the memory and the ports do not show which unit made each (a bank fill and
  a copy read, or a walk and the migration engine's entry read). A ``W`` beat may
  come before, with or after its ``AW``, and the memory models match beats
  to ``AW`` in order.
* Valid signals hold with stable payload until taken, and no handshake
  signal is X out of reset. No AXI ``VALID`` or ``READY``, host-link message
  or credit pulse is high at any edge at which the block's own ``rst_n`` is
  low, including the first, which ends the cycle in which it fell. The tests
  drive ``rst_n`` low at a rising edge and the block sees it from the next
  falling edge, so that cycle is half in reset.
* Every memory write has a full strobe except writes into the remap table.

Tiering checks
--------------

The reference model knows nothing of tiers. It stays the flat memory, so every
device and host read is checked against it whatever migration is under way,
and a page's data can only be right if the block reads it from wherever the
page lives at that moment.

The HBM model watches every write that lands in the remap table or the frame
table and checks it at once:

* A remap entry that moves a page into HBM names a usable frame that no other
  page holds, and the frame's table entry is valid and names the page and the
  same tenant. A demotion's entry has tenant and frame zero. The bias changes
  only by a flip (see Bias flips) and reserved bits stay zero.
* After every remap change, every page in HBM still names a valid frame
  entry that names it back.
* A frame table write never touches a frame that a page in HBM still lives in
  (other than rewriting the same owner), never names a page that lives in
  another frame, and never lies outside the usable frames.
* A tenant never holds more valid frame entries than the FRAME_QUOTA the test
  last wrote.

At rest, after traffic and migrations have stopped, the tables must agree
both ways: every valid frame entry names a page whose remap entry names the
frame back, so no orphan is left. PROMOTIONS and DEMOTIONS of every tenant
must equal the commits the HBM model saw, and ALLOC_STATUS must count every
usable frame that no page holds as free.

The tests choose the usable frames (FRAME_FIRST and FRAME_COUNT) right after
reset, before traffic is enabled, and wait for ALLOC_STATUS.REBUILD_DONE
before they expect a promotion. Accesses that make a page hot are device
reads of lines nobody has touched, so each one is a fill and counts below the
cache.

Tests
=====

Each test prints ``TEST PASSED`` only when every check passed and at least
one ran. A cycle watchdog (``+CYCLE_LIMIT``, 150,000 cycles by default)
fails a test that hangs. The host model answers a dirty snoop with its data
up to two cycles before or after the answer, and the random tests take
``+CYCLES=<n>`` for the length of their traffic phase. ``+TRACE_HOST``
prints every host-link message.

``make test`` passes a run of any testbench only when it exits with status
0, prints ``TEST PASSED`` and prints no error line. An error line starts
with ``%Error``, ``%Fatal`` or ``ERROR``, after the time stamp in brackets
that Verilator puts in front of a failed assertion, or it is the notice of a
``$stop`` ignored under the raised error limit of coverage runs. Each line
of ``dv/known_issues.txt`` names a test, its failing seeds and a regular
expression for the error message of its failing check. A listed run is
counted as known only when it ended by itself and every error line it
printed matches that expression, so a time-out, the watchdog, an assertion
or a failure of any other check still fails it.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``apb_smoke``
     - ID, reset values of the global and per-tenant registers, read-write
       field masks, ``PSLVERR`` on unmapped addresses, STATUS after start-up,
       exact HITS and MISSES of one tenant, FLUSH_DONE and ``irq``
     - register map
   * - ``apb_map_sweep``
     - every word of the global space and of each tenant's block, and a
       sample beyond (its edges, each register with one high address bit
       added, and random words), read and then written back to back: mapped words
       answer without ``PSLVERR`` and unmapped words with it; writes to
       unmapped words leave every register as it was, and nothing is
       logged
     - register map
   * - ``apb_tiering``
     - reset values of the tiering registers and of the per-tenant tiering
       registers and counters, read right after reset, their read-write field
       masks, ALLOC_STATUS after a rebuild over 256 zeroed frames and after a
       write, and FLIP_CMD without START
     - register map
   * - ``mig_promote_latency``
     - 100-cycle memory, idle ports, a threshold of 16: fifteen fills must not
       promote, the sixteenth must; prints ``mig_promote_latency cycles=<n>``
       from the DDR5 read of the sixteenth fill to the remap write and fails
       above 1,500; then the remap and frame entries, PROMOTIONS,
       ALLOC_STATUS, the frame's data and a read-back served from HBM alone
     - migration latency target
   * - ``mig_data_random``
     - random host and device traffic over 96 lines of eight pages that share
       bank sets, two ways per tenant, threshold 32, two frames per tenant,
       32 frames with a watermark of 28; the traffic moves through eight
       phases of four pages each in two rounds, so frames of the last phase
       go cold and pages promote and are demoted by the CLOCK hand again and
       again (at least 12 promotions and 6 demotions); at rest, tables,
       counters and ALLOC_STATUS;
       with ``+MIG_RATE=<r>`` every tenant's bucket gets that rate and a depth
       of 64, and the lines of its committed operations must stay within
       ``64 + r * n / 256``
     - every read returns the last write across migrations; migration
       budget (commits only, so a bound from below)
   * - ``mig_dirty_evict_copy``
     - eight host-modified lines of a page are given back with DirtyEvict at
       six offsets into the page's copy; the lines are read back and the
       frame compared with the model
     - requirements corner case (dirty write-back during a copy)
   * - ``mig_demote_queued``
     - two candidates of one page with a frame quota of one: the first
       promotes it, the second waits for a frame, and the quota hand demotes
       the page; the second candidate must end exactly one way, promoted
       again or dropped and counted
     - requirements corner case (demotion while a promotion is queued)
   * - ``mig_remap_race``
     - after a page's frame is taken, 24 pages with the same low 13 page-number
       bits push its translation out, while new lines of the page are read
       and written until 300 cycles past the commit
     - requirements corner case (remap cache miss against a commit)
   * - ``mig_quota_burst``
     - eight pages of one tenant cross while promotion is off (four dropped
       and counted), then three promote and the fourth waits for the quota
       hand to demote one of the tenant's own frames; two other tenants'
       frames, placed before reset, stay where they are
     - requirements corner case (quota exhausted in a burst)
   * - ``mig_frame_min``
     - eight frames, four reserved for one tenant: another tenant with six
       hot pages gets exactly the four others, then the reserved tenant gets
       its four
     - no tenant denied its reserved minimum or above its limit
   * - ``mig_wb_stall``
     - write-backs of eight dirty lines held at the DDR5 ports when the copy
       of their page starts, released 500 cycles later
     - design review finding 4
   * - ``mig_copy_error``
     - memory errors on a copy read, a copy write, the remap entry read, the
       remap entry write and the frame table write; COPY_ERR or FRAME_ERR in
       the fault queue, the page stays in DDR5 with exact data, the frame is
       free again or, after a frame table error, out of use; then a clean
       promotion
     - error table of the migration engine and the allocator
   * - ``mig_reset``
     - reset in a promotion's copy and in a demotion's copy, an access on
       every device port in the first cycle of traffic enable, the rebuild
       (orphan cleared, held frame kept, free count), then another promotion
       and every page read back
     - reset under migration, design review finding 14
   * - ``rand_coherence``
     - random device and host traffic over a small address set (collisions)
       or a large one, with host loads, then a read of every line;
       ``+STARVE`` gives the block one credit per channel with slow returns,
       ``+DECERR`` mixes in addresses past 2^38
     - every read returns the last write; a line is never writable on both
       sides
   * - ``snoop_dirty_evict``
     - DirtyEvict against the snoop of a device read or write, offsets from
       -6 to +6 cycles, no fault logged
     - crossing table, review finding 3
   * - ``snoop_clean_evict``
     - CleanEvict against the BISnpInv of a device write
     - crossing table
   * - ``snoop_rdown_shared``
     - RdOwn from S against the BISnpInv of a device write
     - crossing table
   * - ``sf_evict_cross``
     - sixteen host-owned dirty lines of one bank set, a 17th host read while
       half the owners write back, then every line read from both sides
     - review finding 3, requirements corner case
   * - ``host_vs_device_miss``
     - host RdShared, RdOwn and WrLine while a device miss waits 100 cycles
       for memory
     - crossing table
   * - ``host_wrline_partial``
     - partial WrLine over a dirty bank line, with and without a host copy;
       data after a flush is checked in memory
     - review finding 1
   * - ``host_rdown_dirty``
     - RdOwn over a dirty bank line, silent drop, device read back and memory
       check
     - review finding 1
   * - ``same_id_goack``
     - two writes with one ID to a line held for its GoAck, over ten GoAck
       delays and six offsets
     - review finding 2
   * - ``dev_bias``
     - device-biased pages from remap entries written into the HBM model,
       half of them in HBM frames; host traffic reaches two lines of each,
       so each page flips to host bias on its first host request; bias
       checks as in Bias flips, exact data, and HBM pages never touch DDR5;
       line 0 of each HBM page is flushed and read again, and that read must
       reach the frame
     - page bias, remap
   * - ``reset_mid_traffic``
     - four resets in mid-traffic; every device port has a request waiting
       when traffic is enabled again and it must be accepted within three
       cycles
     - reset under traffic, first access after reset
   * - ``reset_host_handshake``
     - host ports ready 300 and 2,500 cycles after ``hl_link_up`` while
       device and host requests wait; STATUS bits are read in between
     - start-up rules
   * - ``reset_link_traffic``
     - four resets, each driven in the cycle after one that showed a
       host-link message or credit: after the fourth GO_S, and after the
       fourth GO_E, of a burst of host reads of lines the banks hold, after
       the second of two request credits in a row in random host and device
       traffic, and in the run
       of initial request credits after traffic enable; after
       each reset a device read on every port must be taken within three
       cycles of traffic enable and, unless the next reset falls in the
       credit run, a RdShared on each host port must be answered; then
       every line is read back
     - reset under host traffic, first access after reset
   * - ``mem_errors``
     - SLVERR on a device fill, GO_ERR on a host fill, SLVERR on a partial
       write fill, a failed write-back and a failed table walk; the fault
       queue entries and ``irq``
     - error table
   * - ``decerr``
     - DECERR bursts on every port with one fault per burst, then a fault
       queue overflow and its W1C clear
     - error table, fault queue
   * - ``throughput``
     - all-hit single-line reads of a preloaded working set on four ports
       for 20,000 cycles; prints ``throughput lines_per_cycle=<x>`` and fails
       below 3.6
     - throughput target, review finding 9
   * - ``flush_under_traffic``
     - line-walk flush, invalidate and a whole-range (way-walk) flush under
       traffic; quiet lines of the range are compared in memory after each
       flush
     - range flush and invalidate
   * - ``tier_all_random``
     - every tiering feature at once with random tenants, regulators,
       memory errors and few frames; see All features at once
     - every read returns the last write across migrations, errors and
       resets; tables, quotas and faults
   * - ``tier_reset_mid``
     - resets in a promotion and in a demotion under traffic, each followed
       by the rebuild and further migrations; see All features at once
     - reset under migration, first access after reset
   * - ``model_invalidate_in_flight``
     - the reference model alone: a write in flight when an invalidate ends
       lands after a later host write, lies under a later partial write, or
       is dropped with the line, and values that no order gives are refused
     - reference model

Bias flips
----------

The bias model (``tb_bias_model.svh``) keeps every page's bias as the test
wrote it into the remap table and as flips change it. It learns of a flip in
three ways: a FLIP_CMD write, a host RdShared, RdOwn or WrLine sent to a page
the model holds device-biased, and a flip to device bias that commits while a
host request to the page is still waiting (that request then finds the page
device-biased and asks for a flip back). The HBM model hands it every remap
table write that changes a bias bit, and the flip must have been asked for in
that direction. A flip's write changes the bias bit alone.

The checks are these:

* A snoop for a line of a device-biased page is an error, unless a flip of
  the page to device bias has been asked for and has not written the table
  yet. Those are the drain's snoops.
* A GO or Cmp for a RdShared, RdOwn or WrLine leaves only while the page's
  remap entry in the HBM model says host bias. A request that was sent to a
  device-biased page must also be answered after the table write that
  flipped the page.
* Every ``HOST_BIAS`` comes from its line's bank and names a host request
  (line and tenant) that could have found its page device-biased. A flip
  that host requests ask for logs at least one. A request that meets the
  flip already running waits for it and need not log, so the model does not
  ask for one fault per request, and it asks for none when a software flip
  to host bias of the page was started in the same window. The tests read
  the fault queue while traffic runs, so it never overflows (an overflow
  fails the test).
* After FLIP_STATUS shows DONE, the remap entry equals the entry before the
  command with the new bias. A flip to the bias the page already has
  writes nothing.
* Data is checked by the reference model throughout, and no device access
  completes while the host has held its line exclusive since before the
  access was issued.

.. list-table:: Bias flip tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``flip_host_dev_page``
     - host RdShared, RdOwn and WrLine to device-biased pages whose line is
       modified in the bank, exclusive in the bank, or not cached, at the
       DDR5 home and in an HBM frame; one ``HOST_BIAS`` each, the answer
       after the table write, the entry host-biased with its other fields
       kept, then the line from both sides and in memory
     - page bias, design review finding 5
   * - ``flip_park_full``
     - misses to two lines of one bank on a device-biased page with slow
       memory, 40 device reads and two writes of the first line behind them
       (more than the bank's 32 replay entries), then host requests to a
       third line in that bank and to a line in another bank; everything
       completes with OKAY and exact data
     - design review finding 5, parked requests
   * - ``flip_to_device_host_m``
     - software flip to device bias while the host holds eight lines
       modified, eight exclusive or shared, and the bank holds eight
       modified; a DirtyEvict crosses the start of the flip; every host copy
       is back-invalidated, dirty data is read back by the device and found
       in memory, and later device writes meet no snoop; a second flip to
       device bias writes nothing; a START to host bias written while a flip
       is busy is ignored
     - bias flips, design review finding 6
   * - ``flip_random``
     - software flips both ways of four pages under random host and device
       traffic on those pages, with host requests to device-biased pages
       flipping them back; every software flip ends DONE with its own table
       write, and at the end every entry matches the model and every line
       of the four pages, read once after the drain, is found at its home
     - bias flips under traffic
   * - ``flip_host_while_busy``
     - host RdShared and RdOwn or WrLine to a device-biased page at six
       offsets into a software flip of another page (whose drain takes eight
       host-modified lines), so the flip they ask for waits for the flip
       slot; both flips end, the requests are answered, data exact
     - one flip at a time, flips asked for by host requests
   * - ``flip_busy_dev_traffic``
     - as ``flip_host_while_busy``, with random device reads and writes on
       ten lines of the device-biased page from all four ports throughout,
       then every line read back
     - flips asked for by host requests under device traffic
   * - ``flip_vs_promotion``
     - the access that makes a page cross its threshold and a flip of the
       page in one window, four offsets, both directions; a candidate that
       finds the flip in flight may be dropped (DROPPED_CANDIDATES), and
       then fresh fills make it cross again; the entry ends with the
       promoted frame and the flipped bias, data exact at its home
     - flip against promotion
   * - ``flip_error``
     - a read error on the remap table line for a flip to device bias, and
       write errors for a flip to host bias and for a flip to device bias
       whose drain took host-modified lines; ``FLIP_ERR`` from source 14,
       FLIP_STATUS.ERROR, the entry unchanged, a host read that logs no
       ``HOST_BIAS`` after a failed flip to device, exact data, then the same
       flip succeeds
     - error table (flip)

``flip_park_full`` cannot see the replay queue, so that it is full is known
only from the request count. In ``flip_vs_promotion`` the promotion has so
far always started before the flip or after it ended, so the dropped
candidate path has not been reached. The specification does not say whether
FLIP_STATUS.BUSY covers flips that host requests start, nor whether a
software flip is merged into a running flip of the other direction. The
tests assume BUSY covers software flips only and that a software flip always
writes its own bias.

.. list-table:: Bias flip results in the last ``make test`` (run by ``.ci/run``)
   :header-rows: 1

   * - Test
     - Seeds
     - Result
   * - ``flip_host_dev_page``, ``flip_to_device_host_m``, ``flip_error``,
       ``flip_vs_promotion``, ``flip_host_while_busy``, ``dev_bias``
     - 1
     - pass
   * - ``flip_park_full``
     - 1, 5
     - pass
   * - ``flip_random``
     - 1, 2
     - pass
   * - ``flip_busy_dev_traffic``
     - 1
     - pass

Tenant targets
--------------

Two tests measure the requirements' isolation and migration-bandwidth
targets. Each prints its figures and fails when a figure misses its target.
Their classes are in ``tb_iso_tests.svh``.

``iso_victim`` runs a victim tenant alone and then beside an aggressor in one
run, with no reset between the two phases. The victim's lines stay cached
from one phase to the next, so the shared phase starts from the same warm
state that the solo phase ended in. The memory models answer every access in
exactly 100 cycles and never hold ``READY`` low.

.. list-table:: ``iso_victim`` configuration
   :header-rows: 1

   * - Setting
     - Victim (tenant 3, port 0 or ``+VICTIM_PORT``)
     - Aggressor (tenant 9, the other three ports)
   * - WAY_MASK
     - 0x000F
     - 0xFFF0 (every tenant but the victim)
   * - MSHR_MIN, MSHR_MAX
     - 16, 128
     - 0, 96 (``+AGGRESSOR_MSHR_MAX``)
   * - INGRESS_RATE, INGRESS_DEPTH
     - 0 (unregulated)
     - 256 (one line per cycle), 64 (``+AGGRESSOR_RATE``); 0 (unregulated)
       in ``iso_victim_full``
   * - working set
     - 128 pages (512 KiB), preloaded
     - 4,096 further pages (16 MiB), so nearly every access misses
   * - traffic
     - single-line reads, eight open at a time, each on its own ID, and 3%
       full-line writes on IDs of their own; lines drawn uniformly
     - single-line reads and full-line writes offered every cycle on all
       three ports, up to 32 of each open per port (``+AGGRESSOR_WRITES``
       sets the write chance, 100% by default)

The victim's pages are random except for their low six page-number bits,
which pick the 16 sets of every bank that a page's lines fall in. Two pages
share each of 52 such groups and six pages share each of four groups, so one
sixteenth of the victim's sets hold six of its lines for four ways. This gives
the victim capacity misses in both phases, which the latency figure needs.

The run first reads every victim line once (compulsory misses), then runs
the victim alone for 10,000 cycles, measures it alone for 40,000 cycles
(``+CYCLES``), turns the aggressor on, waits 10,000 cycles (``+WARM``) and
measures again for 40,000 cycles. For each phase the test takes:

* the hit rate, from the change of the victim's HITS and MISSES registers
  over the phase,
* the latency of every victim read queued in the phase, from the cycle the
  testbench queues it at the victim's port to its ``R`` beat, and
* the miss latency, the mean over the reads slower than 100 cycles. No read
  that goes to memory can be faster, because the memory alone takes 100
  cycles, and each read has its own ID, so no hit waits for an older miss in
  ID order.

The targets are ``shared hit rate / solo hit rate >= 0.95`` and ``shared miss
latency / solo miss latency <= 1.15``. The test also prints the mean latency
of the fast reads, the DDR5 and HBM reads of each phase, and how often the
remap table lines that hold the victim's entries were read.

``mig_bandwidth`` gives four tenants different migration budgets and keeps
more promotion candidates coming than any budget allows. Each tenant reads
on its own port, eight reads open, eight untouched lines of one page after
another (lines 0, 9, 18 and so on), so every page is filled eight times from
DDR5 and crosses a threshold of 4. Promotion is on and demotion is off.
There are 4,096 usable frames, every tenant has a frame quota of 1,024 and a
hotness quota of 4,096, and the epoch sweep is off. The memory models have
their default random latency and backpressure. By default a tenant's pages
follow one another, so 16 of them share each remap table line, and
``+PAGE_STRIDE=16`` puts each page on a table line of its own.

.. list-table:: ``mig_bandwidth`` tenants
   :header-rows: 1

   * - Tenant
     - Port
     - MIG_RATE
     - MIG_DEPTH
     - Budget over 200,000 cycles
   * - 1
     - 0
     - 8
     - 64
     - 6,250 lines
   * - 6
     - 1
     - 16
     - 64
     - 12,500 lines
   * - 11
     - 2
     - 32
     - 128
     - 25,000 lines
   * - 14
     - 3
     - 48
     - 256
     - 37,500 lines

The budget is the bucket's refill over the window, ``MIG_RATE * 200,000 /
256`` lines. The window opens 20,000 cycles after promotion is turned on, once
every bucket has spent its starting depth, so the depth is left out. A page
operation takes its 64 tokens when it starts, and the testbench sees the start
as the frame table write that hands the page its frame (the engine writes it
before the copy, right after it reads the remap entry). The measured traffic
is 64 lines for every such write of the tenant in the window, and it must lie
within 5% of the budget. The promotions committed in the window, from the
remap table writes, must lie within 5% as well. At the end the tables must
agree at rest, PROMOTIONS must match the commits and no fault may be logged.

.. list-table:: Tenant target results (seed 1)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make command
   * - victim hit rate with the aggressor, over its solo hit rate
     - at least 0.95
     - 1.0016 (0.9395 over 0.9380)
     - ``make test SUITE=dv/top TESTS=iso_victim``
   * - victim mean miss latency with the aggressor, over its solo figure
     - at most 1.15
     - 1.0758 (149.6 cycles over 139.1)
     - ``make test SUITE=dv/top TESTS=iso_victim``
   * - migration traffic started, over the budget, tenants 1, 6, 11 and 14
     - 0.95 to 1.05
     - 1.0035, 0.9933, 1.0010, 1.0001
     - ``make test SUITE=dv/top TESTS=mig_bandwidth``
   * - migration traffic committed, over the budget, same tenants
     - 0.95 to 1.05
     - 0.9933, 0.9984, 1.0010, 1.0001
     - ``make test SUITE=dv/top TESTS=mig_bandwidth``

Both tests were run from the binary of ``make test SUITE=dv/top`` with the
runner's command line, because the runner timed ``iso_victim`` out at 1,200 s
on the loaded machine. Before the busy bits, ``iso_victim`` seed 1 gave
0.9967 and 1.1606 (161.3 cycles over 139.0).

``mig_bandwidth`` failed at first on the table-line overlaps described below,
and passes since the migration engine keeps its table reads apart from
commits (last ``make test``, run by ``.ci/run``). Seed 2 was run once from
the same build, outside ``tests.txt``, and gave started ratios of 1.0035,
0.9933, 1.0010 and 1.0001 and committed ratios of 0.9933, 0.9933, 0.9984 and
0.9984, with 131 of the remap table line overlaps described below.

Before that fix, ``mig_bandwidth`` met its figures, but the HBM model logged 115 accesses to a
remap table line while a write of that line is in flight (44 reads that
arrive during a write, 71 writes that arrive during another access). A run
with ``+TRACE_TIERS`` shows that the writes are promotion commits, and the
other access reads the same table line for another page of that line, by a
walk or by the engine's entry read (the ports do not show which). The
specification allows no such overlap. With ``+PAGE_STRIDE=16`` the same run passes with no such
error, and its figures are 1.0035, 0.9933, 1.0010 and 1.0001 started and
1.0035, 0.9984, 0.9984 and 1.0001 committed.

``mig_table_line`` reproduces the overlap in a few thousand cycles. Sixteen
pages of one remap table line, four for each of tenants 2 to 5, are each
filled eight times at once with a threshold of 8, so all sixteen cross, find a
place in their tenant's queue and promote. The test then checks that all
sixteen reached HBM, the tables at rest, PROMOTIONS, a read-back of four of
the pages from their frames and an empty fault queue. On seed 1 (``make test
SUITE=dv/top TESTS=mig_table_line``) every page promotes and every check of
data, tables and counters passes, but the HBM model logs a promotion's
commit write to the table line while a read of it is in flight, and 250
cycles later a read of the line while another commit write is in flight.

In ``iso_victim`` the victim's misses used to take 4.46 times their solo
latency, while its hits stayed fast. A scratch build that stamped each victim
fill at the bank's lane queue, the lane's translate stage, the memory port and
the memory (a bound module that is not kept in the repository, so its figures
are not repeated here) showed that the time from the memory port's ``AR`` to
the answer did not grow at all. Nearly all of the rise was spent in the bank
waiting for room in its lane queue, in that queue, and in the lane's translate
stage and miss unit.

Every aggressor access needed a walk, because its 4,096 pages were not yet in
the remap cache, and the walker had eight walks for the 32 lookups of the four
lanes. The aggressor's requests held all eight pending requests and lookups of
every lane while they waited for walks. A victim fill, whose entry was in the
remap cache, then waited in the translate stage for a free slot, the fills
behind it waited in the bank's lane queue, and the bank's other fills waited
for room in that queue.

The lanes now keep a share of their pending requests, lookups and translation
buffer entries for other tenants (tenant shares in the lane document), and the
walker has 32 walks, more than the 24 lookups one tenant can have open. The
aggressor also moves faster, because its walks no longer queue (17,180 DDR5
reads in the shared phase against 4,150 before). What is left of the rise is
spent behind aggressor requests that wait at their share in the translate
stage (in the bank and its lane queue) and in the victim's own translation,
which was not broken down further. The write tracker checks that used to fire
in this test (``b_not_idle``, ``b_within_bound`` and ``b_in_order``) did not
fire in these runs.

The busy bits and the share wait queue (tenant shares in the lane document)
took the next step. On the tree before them ``iso_victim`` seed 1 had risen
to 1.1606 (161.3 cycles over 139.0), with the solo figure unchanged from the
last measurement, and ``iso_victim_full`` seed 1 gave 1.5162 (210.7 over
139.0). The cause of the rise from 1.1458 was not isolated, because no older
tree was built again to compare. A scratch probe of that tree (a module in
the testbench that is not kept) counted the cycles in which a bank offered
its lane a request that the lane did not take. There were none in the solo
phase, and 3,500 to 18,000 per 10,000 cycles over the four banks in the
shared phase, of which 200 to 950 had a victim request at the head.
With the busy bits and a one-entry share wait register, ``iso_victim`` seed 1
gave 1.0798 (150.1 over 139.0) and ``iso_victim_full`` seed 1 gave 1.1313,
but the lane test ``tenant_busy`` failed with victim waits of 110 and 118
cycles, so the register became a four-entry queue. The figures of the final
tree are in the tables above and below and in the README. The victim's hits
slow from 17.1 to about 23 cycles at full rate, and the aggressor's walks
evict the victim's remap entries (25 to 49 reads of its table lines in each
shared phase), which the lanes cannot change.

A review of the busy bits then found that the bank kept feeding a busy
tenant for a few cycles after each freed share slot, because the bit lagged
the shares by two cycles and the bank chooses its candidates a cycle ahead
(design review B1). The lane test ``tenant_busy`` could not show it, because
its bank model offers one request at a time. ``tenant_busy_queue`` uses a
bank model with a three-entry lane queue and a candidate chosen a cycle
ahead, and it failed before the fix (lane document, Tests). The lane now
keeps a tenant busy for the bank while it has a request set aside. With
that, ``iso_victim_full`` passes on all four seeds (Results below) and
``iso_victim`` seed 1 gives 1.0758 against 1.0710 before.

All features at once
--------------------

``tier_all_random`` turns every tiering feature on together, so that the
units meet each other under load the way they will in the field. It picks a
random configuration for all 16 tenants within the specification's rules,
drives random traffic on the four device ports and both host ports over a
working set that is bigger than the HBM frames it may use, and injects
memory errors into copies, table walks and the frame allocator's tables.
Every device and host read is checked against the flat reference model as
in every other test. ``tier_reset_mid`` runs the same set-up and resets the
block in the middle of a promotion and of a demotion. Both live in
``tb_all_tests.svh``.

The configuration is chosen once per seed and printed at the start of the
log:

.. list-table:: Random configuration
   :header-rows: 1

   * - Setting
     - Range
   * - usable frames
     - 16 to 28, so the CLOCK hand runs and tenants reach their quotas
   * - FREE_WATERMARK, EPOCH_CYCLES
     - 3 to 8, and 1,024 to 4,096 cycles
   * - WAY_MASK
     - one to four random ways per tenant
   * - MSHR_MIN, MSHR_MAX
     - 0 to 8 (so the minimums add up to at most 128), and the minimum plus
       8 to 128
   * - HOT_THRESHOLD, HOT_QUOTA
     - 8 to 32 (zero for about one tenant in ten), and 64 to 1,024
   * - FRAME_QUOTA, FRAME_MIN
     - 1 to 5, and 1 or 2 for about a quarter of the tenants while the
       minimums stay within half the frames
   * - INGRESS_RATE, INGRESS_DEPTH
     - unregulated for half the tenants, else 256 to 2,048 and 64 to 512
   * - MIG_RATE, MIG_DEPTH
     - unregulated for 40% of the tenants, else 128 to 1,024 and 64 to 256
   * - memory models
     - minimum latency 4 to 20, maximum 30 to 120 cycles more, ready 50% to
       95% of cycles

The working set is 40 pages (32 in ``tier_reset_mid``) whose page numbers
are 256 apart, so that line ``i`` of every page falls into the same bank
set, and 24 random lines of each. With one to four ways per tenant the lines
keep missing, so fills keep counting towards the hotness thresholds. Every
device burst takes a random tenant. Every few thousand cycles the traffic
moves to a random third of the pages, so pages that were hot go cold and the
CLOCK hand demotes them when frames run short. Two pages start device-biased
and must keep their bias through their migrations.

Every 100 cycles the test pops the fault queue, ends error windows that have
run their time, and with a chance of 6% opens a new one (``+NO_ERRORS``
turns them off). While a window is open or its lines are still in doubt,
the queue is popped every 20 cycles.

.. list-table:: Injected memory errors
   :header-rows: 1

   * - Kind
     - What fails
     - Faults allowed
   * - ``copy_read``
     - DDR5 reads of every line of a hot page in DDR5 (promotion copy reads
       and fills)
     - ``FILL_ERR``, ``COPY_ERR``
   * - ``frame_read``
     - HBM reads of the frame of a cold page in HBM (demotion copy reads and
       fills)
     - ``FILL_ERR``, ``COPY_ERR``
   * - ``copy_write``
     - every write into the next frame taken for a promotion, until the frame
       is released
     - ``COPY_ERR``, ``WB_ERR``
   * - ``remap_read``
     - reads of the remap table line of a hot page in DDR5 or of a page being
       copied
     - ``WALK_ERR``, ``FILL_ERR``, ``WB_ERR``, ``COPY_ERR``, ``FLIP_ERR``
   * - ``remap_write``
     - writes of the remap table line of a page being copied (its commit)
     - ``COPY_ERR``, ``FLIP_ERR``
   * - ``frame_table_write``
     - writes of one frame table line of the usable frames
     - ``FRAME_ERR``
   * - ``bitmap``
     - reads or writes of the accessed bitmap line
     - ``FRAME_ERR``

The memory models record every access they answer with an error. At the end
every fault must have an injected error of a matching kind behind it (same
line, or same page for ``COPY_ERR``, ``WALK_ERR`` and ``FLIP_ERR``), and
every failed access must have raised one of the faults its row allows,
unless the fault queue overflowed. A failed ``copy_write`` frame that still
commits is an error at once. Frames whose frame table entry write failed
stay out of use until the next rebuild, so ALLOC_STATUS at the end must be
the usable frames less the pages in HBM and less those frames. The test then
resets the block and, after the rebuild, expects every frame back and the
tables to agree with no orphan left.

Checks
~~~~~~

These run beside the tiering checks above, from the testbench only:

* After every remap or frame table write, both tables are read back from
  the HBM model (not from the watch's own bookkeeping): no frame is named by
  two pages of the working set, every page in HBM names a valid frame entry
  of the same tenant that names it back, and no tenant holds more valid,
  not-yet-released frame entries than its FRAME_QUOTA.
* At a promotion's commit, every line of the frame must have been written
  since the frame table write, so no line is left uncopied, and every DDR5
  write of a line after its copy landed must be matched by a further frame
  write of the line (a write to a copied line goes to both). A demotion's
  commit likewise needs a DDR5 write of every line.
* Every cycle, the host holds no line of a page whose remap entry is
  device-biased. With the existing check that no device access completes
  while the host has held the line exclusive since before it was issued,
  this covers a line being writable on both sides.
* With ``+FLIPS``, a remap write that changes the bias may change nothing
  else, and one that turns a page device-biased finds the host holding none
  of its lines.
* PROMOTIONS and DEMOTIONS of every tenant equal the commits seen since the
  last reset, and with a migration bucket no tenant's committed lines exceed
  ``max(DEPTH, 64) + RATE * n / 256`` (commits only, a bound from below).
* ``tier_all_random`` needs at least 24 promotions and 12 demotions
  (``+PROMOTIONS`` and ``+DEMOTIONS`` change the goal).

Seed 3 runs for 48,000 cycles instead of 40,000. With the demotion offer of
the frame allocator registered in the migration engine, its 40,000 cycles
committed 11 demotions, and 48,000 commit 19 demotions and 36 promotions.
The goal stays as above. Seed 5 runs for 48,000 cycles for the same reason.

``tier_reset_mid`` waits until a promotion is 60 to 260 cycles past its
frame table write, or a demotion has written one of its lines to DDR5 at
least 20 cycles earlier while the table still puts the page in HBM, and
resets there. Each reset presents a read on every device port in the first
cycle of traffic enable and needs it taken within three cycles. After the
rebuild the tables must agree both ways with no orphan frame entry and
ALLOC_STATUS must count every frame that no page holds, and at least one
promotion must commit in the traffic that follows. With ``+FLIPS`` it also
resets while FLIP_STATUS.BUSY is set. The reference model keeps every value
a line ever held, because dirty lines in the banks are lost with a reset.

Bias flips
~~~~~~~~~~

``+FLIPS`` adds software flips of random pages in both directions
(FLIP_PAGE and FLIP_CMD with a random paying tenant, when FLIP_STATUS.BUSY
is clear) and host requests to device-biased pages, which must flip the page
back first. The two pages that start device-biased, the software flips and
the host requests all go through the bias model of the Bias flips section
above, so its checks run here too: no snoop for a device-biased page except
a drain, no GO or Cmp while the page's entry holds device bias, and every
``HOST_BIAS`` popped from the fault queue must name a host request that could
have found its page device-biased. The test treats the last software flip as
ended once FLIP_STATUS shows DONE or ERROR with BUSY clear. A reset ends every
flip, so the bias model forgets the flips asked for and the ``HOST_BIAS``
faults it still wanted (the reset may clear the queue before they are read).
At the end of ``settle`` every flip asked for by host requests must have
logged at least one ``HOST_BIAS``. Without ``+FLIPS`` the host stays off the
device-biased pages and any ``HOST_BIAS`` is an unexplained fault.

``tests.txt`` runs ``tier_all_random`` with ``+FLIPS`` on seeds 4 and 5 and
``tier_reset_mid`` with ``+FLIPS`` on seed 3. In the last ``make test`` (run
by ``.ci/run``) every ``tier_all_random`` and ``tier_reset_mid`` row of
``tests.txt`` passed. Further seeds were run once outside ``tests.txt``, with
the plusargs of its rows, on builds of this round's branches:

.. list-table:: All-features results outside tests.txt
   :header-rows: 1

   * - Run
     - Result
   * - ``tier_all_random`` seeds 6, 8 and 10 with ``+FLIPS``, seed 7 with
       ``+FLIPS`` after the frame allocator fix
     - pass
   * - ``tier_reset_mid`` seeds 4 to 6, and seed 1 with ``+FLIPS`` after the
       frame allocator fix
     - pass
   * - ``tier_all_random`` seed 9 with ``+FLIPS``
     - failed the quota check before the frame quota rule of the
       specification was followed (an aborted promotion's frame), not run
       since

Seed 4 with ``+FLIPS`` sits close to its activity minimum of 12 demotion
commits: a build between this round's changes reached 11 and failed, and the
final tree passes. Before the frame allocator fixes, seed 5 and seed 7 with
``+FLIPS`` stopped on the allocator's assertion ``drop_for_waiting`` and seed
3 gave a tenant a frame beyond its FRAME_QUOTA.

Assumptions
~~~~~~~~~~~

The specification now settles two outcomes that this test meets, and leaves
two open:

* Host link, Outcomes: a WrLine whose fill or bias read fails ends with
  GO_ERR and writes none of its bytes. The host model accepts GO_ERR for a
  WrLine to a line with an injected error and takes its write out of the
  reference model, so later reads of the line are still judged exactly.
* Memory ports: a write-back whose table walk fails is dropped with
  ``WB_ERR``, and the line then reads what memory holds. The test cannot
  tell when the drop happened, so while a remap table line fails its reads,
  reads of its pages are not judged, and a line with a ``WB_ERR`` may
  afterwards hold any value it held before. ``wb_walk_err`` checks the exact
  outcome. A ``WB_ERR`` that finds the fault queue full is dropped like any
  other fault (Registers, Fault queue), so when FAULT_OVERFLOW is seen while
  a page is in doubt, every line of that page may afterwards hold any value
  it held before. ``wb_err_overflow`` builds that case.
* Frames, Migration: a failed frame-table write leaves the frame out of use
  until the next rebuild, but the specification does not say whether its
  tenant still holds it. The design gives the tenant a new frame in its
  place. The test takes a frame whose entry write failed as held by no
  tenant, so the quota checks leave it out.
* Frames, Migration: an aborted promotion's frame goes back to the free list
  only after every access routed to it has completed, but the specification
  does not say whether its tenant still holds it until then. The test counts
  it as held while its frame table entry is valid. The design may give the
  tenant a new frame in that time, which fails seed 3.

Lines of a page whose fills may fail are not judged from the opening of the
error window until 900 cycles after its end, because a partial write beat
whose fill failed is not applied and the testbench learns of that only from
the write's ``BRESP``. The memory models allow a write to a source line
while a read of it is in flight on pages with injected errors only, which is
the specification's one exception (a copy read left in memory by an aborted
operation).

Cover points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports do not show which lines a copy has finished, so routing is
inferred from the memory traffic of a page between its frame table write and
its commit. A promotion's copy never reads the frame and never writes DDR5,
and a demotion's copy never reads DDR5, so those accesses are lanes.

.. list-table:: Cover points of the all-features tests
   :header-rows: 1

   * - Name
     - Event
     - Reached by
   * - ``all_route_read_copied``
     - a frame line read during a promotion (read of a copied line from the
       destination)
     - ``tier_all_random`` (required), ``tier_reset_mid``
   * - ``all_route_read_uncopied``
     - two DDR5 reads of a line before its copy landed in the frame (a lane
       read from the source)
     - ``tier_all_random`` (required), ``tier_reset_mid``
   * - ``all_route_write_source``
     - a DDR5 write of a line before its copy landed (write to an uncopied
       line goes to the source)
     - ``tier_all_random`` (required), ``tier_reset_mid``
   * - ``all_route_write_both``
     - a DDR5 write of a line after its copy, matched by a frame write
     - ``tier_all_random`` (required), ``tier_reset_mid``
   * - ``all_demote_read_copied``, ``all_demote_write_source``,
       ``all_demote_write_both``
     - the same cases during a demotion
     - ``tier_all_random`` (required), ``tier_reset_mid``
   * - write waits while its line's copy is in flight, write waits for the
       commit
     - not observable: a held write looks at the memory ports exactly like
       one issued later; the data check and the write-to-both rule above
       judge its outcome
     - none
   * - ``all_abort_copy_read``, ``all_abort_copy_write``,
       ``all_abort_remap_read``, ``all_abort_remap_write``,
       ``all_abort_demote_copy_read``
     - a failed access of that kind answered by ``COPY_ERR``
     - not required, because which error meets a copy depends on the seed;
       in the runs below seed 1 reached the copy read, seed 2 the remap read,
       and all three seeds the copy write, the remap write and the demotion
       copy read; ``mig_copy_error`` requires every cause but the demotion
       copy read
   * - ``all_frame_error``, ``all_walk_error``
     - a failed frame table or bitmap access answered by ``FRAME_ERR``, a
       failed walk by ``WALK_ERR``
     - ``tier_all_random`` (``all_walk_error`` on seeds 1 and 2), not
       required
   * - demotion copy write error
     - not injected: a DDR5 write error would also lose lane write-backs of
       the page, which the testbench cannot tell apart
     - none
   * - ``all_dirty_evict_in_copy``
     - a DirtyEvict sent for a page between its frame table write and its
       commit (requirements corner case)
     - ``tier_all_random`` (required), ``tier_reset_mid``; also
       ``mig_dirty_evict_copy``
   * - ``all_walk_near_commit``
     - a read of a page's remap table line in the 150 cycles before its
       commit (requirements corner case)
     - ``tier_all_random`` (required); also ``mig_remap_race``
   * - ``all_quota_reached``
     - a frame take that brings its tenant to its FRAME_QUOTA (requirements
       corner case)
     - ``tier_all_random`` (required), ``tier_reset_mid``; the quota hand
       itself is judged in ``mig_quota_burst``
   * - demotion chosen while a promotion of the same page is queued
     - not observable in random traffic, because the candidate queue is not
       visible at the ports
     - ``mig_demote_queued``
   * - snoop-filter eviction crossing a host write-back
     - the host model counts ``cross_snoop_dirty_evict`` but cannot tell a
       filter eviction from a snoop caused by a device access
     - ``sf_evict_cross``
   * - ``all_reset_in_promotion``, ``all_reset_in_demotion``
     - a reset in the middle of the operation
     - ``tier_reset_mid`` 1, 2 (required)
   * - ``all_flip_to_device``, ``all_flip_to_host``,
       ``all_host_to_device_page``, ``all_reset_in_flip``
     - a bias change seen in the remap table, a host request to a
       device-biased page, a reset while a flip is busy
     - with ``+FLIPS``: ``tier_all_random`` 4 and 5, ``tier_reset_mid`` 3
   * - ``all_walk_write_back_lost``, ``host_wrline_go_err``,
       ``mem_write_over_aborted_copy_read``
     - the assumed outcomes above
     - ``tier_all_random``, not required

Self-check
~~~~~~~~~~

``+ALL_SELFCHECK=<kind>`` plants a fault in these tests' own checkers 15,000
cycles into ``tier_all_random``, and the run must fail. Each kind was run
once on seed 1 with ``+CYCLES=20000`` and failed as it must.

.. list-table:: Deliberate faults in the all-features checkers
   :header-rows: 1

   * - Kind
     - Fault
     - Caught by
   * - ``frame_twice``
     - a page in DDR5 gets the remap entry of a page in HBM, by backdoor
     - the table scan (a frame named by two pages, a page whose frame names
       another page)
   * - ``host_bias``
     - the page of a line the host holds is made device-biased, by backdoor
     - the every-cycle bias check, and the host model's snoop check
   * - ``quota``
     - the quotas the checker knows are set to zero
     - the table scan's quota check

The ``host_bias`` run also stopped on the frame allocator's own
``drop_for_waiting`` assertion about 5,000 cycles after the backdoor write.
The backdoor write breaks the protocol, so the assertion is not taken as a design failure.

Results
~~~~~~~

The runs below come from ``make test SUITE=dv/top TESTS="tier_all_random
tier_reset_mid" JOBS=2`` on the integrated design of this branch (flip path
not built). They were rebuilt and run again after each of the last three
commits of the testbench, which only removed unused state and renamed
constants, and gave the same counts each time. All five pass. Promotions and demotions
are the commits the HBM model saw, including those after the final reset of
``tier_all_random``.

.. list-table:: All-features results
   :header-rows: 1

   * - Test
     - Seed
     - Result
     - Promotions
     - Demotions
     - Checks
   * - ``tier_all_random``
     - 1
     - pass
     - 43
     - 27
     - 8,465,752
   * - ``tier_all_random``
     - 2
     - pass
     - 43
     - 30
     - 8,997,791
   * - ``tier_all_random``
     - 3
     - pass
     - 44
     - 27
     - 8,738,947
   * - ``tier_reset_mid``
     - 1
     - pass
     - 35
     - 17
     - 5,601,372
   * - ``tier_reset_mid``
     - 2
     - pass
     - 33
     - 13
     - 5,824,874

Before the host model and the checks took the three assumptions above,
seed 1 failed on the first two (GO_ERR for a WrLine at cycle 16,922, and
stale data read after ``WB_ERR`` faults of write-backs whose walk failed),
and the soak seed on the third (a tenant with a quota of 3 holding 4 valid
frame entries from cycle 270,883, one of them left by a failed frame-table
write). Because the shared testbench files
changed, ``make test SUITE=dv/top TESTS="mig_* mem_errors dev_bias
rand_coherence tier_all_random tier_reset_mid"`` was run once on an earlier
build of this branch (before the lost-frame rule), and all 24 runs passed.
The rest of ``tests.txt`` was not run again.

Soak
~~~~

``dv/top/soak.txt`` lists a run of ``tier_all_random`` that is too long for
``make test``, and seed 2 of each isolation variant (Isolation under further
aggressor patterns). It takes the tests.txt format and is started on a built
testbench by hand, for example ``build/test/top/obj/tb_top
+TEST=tier_all_random +verilator+seed+101 +verilator+rand+reset+2`` with the
plusargs of its line.

Its one line, seed 101 for 400,000 cycles, was run once, on the first of
those builds, and passed: 56,969,102 checks, 167 promotions and 156
demotions before the final reset, 668 failed HBM and 642 failed DDR5
accesses, and every cover point the test requires. The fault queue
overflowed three times, so failed accesses in the 5,000 cycles before each
overflow were not matched against faults.

Flush order, failed host writes and the corner cases
----------------------------------------------------

These tests live in ``tb_verif_tests.svh``. Two of them check that a range
flush and a bias flip share the probe engine one at a time (Bias flips in the
specification), and two check the outcomes of a failed host WrLine and of a
write-back whose table walk fails (Host link, Outcomes, and Memory ports).
The testbench watches the snoop channels of both host ports itself, so a
test knows when the drain of a flip sent its first and last snoop.

.. list-table:: Flush order and failed write tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``flip_behind_flush``
     - a line-walk flush of 16,384 lines, 1,024 of them dirty, under random
       device bursts and host requests on eight other pages of the range;
       30 cycles in, a software flip to device bias of a page inside the
       range whose 16 lines the host holds, device reads of eight more of its
       lines, and a host RdShared to a device-biased page outside the range.
       FLIP_STATUS is read before STATUS every 10 cycles and must be BUSY
       whenever the flush still is. The drain's snoops and both table writes
       must come after the last busy read, the host's flip after the software
       flip, the grant after the table write, and every quiet dirty line must
       be in memory. ``+PAGE_TRAFFIC`` also sends random bursts to the
       flipped page (so snoops no longer date the drain, and that check is
       dropped), and ``+NO_FLIPS`` runs the flush alone
     - flips behind a flush
   * - ``flush_behind_flip``
     - a flip to device bias of a page whose 64 lines the host holds
       modified; a flush of 4,096 lines (256 dirty) is written as soon as the
       drain's first snoop is seen. STATUS.FLUSH_BUSY must read set at once,
       the flush's first write-back of a dirty line must come after the
       drain's last snoop, and the lines must then be in memory
     - a flush asked for while a flip drains
   * - ``host_wrline_fill_err``
     - partial WrLines whose fill fails (from I and from S), full and partial
       WrLines whose page's table walk fails, and partial WrLines over a line
       the bank holds with the fill error armed; the first four must end
       with GO_ERR, one ``FILL_ERR`` from the line's bank (and ``WALK_ERR``
       from source 13 for a walk), the host copy gone and memory untouched,
       and the last with Cmp and no fault. The line is then read from both
       sides and flushed, and the model, which has taken the failed WrLine's
       write out, must match exactly
     - failed WrLine
   * - ``wb_walk_err``
     - four dirty lines (full and partial device writes) and two clean lines
       of a page at its DDR5 home or in an HBM frame; a flip takes the page's
       translation out of every cache, and the page is flushed while its
       table line fails its reads. Each dirty line must log one ``WB_ERR``
       from its bank with the writing tenant, with at least one
       ``WALK_ERR``, memory must not be written, and later reads must return
       what memory holds
     - write-back dropped after a failed walk
   * - ``wb_err_overflow``
     - as ``wb_walk_err`` for four full-line writes of a page in DDR5, but
       16 fill errors of another page fill the fault queue first, so the
       ``WB_ERR`` and ``WALK_ERR`` faults of the flush are dropped. The
       flush must set FAULT_OVERFLOW, the queue must hold only the 16
       ``FILL_ERR`` faults, memory must not be written, and the reads after
       the doubt on the page ends are judged by the reference model
     - write-back lost with its fault dropped

The host model now takes the write of a WrLine that ends with GO_ERR out of
the reference model (``write_cancel``), where it used to stop checking the
line, so every test with host WrLines to lines with injected errors checks
them exactly afterwards. ``tier_all_random`` still judges a line with a
``WB_ERR`` loosely (see Assumptions), because the ports do not show when its
write-back was dropped.

Results
~~~~~~~

The rows come from ``make test SUITE=dv/top
TESTS="flip_behind_flush,flush_behind_flip,iso_victim,flip_park_full,dev_bias,mig_promote_latency"``
and ``TESTS="host_wrline_fill_err,wb_walk_err"`` on this tree, and the
``+NO_FLIPS`` runs from the binary of an earlier build, started by hand.

.. list-table:: Results of the flush order and failed write tests
   :header-rows: 1

   * - Run
     - Result
   * - ``host_wrline_fill_err`` 1, ``wb_walk_err`` 1, ``flush_behind_flip`` 1
     - pass
   * - ``flip_behind_flush`` 1, and 2 with ``+PAGE_TRAFFIC``
     - pass
   * - ``flip_behind_flush`` 1 ``+NO_FLIPS`` and 2 ``+PAGE_TRAFFIC
       +NO_FLIPS``
     - pass, the flush alone ends after about 18,400 and 25,000 cycles

Before the fix of design review finding R1, both ``flip_behind_flush`` runs
hung. The flush was still busy 160,000 cycles after it started, the flipped
page saw no drain snoop and FLIP_STATUS stayed BUSY. The flush's line probe
of a device read parked under the flip's fence waited in that line's chain
for the wake, while the drain that gives the wake waited for the flush. Line
probes now stay out of the line chains, as flip probes do, and the bank unit
tests ``flip_flush_fence`` and ``flip_flush_hit`` show the same case at the
bank.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each corner case was looked for in the log of its test, run on seed 1 with
the trace plusargs (``+TRACE_HOST``, ``+TRACE_TIERS`` and ``+TRACE_MEM``,
which prints every memory access to a line the test watches).

.. list-table:: Evidence that each corner case is reached
   :header-rows: 1

   * - Corner case
     - Test, seed
     - Evidence in the log
   * - host dirty write-back to a line being copied
     - ``mig_dirty_evict_copy`` 1
     - Page ``dc2c1`` takes frame ``11080`` at cycle 1,982 and commits at
       2,251. The DirtyEvict of line ``370b068`` is sent at 2,095, the copy
       writes that line into the frame at 2,145, and the write-back lands at
       DDR5 at 2,195 and in the frame at 2,196, so it met the line's copy and
       went to both copies. All eight evicted lines of the round look alike,
       and ``mig_dirty_evict_during_copy`` counts 40
   * - demotion chosen while a promotion of the same page is queued
     - ``mig_demote_queued`` 1
     - Page ``dc2c1`` (FRAME_QUOTA 1) is promoted at 19,382, the quota hand
       demotes it at 19,982, and with no access in between frame ``11081``
       is taken for the same page at 20,134 and committed at 20,509, so the
       second candidate was queued across the demotion. Round 1 repeats it
       (42,870, 43,360, 43,807). The queue itself is not visible at the ports
   * - snoop-filter eviction crossing a host write-back
     - ``sf_evict_cross`` 1
     - With 16 host-owned lines in one bank set, the 17th RdOwn (line
       ``3bb2a29b``) is sent at 2,911 and the DirtyEvict of ``3b9f9298`` at
       2,912. ``BISnpInv`` of ``3b9f9298`` follows at 2,924 with no device
       access in the window, the host answers RspI with dirty data at 2,925
       and 2,926, and the DirtyEvict gets Cmp at 2,947. Four rounds of 12
       cross this way
   * - remap cache miss racing a commit
     - ``mig_remap_race`` 1
     - Reached loosely. The table line of page ``dc2c1`` is read at 1,536 and
       1,588, the commit writes it at 1,731, and a refetch reads it at 1,785.
       In the other three rounds the nearest read before the commit is 322
       to 447 cycles earlier. No walk was seen within 140 cycles before a
       commit's table write, and the ports cannot show a walk still in
       flight inside the block at the shootdown, so the race itself is not
       shown. The test was not strengthened
   * - tenant whose frame quota runs out in a burst of promotions
     - ``mig_quota_burst`` 1
     - Tenant 4 (FRAME_QUOTA 3) takes frames ``11080`` to ``11082`` at
       2,052, 2,122 and 2,294 and commits them by 2,663. Its fourth
       candidate waits, the quota hand demotes the tenant's own page
       ``1e67c1f`` at 3,059 (entry cleared at 3,116), and the fourth page
       takes frame ``11083`` at 3,174 and commits at 3,479, while the other
       tenants' four frames stay put

Further seeds of the all-features tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tier_all_random`` seeds 6 to 10 (``+CYCLES=40000 +CYCLE_LIMIT=400000
+FLIPS``) and ``tier_reset_mid`` seeds 4 to 6 (``+CYCLE_LIMIT=400000
+FLIPS``) were run once, outside ``tests.txt``.

.. list-table:: Further seeds
   :header-rows: 1

   * - Run
     - Result
   * - ``tier_all_random`` 6, 8, 10
     - pass (30, 40 and 36 promotions, 13, 22 and 32 demotions, 25 to 31
       flips each way)
   * - ``tier_all_random`` 7
     - stops at cycle 42,392 on the frame allocator's assertion
       ``drop_for_waiting``, the known issue already listed for this seed
   * - ``tier_all_random`` 9
     - fails the quota check at cycle 23,376. Tenant 8 (FRAME_QUOTA 1) takes
       frame ``11084`` for page ``500e00`` at 22,162 while the test fails
       every write into that frame, so the promotion aborts. Frame ``11090``
       is taken for the same page at 23,376 while ``11084`` still has its
       valid entry, which is cleared only at 23,419. This is the open point
       of seed 3 (Assumptions)
   * - ``tier_reset_mid`` 4, 5, 6
     - pass, each with a reset in a promotion, in a demotion and in a flip

None of these seeds was added to ``tests.txt``.

Failed flips, parked requests, eight copies and lost write-backs
-----------------------------------------------------------------

These tests live in ``tb_close_tests.svh``. They take the failing cases of
design review rows R2, R4, R5, R6 and T6 to the top level and check the rules
the specification states for them. A flip to host bias that fails answers its
host request with one GO_ERR and never asks again. A failed flip leaves no
bank copy whose bias disagrees with the table. A flip never waits for another
tenant's migration tokens, and a flip asked for by tenant B ends within 4,096
cycles of B's host request while B's device reads in the same bank complete
within 4,096 cycles. Up to eight page copies run at once. After a failed
write-back every read of the line, from either side, returns what memory
holds.

.. list-table:: Tests of failed flips, token waits, eight copies and lost write-backs
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``flip_park_mshr``
     - tenant 5 with MSHR_MAX 2 sends two host RdShared to untouched lines of
       one bank on a device-biased page, and the flip's table write is held
       at its HBM port until a device read of tenant 5 to another line of the
       bank and 36 reads of other tenants to that line have reached the bank;
       every access must then complete with OKAY, the host reads be granted
       and the data match the model, four rounds
     - design review R2
   * - ``flip_token_wait``
     - tenant 5 with MIG_RATE 1 spends its bucket on one flip, then sends host
       RdShared to 24 device-biased lines that one bank holds (two pages) and
       device reads chain behind six of them; tenant 6 then asks for four
       flips by host requests (two in that bank) and keeps eight device reads
       open in the bank. Each of tenant 6's flips must write the table within
       4,096 cycles of its request and each of its reads complete within
       4,096 cycles of being queued; tenant 5's two flips must not write the
       table before its bucket could hold 64 tokens again (16,384 cycles per
       flip after its first request) and its requests must be answered by
       then plus 8,192 cycles; prints every figure
     - design review R4, flip bound
   * - ``flip_err_table_read``
     - a host RdShared, RdOwn or WrLine hits a line the bank holds on a
       device-biased page whose remap table line then answers reads with
       SLVERR, and a device read misses on the page during the flip; the host
       request gets exactly one GO_ERR, one ``HOST_BIAS`` and one ``FLIP_ERR``
       (source 14, its tenant, first line of the page) are logged, the entry
       is unchanged, the device read ends, and later device traffic and a new
       host request (which flips the page) are exact, six rounds
     - design review R5
   * - ``flip_err_table_write_host``
     - as ``flip_err_table_read``, with the flip's table write answered
       SLVERR instead
     - design review R5 and R6
   * - ``flip_table_write_err``
     - software flips to device bias (host holds eight lines M, E and S, the
       bank eight M and E) and to host bias (the bank holds eight lines of
       the device-biased page), each with the table write answered SLVERR;
       FLIP_STATUS.ERROR, one ``FLIP_ERR`` and the entry unchanged, then host
       reads and ownership of the lines the drain marked, device writes over
       them, 3,000 cycles of random traffic from both sides, and the page
       read back and found at its home; the bias model, the host-exclusive
       check and the scoreboard run throughout
     - design review R6
   * - ``mig_eight_copies``
     - DDR5 answers in 1,500 to 2,000 cycles and HBM in 20 to 40, twelve
       usable frames; four candidates of tenant 4 and three of tenant 8 wait
       while promotion is off, and a page of tenant 11 placed in a frame
       before reset is the CLOCK hand's victim once demotion is on; both are
       turned on together, every page is read back after its commit and found
       at its home at the end. The span of each operation is taken from the
       memory models, from its first copy read to the ``B`` of its last copy
       write before its commit, and at least eight spans must overlap at one
       cycle; prints ``copies_in_flight``
     - eight page copies in flight
   * - ``wb_err_after_grant``
     - a partial device write makes a line dirty in the bank and a host RdOwn
       is granted over it; the write-back then fails, because the page's
       table line answers SLVERR after two flips took the translation out of
       every cache (seed 1, ``+WB_FAIL=walk``), or because the line's memory
       write is answered SLVERR (seed 2, ``+WB_FAIL=write``); one ``WB_ERR``
       with the writer's tenant, memory unchanged, and after 500 cycles a load
       from any host copy, device reads and a host RdOwn must all return what
       memory holds, six rounds
     - design review T6
   * - ``iso_victim_full``
     - ``iso_victim`` with the aggressor unregulated (INGRESS_RATE 0), seeds 1
       to 3, and with the victim on port 3 and the aggressor on ports 0 to 2
       (seed 4, ``+VICTIM_PORT=3``); both isolation figures are printed and
       must meet their targets
     - isolation target at full rate

Results
~~~~~~~

The runs below are of ``make test SUITE=dv/top`` with ``TESTS`` naming these
tests, on this tree, whose RTL does not follow these rules yet. The last
versions of ``mig_eight_copies`` and ``flip_token_wait`` were run from their
binary by hand, with the runner's command line, because the runner's build of
them ran past its 1,800-second limit on the loaded machine (the binary was
complete). Every test fails, and each failure is the case of its design review
row or of its target. None of them is listed in the known issues yet.
``iso_victim`` seed 1 with today's aggressor rate of 256, run from the same
binary by hand, still passes with the figures in Tenant targets.

.. list-table:: Results of these tests on this tree
   :header-rows: 1

   * - Run
     - Result
   * - ``flip_park_mshr`` 1
     - fails. In round 0 the two host reads of tenant 5 are sent at cycles
       1,048 and 1,049 and the flip's table write is held from 1,245 to
       1,675. At 21,675 neither host read is answered and none of the 37
       device reads of the chained line has returned, and the watchdog stops
       the run at 150,000
   * - ``flip_token_wait`` 1
     - fails. Tenant 6's first flip, asked at 2,263, writes no table entry
       within 4,096 cycles and is answered only after both of tenant 5's
       flips, whose table writes come 16,569 and 32,955 cycles after tenant
       5's first request at 1,251. Tenant 6's reads in bank 0 queued at 2,261
       take up to 15,813 cycles. Its later flips write the table 171 to 331
       cycles after their requests
   * - ``flip_err_table_read`` 1
     - fails in all six rounds. The host request is not answered within
       20,000 cycles, and the fault queue overflows with 15 ``FLIP_ERR``
       entries, because the request asks for the flip again after each
       failure
   * - ``flip_err_table_write_host`` 1
     - fails in all six rounds. In round 0 the RdShared of line ``4542b805``,
       sent at 1,215, is granted at 1,346 while the remap entry holds device
       bias, and a RdShared of line ``4542b814``, which the bank held, is
       granted at 1,486 with no ``HOST_BIAS`` and no flip. In round 1 a snoop
       reaches a line of the device-biased page at 1,989
   * - ``flip_table_write_err`` 1
     - fails. In round 0 (to host bias) seven host requests to lines the bank
       held, sent at 1,411 to 1,414, are granted at 1,426 to 1,429 while the
       entry holds device bias, and snoops reach lines of the device-biased
       page at 1,443. In round 1 (to device bias) the host requests to the
       lines the drain marked, sent at 5,863, are never answered, four
       ``HOST_BIAS`` faults name the host-biased page, and the run hangs until
       the watchdog
   * - ``mig_eight_copies`` 1
     - fails with ``copies_in_flight=7``. Six promotions and the demotion
       overlap at cycle 19,451, when the seventh promotion starts its copy
       after one of the first six has ended
   * - ``wb_err_after_grant`` 1 and 2
     - fail in all six rounds of both seeds. The host keeps its GO_E copy
       after the ``WB_ERR``, and its load 500 cycles later returns the lost
       write while memory and device reads return the older data (seed 1,
       line ``46cabdb5`` at 2,173, and seed 2, line ``a47987e9`` at 1,716)
   * - ``iso_victim_full`` 1, 2, 3 and 4
     - all four seeds pass since the busy bit fix (design review B1): a hit
       rate kept of 1.0003, 1.0007, 1.0012 and 1.0033 of solo and a mean
       miss latency rise of 1.1207 (155.9 cycles over 139.1), 1.1093 (153.8
       over 138.7), 1.1216 (155.8 over 138.9) and 1.1093 (154.0 over 138.9).
       Before the fix seed 1 failed the latency target and seeds 2 to 4
       passed in the coverage run of ``.ci/run`` on the merged tree: a hit rate kept of
       0.9965, 0.9967, 0.9979 and 0.9956 of solo (target at least 0.95) and a
       mean miss latency rise of 1.1543, 1.1334, 1.1366 and 1.1157 (target at
       most 1.15). On the isolation branch, before the write-back buffer and
       bank timing changes were merged, the same seeds gave 1.1452, 1.1292,
       1.1502 and 1.1598 (run from the binary of ``make test SUITE=dv/top``
       with the runner's command line, because the machine was loaded).
       Before the lanes reported busy tenants they gave 1.5241, 1.4731,
       1.5254 and 1.5164 on an older tree, and seed 1 gave 1.5162 on the
       tree just before that change

The flip's end is not seen at the ports, so ``flip_token_wait`` takes the
flip's table write as its end, which comes a little before the end itself.
In ``wb_err_after_grant`` the host's copy is judged 500 cycles after the
``WB_ERR`` entry is read from the fault queue, because the specification gives
no time within which the block must act on the failure, and the rule cannot
hold at the cycle of the failure itself while the host holds the granted
line.

Write-back buffer starvation
----------------------------

``wbb_starve_top`` (``tb_starve_tests.svh``) takes the starvation case of the
bank document (Cache bank, Write-back buffer and Known limits) to the ports.
Tenants 5 and 7 get one way each, and 31 streams of theirs in sets 0 to 30 of
one bank read a line and then write part of it, alternating between two lines
of their set. Every read misses and evicts the stream's other line dirty, so
the streams keep the bank's write-back buffer full. While they run, four
claims that each need a new buffer entry in that bank are sent one after
another: a host DirtyEvict of a modified line, a range flush, a flip to device
bias and a read miss of tenant 6 that evicts its own dirty line. Each must
finish within its bound, and every device read is checked against the
reference model.

The bounds are worked out from these figures. The bank has 32 write-back
buffer entries, so 31 streams can hold every entry but the kept one. The
memory models answer reads, and HBM writes, in R = 100 cycles, and DDR5 writes
in L = 1,000 cycles (``write_latency`` of the memory model, used only by this
test). A write-back at the ports then takes L' = L + 2R = 1,200 cycles, one R
for its page's table walk and one for the lane and the memory port queues.
The bank document states 2L + 250 cycles as the bound that a claim must meet
against 31 streams at a write-back latency of L, which gives C = 2L' + 250 =
2,650 cycles here. We add 100 cycles to every bound for the host link, the APB polling and
the flip's start.

.. list-table:: ``wbb_starve_top`` claims and their bounds
   :header-rows: 1

   * - Claim
     - Stimulus and checks
     - Bound (cycles)
   * - host DirtyEvict
     - the host took a line of the bank with RdOwn and wrote it, and sends
       DirtyEvict; Cmp must come back
     - C + L' + 100 = 3,950, since the Cmp may wait for the B of its write
   * - range flush
     - tenant 4 wrote eight consecutive lines (two of them in the bank) and
       software flushes them; FLUSH_BUSY must clear, FLUSH_DONE be set and
       memory hold the model's data for all eight
     - 2C + L' + 100 = 6,600, one claim per dirty line of the bank and the
       B of the last write-back
   * - flip to device bias
     - the host holds three lines of the page in the bank, two of them
       modified; FLIP_STATUS must show DONE alone, the remap entry device
       bias, and the host none of the lines
     - 2C + L' + 4R + 100 = 7,000, one claim per modified line, the B of the
       last write-back, and the table read, table write and snoops
   * - tenant 6 dirty eviction
     - tenant 6 has one way, wrote a line of the bank, and reads another line
       of the same set; the read must return the model's data
     - C + R + 100 = 2,850, one claim and the fill read

Before each claim the streams run for at least 2,000 cycles and until at
least 24 write-backs of the bank are at the DDR5 ports, and the test fails if
that does not happen within 5,000 cycles, because the claim would then not
meet a full buffer. A claim still waiting 30,000 cycles after it was sent is
followed with the streams stopped, and must then finish within 20,000 cycles,
which tells starvation from a hang. At the end the traffic drains, every line
of the test is read back from the device side, and no fault may be logged.
Seeds 1 and 2 run, and the seed picks the bank.

Both seeds first ran on commit 0f2b235, before the bank held device reads
while its write-back buffer is starved, with ``nice -n -5 make test
SUITE=dv/top BUILD=build_b TESTS=wbb_starve_top JOBS=2 TEST_TIMEOUT=7200``,
and both failed. Every read matched the reference model (45,971 and 32,455
checks), and the bank held 31 write-backs at the DDR5 ports before nearly
every claim. Most claims still waited 30,000 cycles after they were sent,
and each of those finished 1,079 to 2,314 cycles after the streams stopped,
so the streams starved the claims without a hang. Those runs also reported
that the memory ports were still busy 40,000 cycles after the set-up and
60,000 cycles after the end. These errors were the test's own, because it
waited for quiet memory ports, which it does not need, and the waits were
removed.

On commit 50e9986, with the read hold in the bank and the waits removed,
both seeds pass in the test step of ``.ci/run`` (``make test COVERAGE=1``),
with every claim well inside its bound.

.. list-table:: ``wbb_starve_top`` results (cycles from the claim)
   :header-rows: 1

   * - Claim
     - Bound
     - Seed 1 (bank 2), before the read hold
     - Seed 2 (bank 1), before the read hold
     - Seed 1, commit 50e9986
     - Seed 2, commit 50e9986
   * - host DirtyEvict
     - 3,950
     - over 30,000
     - over 30,000
     - 710
     - 710
   * - range flush
     - 6,600
     - over 30,007
     - 2,356
     - 1,121
     - 1,108
   * - flip to device bias
     - 7,000
     - over 30,007
     - over 30,007
     - 1,238
     - 1,147
   * - tenant 6 dirty eviction
     - 2,850
     - over 30,000
     - 18,700
     - 780
     - 880

Isolation under further aggressor patterns
------------------------------------------

Four more tests (``tb_iso2_tests.svh``) run ``iso_victim_full`` with a
changed aggressor or victim and judge the same two figures against the same
targets: the victim's hit rate with the aggressor over its solo hit rate must
be at least 0.95, and its mean miss latency with the aggressor over its solo
figure at most 1.15. Everything not named below is as in ``iso_victim_full``
(Tenant targets), including the victim's working set and traffic, the
100-cycle memory and the unregulated aggressor (INGRESS_RATE 0). To keep each
run near three minutes of CPU time, the phases are shorter: 5,000 cycles of
warm-up before each phase (``+WARM``) and 20,000 measured cycles
(``+CYCLES``). Seed 1 of each test runs in ``make test``. Seed 2 of each is
in ``dv/top/soak.txt``, to keep CI inside its time on a two-core machine, and
its figures below come from runs on the same testbench before it moved there.

.. list-table:: Isolation variants
   :header-rows: 1

   * - Test
     - What changes
     - Why
   * - ``iso_two_aggressors``
     - tenant 9 streams on two of the three other ports and tenant 10 on the
       third, each over 4,096 pages of its own with MSHR_MAX 96, ways 0xFFF0
       and INGRESS_RATE 0
     - two tenants at their lane shares at once
   * - ``iso_parked_busy``
     - rounds of promotion, described below, run beside tenant 9's stream
       during the shared phase
     - returning parked writes of a busy tenant (design review C1)
   * - ``iso_victim_min0``
     - the victim's MSHR_MIN is 0, so it takes MSHRs from the shared pool
       only
     - the victim has no reservation to fall back on
   * - ``iso_starved_bank``
     - tenant 9 has one way (0x0010) and, instead of its random stream,
       runs 31 read-then-write streams in sets 0 to 30 of one bank, as in
       ``wbb_starve_top``, on the three other ports; DDR5 writes are
       answered after 1,000 cycles in both phases
     - a starved write-back buffer in the bank that serves a quarter of
       the victim's hits

``iso_parked_busy`` builds the case of design review C1. It starts the block
with 256 usable frames and promotion on. Only tenant 12 (the promoter) has a
HOT_THRESHOLD, 16, and a FRAME_QUOTA, and tenant 9 has a HOT_QUOTA of 64 so
that its stream cannot push the promoter's entries out of the hotness table.
From the moment the aggressor turns on until the end of the shared phase,
rounds run one after another on the aggressor's ports:

1. Tenant 9 writes whole lines to the first six lines of every bank of a
   fresh page P, so 24 lines of P are dirty in tenant 9's ways.
2. Tenant 12 reads 16 other lines of P. Each is a fill from DDR5, so P
   crosses the threshold and is promoted.
3. Once every line of P has been written to its frame by the copy, the HBM
   models answer writes only after 3,000 cycles (``+COMMIT_WRITE_LATENCY``)
   until the commit's table write is seen, so the commit is slow.
4. Tenant 13, which has no threshold, reads the matching lines of 16 other
   pages with the same low eight page bits, 384 fills into the same sets.
   They evict the dirty lines, whose write-backs carry tenant 9 and park until
   the commit.
5. The commit must write ``{tenant 12, in HBM, frame}``. The lanes are woken
   only after the ``B`` of that table write, at least 3,000 cycles after the
   write reached HBM. In a round whose evicting reads have all returned by
   then, every dirty line that reaches the frame after the table write was
   evicted before the wake and waited for it in a park place. The test counts
   these lines per bank in such rounds and prints when the first and the
   last of them reached the frame.

Tenant 9's stream of misses runs at full rate beside the rounds, so it is
expected to hold its lane shares, as it does in ``iso_victim_full``. The
ports do not show the shares, so the test cannot check this. The test fails
if no round returns at least five parked writes in one bank, because it
would then not have built the case. At the
end the tables must agree at rest, PROMOTIONS must match the commits and the
last promoted page is read back from its frame.

The figures are taken exactly as in ``iso_victim_full``, so the victim's
misses in the shared phase include those that waited behind the returning
writes. In ``iso_starved_bank`` a victim hit held in the starved bank for more
than 100 cycles counts as a slow read in the miss latency figure, because the
test cannot tell it from a miss at the port. The test prints the victim's
reads of the starved bank for each phase separately, with their mean and
longest latency, and fails if the streams never held at least 24 write-backs
of the bank at the DDR5 ports.

Results
~~~~~~~

The runs below are of ``make test SUITE=dv/top TESTS=iso_parked_busy,
iso_starved_bank,iso_two_aggressors,iso_victim_min0 JOBS=2 TEST_TIMEOUT=2400``
with the testbench of commit 8f10f04 and the ``tests.txt`` lines of commit
c7ab952, except the corrected ``iso_parked_busy``, which was run with
``make test SUITE=dv/top BUILD=build_b TESTS=iso_parked_busy JOBS=2
TEST_TIMEOUT=2400`` on the testbench of commit 074b593. The time-out was raised from 1,200 s because the machine was
loaded, and every run took 9 to 13 minutes of wall time for 131 to 193 s of
CPU time.

.. list-table:: Isolation variants, hit rate kept and miss latency rise
   :header-rows: 1

   * - Run
     - Hit rate kept (at least 0.95)
     - Miss latency rise (at most 1.15)
     - Result
   * - ``iso_two_aggressors`` 1
     - 1.0027 (0.9376 over 0.9350)
     - 1.5077 (208.5 cycles over 138.3)
     - fails
   * - ``iso_two_aggressors`` 2
     - 1.0020 (0.9383 over 0.9365)
     - 1.4577 (201.5 over 138.2)
     - fails
   * - ``iso_starved_bank`` 1
     - 1.0014 (0.9356 over 0.9343)
     - 1.0891 (150.5 over 138.2)
     - passes
   * - ``iso_starved_bank`` 2
     - 1.0022 (0.9411 over 0.9390)
     - 1.0857 (149.9 over 138.1)
     - passes
   * - ``iso_victim_min0`` 1
     - 0.9997 (0.9370 over 0.9373)
     - 1.0872 (150.6 over 138.5)
     - passes
   * - ``iso_victim_min0`` 2
     - 1.0018 (0.9405 over 0.9388)
     - 1.0862 (149.8 over 137.9)
     - passes
   * - ``iso_parked_busy`` 1
     - 0.9998 (0.9346 over 0.9347)
     - 1.1511 (159.3 over 138.4)
     - fails
   * - ``iso_parked_busy`` 2
     - 1.0010 (0.9371 over 0.9361)
     - 1.1614 (160.5 over 138.2)
     - fails
   * - ``iso_parked_busy`` 1, first version
     - 1.0085 (0.9426 over 0.9347)
     - 1.1191 (154.8 over 138.4)
     - fails on its own round check (see below)
   * - ``iso_parked_busy`` 2, first version
     - 1.0023 (0.9383 over 0.9361)
     - 1.1505 (159.0 over 138.2)
     - fails the latency target and its own round check

With two aggressors the victim's hits slow only from 17.1 to about 21
cycles, while its misses take 1.46 to 1.51 times their solo latency. The
test does not break the rise down, so where the time goes is not known.

In ``iso_starved_bank`` the streams held 31 write-backs of the bank at the
DDR5 ports at their peak and 29.4 to 29.6 on average. Both figures meet
their targets, but the victim's reads of the starved bank took 43.5 and 41.0
cycles on average in the shared phase against 25.6 and 23.0 alone, and the
slowest took 955 and 930 cycles against 146 and 149 alone. That is close to
the DDR5 write latency of 1,000 cycles, as the bank's known limit for reads
held while its buffer is starved predicts (Cache bank, Known limits, design
review D1). The ports cannot tell whether these
reads were hits or misses.

The four tests share the phases and figures of ``iso_victim`` through a few
hooks in ``tb_iso_tests.svh``. After the hooks were added, ``iso_victim_full``
seed 1 was run once from the same build with the runner's command line and
gave the same figures as before them, a hit rate kept of 0.9977 and a miss
latency rise of 1.1140 (154.9 cycles over 139.1). The other seeds of
``iso_victim_full`` and ``iso_victim`` were not run again.

The first version of ``iso_parked_busy`` (the runs above) counted a round
only when its evicting reads had returned before the commit's table write
reached HBM, with a table write answered after 2,000 cycles. The wake comes
only after that write's ``B``, so the count was too strict, and no round
counted, which failed the test on both seeds. Its printed rounds show that
the case was built. On each seed, in the first three of five rounds the
evicting reads returned before the ``B`` could have come back, and all 24
dirty lines, six in every bank, reached the frame after the table write.
The test now counts against the earliest ``B`` and waits 3,000 cycles for
it.

In the corrected runs four promotion rounds fit into the aggressor's time on
each seed, and in three of them every eviction came before the earliest
wake. Those three rounds returned 70 (seed 1) and 72 (seed 2) parked writes
of tenant 9, six in every bank in most rounds. In five of the six rounds all
of them reached the frame within 5 to 8 cycles, 3,142 to 3,242 cycles after
the commit's table write, so they came back together at the wake. The
victim's miss latency rose to 1.1511 and 1.1614 of solo, just above the
limit. The same set-up without the rounds is not run, so how much of the
rise the returning writes cause is not known. At 20,000-cycle phases
``iso_starved_bank`` and ``iso_victim_min0`` gave 1.086 to 1.089, and
``iso_victim_full`` seed 1 gives 1.1140 at 40,000 cycles.

Copy errors under traffic
-------------------------

These tests live in ``tb_migerr_tests.svh``. They look for lost or stale data
when a page copy fails part way while the device and the host keep working
on the page. The memory models fail planned accesses: the next read or the
next write of a chosen memory line answers SLVERR once, and every such hit
is kept with its cycle. We choose the lines so that only the copy can meet
them. A promotion's first write to a frame line is always its copy write,
because lanes write a line to the destination only once it is copied. Copy
reads can fail only on quiet lines, which no lane touches while a copy may
run, and lanes never write DDR5 for a page in HBM, so a demotion's first
write to a DDR5 line is its copy write. Device traffic uses single-line
bursts to keep beats off the quiet lines. The plans of a promotion are armed
when its frame table write lands, and planned failures that no copy has met
are dropped when the operation ends.

Besides the scoreboard on every read, the tests check the following:

* A commit must follow an OKAY write of every line of the page by the same
  operation (into the frame after its take for a promotion, into DDR5 after
  the last change or failed copy access for a demotion), and no failed copy
  access of a promotion may precede its commit.
* After a failed copy access the page stays at its source, the promotion's
  frame is freed, and no access reaches the frame between its free and its
  next take.
* The only faults are COPY_ERR from source 14 with the page's first line and
  the operation's tenant. A page whose copy met planned failures logs at
  least one COPY_ERR and at most one per failed access, and a page whose copy
  met none logs none.
* Once the page is at rest, every line is read through the device ports and
  with host RdShared, the page is flushed and its home compared with the
  model, and the page is read back from its home alone.

.. list-table:: Tests of copy errors under traffic
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``migerr_promote``
     - three pages with a threshold of 16 for every tenant, because the
       host's requests carry random tenants and the page becomes a candidate
       of whichever tenant crosses, 16 traffic lines and 48 quiet
       lines each; random device and host traffic on the traffic lines before
       the copy with promotion off, during the copy and for 600 to 1,200
       cycles after it. While the copy runs, the page is flushed again and
       again, so lane reads miss and dirty lines go back during the copy.
       Round 0 fails the copy reads of 10% of the quiet
       lines, round 1 the copy writes of 8% of all lines, and round 2 either
       3% of each or nothing, always at least one line when the share is not
       zero; a page with a failed copy access must stay in DDR5, and a clean
       one must commit with its frame and tenant
     - requirements invariant (every read returns the last write, whatever
       migration is under way); migration error table
   * - ``migerr_demote``
     - three pages of tenant 7 placed in frames before reset, 16 frames; in
       each of two rounds every page still in HBM gets planned failures
       (round 0 fails 12% of the quiet frame lines' copy reads, round 1 8% of
       the DDR5 copy writes and 3% of the copy reads), traffic runs on the
       traffic lines, and FREE_WATERMARK
       is set one above the free count, so the CLOCK hand demotes and retries
       after each abort until one page commits. Lane accesses keep a frame
       hot, so once the hand is on, traffic runs only from a copy's first
       DDR5 write until the next COPY_ERR is read, and the page being copied
       is flushed every 200 cycles meanwhile
     - the same, for demotion
   * - ``migerr_requeue``
     - three candidates of one page, with a sweep (EPOCH_CYCLES 1 for
       17,384 cycles) between them: two of tenant 3, one of tenant 9, both
       with MIG_RATE 1 and MIG_DEPTH 64. A flip that finds host bias already
       set empties tenant 9's bucket. The first promotion fails one or more
       quiet copy reads and must abort; once its frame is freed, writing
       MIG_RATE again refills tenant 3's bucket, so the second candidate
       starts at once and must commit. The hand then demotes the page while tenant 9's candidate
       still lacks tokens (less than 16,384 cycles after the flip). Tenant
       9's bucket is refilled during the demotion, or with ``+REFILL_AFTER``
       once the demotion has cleared the frame's entry after its commit, and
       the third candidate must end exactly one way,
       promoted again for tenant 9 or dropped and counted. Device traffic of
       tenant 12 runs throughout, and host traffic until the second commit,
       because host requests keep the frame hot and their random tenants
       could queue a fourth candidate
     - requirements corner case (demotion while a promotion of the page is
       queued), after an abort
   * - ``migerr_dirty_evict``
     - four rounds with a threshold of 24 for every tenant; the host owns
       eight lines of a page modified, and a
       quarter of them (at least one) fail their copy read; DirtyEvicts of
       all eight are sent 0 to 120 cycles after the frame table write, 4 to
       11 cycles apart; the promotion must abort and the evicted data must be
       in DDR5
     - requirements corner case (host dirty write-back to a line being
       copied), with its copy read failing

Results
~~~~~~~

The tests were run with ``make test BUILD=build2 SUITE=dv/top
TESTS='migerr_*' JOBS=2`` (``TEST_CORES=3``, ``BUILD_TIMEOUT=3600``) on
commit bbfc287. Every run passes. The table gives each run's CPU time and
what it reached.

.. list-table:: Results of the copy error tests
   :header-rows: 1

   * - Run
     - Result
   * - ``migerr_promote`` 1
     - pass, 32 s of CPU. Three aborts (copy read, copy write, both), three
       COPY_ERR, three flushes during the copies
   * - ``migerr_promote`` 2
     - pass, 31 s. Two aborts and one clean commit beside traffic, whose
       lines were all written into the frame with OKAY
   * - ``migerr_demote`` 1
     - pass, 74 s. Two demotions committed after 15 COPY_ERR between them
       (7 planned read and 4 planned write failures met by the demoted
       pages), traffic started at 12 copy starts
   * - ``migerr_demote`` 2
     - pass, 50 s. Two demotions after 9 COPY_ERR
   * - ``migerr_requeue`` 1
     - pass, 83 s. The first promotion takes its frame at cycle 36,619 and
       aborts, the second takes one at 37,066 and commits at 37,585, the
       hand demotes the page at 42,055 (commit 42,326) while tenant 9's
       candidate still lacks tokens, and that candidate, refilled during
       the demotion, is dropped and counted
   * - ``migerr_requeue`` 2 ``+REFILL_AFTER``
     - pass, 66 s. Abort, second promotion (37,365) and demotion (37,910)
       as above, and tenant 9's candidate promotes the page again at 38,634
   * - ``migerr_dirty_evict`` 1
     - pass, 17 s. Four aborts, six write-backs reached DDR5 within 200
       cycles of their line's failed copy read
   * - ``migerr_dirty_evict`` 2
     - pass, 21 s, nine such write-backs

No data was lost or read stale in these runs. ``migerr_requeue`` and
``migerr_demote`` seed 1 take more than a minute of CPU. Two full sweeps
(17,384 cycles each) make up most of ``migerr_requeue``, and we keep them,
because the specification bounds a sweep only by 8 x 2,048 cycles.

A run with a deliberate testbench fault must fail, and each test did, with
``+SELFCHECK=model_write`` added to the runner's command line on seed 1 and
the binary of commit fa773fb, which differs only in the late refill of
``migerr_requeue``: ``migerr_promote`` and ``migerr_dirty_evict`` at write
3, ``migerr_demote`` at write 2,000 and ``migerr_requeue`` at write 1,500,
each caught by the scoreboard at later reads of the line. On that binary
``+SELFCHECK=frame_copy`` had no effect, because the tests put in a tier
watch of their own after the plusarg was read, and the watch now takes the
setting over. On commit bbfc287, ``migerr_promote`` seed 2 with
``+SELFCHECK=frame_copy +SELFCHECK_AT=60`` flips a bit of the clean round's
copy of line 11 into frame 11082 and fails at a device read, a host read, a
host load and the compare of the page's home. The same seed at writes 110
and 150, and ``migerr_requeue`` seed 1 at write 80, still pass. We did not
trace those lines, and a later full write of the line before any read, or a
write into a frame that is freed again, would explain it.

A few facts came out of the first runs. A page whose hotness entry another
tenant allocated never became a candidate of the tenant whose access took
its counter to that tenant's threshold, while the allocating tenant's
threshold was zero. The specification then said only "its tenant's
HOT_THRESHOLD", and it now names the tenant that holds the page's entry
(Hotness and candidates), which is what the runs showed. The tests give
every tenant the same threshold and take the operation's tenant from the
frame table entry. A candidate that starts
right after a demotion's remap write was dropped and counted, as for a
page in flight, so ``+REFILL_AFTER`` waits until the demotion has cleared
its frame entry.

The planned failures cannot reach a line that lanes are filling at the same
time, so a copy read fails only on a line that no lane touches, apart from
the host's write-backs in ``migerr_dirty_evict``. Lane fills that fail are
covered by ``tier_all_random``, whose reads of such pages go unchecked for a
while.

Cover points
============

The run prints every cover point it reached as ``cover <name> <count>``.
Directed tests fail when their own crossing is never reached.

.. list-table:: Cover points
   :header-rows: 1

   * - Name
     - Event
   * - ``dev_read_fixed``, ``dev_read_incr``, ``dev_read_wrap``
     - read bursts of each type accepted
   * - ``dev_write_fixed``, ``dev_write_incr``, ``dev_write_wrap``
     - write bursts of each type accepted
   * - ``host_HREQ_*``
     - host requests of each kind sent
   * - ``host_store``, ``host_load``, ``host_silent_drop``,
       ``host_request_withdrawn``
     - host cache events
   * - ``snoop_inv``, ``snoop_data``, ``snoop_dirty_answer``,
       ``snoop_data_first``
     - snoops received, answered with data, and data sent before the answer
   * - ``cross_snoop_dirty_evict``, ``cross_snoop_clean_evict``,
       ``cross_snoop_rdown_from_s``, ``cross_snoop_read_pending``,
       ``cross_snoop_wrline``
     - a snoop arrived while the host's request on the line was in flight
   * - ``dev_read_slverr``, ``dev_write_slverr``, ``host_go_err``
     - error responses seen
   * - ``mem_w_before_aw``
     - a memory ``W`` beat taken before its ``AW``
   * - ``mig_promote_commit``, ``mig_demote_commit``
     - a remap write that moved a page into HBM or back to DDR5
   * - ``mig_route_read_destination``, ``mig_route_write_source``,
       ``mig_route_write_both``
     - lines of a page being promoted that were read from the frame, written
       at DDR5, or written at DDR5 and twice in the frame, between the frame
       table write and the commit; the copy of a promotion never reads the
       frame or writes DDR5, so these are lane accesses (counted in
       ``mig_dirty_evict_copy`` and ``mig_remap_race``, not required)
   * - ``mig_dirty_evict_during_copy``
     - a DirtyEvict sent between the frame table write of its page and the
       page's commit
   * - ``mig_demote_with_queued_promotion``
     - the page of a queued candidate demoted
   * - ``mig_walk_near_commit``
     - a read of a page's remap table line within 150 cycles of the page's
       commit
   * - ``mig_quota_hand_demotion``
     - a tenant at its frame quota had one of its own frames demoted
   * - ``mig_copy_start_with_wb_held``
     - a frame was taken while a write-back of the page was held at DDR5
   * - ``mig_abort_copy_read``, ``mig_abort_copy_write``,
       ``mig_abort_remap_read``, ``mig_abort_remap_write``,
       ``mig_abort_frame_table``
     - each abort cause injected
   * - ``mig_reset_in_promotion``, ``mig_reset_in_demotion``
     - a reset that landed before the operation's commit
   * - ``migerr_promote_abort_read``, ``migerr_promote_abort_write``
     - a round of ``migerr_promote`` whose copy met planned read or write
       failures (required)
   * - ``migerr_demote_abort_read``, ``migerr_demote_abort_write``
     - a planned copy read or write failure met by the demoted page in its
       round of ``migerr_demote``, counted per failure (required)
   * - ``migerr_promote_commit``, ``migerr_demote_commit``,
       ``migerr_demote_traffic_in_copy``, ``migerr_flush_in_copy``
     - a clean promotion round, a demotion round that committed, traffic
       started at a demotion's first copy write, and a flush of the page
       while its copy ran
   * - ``migerr_promote_after_abort``, ``migerr_demote_with_queued_promotion``,
       ``migerr_promote_after_demotion``
     - in ``migerr_requeue``, the second candidate's commit after the abort
       and the demotion chosen while the third candidate lacked tokens
       (both required), and the third candidate's promotion
   * - ``migerr_dirty_evict_at_failed_read``
     - a DDR5 write of a line within 200 cycles of its failed copy read
       (required)

Self-check of the environment
=============================

The plusarg ``+SELFCHECK=<kind>`` plants one fault in the testbench itself,
and the run must then fail. These runs are not in ``tests.txt``.

.. list-table:: Deliberate testbench faults
   :header-rows: 1

   * - Kind
     - Fault
     - Must be caught by
   * - ``model_write``
     - write number ``n`` (``+SELFCHECK_AT=<n>``, 1 by default) is recorded
       in the model with one bit changed
     - the scoreboard, at a later read of the line
   * - ``host_copy``
     - one bit of the host copy is changed before host load number ``n``
     - the host load check
   * - ``axi_hold``
     - device port 0 withdraws an ``AR`` that the block has not taken
     - the ``ar_held`` assertion of the port checker
   * - ``frame_copy``
     - HBM write number ``n`` into a usable frame lands with one bit changed
     - the backdoor compare of the frame and the read-back of the page

Mutants
=======

``make mutants`` takes every row of ``dv/mutants/mutants.tsv`` whose unit is
listed in ``dv/mutants/enabled_units.txt``, applies its one-line fault to a
copy of ``rtl`` and ``dv`` under ``build/mutants`` and runs the row's suite on
the copy. A row is killed when a test of the suite fails, and a cycle
watchdog counts. A build error or a runner timeout is no kill. A mutant run
starts no further test after its first failing one, because one failure
already decides the row. A survivor
needs a new test or an eqy proof in ``dv/mutants/equivalent/<id>.eqy``, which
the runner starts with the repository as gold and the mutated copy as gate.
At most two rows may be waived in ``dv/mutants/waived.txt``.

Guarded builds
--------------

Building a testbench takes far longer than running a row's tests, so a
suite's testbench is built once for all its rows. ``scripts/mutants.py``
copies the tree to ``build/mutants/guarded/<suite>`` and rewrites the line of
every row of that suite so that both its old and its new text are there,
chosen by a selector that the test reads from ``+MUTANT=<row number>``
(package ``akm_mutant_select_pkg``, generated into the copy only). Row M003,
for example, becomes:

.. code-block:: systemverilog

   if (akm_mutant_select_pkg::selected == 3) begin fault_pointer <= fault_idx + 1'b0; end else begin fault_pointer <= fault_idx + 1'b1; end

A whole statement inside an always block becomes an ``if`` on the selector
like this one. Otherwise the innermost parenthesized expression around the
change (an ``if`` condition, for example), the right-hand side of an
``assign`` or the operand of a dropped ``!`` or ``~`` becomes a conditional
expression with the new text on the selected side. Every form is checked as
it is made: taking either side must give back exactly the row's old or new
line, and the guarded line keeps its line number. Outside an always block
only the expression forms are used, and none inside an ``if`` or ``case``
line, because a generate condition must be constant. A row fits none of the
forms when it changes an operator whose operands run over several lines, and
a file with signed arithmetic takes only the statement form, because a
conditional with one signed and one unsigned side would change the old side.
A change inside the width of a size cast is not guarded either, because the
width must stay constant (M093 widens ``(REPLAY_COUNT_W + 1)'(...)``).
Such rows (M017, M022, M032, M035, M049, M052 and M093 at present) are built one
by one from the guarded copy with their plain change, and the compiler cache
reuses every module they leave alone. A suite that has such rows is built
with ``-fno-inline -fno-dfg``, so that one changed module changes only its
own generated files. If a guarded build fails to build, its suite is
copied again without guards and every row is built on its own.

Selector 0 selects no row. The baseline of a suite is its guarded build run
at selector 0 with every test that its rows name, and it must pass before
any row of the suite counts. Each row then runs on the same binary with its
own selector. ``scripts/mutants.py run --plain`` builds every row on its
own as before, and ``scripts/mutants.py compare --ids <rows>`` runs every
test of each row's suite both ways, with no stop at the first failure, and
fails unless every test gets the same verdict both ways, at selector 0 as
well as for each row.

The comparison was run for rows M002, M008, M024, M029, M074 and M075 (host
agent), M033 and M034 (hotness tracker), M014, M072 and M073 (remap walker),
M070 and M071 (control) and M076 (memory ports). In every test of their
suites (18 for the host agent and the hotness tracker, 19 for the remap
walker, 32 for control and 11 for the memory ports)
each row got the same verdict on the guarded build as on its plain copy, and
both baselines passed every test. For example, M024 fails the two seeds of
``unexpected`` and passes the other 16 tests both ways.

The rows of the hotness tracker, the frame allocator and the migration engine
were drawn with one call per unit, four rows each and half of them control,
for example ``scripts/mutants.py draw 4 --units hot --seed akimiski-hot``
(seeds ``akimiski-frame`` and ``akimiski-mig`` for the other two). Their
results come from ``scripts/mutants.py run`` on this tree. Row M031 left the
table because its file, ``akm_ctrl_faults.sv``, was deleted, and row M037
because its line is gone (the hand's ready now also waits for the reports
queued before the hand pinned its line).

.. list-table:: Tiering unit mutants
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
   * - M032
     - ``akm_hot.sv:139``
     - ``&&`` to ``||`` in the sub-table queue select
     - killed, ``no_write_while_clearing`` assertion in every test
   * - M033
     - ``akm_hot_sub.sv:463``
     - ``&&`` to ``||`` in the table write of an update
     - killed by ``quota`` (a refused page got a counter)
   * - M034
     - ``akm_hot.sv:152``
     - overflow flag without the inversion
     - killed, UNTRACKED mismatch in every test
   * - M035
     - ``akm_hot_sub.sv:428``
     - ``&&`` to ``||`` in the threshold crossing
     - killed by ``threshold``, ``counting`` and the others
   * - M036
     - ``akm_frame_hand.sv:233``
     - demotion offer valid out of reset
     - killed, ``victim_in_range`` assertion in every test
   * - M038
     - ``akm_frame_bitmap.sv:261``
     - victims only among pinned lines
     - killed by ``bitmap`` (bits missing in memory)
   * - M039
     - ``akm_frame_bitmap.sv:398``
     - quiet counter cleared to all ones
     - killed by ``bitmap`` (a line written 154 times)
   * - M040
     - ``akm_mig_slot.sv:268``
     - promotion check of ``in_hbm`` taken for demotions
     - killed by ``demote_basic`` and ``demote_while_promote_queued``
   * - M041
     - ``akm_mig_slot.sv:483``
     - copy buffer left ready after its write
     - killed, ``buffers_disjoint`` assertion in every test
   * - M042
     - ``akm_mig_lookup.sv:106``
     - lookup slot numbers reset to all ones
     - survived all 19 ``mig`` tests, proved equivalent by eqy
   * - M043
     - ``akm_mig_retire.sv:225``
     - promotion count pulse high in reset
     - killed, a promotion pulse with no commit in every test

M042 only changes what the slot numbers hold while the hit flags are zero,
because both are reset in the same branch and loaded together after it. A lane
uses the slot number only for a write that hit, so no test can tell the two
apart. ``M042.eqy`` compares the lookup with its slot output masked by the
hit flag, from the state that one reset cycle leaves, and the runner repeats
the proof whenever the row survives. Two planted faults that do change the
lookup (hit flags reset to one, slot numbers inverted) fail the same proof.

The four migration engine rows are slow. Each one rebuilds the engine's
testbench, which takes about 17 minutes here, so ``scripts/mutants.py run
--units mig --jobs 2`` took 49 minutes for the baseline and the four rows.
This share alone is past the half hour that CI aims at.

Module rows
-----------

Rows M044 to M077 put two faults into each of seventeen modules, one of the
two in control logic. Most of these modules had no row, and
``akm_wb_buffer``, ``akm_host_snoop`` and ``akm_remap_walker`` get two more.
They come from one call, which draws every named module on its own from the
same candidate lines and operators as ``--units``::

   scripts/mutants.py draw 2 --seed akimiski-modules --modules \
       akm_mig_flip,akm_mig_copy,akm_mig_start,akm_frame_pool,akm_frame_rebuild,\
       akm_frame_quota,akm_lane_park,akm_lane_miss,akm_bank_fair,akm_bank_pick,\
       akm_replay_queue,akm_wb_buffer,akm_req_xbar,akm_ctrl_flush,akm_remap_walker,\
       akm_host_snoop,akm_mem_port

After the draw and before any run, we set each row's test column to the
fastest test that exercises its line, and the table was committed as it
stands. The crossbar rows run in the ``ingress`` testbench, which is the only
one that builds ``akm_req_xbar``, and ``xbar`` is now listed in
``enabled_units.txt``. The run baselines each suite once with every test that
its selected rows name. Ten rows name a different test than at the draw,
each after its first test let it survive: M051 the new ``frontier_free``,
M053 ``rebuild``, M060 ``bank/tenant_hold``, M048 ``flip_random``, M049
``flip_promote``, M054 and M055 the new ``avail_limits``, M063 the new
``park_pass_slot``, M066 the new ``wbb_issue_order`` and M072
``remap/random``.

The rows ran with ``scripts/mutants.py run --ids <rows> --jobs 2
--build-timeout 5400`` on a machine shared with other builds, where a unit
testbench took 5 to 11 minutes to build, the flush engine's about 30 minutes
and the first build of the migration engine's well over 40 minutes (one
generated C++ file alone compiled for more than 40 minutes). A first run was
stopped after its baselines to leave out the flush engine rows. Several runs
then went side by side (``--work-dir``), one for the migration engine rows
and one for each row that was run again against another test. The rows left
open after those runs went through three more runs of their own, each with
``--jobs 2`` and its own ``--work-dir``: the seven rows not yet run, then the
survivors with their new tests, then M048 and M049 against the tests that
killed them. Before we chose a test for M048, M049 and M072, each was run on
a copy made the same way against its whole suite with
``scripts/run_tests.py``.

.. list-table:: Module mutants
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M044
     - ``akm_mig_flip.sv:393``
     - pending flips cleared every cycle after reset
     - ``unit/mig/flip_soft``
     - killed, a fence with no pending flip of its page (seed 20)
   * - M045
     - ``akm_mig_flip.sv:258``
     - wake raised in every state but FLIP_END
     - ``unit/mig/flip_soft``
     - killed, ``wake_once_per_end`` assertion in ``akm_mig_flip_chk`` (seed 20)
   * - M046
     - ``akm_mig_copy.sv:214``
     - table read busy set by reset
     - ``unit/mig/promote_basic``
     - killed, page not committed within 6,000 cycles (seed 1)
   * - M047
     - ``akm_mig_copy.sv:261``
     - copy reads flagged raced when no write raced
     - ``unit/mig/promote_basic``
     - killed, page not committed within 6,000 cycles (seed 1)
   * - M048
     - ``akm_mig_start.sv:217``
     - demotion held by any pending flip
     - ``unit/mig/flip_random``
     - survived ``flip_promote`` and 40 of the 41 ``mig`` runs, killed by
       ``flip_random`` seed 29 (not idle after 60,000 cycles)
   * - M049
     - ``akm_mig_start.sv:141``
     - promotion head ready without its checks
     - ``unit/mig/flip_promote``
     - survived ``promote_basic``, killed by ``flip_promote``
       (``no_copy_under_fence`` assertion in ``akm_mig_flip_chk``)
   * - M050
     - ``akm_frame_pool.sv:341``
     - take write never requested
     - ``unit/frame/grant_free``
     - killed, take_done never came (seed 1)
   * - M051
     - ``akm_frame_pool.sv:199``
     - freed frame on the frontier line sent to the list
     - ``unit/frame/frontier_free``
     - survived ``frontier``, killed by the new ``frontier_free`` (``no_frame_queued_twice`` assertion in ``akm_frame_pool_chk``)
   * - M052
     - ``akm_frame_rebuild.sv:208``
     - empty table line done without its table read
     - ``unit/frame/rebuild``
     - killed, ``window_order`` assertion in ``akm_frame_rebuild_chk``
   * - M053
     - ``akm_frame_rebuild.sv:185``
     - rebuild slot open flags inverted
     - ``unit/frame/rebuild``
     - survived ``grant_free``, killed by ``rebuild`` (testbench cycle watchdog, the rebuild never ends)
   * - M054
     - ``akm_frame_quota.sv:70``
     - settle restarts only when counts and limits change together
     - ``unit/frame/avail_limits``
     - survived ``random``, killed by the new ``avail_limits`` (``avail`` high
       for a tenant that the reference refuses)
   * - M055
     - ``akm_frame_quota.sv:73``
     - settle counter counts up
     - ``unit/frame/avail_limits``
     - survived ``random``, killed by the new ``avail_limits`` (``avail`` high
       for a tenant that the reference refuses)
   * - M056
     - ``akm_lane_park.sv:104``
     - parked write ready only in a wake cycle
     - ``unit/lane/mig_park_wake``
     - killed, parked write not looked up again after a wake (seed 20)
   * - M057
     - ``akm_lane_park.sv:85``
     - replay register loaded while it holds a request
     - ``unit/lane/mig_park_wake``
     - killed, parked write not looked up again after a wake (seed 19)
   * - M058
     - ``akm_lane_miss.sv:308``
     - replay index all ones when no request is ready
     - ``unit/lane/routing``
     - survived, proved equivalent by eqy (``M058.eqy``)
   * - M059
     - ``akm_lane_miss.sv:194``
     - lookup send never found
     - ``unit/lane/routing``
     - killed, requests still open after 20,000 cycles (seed 1)
   * - M060
     - ``akm_bank_fair.sv:144``
     - waiting total decremented on a move, not on a release
     - ``unit/bank/tenant_hold``
     - survived ``bank_smoke/replay_full``, killed by ``bank/tenant_hold`` (``waiting_matches_marks`` assertion in ``akm_bank_fair_chk``)
   * - M061
     - ``akm_bank_fair.sv:128``
     - per-tenant waiting counts reset to all ones
     - ``unit/bank_smoke/replay_full``
     - killed, ``waiting_matches_marks`` assertion in ``akm_bank_fair_chk``
   * - M062
     - ``akm_bank_pick.sv:200``
     - replay op not marked as a replay
     - ``unit/bank_smoke/replay_full``
     - killed, ``replay_entry_free`` assertion in ``akm_bank_pipe_chk``
   * - M063
     - ``akm_bank_pick.sv:194``
     - parked host op not marked as a writer
     - ``unit/bank/park_pass_slot``
     - survived ``flip_park``, killed by the new ``park_pass_slot``
       (``slot_after_writer`` assertion in ``tb_bank``)
   * - M064
     - ``akm_replay_queue.sv:219``
     - replay payload written only without an insert
     - ``unit/bank_smoke/replay_full``
     - killed, ``one_chain_tail`` assertion in ``akm_bank_fwd_chk``
   * - M065
     - ``akm_replay_queue.sv:140``
     - replay pick finds a lower entry when there is none
     - ``unit/bank_smoke/replay_full``
     - killed, ``release_of_valid`` assertion in ``akm_replay_queue_chk``
   * - M066
     - ``akm_wb_buffer.sv:302``
     - write-back issue pointer held at zero after reset
     - ``unit/bank/wbb_issue_order``
     - survived ``wbb_full``, killed by the new ``wbb_issue_order``
       (``wb_round_robin`` assertion in ``tb_bank``)
   * - M067
     - ``akm_wb_buffer.sv:150``
     - write-back entry retires while valid
     - ``unit/bank_smoke/many_misses``
     - killed, no write-backs after 16 new lines
   * - M068
     - ``akm_req_xbar.sv:319``
     - crossbar output valid set by reset
     - ``unit/ingress/smoke``
     - killed, ``routed_by_line`` assertion in ``akm_req_xbar_chk``
   * - M069
     - ``akm_req_xbar.sv:181``
     - write buffer read only for probe-only banks
     - ``unit/ingress/smoke``
     - killed, testbench cycle watchdog (no R or B for 5,001 cycles)
   * - M070
     - ``akm_ctrl_flush.sv:252``
     - flush probe valid cleared only while not ready
     - ``unit/ctrl/flush_line``
     - killed, testbench cycle watchdog (300,000 cycles, seed 9)
   * - M071
     - ``akm_ctrl_flush.sv:167``
     - flush walk never launched
     - ``unit/ctrl/flush_line``
     - killed, no line probes for a one-line flush (seed 9)
   * - M072
     - ``akm_remap_walker.sv:346``
     - walk busy on any send grant
     - ``unit/remap/random``
     - survived ``walk_merge``, killed by ``random`` (lookups still open
       after 20,000 cycles, seed 12)
   * - M073
     - ``akm_remap_walker.sv:412``
     - fill mask keeps only the done lines
     - ``unit/remap/walk_merge``
     - killed, a second round over an installed line read memory again
   * - M074
     - ``akm_host_snoop.sv:140``
     - free snoop tracker taken from the valid ones
     - ``unit/host/smoke``
     - killed, host link not idle after the drain
   * - M075
     - ``akm_host_snoop.sv:155``
     - snoop data matched to a different line
     - ``unit/host/smoke``
     - killed, ``sdat_single_match`` assertion in ``akm_host_snoop_chk``
   * - M076
     - ``akm_mem_port.sv:378``
     - W beat flag updated only while the beat is held
     - ``unit/mem/write_fill``
     - killed, accesses unanswered after 8,000 cycles
   * - M077
     - ``akm_mem_port.sv:130``
     - write strobes ORed with every source
     - ``unit/mem/write_fill``
     - killed, write with wrong data or strobes; the row then left the table,
       because its line was rewritten when the accepted write came to be
       selected by the encoded grant

A row that is neither killed nor proved is listed in
``dv/mutants/pending.txt``. ``make mutants`` prints it and does not run it,
and it leaves that list once it is killed or proved. No row of this draw is
listed there now.

Notes on the rows that survived their first test:

* M051 sends a frame freed on the line that the frontier reads next to the
  free list as well, so the frontier can find it again while the list's copy
  waits in the prefetch FIFO. ``frontier`` frees nothing, so we added
  ``frontier_free``, which stops the frontier at a held line with a full
  FIFO and frees onto that line. On the mutant the frontier queued a frame twice, and the pool's checker stopped the test. On the design the test passes.
* M053 inverts the open flags of the rebuild window, so the rebuild can end
  while every slot is busy instead of when every slot is empty.
  ``grant_free`` starts from an empty frame table, where both give the same
  counts. ``rebuild`` kills it, so the row now names that test.
* M054 and M055 shorten the settle window of ``akm_frame_quota`` (it restarts
  only when counts and limits change together, or it wraps to zero after one
  cycle). ``random`` compares ``avail`` with its reference only when a take
  starts, and every take waits for ``take_done``, so a short window is never
  seen. The frame allocator document now states how far ``avail`` may lag a
  change, and the new ``avail_limits`` checks ``avail`` in every cycle against
  the testbench's own counts while quotas and minimums change between takes.
  Both mutants leave ``avail`` high for a tenant that the new limits refuse.
* M058 survives ``routing``, and no test can kill it, because the replay
  index is read only under ``replay_load``, which needs a ready request, and
  the data RAM reads it only under the same enable. ``M058.eqy`` proves the
  miss queue equivalent to the mutant through a wrapper with flat ports
  (``akm_lane_miss_flat.sv``). The index, the RAM read port and both enables
  are left unmatched, so a partition that reads them computes them from the
  matched registers. The RAM is mapped to flops, because the eqy partitioner
  crashed on the memory cell, and the wide buses and each RAM word are
  grouped, which leaves 154 partitions that the ``sat`` strategy closes with
  one step of induction. ``scripts/mutants.py run --ids M058 --jobs 2``
  proved it in 218 s of wall time and 143 s of processor time at a load
  average near 30 (one group for the whole RAM took 304 s of processor
  time). Other setups did not get that far: the ``sby`` strategy stops in
  Yosys on ``count_id(cell->name) == 0`` while preparing the model, one
  partition per bit gives over 3,000 partitions, and one partition for the
  whole module had not closed after 12 minutes. The configuration with one
  group for the whole RAM does not pass with M059 as the gate
  (``send_found`` and ``send_load`` not equivalent), nor with a gate whose
  ``replay_load`` no longer needs a ready request (the held request and
  ``pending_valid`` not proved). Both of these runs were stopped once those
  partitions had failed.
* M060 stops the bank's waiting total from counting down when a marked
  entry leaves. ``replay_full`` in ``bank_smoke`` marks no entry for
  fairness. ``bank/tenant_hold`` kills it, so the row now names that test.
* M063 clears the writer flag of a parked host op as it re-enters S0, so the
  slot after it is open to a data op. ``flip_park`` parks only device ops,
  which wait in replay entries. As we read ``akm_bank_decide``, the S3 port
  check still keeps two accesses off one data sub-bank, so the mutant should
  cost replays but no data. We kill it with the slot rule of the bank
  document, checked by the new ``slot_after_writer`` assertion of the bank
  testbench, and the new ``park_pass_slot`` wakes eight parked host reads
  while device reads wait at ``req``.
* M066 keeps the write-back issue pointer at zero, so the buffer offers its
  lowest issuable entry instead of going round-robin. ``wbb_full`` cannot
  tell, because every entry still issues once it is the lowest one left. The
  bank document now states the round-robin order, and the new
  ``wbb_issue_order`` lets freed low entries be claimed again while high ones
  wait. On the mutant a low entry issued twice while entry 19 waited, which
  the ``wb_round_robin`` assertion of the bank testbench stops.
* M048 holds a demotion while any flip is pending, or while a free flip slot
  still names its page. Of the 41 ``mig`` runs only ``flip_random`` seed 29
  fails, with the engine not idle after 60,000 cycles, which we take to be a
  demotion held for good by the second case. The row now names
  ``flip_random``.
* M049 lets a promotion head go without its enable, cap, token, frame and
  slot checks whenever its page has no flip. ``promote_basic`` passed on it.
  ``flip_promote`` kills it, because a promotion of the fenced page starts,
  and 10 of the 41 ``mig`` runs fail.
* M072 marks every walk busy in the cycle a walk's send is issued, and a
  walk with a grant but no issue. ``walk_merge`` passed on it, which we put
  down to its walks going one at a time. ``random`` fails with lookups still open
  after 20,000 cycles, so the row now names it.

Second module draw
------------------

Rows M078 to M103 put two more faults into thirteen of those modules, one of
each pair in control logic. ``akm_bank_fair``, ``akm_replay_queue``,
``akm_wb_buffer`` and ``akm_mig_start`` were left out, because they were
being changed at the time, and get their rows in a later draw. The rows come
from one call with a seed of their own::

   scripts/mutants.py draw 2 --seed akimiski-modules-2 --modules \
       akm_mig_flip,akm_mig_copy,akm_frame_pool,akm_frame_rebuild,\
       akm_frame_quota,akm_lane_park,akm_lane_miss,akm_bank_pick,akm_req_xbar,\
       akm_ctrl_flush,akm_remap_walker,akm_host_snoop,akm_mem_port

Every module had both kinds of line, so the draw gave 13 control and 13 data
rows. The script no longer gives out the id of a row that has left the table
(they are listed in ``dv/mutants/retired.txt``), so the draw starts at M078
and not at the id of the old M077. Each row names its whole unit suite, the
crossbar rows the ``ingress`` suite and the remap walker rows ``remap``.
That column was set and the table committed before any run, and all 26 rows
were listed in ``dv/mutants/pending.txt`` until they had a verdict.

The rows ran with ``TEST_CORES=2 scripts/mutants.py run --ids M078,...,M103
--jobs 2 --build-timeout 5400`` on a machine shared with a full-size
synthesis and other builds (load average 27 to 48 on 8 cores). By
``/usr/bin/time`` the run took 5,305 s of wall time and 3,571 s of CPU,
counting everything it started. The testbench builds that passed (three
for ``ingress``, two bank builds of one row each and one for every other
suite) took 2,372 s of that CPU, and the last row had its test
verdict 48 minutes after the start. The rest went to the eqy proofs of the
survivors, among them about 40 minutes of a first M101 proof that we
stopped unfinished. Rows that were run again after a fix name their own run
below, each ``scripts/mutants.py run --ids <row> --jobs 1`` with a
``--work-dir`` of its own.

.. list-table:: Second draw of module mutants
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
   * - M078
     - ``akm_mig_flip.sv:319``
     - shootdown state left while the grant is low
     - killed by ``mig/flip_table_error`` seed 25, ``slot_busy_while_running``
       assertion in ``akm_mig_flip_chk``
   * - M079
     - ``akm_mig_flip.sv:362``
     - flip from the control registers not marked as software
     - killed by ``mig/flip_unchanged`` seed 21, flip end without ``cmd_done``
   * - M080
     - ``akm_mig_copy.sv:251``
     - second-stage memory request reset to all ones
     - survived all 41 ``mig`` runs, eqy proof not closed, listed in
       ``dv/mutants/pending.txt``
   * - M081
     - ``akm_mig_copy.sv:250``
     - second stage reset to all ones, so valid out of reset
     - killed by ``mig/flip_unchanged`` seed 21, ``outstanding_bounded``
       assertion in ``akm_mig_slot_chk``
   * - M082
     - ``akm_frame_pool.sv:161``
     - take marked sent by any request
     - killed by ``frame/random`` seed 14, ``take_done`` never came
   * - M083
     - ``akm_frame_pool.sv:177``
     - ``take_err`` reset to one
     - survived all 32 ``frame`` runs, proved equivalent by eqy (``M083.eqy``)
   * - M084
     - ``akm_frame_rebuild.sv:250``
     - table read retried for slots not waiting for one
     - killed by ``frame/avail_raise`` seed 32, ``window_order`` assertion in
       ``akm_frame_rebuild_chk``
   * - M085
     - ``akm_frame_rebuild.sv:202``
     - expanded entry left in the rest of the line
     - killed by ``frame/clock`` seed 6, testbench cycle watchdog (400,000
       cycles)
   * - M086
     - ``akm_frame_quota.sv:101``
     - free count loaded from ``frame_count`` except at a rebuild start
     - killed by ``frame/avail_raise`` seed 32, free frames 64 against 59 in
       the reference
   * - M087
     - ``akm_frame_quota.sv:87``
     - returned take counted for a tenant without a return
     - killed by ``frame/avail_raise`` seed 32, a tenant denied a frame for
       3,000 cycles
   * - M088
     - ``akm_lane_park.sv:70``
     - free park slot looked for among the used ones
     - killed by ``lane/mig_park_wake`` seed 28, parked write not looked up
       again after a wake
   * - M089
     - ``akm_lane_park.sv:140``
     - held parked write blocked while it is valid
     - killed by ``lane/mig_park_wake`` seed 28, as M088
   * - M090
     - ``akm_lane_miss.sv:97``
     - reset test inverted
     - killed by ``lane/shootdown`` seed 7, testbench cycle watchdog (200,000
       cycles)
   * - M091
     - ``akm_lane_miss.sv:98``
     - running flag set in reset
     - survived all 48 ``lane`` runs, proved equivalent by eqy (``M091.eqy``)
   * - M092
     - ``akm_bank_pick.sv:149``
     - replays and new requests allowed only when a parked op goes
     - killed by ``bank/wbb_hit`` seed 13, a write not answered within
       20,000 cycles
   * - M093
     - ``akm_bank_pick.sv:122``
     - probe reserve cast two bits wider
     - survived the 78 ``bank`` runs that pass on the design (the 4 listed
       runs failed as listed), proved equivalent by eqy (``M093.eqy``)
   * - M094
     - ``akm_req_xbar.sv:158``
     - write slot freed in every cycle it is not read
     - killed by ``ingress/smoke``, ``read_of_used_slot`` assertion in
       ``akm_req_xbar_chk``
   * - M095
     - ``akm_req_xbar.sv:141``
     - free slot number all ones while no slot is free
     - survived all 36 ``ingress`` runs, no test or proof, listed in
       ``dv/mutants/pending.txt``
   * - M096
     - ``akm_ctrl_flush.sv:238``
     - bank walk started in every cycle but a launch
     - killed by ``ctrl/regs_reset``, ``probe_only_when_running`` assertion
       in ``akm_ctrl_flush_chk``
   * - M097
     - ``akm_ctrl_flush.sv:91``
     - flush finished once any bank has drained
     - killed by ``ctrl/reset`` seed 12, ``done_only_when_drained`` assertion
   * - M098
     - ``akm_remap_walker.sv:417``
     - fill line and entries loaded from any answer without an error
     - survived all 19 ``remap`` runs, killed by the new ``remap/walk_reuse``
       seed 25, a page answered with an entry of another line
   * - M099
     - ``akm_remap_walker.sv:161``
     - walk made stale by a shootdown of any other line
     - killed by ``remap/reset`` seed 16, a lookup answered with an entry
       that the table does not hold
   * - M100
     - ``akm_host_snoop.sv:91``
     - snoop sent only with no credit
     - killed by ``host/unexpected`` seed 5, testbench cycle watchdog
       (60,000 cycles)
   * - M101
     - ``akm_host_snoop.sv:111``
     - snoop opcode toward the host reset to one
     - survived all 20 ``host`` runs, proved equivalent with eqy
   * - M102
     - ``akm_mem_port.sv:503``
     - write ID release valid set by reset
     - killed by ``mem/answer_fairness`` seed 5, ``release_taken_id`` assertion
       in ``akm_mem_id_pool_chk``
   * - M103
     - ``akm_mem_port.sv:373``
     - W beat RAM read in every step, valid or not
     - killed by ``mem/answer_fairness`` seed 5, ``w_load_in_use`` assertion
       in ``akm_mem_port_chk``

Notes on the rows that survived their suite:

* M083 resets ``take_err`` to one. The migration engine reads it only with
  ``take_done``, as the frame allocator document says, and ``take_done`` is
  reset to zero in the same branch. ``M083.eqy`` compares the two pools
  through ``akm_frame_pool_seen.sv``, which masks ``take_err`` with
  ``take_done``, from the state that one reset cycle leaves, in the way of
  M042.
* M093 widens the cast of ``REPLAY_PROBE_RESERVE`` in the admission check of
  S0. The sum beside it is at most 3 + 4, so neither width can overflow.
  ``M093.eqy`` proves the combinational module equivalent in one partition.
  Its guarded form, a conditional inside the cast width, did not build, so
  this run built both bank rows one by one, and ``scripts/mutants.py`` now
  leaves such a change unguarded.
* M098 loads the fill line and entries from the held answer register in every
  cycle without an error, not only when an answer is captured. The walker
  registers an answer only while it is valid, so the held register is that of
  the last answer, and the install changes only when that answer's walk is
  opened again for another line while its own line is still being installed
  (one entry per sub-bank per cycle). None of the 19 ``remap`` runs did that.
  We first added ``idle_noise`` and ``walk_merge_noise``, which put random
  payload on the answer channel between answers. They pass on the design and
  on the mutant, because that payload never reaches the walker's register.
  The new ``walk_reuse`` looks up whole table lines in a shuffled stream, so
  that walks are opened again at once, and then looks up every page again
  from the installed entries, checking each answer against the testbench's
  table. On a plain copy with the mutant, seed 25 of the four-round version
  failed with a page answered with another line's entry and seed 24 passed.
  The test now runs eight rounds, and in the run of M098 on the guarded
  build seed 25 fails the same way while the baseline passes all 25 ``remap``
  runs.
* M091 sets the miss queue's running flag in reset, so ``alloc_ready`` can be
  high in reset and in the first cycle after it. The lane raises
  ``alloc_valid`` only from its translate register, which loads only while
  the lane's own running flag is set, and it reads ``alloc_ready`` only with
  ``alloc_valid``. ``M091.eqy`` wraps the flat miss queue of M058 in
  ``akm_lane_miss_seen.sv``, which gives ``alloc_valid`` the same gate and
  shows the accept instead of the ready. Its first form, with M058's
  one-step ``sat`` only, left ``alloc_accept`` and ``alloc_fire`` open,
  because one step from any state does not tie the two running flags
  together. It now starts from the state after one reset cycle and passes
  the partitions that ``sat`` leaves open to ``sby``. That form failed too,
  because the gated ``alloc_valid`` between the wrapper and the miss queue
  was matched and so cut from the wrapper's running flag, and ``sat`` found
  a step in reset with ``alloc_valid`` high. With that signal unmatched as
  well, ``sat`` proves all 218 partitions (173 s of processor time). This
  last proof was started by hand in the runner's own folder
  (``build/mutants_m091/plain/M091_eqy``, gold the repository and gate the
  runner's mutated copy, ``eqy -f -j 1 M091.eqy``), after the runner's
  ``scripts/mutants.py run --ids M091 --jobs 1`` had shown the row surviving
  all 48 ``lane`` runs again and failing the previous form.
* M101 resets the snoop opcode toward the host to one. The host reads the
  opcode only while ``tx_snp_valid`` is set, which is reset in the same
  branch. ``M101.eqy`` compares the senders through
  ``akm_host_snoop_seen.sv``, which masks the opcode with the valid.
  With one group for the whole module, as for M083, the runner's proof was
  still in its induction step after about 40 minutes, and we stopped it. In
  the form now in ``M101.eqy``, with the sender's outputs in a group of their
  own and ``sat`` first, the runner's proof (``scripts/mutants.py run --ids
  M101``) closes every partition, those of the snoop data RAM included, in
  about four minutes (247 s of wall time, 205 s of processor time), so the
  row has left ``dv/mutants/pending.txt``.
* To show that these proofs can fail, each of ``M083.eqy``, ``M091.eqy``
  and ``M093.eqy`` was run once by hand with a gate that is not equivalent:
  the pool with ``take_err`` loaded from ``take_answer || answer_err``, the
  miss queue with the reset test of its running flag inverted (the fault of
  M090), and S0 with the fault of M092. All three failed, each with one
  partition not equivalent (``dropped``, ``alloc_fire`` and ``admit``).
* M080 resets the copy path's second-stage memory request to all ones. It is
  pushed into the memory queue only while the second stage is valid, which
  is reset to zero in the same branch, and every field is loaded again in the
  first cycle out of reset. ``M080.eqy`` compares the copy paths through
  ``akm_mig_copy_flat.sv`` with the copy buffer RAM as a black box. The
  ``sby`` strategy stops in Yosys on ``count_id(cell->name) == 0`` for its
  grouped partition, as it did for M058, and ``sat`` over three steps had not
  closed that partition after 10 minutes, when we stopped it. The row stays
  in ``dv/mutants/pending.txt``.
* M095 sets the crossbar's free slot number to all ones while no write slot
  is free, where it was zero. The slot number is used only for a write that
  is accepted, and a port has one slot for every entry of its bank queues,
  so, as we read the crossbar, a write is never accepted with no slot free
  (``akm_req_xbar_chk`` asserts it in every test). No test can reach the
  difference, but eqy cannot use the invariant either, and an induction over
  the crossbar fails on the unreachable states in which every slot is held
  and the queues are empty. The row stays in ``dv/mutants/pending.txt``
  until the invariant is proved by SymbiYosys or the row is proved another
  way.

Gate-level checks
=================

The reset from X in Icarus and the unit tests on a unit's synthesized
netlist run outside CI with ``make gates``. Their benches are in
``dv/gates``, and ``doc/layout.rst`` describes them with their results.

Limits of the environment
=========================

* After a reset or an invalidate, a byte may hold any value it ever held
  until a quiet read settles it, so a lost write whose value the byte held
  before is not caught there, and the check of such bytes is per byte.
* While an invalidate runs, reads of the traffic lines in its range are not
  checked, because such a line may drop back to memory at any moment.
* The memory models return read data when they answer, which is exact only
  because no write to a memory line is in flight with another access of the
  line, and that rule is checked. The specification's one exception, a copy
  read left in memory by an aborted operation meeting a lane write, is
  allowed only on the source lines of pages where ``tier_all_random``
  injected an error, and there the model does not judge which of the two
  the memory saw first.
* The ingress token buckets are not checked at the top level. The budget
  check of ``mig_data_random`` with ``+MIG_RATE`` counts committed
  operations, so an operation that started and aborted is not charged
  against the bound, and ``flip_token_wait`` checks only that a flip waits
  for its own tenant's tokens.
* The ports do not show which lines of a page are copied, so the routing
  cases of a page in flight are not covered one by one. They are reached by
  timing accesses against the page's frame table write and commit, and the
  flat model judges the data.
* ``mig_walk_near_commit`` counts every read of the table line, so a read the
  migration engine makes of the entry counts as well as a walk. The test
  assumes that the remap cache takes its set from the low page-number bits
  (the specification does not say), and it cannot see whether the
  translation really left the cache.
* The accessed bitmap is not compared with the accesses, because the
  specification lets its bits reach memory late.
* The hotness counters are not read directly. A test knows the counter only
  from its own fills, and ``mig_quota_burst`` judges DROPPED_CANDIDATES
  exactly only when UNTRACKED stayed zero.

Build time
==========

Every build of one ``make test`` run shares a make job server. Each test job
keeps one core, and the cores that are left go to the server, so the last
long build compiles on every core that the finished suites give back.
Verilator is given no ``-j``, because a job count also makes it group its
generated files into that many large ones. With ``-j 2`` the top-level
testbench compiled as two large fast files and two large slow ones, two at a
time, however many cores were free. Generated files over 8 MB are compiled at
``-O0`` with the slow files' precompiled header (``scripts/large_files.mk``).
In practice that is the test sequence of the migration engine testbench,
which is one coroutine that Verilator cannot split, 18.8 MB long with
coverage.

The figures below were taken on a machine shared with other jobs, at a load
of 23 to 36 on eight cores, so the wall times are several times what an idle
machine gives. The CPU times (user plus system) are less affected and are
the better guide.

.. list-table:: Build time with coverage
   :header-rows: 1

   * - Build
     - Before
     - After
   * - migration engine testbench, ``make test COVERAGE=1
       SUITE=dv/unit/mig TESTS=promote_basic JOBS=1``
     - timed out at 3,600 s. The test sequence file alone had taken 846 s of
       CPU at ``-O1`` and was still compiling.
     - 1,743 s wall, 596 s of CPU for the whole run (verilation, every
       compile and two tests). The test sequence file takes 68 s of CPU at
       ``-O0``.
   * - top-level testbench, ``make test COVERAGE=1 SUITE=dv/top
       TESTS=apb_smoke JOBS=1``
     - stopped after 25 minutes, with verilation done (77 s of CPU) and
       the two fast groups at 216 s of CPU each and still compiling
     - not measured

The "after" run of the migration engine used ``TEST_CORES=4`` and had
ccache turned off, and the "before" run had no ccache. The top-level "after"
build with coverage was not run, because only one top-level build at a time
fitted on the machine and the suite runs below needed it. The plain and
threaded top-level builds of those runs stand in for it:

.. list-table:: Top-level builds without coverage (after)
   :header-rows: 1

   * - Build
     - Wall
     - CPU
   * - ``make test SUITE=dv/top JOBS=2 THREADS=2``
     - 1,779 s (440 s of it verilation)
     - about 1,000 s
   * - ``make test SUITE=dv/top JOBS=2``
     - 1,086 s (74 s of it verilation)
     - 984 s

The CPU of a top-level build is the CPU that its runner's children had used
when the build ended, less the CPU that the tests finished by then reported.
The run time of the migration engine tests stays small with the test
sequence at ``-O0``. On the new coverage build, ``random`` seed 18 took 4.4 s
of CPU, ``flip_random`` seed 28 took 12.2 s and ``copy_under_writes`` seed 5
took 0.2 s. No ``-O1`` build of the test sequence finished, so there is no
figure to set beside them.

CI time
=======

``make ci`` runs its six steps one after the other, with two exceptions.
``make elab`` is a single-threaded Yosys run with no time limit, so it starts
at nice 10 together with ``make lint`` and reports at its own turn. On a
small machine it then uses the cycles that the other steps leave idle
instead of holding one core while the other waits. ``make formal`` runs its
proofs one at a time, so it starts in the background as well, at the normal
priority, because every proof has a wall-clock limit (1,800 s by default). Every step prints its
wall time and the CPU time (user plus system) of everything it ran. The test
runner prints the CPU time of each build and of each suite's runs (the
``cpu`` lines, also kept in ``cpu.json`` of the build folder). CPU seconds
are the figure to compare, because the machine these were measured on is
shared and ran at a load of 30 to 45 on eight cores, so a wall time there is
two or three times what a free core gives.

The last ``.ci/run`` before these changes (fresh clone, empty ``HOME``, four
jobs on eight cores, a full-size synthesis beside it) took 4,566 s. Its
steps and what was measured since are these:

.. list-table:: CPU time of the CI steps
   :header-rows: 1

   * - Step
     - Last ``.ci/run`` (wall)
     - CPU measured here
     - How it was measured
   * - lint
     - 105 s
     - 114 s
     - ``taskset -c 0,1 make ci CI_STEPS=lint JOBS=2`` in a fresh clone
       with an empty ``HOME`` (274 s of wall time)
   * - test, top-level coverage build
     - 653 s
     - 1,357 s (the build and ``apb_smoke``)
     - ``/usr/bin/time make test COVERAGE=1 SUITE=dv/top TESTS=apb_smoke
       JOBS=1 TEST_CORES=2`` with an empty compiler cache
   * - test, unit coverage builds and runs
     - 1,920 s of builds, 322 s of runs
     - 3,305 s for the 16 builds (migration engine 577 s, bank 378 s,
       write stream 377 s, ingress 326 s, lane 324 s, frame allocator 309
       s, the other ten 1,014 s) and 309 s for the 345 runs (bank 99 s,
       migration engine 63 s), all passing and the one listed known issue
       failing as listed
     - ``make test COVERAGE=1 SUITE=dv/unit JOBS=2 TEST_CORES=2`` with an
       empty compiler cache, from its ``BUILD OK`` lines
   * - test, top-level runs
     - 4,629 s
     - not measured
     - the sum of the 75 run times in that run's ``times.json``. Every run
       is one single-threaded process, so its CPU time is at most its wall
       time.
   * - elab
     - 909 s (Yosys: 933 s user, 17 s system, 776 s of it in ``check``)
     - 865 s (Yosys 856 s, 688 s of it in ``check``)
     - ``/usr/bin/time scripts/elab.sh``
   * - formal
     - 343 s (failed early on the fence proof)
     - 438 s for 10 of 10 tasks (from the README results)
     - ``make formal``
   * - coverage report
     - 16 s
     - not measured
     -
   * - mutants
     - 1,280 s (four jobs), the runners' build times summing to 4,265 s and
       their run times to 530 s
     - see below
     - ``scripts/mutants.py run --ids <row> --jobs 1`` with
       ``TEST_CORES=2`` and an empty compiler cache

Elaboration spends most of its time in ``check``. A profile of the running
pass showed 94 to 96% of its time in Yosys copying a cell's whole port for
every bit edge it records, which grows with the square of a cell's width.
``scripts/elab.sh`` therefore runs ``scc`` as before and then splits every
mux of 1,024 bits and more (52 muxes of 11,748 bits in the flat design) into
one-bit muxes before ``check``. Each bit keeps its one driver and its edges
from A, B and S, so ``check`` looks at the same connections. A test design
with one such mux still gave both the multiple driver and the loop that were
put into it. The gain is small: Yosys took 839 s user and 17 s system, 688
s of it in ``check``, against 933 s, 17 s and 776 s in the last CI run. The
earlier script, run on this tree beside it, had used over 900 s of CPU and was
still in ``check`` when it was stopped. The profile after the change still
showed the same copying, so other wide cells take the time. Which ones was
not found (the flat design also has 5,733 memory read ports). The larger
gain is that elaboration now runs in the background.

Mutant rows were the other large item. In the last run most rows took 10
to 45 s of build wall time, but twelve (M005, M009, M027, M028, M033, M034,
M038, M040, M052, M057, M059 and M069) took 66 to 328 s, 1,732 s in all.
Verilator inlines the
modules into the testbench's own split files, and it numbers the
temporaries of its DFG pass across modules, so one changed line moved the
code of every later file. Mutant builds and their baselines are now made
with ``-fno-inline -fno-dfg``. For row M040 the mutated copy then differed
from the baseline in two generated files (``akm_mig_slot``), against 23
with ``-fno-inline`` alone. Since the guarded builds (under Mutants), only a
suite with rows that cannot be guarded is built this way. The same row,
measured both ways before that change:

.. list-table:: Mutant row M040 (migration engine testbench)
   :header-rows: 1

   * - Build
     - Baseline build
     - Baseline runs (41)
     - Mutant build
     - Mutant runs
     - Whole row
   * - inlined, as before
     - 473 s
     - 53 s
     - 469 s
     - 1 s (killed by ``demote_basic`` seed 3)
     - 997 s
   * - ``-fno-inline -fno-dfg``
     - 505 s
     - 50 s
     - 33 s
     - 1 s (killed by ``demote_basic`` seed 3)
     - 591 s

All figures are CPU seconds. The options cost more on other baselines, but
a baseline is built once per suite and a mutant build once per row:

.. list-table:: Rows M006 (bank) and M002 (host agent)
   :header-rows: 1

   * - Row and build
     - Baseline build
     - Baseline runs
     - Mutant build
     - Mutant runs
   * - M006, inlined
     - 304 s
     - 87 s (74)
     - 30 s
     - 2 s, 12 runs
   * - M006, ``-fno-inline -fno-dfg``
     - 423 s
     - 92 s (74)
     - 19 s
     - 1 s, 5 runs
   * - M002, inlined
     - 83 to 105 s
     - not measured, 22 s of wall time (18)
     - 31 s
     - 0 s, 1 run
   * - M002, ``-fno-inline -fno-dfg``
     - 154 s
     - 4 s (18)
     - 10 s
     - 0 s, 1 run

Both rows were killed both ways. The bank baseline passed 73 tests and
failed ``wbb_kept_starve_read`` as listed, as it does inlined. Row M002 with
the new options was run in a fresh clone with an empty ``HOME`` under
``taskset -c 0,1`` (``scripts/mutants.py run --ids M002 --jobs 1``, 234 s of
wall time and 169 s of CPU). The inlined M002 baseline build is the row's
total of 136 s less its mutant build and at most the wall time of its runs.

A mutant run now starts with the shortest tests of its baseline, which reaches the first
failing test sooner when nothing says which test will fail. A build folder
without its own record orders builds and runs, longest first, by
``dv/test_times.txt``, the times of the last CI coverage run. Before, a
fresh clone ran the top-level tests in ``tests.txt`` order, which put
``mig_bandwidth`` and the four ``iso_victim_full`` runs last.

Two cores
---------

A two-core ``.ci/run`` was started as ``taskset -c 6,7 .ci/run`` with an
empty ``HOME`` on a fresh clone of commit 0a1b2c9, while a six-core
``.ci/run``, a full-size synthesis and nothing else shared the other six
cores. Lint took 112 s and the test step 4,975 s (8,857 s of user and 344 s
of system CPU), and the background elaboration ended in the same minute as
the test step. The formal and mutant steps had not finished when this was
written. The six-core run of commit 50e9986 spent 388 s of CPU on formal
and 5,612 s on mutants, so on two cores the whole run would take about
112 + 4,975 + 388 + 15 + 2,806, or about 8,300 s.

On two cores a step that keeps both busy takes half its CPU time, and a step
that runs one process at a time takes all of it. The mutant step was the
largest step that was not the tests themselves, and most of it was builds:
ten baselines with ``-fno-inline -fno-dfg`` and one build per row. It now
builds each suite once (guarded builds, under Mutants), and the proofs run
in the background beside elaboration. The mutant step of this tree was run
as ``make mutants JOBS=2`` in a fresh clone with an empty ``HOME`` and an
empty compiler cache, on the shared machine at a load of 35 to 60 on six
cores and without ``taskset``, so only its CPU time is a guide.

.. list-table:: ``make ci`` on two cores (``JOBS=2``)
   :header-rows: 1

   * - Step
     - CPU before
     - Two-core wall before
     - CPU now
     - Two-core wall now
   * - lint
     - 114 s
     - 112 s (measured)
     - unchanged
     - 112 s
   * - test
     - 9,201 s
     - 4,975 s (measured, with elaboration beside it)
     - unchanged
     - 4,975 s
   * - elab
     - 886 s
     - in the background
     - unchanged
     - in the background
   * - formal
     - 388 s
     - 367 s
     - 388 s
     - about 194 s, in the background
   * - coverage report
     - 15 s
     - 15 s
     - unchanged
     - 15 s
   * - mutants
     - 5,612 s
     - about 2,806 s
     - 3,035 s
     - about 1,520 s
   * - whole run
     -
     - about 8,300 s
     -
     - about 6,800 s (113 minutes)

The test step was not run again, because nothing in it changed. The
figure for formal now is its CPU time spread over both cores, which it shares
with the test step. The mutant figure now is its CPU time over two cores.

The mutant run took 4,210 s of wall time and 3,035 s of CPU (2,805 s user,
230 s system) for all 73 rows. Its verdicts are those of the earlier
per-row runs: 69 killed, M042 and M058 proved equivalent with eqy, and M001
and M013 surviving as waived. Every baseline passed. The guarded builds
took these CPU times, beside the per-row flow's baselines where they were
measured (above):

.. list-table:: Guarded builds of the mutant run, CPU seconds
   :header-rows: 1

   * - Suite
     - Guarded build
     - Rows in it
     - Rows built alone
     - Baseline before
   * - ``unit/mig``
     - 384 s
     - 9
     - 1
     - 505 s
   * - ``unit/bank``
     - 325 s
     - 15
     - 2
     - 423 s
   * - ``unit/ingress`` (three testbenches)
     - 586 s
     - 7
     - 0
     - not measured
   * - ``unit/frame``
     - 217 s
     - 8
     - 1
     - not measured
   * - ``unit/bank_smoke``
     - 158 s
     - 8
     - 0
     - not measured
   * - ``unit/lane``
     - 138 s
     - 5
     - 0
     - not measured
   * - ``unit/mem``
     - 130 s
     - 1
     - 0
     - not measured
   * - ``unit/hot``
     - 119 s
     - 2
     - 2
     - 113 s
   * - ``unit/remap``
     - 83 s
     - 4
     - 0
     - not measured
   * - ``unit/ctrl``
     - 68 s
     - 2
     - 0
     - not measured
   * - ``unit/host``
     - 63 s
     - 6
     - 0
     - 138 s

The host agent's suite was also run both ways in one sitting with
``scripts/mutants.py run --units host --jobs 2``: 190 s of CPU row by row
(the old script on the committed tree) and 88 s guarded, with the same six
rows killed by the same first failing test. For the hotness tracker the two
ways took 173 s and 146 s, because two of its four rows are built alone.
There three rows stopped at a different first failing test, because the two
runs ordered the tests by their own baseline times, which were not the
same. The comparison under Mutants, which runs every test, shows
the same verdict in each.

Three other build changes were measured on the frame allocator's coverage
build (``scripts/run_tests.py --coverage --suite dv/unit/frame --jobs 1``
with the compiler cache off) and not adopted:

.. list-table:: Frame allocator coverage build, CPU seconds
   :header-rows: 1

   * - Build
     - Build
     - 32 runs
   * - as in CI (fast files at ``-Os``)
     - 242 s
     - 11 s
   * - fast files at ``-O0`` (``--fast-opt=-O0``)
     - 99 s
     - 89 s
   * - fast files at ``-O1``
     - 245 s
     - 16 s
   * - ``--output-split-cfuncs 1000``
     - 209 s
     - not measured

``-O0`` builds in 40% of the CPU, but the tests run eight times slower, so
it only pays for a suite whose runs take under about a twelfth of its build.
Of the unit suites only the frame allocator, the bank smoke suite and the
library suites come near that, for about 150 s of CPU in all. ``-O1``
saves nothing here. Splitting the functions saves 14% of the build, but it
changes the build of every unit suite, and the whole unit test set could not
be run again to show the same verdicts in the time there was. The option
``FAST_OPT`` (``make test FAST_OPT=-O0``) stays for such trials and is empty
by default. No change to the top-level build or its runs (4,453 s of CPU in
the 77 runs) was measured, because each trial needs two top-level builds.

Grouped unit builds
-------------------

A unit testbench generates many small files, mostly one per test class and
per dynamic scope. In the bank testbench 94 of its 130 files are under 20 kB,
and each of them still costs gcc about 0.7 s of CPU to start and to load the
precompiled header. The runner therefore builds every suite that has no
``build.opts`` of its own with ``--output-groups 6``, so Verilator joins its
small files into six compile units. Files over about 8 MB stay alone, so the
``-O0`` rule for large files still applies to them. The code and the
optimization level stay the same, so the coverage points and the simulation
are unchanged. The top-level and migration engine testbenches keep their own
options, because no grouped build of either was tried.

The figures below come from ``make test COVERAGE=1 SUITE=<suites>`` with
``CCACHE_DISABLE=1``, once on the tree before the change (in a copy) and once
with grouping, at about the same time on the shared machine. The "before"
builds used ``JOBS=1 TEST_CORES=1``. The grouped bank build did too, and the
grouped lane and write stream builds used ``JOBS=2 TEST_CORES=2``.

.. list-table:: Unit coverage builds, CPU seconds
   :header-rows: 1

   * - Suite
     - Build before
     - Build grouped
     - Runs before
     - Runs grouped
   * - bank (77 runs)
     - 294 s
     - 205 s
     - 51 s
     - 48 s
   * - lane (48 runs)
     - 161 s
     - 150 s
     - 37 s
     - 40 s
   * - write stream (3 runs)
     - 299 s
     - 284 s
     - 16 s
     - 15 s

In these three suites every log is the same both ways apart from Verilator's
own wall and CPU line, and every coverage data file is the same byte for
byte. The other twelve grouped suites were built only grouped, and all their
runs passed. Their builds took 2,015 s of CPU with the bank, lane and write
stream included (frame allocator 219 s, device ingress 266 s, bank smoke
suite 202 s, memory ports 141 s, the other eight 548 s). With the migration
engine's 577 s that is about 2,590 s for the 16 unit builds, against 3,305 s
in the earlier measurement in the table above. That was taken on another day
with a shared compiler cache, so only the side-by-side rows are a fair
comparison.

Mutant builds go through the same runner and are grouped too. For the six
rows that are still built one by one, a changed file now recompiles its
whole group instead of itself, and what that costs was not measured.

The order of the test step was read and left as it is. The top-level build
starts first, the unit builds share the other core, and the top-level runs
are queued longest first from ``dv/test_times.txt``. Read from the runner,
that leaves short runs for the end, and it was not timed on two cores. That file was not refreshed, because no
whole coverage run of this tree was made.

``-O1`` for the fast files was also tried on the bank suite
and saves nothing (268 s of build and 58 s of runs, against 273 s and 51 s at
``-Os`` in the same sitting with the compiler cache on).

Top-level run profile
---------------------

``perf record`` was run on the coverage build of the top-level testbench
for ``tier_all_random`` seed 1 with ``+CYCLES=10000`` (64 s of CPU) and for
``mig_bandwidth`` seed 1 cut short by ``+CYCLE_LIMIT=60000`` (it stops there
with the cycle limit error, as a profile needs no verdict). The generated
model of the design, the testbench modules and their coverage counters take
67% and 73% of the samples. Verilator's run-time test of whether assertions
are on (``assertOnMask`` and ``assertCtlGet``) takes 9% in both, because it
is called for every assertion it evaluates. The testbench classes, their
queues and associative arrays, memory allocation and string formatting take
18% and 14%. The testbench is therefore not where the top-level time goes,
and it was not changed. No build option of the top-level testbench was
tried, because each trial needs a top-level build of about 1,000 s of CPU
(1,037 s for the coverage build of this tree, with a cold compiler cache
apart from Verilator's own library).

Threaded builds
===============

``make test THREADS=2`` builds the testbenches with Verilator ``--threads 2``
into ``build/test_threads2``, beside the plain build in ``build/test``, and
runs the same tests. Coverage builds are always plain, and ``make test
COVERAGE=1 THREADS=2`` stops with an error.

A simulation race once made ``apb_smoke`` change its result under
``--threads 2``. It was in the top-level testbench, which drove and read the
block's ports at the rising edge. ``tb_top`` now moves the block's inputs at
the falling edge and reads its outputs one time step later.

Comparison on commit 6a5dead
----------------------------

Both binaries were built from commit 6a5dead, whose RTL and testbench are
those of commit 8b4536d, and the whole suite ran in both builds at once, at
nice 5 beside other builds at a load of 12 to 19 on eight cores:

.. code-block:: sh

   make test SUITE=dv/top JOBS=2 TEST_TIMEOUT=7200
   make test SUITE=dv/top JOBS=1 THREADS=2 TEST_TIMEOUT=7200

The time-out was raised from 1,200 s because a wall-clock time-out on a
loaded machine says nothing about the design. Every one of the 90 runs of
``dv/top/tests.txt`` ended in both builds with the same verdict. 89 passed
both ways, and ``iso_two_aggressors`` seed 1 failed both ways as listed in
``dv/known_issues.txt``, with the same latency ratio of 1.5077. The logs of
every pair are identical apart from the command line and Verilator's closing
report of times, so on this tree the threaded build simulates the same
cycles as the plain one.

The plain runs took 2,292 s of CPU in all and the threaded runs 4,439 s. A
threaded run used 1.18 to 3.77 times the CPU of its plain run, 1.66 times at
the median, the most in ``mig_bandwidth`` (762 s against 202 s, and 1,165 s
of wall time). The threaded suite took about 61 minutes with one run at a
time, its build included.

Earlier comparisons on commits 1f70adf, 67cf37a and 2068d6f ended only part
of the suite both ways, because their threaded runs were starved on a
machine loaded far beyond its cores. None of their runs changed its verdict.

Status
======

The README gives the counts of the last ``make test``. The results below are
an older record, kept for their per-test check counts, from one run of every
line of ``tests.txt`` on commit eacc40c with the testbench as it stands in this change, built by Verilator
5.052 with the flags of ``make test`` and run four at a time. They were not
produced by ``make test`` itself. The suite took about eight minutes to build
and about two minutes to run on a loaded machine.

.. list-table:: Top-level results
   :header-rows: 1

   * - Test
     - Seed
     - Plusargs
     - Result
     - Checks
   * - ``apb_smoke``
     - 1
     -
     - pass
     - 558
   * - ``apb_tiering``
     - 1
     -
     - fail
     - 710
   * - ``rand_coherence``
     - 1
     - ``+SET=small +CYCLES=6000``
     - pass
     - 26,651
   * - ``rand_coherence``
     - 2
     - ``+SET=small +STARVE +CYCLES=5000``
     - pass
     - 16,006
   * - ``rand_coherence``
     - 3
     - ``+SET=large +CYCLES=6000``
     - pass
     - 43,308
   * - ``rand_coherence``
     - 4
     - ``+SET=large +DECERR +CYCLES=5000``
     - pass
     - 38,756
   * - ``rand_coherence``
     - 5
     - ``+SET=small +CYCLES=30000``
     - pass
     - 127,627
   * - ``snoop_dirty_evict``
     - 1
     -
     - pass
     - 1,077
   * - ``snoop_clean_evict``
     - 1
     -
     - pass
     - 1,033
   * - ``snoop_rdown_shared``
     - 1
     -
     - pass
     - 1,107
   * - ``sf_evict_cross``
     - 1
     -
     - pass
     - 6,382
   * - ``host_vs_device_miss``
     - 1
     -
     - pass
     - 907
   * - ``host_wrline_partial``
     - 1
     -
     - pass
     - 565
   * - ``host_rdown_dirty``
     - 1
     -
     - pass
     - 466
   * - ``same_id_goack``
     - 1
     -
     - pass
     - 1,540
   * - ``dev_bias``
     - 1
     -
     - pass
     - 33,794
   * - ``reset_mid_traffic``
     - 1
     -
     - pass
     - 65,407
   * - ``reset_mid_traffic``
     - 2
     -
     - pass
     - 53,346
   * - ``reset_host_handshake``
     - 1
     -
     - pass
     - 14,542
   * - ``mem_errors``
     - 1
     -
     - pass
     - 178
   * - ``decerr``
     - 1
     -
     - pass
     - 295
   * - ``throughput``
     - 1
     -
     - pass
     - 290,887
   * - ``flush_under_traffic``
     - 1
     - ``+CYCLE_LIMIT=400000``
     - pass
     - 636,460

``throughput`` measured 3.656 lines per cycle over 20,000 cycles against the
target of 3.6 (test ``throughput`` of ``make test``). ``apb_tiering`` fails
because the block answers ``PSLVERR`` for every global tiering register and
reads zero for the per-tenant HOT_THRESHOLD and HOT_QUOTA, since the tiering
units are not built yet. It is a known issue until those units exist.

Each self-check was run once on the same build and failed as it must:
``model_write`` on ``snoop_clean_evict`` (three read mismatches on the line),
``host_copy`` on ``snoop_clean_evict`` (one host load mismatch) and
``axi_hold`` on ``throughput`` with ``+verilator+error+limit+100`` (the port
checker's ``ar_held`` error, and the block's own ingress checker as well). No
self-check exercises the whole-line rule alone, that is a line whose every
byte is allowed but whose mix of writes is not.

Results on the integrated top
-----------------------------

The table above predates the tiering units. The results below come from
``make test SUITE=dv/top BUILD=build/top JOBS=2`` on the tiering testbench
branch with main at 16eeed3 merged (the top with the hotness tracker,
migration engine and frame allocator wired in). ``mig_data_random`` was run
again alone after its traffic was split into phases (see the test table). 22
runs pass and 13 are known-issue failures.

.. list-table:: Top-level results with the tiering units
   :header-rows: 1

   * - Test
     - Seed
     - Result
     - What failed
   * - every test of the first table except ``flush_under_traffic``
     - all
     - pass
     -
   * - ``apb_tiering``
     - 1
     - pass
     -
   * - ``mig_promote_latency``
     - 1
     - fail
     - four-byte strobe on frame table writes only; the promotion took 870
       cycles against the limit of 1,500
   * - ``mig_dirty_evict_copy``, ``mig_demote_queued``, ``mig_remap_race``,
       ``mig_wb_stall``, ``mig_copy_error``, ``mig_reset``, ``mig_frame_min``
     - 1
     - fail
     - four-byte strobe on frame table writes only; data, tables and
       counters right, and every cover point the test requires was reached
   * - ``mig_data_random``
     - 1, 2, 3
     - fail
     - four-byte strobe; data, tables, counters and the migration budget
       right, but each seed gave 8 promotions and 4 demotions, short of the
       12 and 6 the test asks for, because a page crosses again only after a
       sweep has halved its counter
   * - ``mig_quota_burst``
     - 1
     - fail
     - four-byte strobe, and a second demotion of the tenant's frames with no
       candidate waiting
   * - ``flush_under_traffic``
     - 1
     - fail
     - a device read after an invalidate returns five bytes older than a
       completed full-line WrLine, next to later device writes; main fails
       the same way since the tiering units joined the top

The strobe failure was a disagreement between the frame allocator and the
specification, which then allowed a partial ``WSTRB`` only for remap table
entry writes. The specification now gives frame-table entry writes the same
four-byte strobe, and the memory model checks that rule. Each failing test is listed in ``dv/known_issues.txt``. A read that
fails the whole-line check now prints the line it returned, the settled line
and every write it was judged against. The ``frame_copy`` self-check was run
once on ``mig_promote_latency`` (``+SELFCHECK_AT=5``) and failed as it must,
in the backdoor compare of the frame and in the read-back.

After the frame allocator's quota sweep was fixed (a sweep could start in
the cycle after its tenant's victim was taken and offer a second victim),
four of these tests were run again with ``make test SUITE=dv/top
TESTS="mig_quota_burst mig_data_random mig_promote_latency mig_frame_min"``.
``mig_quota_burst``, ``mig_promote_latency`` (870 cycles) and
``mig_frame_min`` pass. ``mig_data_random`` still fails on its cover goals
alone, with 8 promotions and 4 demotions on every seed, and no strobe error.
The other tests of the table were not run again.

Those 8 promotions all came in the first round of phases. A page's counter
saturates while the page is in use and stays above a threshold of 4 through
its 20,000 quiet cycles, because a sweep of the whole table takes about 4,100
cycles, so epochs of 2,048 cycles merge and the page is halved only four or
five times (one page went from 149 to 9). The tracker then rightly counts no
second crossing, and no candidate reached the engine after cycle 31,000. The
test now uses a threshold of 32, which three halvings pass under. With that
change ``make test SUITE=dv/top TESTS="mig_data_random mig_quota_burst
mig_promote_latency"`` passes all five runs, and ``mig_data_random`` gives 18
promotions with 15, 14 and 14 demotions on seeds 1, 2 and 3.

The ``flush_under_traffic`` failure came from the reference model, which
dropped the record of a write still in flight when an invalidate of its line
ended. With the model fixed (``model_invalidate_in_flight``) and the strobe
rule above, one run of ``make test SUITE=dv/top`` on the integrated design,
with the bank's second timing pass in, gave 34 passed, 0 failed, and the
three ``mig_data_random`` runs failing as then listed, before the threshold
change that made them pass. The result of the last ``make ci`` is in the
README.

.. include:: units/bank_tb.rst
