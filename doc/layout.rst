Synthesis and layout
####################

We lay the block out unit by unit on ASAP7 with the stock OpenROAD flow,
from one flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). The units talk through SystemVerilog interfaces,
which the flow cannot take at its top, so each unit goes through a thin
wrapper in ``syn/wrap``. A wrapper turns every interface into one packed
struct per direction (the types are in ``akm_pnr_pkg``), instantiates the
interfaces inside and connects the unit to them. Units that come in several
copies are laid out once, as port 0, bank 0 or lane 0.

The unit builds define ``AKM_CFG_REDUCED``, which shrinks the arrays below
and leaves the logic alone. They also define ``AKM_ASAP7_MACROS``, so the RAM
wrappers place every array over 4,096 bits in ASAP7 fakeram7 (one-port) or
fakeregfile (1R1W) macros. Smaller arrays are built from flops.
The simulation models of the macros are our own (``rtl/lib/macros``). In
them ``rd_out`` of a fakeram7 holds its last read word in a write cycle and
while ``ce_in`` is low, which the behavioural models that come with the
ASAP7 platform of the flow do not do.

.. list-table:: Reduced sizes
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced
   * - ``BANK_SETS``
     - 1,024
     - 64
   * - ``SF_SETS``
     - 1,024
     - 64
   * - ``REMAP_SETS_PER_SUB``
     - 128
     - 8
   * - ``HOT_SETS_PER_SUB``
     - 512
     - 32

Running the flow
================

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - What it runs
     - Results
   * - ``make pnr``
     - the whole flow to ``finish`` for each wrapper in ``PNR_UNITS``
     - ``build/pnr/<wrapper>/summary_finish.txt``
   * - ``make pnr PNR_TARGET=synth``
     - synthesis and timing of the netlist only
     - ``build/pnr/<wrapper>/summary_synth.txt``
   * - ``make synth``
     - synthesis and timing of the full-size ``akm_top``
     - ``build/synth/akm_top/summary_synth.txt``
   * - ``make gates``
     - gate-level checks of the synthesized netlist for each wrapper in
       ``GATE_UNITS``
     - ``build/gates/<wrapper>/``

``scripts/pnr.sh`` runs one flow, and ``scripts/pnr_report.py`` writes the
summary and fails when a figure is missing or a check is missed. The flow
runs with two threads unless ``NUM_CORES`` says otherwise. A unit passes when
every net is routed, the router reports no DRC violation and the worst setup
and hold slack are not negative at the slow (WC) and fast (BC) corners. The
per-corner slack comes from ``syn/corner_slack.tcl``, which the flow calls
after synthesis and after its final report.

Constraints
===========

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - clock period
     - 2,083 ps (480 MHz)
   * - clock uncertainty
     - 50 ps
   * - input and output delay, maximum
     - 625 ps (30% of the cycle)
   * - input and output delay, minimum
     - 104 ps (5% of the cycle)
   * - source latency of the port clock
     - 200 ps
   * - ideal latency of the core clock, before CTS
     - 200 ps

The port delays refer to a virtual clock that stands for the flops of the
neighbouring units. Those flops sit on the same clock tree as ours, so their
edge comes late by the tree's insertion delay, which was 150 to 280 ps in the
control unit after CTS. With the port delays taken from the ideal edge,
every input of the control unit failed hold by about 100 ps and the hold
repair ran out of buffers. The latency is a source latency because the flow
propagates every clock after CTS, which would drop an ideal latency.

Before CTS our own flops get the same 200 ps as an ideal latency on the core
clock, so both ends of a port path are late by the same amount and a path
between two flops is not moved. For example, a path from a flop to an output
is launched at 200 ps and must arrive by 1,608.10 ps (2,083 + 200 - 50 -
624.9), which leaves it the 1,408 ps that it has after CTS, when the launch
flop is late by its tree. Clock tree synthesis propagates both clocks, which
removes the ideal latency and keeps the source latency. We checked this with
``clock_tree_synthesis`` in OpenROAD on a small chain of flops under
``syn/constraint.sdc``. After it, the core clock path showed its tree delay
(66 ps) in place of the 200 ps, the port clock kept its 200 ps, and the
constraints written afterwards held the source latency only.

Before placement the reset is one net with thousands of loads, so the
post-synthesis estimate leaves paths from ``rst_n`` out. Layout times the
reset like any other input. The post-synthesis hold figures are printed but
not judged, because clocks are still ideal and hold is repaired after CTS.

Results
=======

All figures are from the reduced-size builds and were printed by the
summaries above. Slack is in picoseconds, and a dash means the run did not
produce the figure.

