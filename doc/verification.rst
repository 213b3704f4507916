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
       the value each byte may have
   * - device agents
     - ``tb_axi_master.svh``
     - four AXI4 masters with random FIXED, INCR and WRAP bursts of every
       size, strobes, shared and distinct IDs, tenants, DECERR addresses and
       random ``RREADY`` and ``BREADY``
   * - host agent
     - ``tb_host_agent.svh``
     - the host's own cache and every host obligation of the link, credits
       in both directions and the start-up handshake
   * - memory models
     - ``tb_mem_slave.svh``
     - four HBM and two DDR5 AXI4 slaves over two sparse memories, with
       random latency, out-of-order return, backpressure, error injection, a
       fixed 100-cycle mode and backdoor access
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
come from one AXI ID of one port in request order, or when both are beats of
one burst in beat order. A byte may hold any completed value that no later
completed record is known to follow. When a read is issued it takes those
candidates, plus every write still in flight on its line, and each write
issued while the read is outstanding is added to it. The read then passes if
every byte it returns is one of its candidates. A read issued after a ``B``
must therefore see that write or a newer one, while a read that overlaps a
write may see either.

For example, port 0 writes line X and gets its ``B`` at cycle 100. A read of
X issued at cycle 101 must return that data, unless another write of X was
still in flight. If port 1 writes X between cycles 95 and 120, both values
are allowed until one read issued after cycle 120 returns one of them, which
then becomes the only value.

The check is per byte, which is looser than the specification's rule that a
read returns the whole old or the whole new line. Host stores are model
writes at the cycle they happen, because the host holds the line exclusive
and a snoop returns them. After a reset or an invalidate, a byte may hold any
value it has ever held, because dirty bank lines are lost.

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
* The block never sends on a host channel without a credit, never holds more
  than 16 request or data credits out, and gives no credit and sets no
  device ``READY`` before both ports have raised ``hl_host_ready``.
* No snoop reaches a line of a device-biased page, and every snoop arrives on
  the line's own host port.
* Memory accesses are single aligned lines on the port the hash names, IDs
  are unique among outstanding accesses, ``W`` never comes before its
  ``AW``, ``RREADY`` and ``BREADY`` stay high, and no memory line ever has two
  accesses in flight.
* Valid signals hold with stable payload until taken, nothing is valid or
  ready in reset, and no handshake signal is X out of reset.

Tests
=====

Each test prints ``TEST PASSED`` only when every check passed and at least
one ran. A cycle watchdog (``+CYCLE_LIMIT``, 400,000 cycles by default)
fails a test that hangs.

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
   * - ``rand_coherence``
     - random device and host traffic over a small address set (collisions)
       or a large one, then a read of every line; ``+STARVE`` gives the block
       one credit per channel with slow returns, ``+DECERR`` mixes in
       addresses past 2^38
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
       half of them in HBM frames; no snoop for them, exact data, and HBM
       pages never touch DDR5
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
   * - ``host_store``, ``host_silent_drop``, ``host_request_withdrawn``
     - host cache events
   * - ``snoop_inv``, ``snoop_data``, ``snoop_dirty_answer``
     - snoops received and answered with data
   * - ``cross_snoop_dirty_evict``, ``cross_snoop_clean_evict``,
       ``cross_snoop_rdown_from_s``, ``cross_snoop_read_pending``,
       ``cross_snoop_wrline``
     - a snoop arrived while the host's request on the line was in flight
   * - ``dev_read_slverr``, ``dev_write_slverr``, ``host_go_err``
     - error responses seen

Limits of the environment
=========================

* The data check is per byte, so a read that mixes bytes of an old and a new
  write to the same bytes is not caught.
* After a reset or an invalidate, a byte may hold any value it ever held
  until a quiet read settles it, so a lost write whose value the byte held
  before is not caught there.
* Host loads that hit the host's own cache are not checked, because the block
  cannot see them.
* The memory models return read data when they answer, which is exact only
  because the block keeps one access per memory line in flight, and that rule
  is checked.
* Bias flips, migration, hotness tracking and the token buckets are not
  tested here yet.

Status
======

Results are those of ``make test`` at the time of writing. Tests that fail
are listed in ``dv/known_issues.txt`` with their reason.
