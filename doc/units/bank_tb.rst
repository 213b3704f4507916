Cache bank testbench
====================

The bank has a constrained-random testbench of its own in ``dv/unit/bank``.
It drives one ``akm_bank`` (``BANK_ID`` 2) through its unit interfaces and
was written from the interface specification alone. Every line it uses maps
to bank 2 and is built with ``line_of``.

Environment
-----------

The testbench plays every neighbour of the bank. Plain classes do the work,
and a ``step`` function runs them once per clock at the falling edge. A small
interface registers every channel at the rising edge, so the classes always
see what crossed at the last edge before they drive the next cycle.

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - Crossbar
     - one request per cycle on ``req``, held until ``ready``; device, host
       and probe requests share it
   * - Device ports
     - 32 read and 32 write tags per port; every read answer and write ack is
       matched to its tag
   * - Host agent and host cache
     - one request per line in flight, GoAck after every GO after a random
       delay, snoop answers after a random delay (in order per host port)
       with the host's state and dirty data, writes to lines it holds E or M,
       silent drops of clean lines
   * - Lane and memory
     - sparse memory, random latency and ``req_ready``, answers in any order,
       fill and write-back errors, ``bias_dev`` 0
   * - Control
     - way masks, MSHR minimum and limit, flush range; ``traffic_enable``
       rises once ``init_done`` is seen

Knobs let a test hold fill answers or write-back answers at the lane, refuse
write-backs at the lane input, hold one line's GoAck, or make the host evict
a line the moment a BISnpInv for it arrives, so that its DirtyEvict crosses
the snoop.

Reference model
---------------

The model is a flat memory with host and device ownership. Writes (device
writes and host WrLine) take effect in the order the bank accepts them, and
each one makes a new version of its line. A device read or a GO_S may return
any whole version from the newest completed write on, because a read that
overlaps a write may see the old or the new line. A write counts as completed
once its ack or Cmp has been seen. A GO_E must carry the line as of its
RdOwn, because the host builds its own writes on that data.

From the acceptance of a host RdOwn until the host gives the line up (a snoop
answer, an eviction or WrLine it sends, or a silent drop), the host may write
its copy. Requests that the bank accepts in that window wait in the model and
take effect when the host gives the line up, so they see the host's writes.
Expected data comes only from this model and from the initial memory
contents, which are a fixed function of the line address.

Checks
------

These checks run in every test:

* Every device read and GO_S matches a version of its line no older than the
  last completed write, and a GO_E matches the line as of its RdOwn.
* Every request gets exactly one answer: one read answer or write ack per
  device tag, one grant per host request and one ``probe_done`` per probe.
  An answer on a free tag is an error.
* A line is never writable on both sides. The bank must not answer a device
  request while the host may still be writing the line, and must not ack a
  device write while the host still holds a copy without that write. A snoop
  between a GO and its GoAck, a GO while a snoop to its line is unanswered, a
  second snoop to a line with one outstanding, a snoop to a line the host was
  never granted, and a WrLine Cmp while the host still holds the line are
  errors too.
* Grant types fit their request (GO_S or GO_ERR for RdShared, GO_E or GO_ERR
  for RdOwn, Cmp for the rest).
* At the lane, no two accesses to one line are in flight, every access is to
  a requested line of this bank, and no lane tag is reused while in flight.
* Fills in flight per tenant never exceed ``MSHR_MAX``. Tenants above their
  ``MSHR_MIN`` together never hold more fills than the shared pool (128 less
  all minimums). Write-backs in flight never exceed 32.
* No request is accepted before ``init_done``, and the hit and miss pulses of
  each tenant equal its device and host requests.
* Every failed fill raises one FILL_ERR fault with its line and tenant, and
  every failed write-back one WB_ERR fault, both from source 6 (bank 2). A
  read gets SLVERR only if a fill of its line failed while it waited.
* The grant, snoop and lane request channels hold valid and payload while
  stalled (``akm_handshake_chk``), and the bank's outputs are never X out of
  reset.

At the end of every test the environment waits until all traffic has
drained, then reads back every line the test touched and compares it with the
model.

Tests
-----