.. list-table:: After synthesis, measured by ``make pnr PNR_TARGET=synth``
   :header-rows: 1

   * - Unit
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack WC
     - Setup slack BC
     - Result
     - Commit
   * - ``akm_ingress_regulator``
     - 14,142
     - 980
     - 0
     - 63.64
     - 440.22
     - pass
     - 6a5dead
   * - ``akm_ctrl``
     - 74,394
     - 7,332
     - 0
     - 383.38
     - 686.26
     - pass
     - de1560b
   * - ``akm_ingress`` (port 0)
     - 45,544
     - 7,001
     - 32
     - 639.19
     - 726.41
     - pass
     - 6a5dead
   * - ``akm_mig``
     - 113,417
     - 9,422
     - 16
     - 196.14
     - 503.15
     - pass
     - b2ed0fa
   * - ``akm_lane`` (lane 0)
     - 98,993
     - 18,378
     - 0
     - 145.14
     - 607.84
     - pass
     - 6a5dead
   * - ``akm_hot``
     - 95,576
     - 13,248
     - 16
     - 143.33
     - 1,139.37
     - pass
     - 6a5dead
   * - ``akm_host_agent``
     - 110,915
     - 19,724
     - 106
     - 185.13
     - 923.80
     - pass
     - de1560b
   * - ``akm_remap``
     - 102,348
     - 6,380
     - 32
     - 171.29
     - 729.67
     - pass
     - 6a5dead
   * - ``akm_req_xbar``
     - 76,501
     - 11,632
     - 36
     - 387.54
     - 659.20
     - pass
     - 6a5dead
   * - ``akm_bank`` (bank 0)
     - 343,812
     - 37,006
     - 85
     - -483.94
     - 565.63
     - fail, setup at WC
     - 1756db0
   * - ``akm_mem_ports``
     - 135,005
     - 17,867
     - 300
     - 101.46
     - 454.74
     - pass
     - 6a5dead
   * - ``akm_frame``
     - 148,116
     - 15,537
     - 32
     - 134.80
     - 830.65
     - pass
     - 6a5dead

Every row was measured with ``make pnr PNR_TARGET=synth
PNR_UNITS=<wrapper>``, one wrapper per command and two commands at a time,
on the commit named in the row. Commits 6a5dead and 1756db0 have the same
RTL and constraints. Commit de1560b adds changes to ``akm_ctrl`` and
``akm_host_agent``, and commit b2ed0fa a change to ``akm_mig``, which their
rows include. Slack figures from runs before the core clock got its ideal
latency are not given here, because those runs timed every path between a
port and a flop about 200 ps off. A path from a flop to an output came out
200 ps better than it is, and a path from an input to a flop 200 ps worse.
Paths between two flops and paths from port to port were not moved, and
neither was the netlist, because Yosys maps against the clock period alone.

``akm_bank`` misses setup at the slow corner, and every other unit meets it
at both corners. The table below gives the worst setup path of each unit at
WC (``scripts/worst_paths.py build/pnr/<wrapper>``). In the reports, a path
from a flop starts at 200 ps and a path from an input at 825 ps, because the
clock latency is part of the arrival time.

.. list-table:: Worst setup path at WC after synthesis
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Cells
     - Slack
     - Path
   * - ``akm_ingress_regulator``
     - ``in_forward[583]``
     - ``in_ready[2]``
     - 18
     - 63.64
     - input to output
   * - ``akm_ctrl``
     - ``apb_paddr[9]``
     - ``u_ctrl/refused_q``
     - 23
     - 383.38
     - input to flop
   * - ``akm_ingress``
     - ``cfg[2896]``
     - ``u_ingress/u_wtrack/used[9]``
     - 18
     - 639.19
     - input to flop
   * - ``akm_mig``
     - ``flip_cmd_page[7]``
     - ``flip_req_refused[0]``
     - 13
     - 196.14
     - input to output
   * - ``akm_lane``
     - ``u_lane/u_miss/lookup_state[0]``
     - ``bank_backward[540]``
     - 33
     - 145.14
     - flop to output
   * - ``akm_hot``
     - ``u_hot/g_sub[0].u_sub/alloc_tenant[0]``
     - ``u_hot/g_sub[0].u_sub/decide_set[25]``
     - 42
     - 143.33
     - flop to flop
   * - ``akm_host_agent``
     - ``u_host_agent/g_port[0].u_req_in/_13167_``
     - ``u_host_agent/u_fault_queue/u_queue.count[2]``
     - 40
     - 185.13
     - flop to flop
   * - ``akm_remap``
     - ``u_remap/u_walker/write_held_page[6]``
     - ``u_remap/u_walker/req_addr[32]``
     - 41
     - 171.29
     - flop to flop
   * - ``akm_req_xbar``
     - ``bank_tenant_hold[29]``
     - ``u_req_xbar/slot_free[19]``
     - 16
     - 387.54
     - input to flop
   * - ``akm_bank``
     - ``u_bank/u_pipe/u_stages/s3[81]``
     - ``u_bank/u_pipe/u_fair/waiting[77]``
     - 47
     - -483.94
     - flop to flop
   * - ``akm_mem_ports``
     - ``src_forward[626]``
     - ``src_backward[2103]``
     - 20
     - 101.46
     - input to output
   * - ``akm_frame``
     - ``u_frame.u_hand/hand_frame[20]``
     - ``u_frame.u_rebuild/issue_line[17]``
     - 45
     - 134.80
     - flop to flop

The bank misses by 483.94 ps in the core clock group, and all of its 20
worst core clock endpoints are wait counts of the fairness unit (``waiting``
of ``u_fair``, -445.95 to -483.94 ps). The worst path starts at the S3 op
code (``s3[81]`` of ``u_stages``) and runs through the S3 forwarding compare
in ``akm_bank_fwd``, the decision in ``akm_bank_decide_op`` and a gate in
``akm_bank_pipe`` that drives 17 loads without a buffer (348 ps), and ends
in the count update of ``akm_bank_fair``. Its arrival is 2,692.23 ps.
Registering the fairness unit's inputs looks like the next step, but the RTL
has not been changed for it. The I/O group misses by 334.68 ps on
``req_ready``. That path starts at the S1 stage (``s1[86]`` of ``u_stages``,
whose flop drives 25 loads) and runs through the S0 pick, the retry offer
check in ``akm_mshr_file`` and the replay queue, 38 cells that arrive at
1,942.78 ps against 1,608.10 ps required. It is the only failing path of the
I/O group.

The lane's worst path is its ``req_ready`` to the bank (bit 540 of
``bank_backward``). It runs from the miss unit's lookup state
(``lookup_state[0]`` of ``u_miss``) through the park, and the install of a
remap answer into the translation buffer follows it with 229.53 ps. In
``akm_mem_ports`` the worst path runs from port to port, from a source's
request (``src_forward[626]``) through the ready of port 1 and the select by
port to ``src_backward[2103]``. Its worst core clock path, with 386.45 ps,
runs from a ready-list length of port 5 (``count[6][5]`` of
``u_read_lists``) through the read offer and the head select into the
release register ``read_free_id[5]``, and one gate on it drives 21 loads
without a buffer (666 ps).

The frame allocator's worst path starts at the CLOCK hand's frame register
and runs through 17 cells of the bitmap cache, the hand's memory request and
the arbitration of the allocator's memory source into the rebuild's issue
(``issue_line[17]``). The worst path of ``akm_mig`` runs from the page of a
control flip command (``flip_cmd_page[7]``) through 12 cells of the flip
unit (``akm_mig_flip``) to a bank's flip refusal (``flip_req_refused[0]``).
The paths from the frame allocator's availability bits through the start
decision to the frame take follow with 198.99 ps, and the worst core clock
path (263.60 ps) runs from the commit slot of ``u_retire`` into the state of
copy slot 7. In the host agent the path starts at a flop in the request
input of host port 0 and runs through 21 gates of that unit, one of them
driving 18 loads (193 ps), an OR gate in ``akm_host_agent`` and 17 cells of
the fault queue's count update (``count[2]`` of ``u_fault_queue``). In
``akm_hot`` it is the quota grant, 28 of its cells in ``akm_hot_quota``. The
paths of ``akm_ctrl`` (through the limit check of ``u_limits``),
``akm_ingress`` (into the write tracker) and ``akm_req_xbar`` (from a bank's
tenant hold into the free-slot vector, with one gate of 11 loads taking 308
ps) start at inputs. The read from ``apb_paddr`` into the ``apb_prdata``
register of ``akm_ctrl`` has 770.98 ps to spare, which we read with
``report_checks`` in OpenSTA from the run's netlist and
``syn/constraint.sdc`` with the slow corner libraries.

.. list-table:: After layout, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Routed nets
     - Router DRC
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Result
   * - ``akm_ingress_regulator``
     - 18,581
     - 0
     - 0.08
     - 387.93
     - 51.54
     - 0.08
     - pass, 16,388 cells after layout
   * - ``akm_ctrl``
     - \-
     - \-
     - \-
     - \-
     - \-
     - \-
     - not finished: stopped in global routing, see below
   * - ``akm_ingress`` (port 0)
     - \-
     - \-
     - \-
     - \-
     - \-
     - \-
     - fail: CTS stops in hold repair, see below
   * - ``akm_hot``
     - \-
     - \-
     - \-
     - \-
     - \-
     - \-
     - not finished: detailed router ran out of memory, see below

The control layout (``make pnr PNR_UNITS=akm_ctrl_pnr NUM_CORES=2``) ran
with the shared configuration, at 40% utilization. It passed pin placement,
placement and CTS. After CTS it held 79,597 cells, and the flow's own report
gave a worst setup slack of 188.14 ps and a worst hold slack of 0.00 ps,
with no violation left. The hold repair inserted 4,729 buffers (3.8% of the
area) for 1,143 endpoints that started short of hold by up to 169.55 ps.
The worst of them were on the fault report inputs, which go straight into
the input register of the fault queue. The run was stopped in the pin
access step of global routing, about 2 hours after it started on a machine
shared with other builds, so it has no routing, DRC or per-corner figures.
An earlier run on an older tree stopped in the first detailed-route pass at
90%, with 3,055 violations still open.
A third run, on the tree at commit 67cf37a, synthesized a netlist with the
same figures as the run before (73,498 cells, 7,332 flip-flops). That run was stopped in timing-driven global placement after
46 minutes, to free the machine for the synthesis rows of the area table,
because the run before it had needed about 2 hours to reach global routing.
The control layout therefore still has no routing, DRC or per-corner figures.

The layout of the ingress port (``make pnr PNR_UNITS=akm_ingress_pnr
NUM_CORES=2`` at commit 6a5dead) stops in CTS. Placement and the clock tree
finish, but the hold repair after CTS finds 3,444 endpoints short of hold by
up to 343.82 ps, all of them on the write data pins of the reorder buffer's
fakeregfile macros. The flow stops with RSZ-0060 (maximum buffer count) after
inserting 10,620 hold buffers, with the worst endpoint still 238.58 ps short.
The reorder buffer writes a bank's read data into its macros straight from the
bank response port, so these are paths from an input with its minimum delay
of 104 ps after the port clock. The macros sit at the end of the longest
branches of the tree (three buffers and an average sink wire of 313 um), so
the capture clock comes far later than the 200 ps that the port clock
assumes for the neighbours. Registering the read data in the port before the
macros, or placing the macros closer to the clock root, are the ways out,
and neither has been tried. The run took about 56 minutes to that point.