The tests are listed in ``dv/unit/bank/tests.txt`` with fixed seeds and run
with ``make test SUITE=dv/unit/bank``. Every test has a cycle watchdog of
400,000 cycles (``+CYCLES`` changes it), and ``+TRACE=<line in hex>`` prints
every event of one line.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Finding or requirement
   * - ``rand_dev``
     - random device reads and writes, partial and full, over 2 to 128 sets of
       12 to 24 lines, with random way masks and MSHR limits, flush line and
       way probes, read-only lines whose fills fail now and then, and lane
       latency up to 400 cycles
     - data exactness, way masks, MSHR limits
   * - ``rand_mixed``
     - the same with the host on half of the lines plus host-only lines; two
       seeds stall grants and snoops and delay GoAck
     - coherence and ownership
   * - ``same_line``
     - six lines in two sets with small way masks, every source at once
     - collisions, merging, replay
   * - ``replay_order_goack``
     - a line held for GoAck and writes W1 then W2 from one port with
       overlapping bytes, W2 placed from 8 cycles before to 7 cycles after the
       GoAck; W1 must not finish before the GoAck, and the line must end with
       W2's bytes
     - design review, finding 2
   * - ``mshr_exhaust``
     - fills held at the lane: a tenant with ``MSHR_MAX`` 6 gets exactly 6
       fills, two tenants fill the 120-entry shared pool, and a tenant with
       ``MSHR_MIN`` 8 still gets 8
     - MSHR reservation
   * - ``wbb_hit``
     - a read miss to a dirty victim whose write-back is issued (B held) or
       not yet issued (lane refuses writes) is answered from the buffer with
       no memory read, and a newer write to it merges
     - write-back buffer
   * - ``wbb_full``
     - write-back B held while 36 dirty victims are evicted: at most 32 in
       flight, a hit to another line is answered within 500 cycles, and all
       data is intact once the B return
     - write-back credits
   * - ``fill_error``
     - failed fills give SLVERR on reads (merged reads too) and partial
       writes and GO_ERR for RdShared and RdOwn, raise FILL_ERR, install
       nothing and apply nothing; a full-line write needs no fill
     - error outcomes
   * - ``wb_error``
     - failed write-backs from a flush and from an eviction raise WB_ERR, and
       the memory data is read afterwards
     - error outcomes
   * - ``sf_evict``
     - 16 host-held M lines in one snoop-filter set; a 17th RdShared evicts
       one with BISnpInv, the victim's DirtyEvict crosses it and a device
       write follows; a victim is never a line whose GO waits for GoAck
     - design review, finding 3
   * - ``host_rdown_dirty``
     - RdOwn over a dirty bank line, also from S: one write-back with the
       device data and GO_E with it; after a silent drop a device read sees
       it, from the buffer while the B is held
     - design review, finding 1
   * - ``host_wrline_partial``
     - WrLine under a mask over a dirty bank line, a host M copy, a listed S
       copy, a bank S dirty line with a host copy and an absent line
     - design review, finding 1
   * - ``probe_flush``
     - line probes on dirty, clean and absent lines with ``probe_done`` only
       after the write-back's B, flushed data in memory and the line no
       longer cached; way probes act only inside the flush range; invalidate
       probes drop dirty data
     - range flush
   * - ``way_mask``
     - a one-way tenant misses on every access to two lines of a set while
       another tenant's line keeps hitting; way probes find the line in its
       tenant's way; a four-way tenant never holds five lines of a set
     - way isolation

Results
-------

The table gives the result of every test against the bank as last run with
``make test SUITE=dv/unit/bank``. Every failing test is also listed in the
known-issues list.

.. list-table::
   :header-rows: 1

   * - Test and seed
     - Result
     - What was seen
   * - rand_dev 1, 2, 3, 4
     - pass
     -
   * - rand_mixed 5
     - fail
     - a host WrLine under a one-byte mask over a line whose write-back was
       in flight (bank copy evicted, host S copy back-invalidated) left the
       line with data that belongs to no line; a device read and a later
       GO_E returned it
   * - rand_mixed 6, 7, 8
     - pass
     -
   * - same_line 9, 10
     - pass
     -
   * - replay_order_goack 11
     - pass
     -
   * - mshr_exhaust 12
     - fail
     - with fills held at the lane the bank stops at 32 fills in flight and
       takes no more requests, so two tenants get 32 of the 120 shared MSHRs
       and the tenant with ``MSHR_MIN`` 8 gets none
   * - wbb_hit 13, wbb_full 14, fill_error 15, wb_error 16, sf_evict 17
     - pass
     -
   * - host_rdown_dirty 18
     - fail
     - a device read of a line whose RdOwn write-back is in flight waits for
       the B, then snoops and reads memory, instead of being filled from the
       write-back buffer
   * - host_wrline_partial 19, probe_flush 20, way_mask 21
     - pass
     -