The hotness tracker's layout (``make pnr PNR_UNITS=akm_hot_pnr NUM_CORES=3``
at commit 490b6a9) passed placement, CTS and global routing. After CTS the
hold repair fixed all 3,904 short endpoints with 10,760 buffers, and the
setup repair left a worst setup slack of -66.66 ps at WC. After global
routing the worst setup slack at WC was -175.09 ps, on a path from the
update request of one sub-table (``g_sub[1]``) into the set decision of
another (``g_sub[2]``), which the synthesis estimate times without the wire
between them. The detailed router reached 40% of its first pass with 5,916
violations open and was then killed by the kernel at 24.3 GB, the whole
memory of the machine, so the run has no routing, DRC or per-corner figures.
It took about 67 minutes to that point.

The regulator sits on the request buses of all four ports, so its wrapper
has 7,883 pins. At the flow's usual 40% utilization the die edge holds only
4,780 pin places and pin placement stops, so ``syn/config.mk`` gives this
unit a utilization of 6%, which makes the die large enough for its pins.
The detailed router then needed up to 11.9 GB. Both worst slacks of 0.08 ps
are on paths to and from the ports (the ``io_clock`` group at WC setup, and
the core clock group at BC hold after hold repair). The core clock group
has 332.89 ps of setup slack at WC.

Area after synthesis
====================

The figures come from the Yosys statistics and the netlist of the runs in
the results table above (``make pnr PNR_TARGET=synth PNR_UNITS=<wrapper>``,
on the commit named there).
``scripts/pnr_report.py`` lists the submodules. It steps down from the
wrapper while one instance holds more than half of the cells, and lists the
other instances of every level it passes and the cells that synthesis
flattened into each level (``own``). A submodule's cells include those of
its own submodules, and macros are not counted as cells. Submodules below
the flow's size limit are flattened into their parent and do not show up.

.. list-table:: Area after synthesis at the reduced size
   :header-rows: 1

   * - Unit
     - Standard cells
     - Flip-flops
     - Macros
     - Largest submodules by cells
   * - ``akm_ingress_regulator``
     - 14,142
     - 980
     - 0
     - none kept, all 14,134 cells of ``u_regulator`` are flattened
   * - ``akm_ctrl``
     - 74,394
     - 7,332
     - 0
     - ``u_faults`` 25,346, ``u_counters`` 10,502, ``u_tier_counters``
       9,836
   * - ``akm_ingress`` (port 0)
     - 45,544
     - 7,001
     - 32
     - ``u_rob`` 30,307 (``u_out`` 7,922 of them), ``u_wtrack`` 8,791,
       ``u_wr_burst`` 689
   * - ``akm_mig``
     - 113,417
     - 9,422
     - 16
     - ``u_copy`` 20,123, ``u_start`` 15,759, ``u_flip`` 14,225,
       ``u_lookup`` 10,626, ``u_bucket`` 9,947, each copy slot 4,357 to
       4,463
   * - ``akm_lane`` (lane 0)
     - 98,993
     - 18,378
     - 0
     - ``u_park`` 23,657 (its data RAM 21,470 of them), ``u_miss`` 29,975
       (its data RAM 21,282), ``u_out_fifo`` 9,526
   * - ``akm_hot``
     - 95,576
     - 13,248
     - 16
     - ``u_cand`` 21,179, ``u_quota`` 14,785, ``g_sub[2]`` 14,156
   * - ``akm_host_agent``
     - 110,915
     - 19,724
     - 106
     - ``g_port[0].u_req_in`` 29,828, ``g_port[1].u_req_in`` 29,747,
       ``g_port[0].u_grant_out`` 8,479
   * - ``akm_req_xbar``
     - 76,501
     - 11,632
     - 36
     - ``g_bank[0]`` to ``g_bank[3]`` host queues 5,451 each, and
       ``u_req_xbar`` keeps 54,673 of its own
   * - ``akm_frame``
     - 148,116
     - 15,537
     - 32
     - ``u_bitmap`` 74,818 (eight lines of 7,087), ``u_rebuild`` 22,470,
       ``u_mem`` 17,769
   * - ``akm_bank`` (bank 0)
     - 343,812
     - 37,006
     - 85
     - ``u_mshr`` 100,948, ``u_decide`` 43,815, ``u_stages`` 28,857
   * - ``akm_mem_ports``
     - 135,005
     - 17,867
     - 300
     - ``g_port[1]`` 19,916, ``g_port[2]`` 19,857, ``g_port[3]`` 19,301
   * - ``akm_remap``
     - 102,348
     - 6,380
     - 32
     - ``u_walker`` 22,132, ``g_slots[3]`` 16,366, ``g_slots[1]`` 16,274

We looked for flop arrays over 4,096 bits in the netlists of the rows
measured at commit 67cf37a by grouping each module's flip-flops by register
name, and found none. The largest array in each unit is listed below.

.. list-table:: Largest flop arrays at commit 67cf37a
   :header-rows: 1

   * - Unit
     - Array
     - Bits
   * - ``akm_ctrl``
     - the configuration registers that drive the outputs (``cfg``)
     - 2,384
   * - ``akm_mig``
     - the memory request queue of ``u_copy``, four requests with a line
       of data each
     - 2,508
   * - ``akm_hot``
     - the candidate queue's pages in ``u_cand`` (``slot_page``)
     - 1,664
   * - ``akm_req_xbar``
     - the registered bank outputs (``out_payload``, four of 576 bits),
       beside 16 header queues of 216 bits
     - 2,304
   * - ``akm_host_agent``
     - the four bank queues of each port's request input (``storage`` of
       ``g_out[0]`` to ``g_out[3]``, two requests each), each
     - 1,250
   * - ``akm_frame``
     - the slot pages of ``u_rebuild`` and of ``u_hand`` (``slot_page``),
       each
     - 1,664

The accessed-bitmap cache of ``akm_frame`` holds 4,096 bits as well, but in
eight line modules of 512 bits, because every line takes the sets of four
lanes and the hand's clear in the same cycle.

Nearly all of the bank sits in ``akm_bank_pipe`` (300,730 cells), which also
keeps 32,822 cells of its own outside its submodules. The MSHR file is large
because its 132 trackers are flops, each compared with the S2 line and
searched for retries, fill reads and snoops.
Every port of the memory ports holds 11,048 to 12,092 cells of its own
(queues, write acceptance, output FIFOs and the AND-OR that selects the
accepted write) plus its ready lists, ID pools and RAM wrappers, and
``akm_mem_ports`` itself keeps 19,071 cells, mostly the seven answer
registers and their AND-OR.

Of the unit's 17,867 flip-flops, every port holds 2,342 and
``akm_mem_ports`` 3,815:

.. list-table:: Flip-flops of ``akm_mem_ports``
   :header-rows: 1

   * - Where
     - Flip-flops
     - What they hold
   * - ``akm_mem_ports`` itself
     - 3,815
     - the seven 524-bit answer registers (3,668) and the answer
       arbiters' state
   * - each port, own
     - 1,641
     - the read queues (7 x 2 x 47 bits) and write queues (7 x 2 x 45
       bits), the AR and AW output FIFOs, the W order, and the pointers,
       arrival and release registers
   * - each port, ready lists
     - 420
     - heads, second IDs, tails and lengths of the 14 lists
   * - each port, ID pools
     - 272
     - the two free bitmaps of 128 bits and their offer registers

The remap unit's way RAMs are only 8 words deep at the reduced size, so the
RAM wrapper built all 32 of them from flops (12,544 bits, plus 1,568 flops
of registered read data, about 70,000 cells with their write enables and
read multiplexers). Each sub-bank reads one set of all 8 ways and writes at
most one way per cycle, which is exactly what the 1R1W macro does, and the
full-size build already places every way RAM in two fakeregfile_64x64
macros. The way RAMs now set ``FORCE_MACRO``, so the reduced build places
them in one macro each, as the full-size build does. The lookup timing is
unchanged, because the wrapper already had a one-cycle read. Two narrower
entries followed. A lookup slot keeps its walk and entry index in the bits
that later take the entry (40 bits down to 31), and the walker's request
register keeps one table entry and its index instead of a whole line of data
and strobes. The second saved only 12 flip-flops, because Yosys had already
merged the sixteen copies of the entry.

Measured on one tree with the same target, the unit went from 176,133
standard cells (21,782 µm²) to 102,348 cells and 32 macros (18,752 µm², of
which 7,341 µm² are the macros). Its worst path runs from the held table
write's page (``write_held_page``) through the line compare that holds back
walks of that line, the walk issue arbiter and the table address add into
the request register (``req_addr``).

``make test`` never defines ``AKM_ASAP7_MACROS``, so its remap tests run on
the behavioural RAM body. We also built the remap unit's testbench once by
hand with that define and the macro models of ``rtl/lib/macros``, and all 19
tests of ``dv/unit/remap`` passed on it. With ``AKM_CFG_REDUCED`` added as
well, the 17 tests other than ``hit_rate`` passed. ``hit_rate`` fails there
because its 2,048 pages do not fit in the 256 entries of the reduced
cache.

.. list-table:: Flip-flops of ``akm_remap``
   :header-rows: 1

   * - Where
     - Before
     - After
     - What they hold
   * - ``g_sub`` (4)
     - 15,536
     - 1,424
     - the way RAMs and their read data (before only), the valid bits, the
       compare and result stages, the written way kept for the bypass and
       the four-entry miss queues
   * - ``u_walker``
     - 2,563
     - 2,551
     - 32 walks (table line, entry mask, first index, state and stale
       flag), the registered memory answer with the line's 16 entries, the
       install buffer, the held table write and the request register
   * - ``g_slots`` (4)
     - 2,712
     - 2,136
     - 16 slots per lane (state, error flag and entry or walk and index)
       and the answer register
   * - ``akm_remap`` itself
     - 269
     - 269
     - the two-entry lane queues and the sub-bank arbiters

A lookup slot is written by every walk answer for which it waits, and a
whole lane can wait on one walk, so the slots cannot go behind a RAM. Each
slot picks its entry out of the 16 of the returning line, and these 64
selects of 28 bits are most of the 16,000 cells of each ``g_slots``. The
walk table is searched by every miss and every shootdown, so it stays in
flops as well.

The bank's 37,006 flip-flops hold the following:

.. list-table:: Flip-flops of ``akm_bank``
   :header-rows: 1

   * - Where
     - Flip-flops
     - What they hold
   * - ``u_mshr``
     - 12,874
     - the 132 tracker entries and valid bits, the per-tenant counts and the
       retry and fill-read search state
   * - ``u_stages``
     - 4,361
     - the S1 to S3 ops and payloads, the registered S2 compares and the last
       tag and filter sets written
   * - ``u_park``
     - 3,469
     - the host requests parked for a bias flip
   * - ``u_grant_queue``
     - 3,288
     - six grants to the host agent, each with a line of data
   * - ``u_data``
     - 2,841
     - the S4 and S5 registers, with the line being read or written
   * - ``u_replay``
     - 2,727
     - the control fields and chain links of the 36 replay entries
   * - ``u_lane_queue``
     - 2,241
     - four lane requests, each with a line of write-back data
   * - ``u_snoop_done_queue``
     - 2,193
     - four snoop results from the host, each with a line of data
   * - ``u_wbb``
     - 1,552
     - the state of the 32 write-back buffer entries (their data is in a RAM)
   * - ``akm_bank`` itself
     - 782
     - the configuration copies, the GoAck queue, the outgoing snoop and the
       fault and event registers
   * - ``u_fair``
     - 644
     - the marks, charges and per-tenant wait counts of the replay queue
   * - ``akm_bank_pipe`` itself
     - 34
     - the flip request register, the probe-only flag and two flags that
       hold write misses back while an op is short of a write-back buffer
       entry (``buffer_starved`` and ``entry_short_q``)

The only flop array in the bank over 4,096 bits is the tracker file of
``akm_mshr_file`` (132 entries of 93 bits, 12,276 bits). It does not fit a
RAM with one or two ports, because every entry's line is compared with the
S2 line and every entry's state feeds the retry, fill-read and snoop
searches in each cycle, and single entries are read at seven indices a cycle
(the decision, the S1 and S2 stages, the free, and the retry, fill-read and
snoop picks).
The other flop arrays are smaller. The largest are the parked requests'
control fields (64 entries of 49 bits, 3,136 bits, also compared by page on
a failed flip) and the grant queue (six entries of 548 bits, 3,288 bits).
Every bank array over 4,096 bits that is read or written one or two entries
a cycle is in macros (85 of them). This was read from the RTL and the flop
counts of the netlist, not from a tool.

Synthesis run time
==================

The runs of the results table took these wall times, two at a time with two
threads each, on 8 cores shared with a layout and other builds at a load
average of about 15 to 23. The Yosys step of the bank took 15 minutes 22
seconds, 48% of it in ABC, and 1.5 GB at its peak.

.. list-table:: Wall time of ``make pnr PNR_TARGET=synth``, one wrapper each
   :header-rows: 1

   * - Wrapper
     - Wall time
   * - ``akm_ingress_regulator_pnr``
     - 1 min 26 s
   * - ``akm_lane_pnr``
     - 2 min 15 s
   * - ``akm_ctrl_pnr``
     - 2 min 29 s
   * - ``akm_req_xbar_pnr``
     - 3 min 1 s
   * - ``akm_host_agent_pnr``
     - 3 min 22 s
   * - ``akm_hot_pnr``
     - 3 min 27 s
   * - ``akm_ingress_pnr``
     - 3 min 41 s
   * - ``akm_remap_pnr``
     - 3 min 47 s
   * - ``akm_mig_pnr``
     - 4 min 3 s
   * - ``akm_mem_ports_pnr``
     - 4 min 34 s
   * - ``akm_frame_pnr``
     - 4 min 42 s
   * - ``akm_bank_pnr``
     - 16 min 32 s

Synthesis used to spend most of its time in ABC on ``akm_frame_bitmap``,
which held the eight 512-bit lines and all their per-bit logic (sets from
four lanes, the hand's clear, the fill merge and the change detection) as
one module of about 98,000 generic gates after techmap. The flow maps every
kept module alone, and ABC's run time grows faster than the size of the
module. Each line is now a module of its own (``akm_frame_bitmap_line``,
about 11,000 gates), and the cache module keeps about 19,000. In a run of
the flow's ABC script on one line module alone, outside the flow, ABC took
21 s of CPU time. The whole Yosys step of the first run after the split took
711 s of CPU time (58 minutes on a machine loaded far beyond its cores). The
old module was not mapped to the end again for comparison. A run of the same
script on it outside the flow, at low priority on the loaded machine, was
stopped by its one-hour time-out before it finished, so no figure for it is
given.

We timed two runs of ``make pnr PNR_TARGET=synth
PNR_UNITS=akm_frame_pnr`` on the same RTL, run 1 at commit 1f70adf and run
2 at commit e38920e, both beside a full-size synthesis and other builds at
a load average of 25 to 42 on 8 cores. The times of the flow's steps come
from its logs, and the times inside Yosys from a timestamp put on each
heading of its log as it was written. In run 2 the CPU time of every ABC
process was also sampled once a second. Both runs gave the netlist of the
results table (148,116 cells, 15,537 flip-flops, 32 macros).

.. list-table:: Step times of the ``akm_frame`` synthesis
   :header-rows: 1

   * - Step
     - Run 1 wall
     - Run 1 CPU
     - Run 2 wall
     - Run 2 CPU
   * - reading the RTL through slang
     - 4.7 s
     - 4.5 s
     - 5.7 s
     - 3.6 s
   * - Yosys up to ABC
     - 1 min 47 s
     - \-
     - 2 min 59 s
     - \-
   * - ABC, 19 modules one after another
     - 10 min 28 s
     - 438 s
     - 13 min 20 s
     - 448 s
   * - whole Yosys step
     - 12 min 39 s
     - 555 s
     - 16 min 42 s
     - 586 s
   * - netlist into OpenROAD, with our timing reports
     - 1 min 36 s
     - 61 s
     - 1 min 50 s
     - 87 s
   * - the flow's metrics and power report
     - 9 min 47 s
     - 377 s
     - not run
     - \-
   * - whole ``make pnr`` run
     - 24 min 30 s
     - 1,012 s
     - 18 min 57 s
     - 688 s

.. list-table:: ABC per module of ``akm_frame``
   :header-rows: 1

   * - Module
     - Cells
     - Run 2 CPU
     - Run 1 wall
     - Run 2 wall
   * - ``u_bitmap`` own logic
     - 16,870
     - about 100 s
     - 119 s
     - 117 s
   * - ``u_mem``
     - 17,769
     - 63.1 s
     - 79 s
     - 86 s
   * - ``u_rebuild``
     - 22,470
     - 48.3 s
     - 64 s
     - 64 s
   * - ``u_quota``
     - 11,633
     - 46.1 s
     - 72 s
     - 62 s
   * - ``u_hand``
     - 16,262
     - 34.4 s
     - 45 s
     - 78 s
   * - the eight line modules together
     - 56,696
     - 143.8 s
     - 220 s
     - 354 s
   * - ``u_pool``
     - 4,582
     - 11.2 s
     - 11 s
     - 16 s
   * - the wrapper and the four queue RAM wrappers
     - 1,834
     - 2.5 s
     - 6 s
     - 6 s

The CPU time of ``u_bitmap`` was not sampled, because the sampling started
after its ABC run, and the figure is the pass total less the other modules.
ABC takes 76 to 79% of the CPU time of the Yosys step, but no module
dominates it. The cache module's own logic is the largest single job and the
most costly per cell (about 6 ms against 2 to 4 ms elsewhere). The eight
line modules are mapped one by one, as separate copies, and take 16.5 to
20.4 s of CPU time each. Their wall times in run 1 spread from 13 to 46 s
for the same 7,087 cells, which shows how far the wall times follow the
load. The run at commit 67cf37a needed 42 minutes to reach our timing
reports, against 14.5 minutes for run 1 with the same frame allocator RTL
and the same netlist figures, and we take the difference to be the load of
that machine. The run of the results table took 4 minutes 42 seconds. We
found no structure in the RTL whose change would shorten the run by much, so
the RTL was not changed for the run time.

The flow's metrics and power report took 40% of run 1, and none of our
figures come from it. In an OpenSTA session of our own on the same netlist,
with the slow corner libraries only, its timing reports took about 35 s
together and ``report_power`` took 157.6 s, and the flow reports power at
both corners. ``scripts/pnr.sh`` therefore stops ``make pnr
PNR_TARGET=synth`` and ``make synth`` at the flow's ``synth`` target,
which still runs our timing hooks (``syn/post_synth.tcl``), and run 2 is
the first run without that report.

What was not run
================

``akm_ingress_regulator`` is the only unit whose layout has finished. The
control layout passed CTS once and stopped in global routing, and its third
run was stopped in placement. The ingress port's layout stops in the hold
repair after CTS, and the hotness tracker's detailed routing ran out of
memory (see the layout results above). The layouts
run one at a time with two threads, because the detailed router needed
11.9 GB even for the regulator. After control, the next in line are
``akm_mig``, ``akm_frame``, ``akm_req_xbar`` and ``akm_host_agent``, and
none of them has been started. They,
``akm_lane``, ``akm_remap``, ``akm_mem_ports`` and ``akm_bank`` have
synthesis figures only, so ``make gates`` has no new wrapper to check.

The full-size synthesis (``make synth``) has run once to its timing
estimate, on the tree before bias flips, the tenant hold and the table-line
order fixes were added. Yosys took 2 hours 33 minutes (ABC alone 1 hour 31
minutes) and 7.5 GB.

.. list-table:: Full-size synthesis of ``akm_top`` (``make synth``)
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 3,487,555
   * - area
     - 2,235,319 µm², 6.79% of it in sequential cells
   * - worst setup slack, slow corner (WC)
     - -7,349.85 ps
   * - worst hold slack, slow corner (WC)
     - -2.74 ps
   * - worst setup slack, fast corner (BC)
     - -1,379.78 ps
   * - worst hold slack, fast corner (BC)
     - -52.28 ps

The slacks are from before placement, with no buffering of high-fanout nets,
and the reset is excluded as at the reduced size. They were taken before the
core clock got its ideal latency, so the paths between ports and flops were
timed about 200 ps off, and the run has not been repeated with the present
constraints. The failing paths of the
full-size run have not been read yet, so it is not known how much of the
setup miss is unbuffered fanout of the full-size arrays and how much is logic
that the reduced runs already showed.

The synthesis step now also writes the 20 worst setup endpoints at WC, one
path each (``akm_worst_paths_synth.rpt`` in the run's reports, from
``syn/worst_paths.tcl``), and ``scripts/worst_paths.py build/synth/akm_top``
turns them into a table. It gives each path's start and end, the unit that
holds most of its cells, the number of cells, the largest fanout on the
path, the arrival and the slack. A path is marked as fanout when the stages
that drive more than 32 loads take more than half of its cell delay, and as
logic otherwise. We tried the script on the regulator's netlist at the
reduced size, where its worst path (63.64 ps, 18 cells, a largest fanout of
10) is logic.

A second full-size run, on commit 2068d6f and with this hook, ran Yosys for
3 hours 55 minutes (8.3 GB at its peak) on a machine shared with other
builds. It had mapped 219 modules in ABC when the build disk filled up, and
ABC then failed, so that tree has no full-size netlist or timing report.

Gate-level checks
=================

``make gates GATE_UNITS=<wrapper>`` checks the netlist that Yosys writes for
a wrapper (``1_2_yosys.v`` in the flow's results), so ``make pnr`` or ``make
pnr PNR_TARGET=synth`` must have run for that wrapper first. Both checks use
the PDK's own cell models that come with the flow
(``platforms/asap7/verilog/stdcell``, with their sequential UDPs) and our
macro models in ``rtl/lib/macros``. The bench of each wrapper is kept in
``dv/gates/<wrapper>``, and ``scripts/gates.sh`` runs it.

The first check is a reset from X in Icarus (``gate_reset.sv``). Every flop
of the netlist starts at X and every input is known from time zero. Reset is
held for 8 cycles, and after it the bench drives traffic with known values
and checks every control output on every cycle. Control outputs are the
valid, ready and done signals, the interrupt, the APB handshake and, for the
control unit, every bit of the configuration it drives. The control bench
also checks read data on each APB read and the probe and flip command fields
whenever they are valid. Each unknown output is printed with its cycle, and
any one of them fails the check. We ran each bench once on a copy with reset
never asserted to see that the check can fail. It listed 323 unknown control
outputs on the regulator and 1,343,696 on control (mostly configuration bits,
over 468 cycles).

The second check runs unit tests on the netlist in Verilator, with the flags
of ``make test``. A module with the unit's own name and ports (for example
``dv/gates/akm_ctrl_pnr/akm_ctrl.sv``) packs the interfaces into the
wrapper's structs and instantiates the netlist in place of the RTL, and the
unit's testbench is built around it. The tests are listed in
``gate_tests.txt``. The checker modules that the RTL build binds into the
unit are left out, because the netlist does not have their signals.
Verilator has no X, so this check starts from random flop values, as every
unit test does.

.. list-table:: Gate-level checks, measured by ``make gates``
   :header-rows: 1

   * - Wrapper
     - Netlist cells
     - Reset from X
     - Unit tests
     - Result
   * - ``akm_ingress_regulator_pnr``
     - 14,142
     - pass
     - ``random`` seed 8 passes
     - pass
   * - ``akm_ctrl_pnr``
     - 73,498
     - pass
     - ``reset`` seed 12 and ``flush_line`` seed 9 pass
     - pass

The control bench runs although the control layout has not passed (see
above), because its netlist was at hand and its run times set the estimate
below.

Both rows are from earlier trees. On the tree at commit 67cf37a we ran
``make gates GATE_UNITS=akm_ingress_regulator_pnr`` on the netlist of the
regulator's synthesis row above (14,142 cells), and it passed: the reset
from X in Icarus and ``random`` seed 8 in Verilator. The Verilator build
took 378 s on the loaded machine. For control, only the reset check was
run on this tree, with the Icarus commands of ``scripts/gates.sh`` on the
netlist of the control layout's synthesis step, and it passed with no
unknown control output. The control unit tests were not run on this
netlist, because their Verilator build took almost 2 hours before.
After the change to the counter reads (commit 385e3e7) the reset check was
run the same way on the 72,430-cell netlist of that commit, and it
passed again with no unknown control output. The unit tests were not run on
that netlist either.
No other unit has a passing layout, so ``GATE_UNITS`` still names only the
regulator.

A top-level test on the whole synthesized netlist has not been run, and it
cannot be run on this machine (24 GB of memory and 8 cores). There is no
netlist of the whole block at the reduced size, and the synthesis rows above
add up to about 2.82 million cells for one (four banks, lanes and ingress
ports, and one of every other unit). The full-size ``make synth`` netlist
holds 3,487,555 cells. For the 73,498 cells of control, Icarus needed 63 s
and 0.74 GB to compile the netlist and 0.26 GB to run it. The Verilator
build of its unit tests took 3,169 s of CPU time (1 hour 52 minutes on the
loaded machine) with at most 1.9 GB in one process. Scaled by cell count,
Icarus alone would need about 35 GB to compile the full-size netlist, which
is more than this machine has.
