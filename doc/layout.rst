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

The port delays refer to a virtual clock that stands for the flops of the
neighbouring units. Those flops sit on the same clock tree as ours, so their
edge comes late by the tree's insertion delay, which was 150 to 280 ps in the
control unit after CTS. With the port delays taken from the ideal edge,
every input of the control unit failed hold by about 100 ps and the hold
repair ran out of buffers. The latency is a source latency because the flow
propagates every clock after CTS, which would drop an ideal latency.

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
   * - ``akm_ingress_regulator``
     - 14,142
     - 980
     - 0
     - 63.64
     - 440.22
     - pass
   * - ``akm_ctrl``
     - 72,430
     - 7,332
     - 0
     - 181.96
     - 686.26
     - pass
   * - ``akm_ingress`` (port 0)
     - 45,544
     - 7,001
     - 32
     - 439.19
     - 726.41
     - pass
   * - ``akm_mig``
     - 113,548
     - 9,422
     - 16
     - 46.49
     - 473.15
     - pass
   * - ``akm_lane`` (lane 0)
     - 98,993
     - 18,378
     - 0
     - 29.53
     - 607.84
     - pass
   * - ``akm_hot``
     - 95,576
     - 13,248
     - 16
     - 143.33
     - 961.21
     - pass
   * - ``akm_host_agent``
     - 111,263
     - 19,724
     - 106
     - 64.38
     - 943.50
     - pass
   * - ``akm_remap``
     - 102,348
     - 6,380
     - 32
     - 171.29
     - 728.35
     - pass
   * - ``akm_req_xbar``
     - 76,501
     - 11,632
     - 36
     - 187.54
     - 659.20
     - pass
   * - ``akm_bank`` (bank 0)
     - 343,208
     - 37,006
     - 85
     - -514.85
     - 565.63
     - fail, setup at WC
   * - ``akm_mem_ports``
     - 135,005
     - 17,867
     - 300
     - 101.46
     - 454.74
     - pass
   * - ``akm_frame``
     - 148,116
     - 15,537
     - 32
     - 3.41
     - 630.65
     - pass

The rows of ``akm_ingress_regulator``, ``akm_ingress`` and ``akm_bank`` were
measured on the tree at commit 2068d6f with ``make pnr PNR_TARGET=synth
PNR_UNITS=<wrapper>``, one wrapper at a time, and the regulator gave the
same figures again at commit 67cf37a. The ``akm_mig`` row was measured with
``make pnr PNR_TARGET=synth PNR_UNITS=akm_mig_pnr`` at commit d877c8f, with
the registered demotion offer and the flip intake changes described below.
The rows of ``akm_hot``, ``akm_host_agent`` and ``akm_req_xbar`` were
measured on the tree at commit 67cf37a with ``make pnr PNR_TARGET=synth
PNR_UNITS=<wrapper>``. The runs of ``akm_hot``, ``akm_host_agent`` and
``akm_req_xbar`` were stopped in the flow's closing metrics and power
report, after the netlist and our timing reports had been written, and
these rows were read back with ``scripts/pnr_report.py --stage synth``. The
figures of ``akm_hot`` and ``akm_req_xbar`` equal those of the earlier
runs, and the worst path of ``akm_hot`` is the one described below. The
``akm_ctrl`` row was measured with ``make pnr PNR_TARGET=synth
PNR_UNITS=akm_ctrl_pnr`` at commit 385e3e7, after the change to its
counter reads described below. The ``akm_frame`` row was measured with
``make pnr PNR_TARGET=synth PNR_UNITS=akm_frame_pnr`` at commit 1f70adf,
where the run went through to its end, and it gave the same figures and
worst path as the run at commit 67cf37a. The worst path
of ``akm_req_xbar`` runs from a bank's tenant hold input
(``bank_tenant_hold[29]``) through 16 cells into ``slot_free[19]`` of the
crossbar, with an arrival of 1,836.04 ps. The ``akm_lane`` row was measured
after the busy bit and park changes (``make pnr PNR_TARGET=synth
PNR_UNITS=akm_lane_pnr``), and its worst path runs from the remap answer
port through the miss unit's install into the translation buffer, which had
191.07 ps of slack on an earlier tree. The ``akm_mem_ports`` row was
measured after its write data moved into RAMs and the second round of timing changes described below. The ``akm_remap``
row was measured with ``make pnr PNR_TARGET=synth PNR_UNITS=akm_remap_pnr``
on a tree later than commit 2068d6f, after its way RAMs moved into macros
(see the area section below).

The host agent meets setup with less margin than on the older tree (64.38 ps
at WC, was 178.20 ps with 110,178 cells). Its worst path starts at a flop in
the request input of host port 0 (``g_port[0].u_req_in``) and runs through
20 cells of that unit, one of them a buffer that drives 18 loads, then
through an OR gate in ``akm_host_agent`` and 17 cells of the fault queue's
count update to ``count[2]`` of ``u_fault_queue``, with an arrival of
1,948.99 ps (``scripts/worst_paths.py build/pnr/akm_host_agent_pnr``).

The lane met setup with 254.51 ps to spare on the tree before its tenant
shares. The first build with them missed by 197.31 ps (80,961 cells), on a
path from the remap answer at the port (``remap_backward[60]``) through the
miss unit's install into the translation buffer's tenant share (the count of
the installing tenant's entries and the choice of its own next entry to
replace) to ``evict_pointer[3]`` of ``u_tlb``. The buffer now finds the one
tenant that can hold its share, and that tenant's next own entry, from
registered state, and the install cycle only compares the installing tenant
with it. The worst path now runs from ``remap_backward[61]`` to the install
write enable ``entry_valid[13]``.

``akm_mem_ports`` held 787,738 cells (115,743 flip-flops) while every
(source, port) write queue entry carried its 623-bit request. It now keeps
each write's data once, in a 1R1W RAM per port indexed by write ID, and its
source, tag, status and ready-list link tables are ``akm_ram_1r1w`` instances
that are placed in fakeregfile_64x64 macros although they are smaller than
4,096 bits (``FORCE_MACRO``). The ID pools are free bitmaps and the answer
registers are loaded through a one-hot AND-OR. A first step, with the write
RAM and the tables in macros but the pools and the ready-list links still in
flops, gave 309,751 standard cells. With all of it the unit held 148,186
standard cells, 17,783 of them flip-flops, and 300 macros, and missed setup
at the slow corner by 98.08 ps on a path to an output port (the
``io_clock`` group) and by 50.55 ps inside the unit (``core_clock``). The
earlier design met setup with 38.33 ps to spare.

The worst internal path of that run started at a ready-list length
(``count[5][5]`` of ``u_read_lists`` in port 3) and ran through the list's
nonempty flag, the read offer arbiter, the head select that gives the popped
ID, and the bitmap decode of the read ID pool into ``free[107]``, with an
arrival of 2,064.54 ps. The popped ID also drives the address pins of the
data and tag RAMs, and one gate on it took 673 ps. The worst port path was
indeed a write's ``req_ready``. It ran from the request fields of a source
(``src_forward[3135]``) through the port decode, the write acceptance
arbiter of DDR5 port 4, the buffer tree of the one-hot grant, which also
selected the 576 bits of write data, and the select of the ready by port in
``akm_mem_ports`` to ``src_backward[3155]``, arriving at 1,706.18 ps against
1,608.10 ps required. The next four port paths were the same through other
ports, between -65.58 ps and -46.38 ps.

Three changes followed. Released IDs are registered before they reach their
pools, so an ID is free again one cycle after its answer is handed over. A
write's ``req_ready`` became the OR of its acceptance at the six ports instead
of a select by port, and the accepted write's strobes, data and tag were
selected by the encoded grant, to take those loads off the one-hot grant.
That build (``make pnr PNR_TARGET=synth PNR_UNITS=akm_mem_ports_pnr``) held
156,515 standard cells (8,329 more, from the encoded data select), 17,867 of
them flip-flops, and 300 macros. The core clock group met setup with
308.84 ps to spare, on the same ready-list path into the new release
register (``read_free_id[5]`` of port 3). The I/O group still missed, by
40.79 ps, from ``src_forward[4393]`` through the write acceptance of DDR5
port 5, a two-level buffer tree on the grant (it still drove the write
queue's push, and the encoded select shared its decode), and the OR of the
acceptances to ``src_backward[2103]``, arriving at 1,648.89 ps.

In the second round the ready no longer comes from the grant at all. Each
port works out a ready for every source from flops and from the requests
that outrank that source from the round-robin pointer, and
``akm_mem_ports`` selects it by the request's port, as it does for reads.
The grant is that ready ANDed with the request, and its one-hot bits select
the accepted write through an AND-OR again, which drops the encoded select.
The order of acceptance is unchanged. The row above was measured after this
change with ``make pnr PNR_TARGET=synth PNR_UNITS=akm_mem_ports_pnr``. The
unit holds 135,005 standard cells, 17,867 of them flip-flops, and 300
macros. It meets setup at the slow corner with 101.46 ps to spare in the
I/O group and 223.01 ps in the core clock group, and at the fast corner with
454.74 ps and 732.24 ps. The worst I/O path now runs from
``src_forward[626]`` through the ready of port 1 and the select by port to
``src_backward[2103]``, arriving at 1,506.64 ps against 1,608.10 ps
required. The worst core clock path starts at a request field
(``src_forward[3136]``) and runs through the write acceptance of port 3 and
the take into the write ID pool's bitmap (``free[13]`` of ``u_write_ids``),
arriving at 1,790.54 ps. These two paths were read with ``report_checks`` in
OpenSTA from the netlist and constraints that the run wrote, with the slow
corner libraries and the reset excluded as in ``syn/post_synth.tcl``, and
their slacks equal the run's own. The unit has not been placed or routed.

The crossbar now queues request headers only and keeps write data once per port in a 1R1W buffer, which took it from
275,128 to 73,737 cells (11,632 flip-flops, down from 52,700); with the
flip and hold ports it now holds 76,501 cells.

The bank met -67.62 ps after its searches moved a cycle ahead (from
-1,176.49 ps), on a path from the S3 tenant through the MSHR quota check,
the decision, a buffer release and the resource event into the replay
queue's wake-up. With bias flips and the tenant hold added it missed by
250.63 ps (306,794 cells, 33,463 flip-flops, 76 macros). That path started
at ``s3[54]`` in ``akm_bank_pipe``, ran through the S3 forwarding compare in
``akm_bank_fwd`` to the tracker index, then through a buffer tree of ten
levels in the decision that fanned the index out, the free-tracker choice,
and into the per-tenant MSHR count ``tenant_count[15]`` in
``akm_mshr_file``, 47 cells with an arrival of 2,264.58 ps.

The forwarded tracker index is now registered one stage earlier.
``akm_bank_fwd`` applies the allocation and the free of the decision to the
S2 result on its way into the register, so the S3 tracker index and hit
come straight from flops. The bank was synthesized after this change with
``make pnr PNR_TARGET=synth PNR_UNITS=akm_bank_pnr`` (337,877 cells, 36,953
flip-flops), on a tree that also had the bank's modules split and the other
bank changes made since that run. The tree just before the change was not
synthesized again, so the change's own effect on the slack is not known. The
tracker index was on none of the ten worst paths any more. All ten start at the S3 tenant (``s3[41]`` of
``u_stages``) and end at the per-tenant wait counts of the fairness unit
(``waiting[95]`` of ``u_fair`` on the worst). The worst ran through a chain
of nine buffers on the tenant in ``akm_mshr_file`` ahead of the selects of
the tenant's count and limits, the quota compare, the decision in
``akm_bank_decide_op``, a replay-queue control net in ``akm_bank_pipe`` that
drives 23 loads without a buffer (373 ps), and the count update in
``akm_bank_fair``, 45 gates after the start flop with an arrival of
2,487.77 ps and a slack of -473.68 ps. The I/O group misses by 109.99 ps,
on a path of 34 gates from ``s1[86]`` through the grant-room count of the S0
pick, the retry offer check in ``akm_mshr_file`` and the replay pick to
``req_ready``, which arrives at 1,718.09 ps against 1,608.10 ps required.

Three bank changes followed that run. Every tenant's quota rule is now
evaluated from the flops and the S3 tenant selects one bit, and the fairness
counts step by a late select between values computed from the flops. The
write-back buffer keeps its last free entry for fills of buffered lines, and
the lane reports its busy tenants, which the bank skips in its fill and
write-back searches. The row above was measured on the tree with all three
(343,208 cells, 37,006 flip-flops, 85 macros) and misses setup at WC by
514.85 ps, 41.17 ps more than the run before them. Their separate effects
were not measured.

The quota select and compare are off the worst path now. It starts at the
S3 op code (``s3[81]`` of ``u_stages``), runs through the S3 forwarding
compare in ``akm_bank_fwd``, the decision in ``akm_bank_decide_op`` and an
AND gate in ``akm_bank_pipe`` whose output drives 17 loads without a buffer
(352.62 ps, with a 695 ps slew), and ends in the count update of
``akm_bank_fair`` at ``waiting[77]`` of ``u_fair``. It is 46 cells deep and
arrives at 2,523.14 ps. The net between the decision and the fairness unit
is the same kind of unbuffered fan-out as in the run before, so the fairness
counts still sit at the end of the S3 decision in one cycle. Registering the
fairness unit's inputs looks like the next step, but the RTL has not been
changed for it. The I/O group misses by 134.68 ps (109.99 ps before)
on the same path as before, 37 cells from ``s1[86]`` through the S0 pick,
the retry offer check in ``akm_mshr_file`` and the replay queue to
``req_ready``, arriving at 1,742.78 ps against 1,608.10 ps required. Two
attempts at this unit's timing have been made on top of the two earlier
ones, so the miss stays listed in the README.

Before its searches moved a cycle ahead, the worst path of ``akm_bank``
after synthesis started at ``s1[77]`` in ``akm_bank_pipe`` and ended at
``in_pipe[88]`` in ``akm_mshr_file``, 68 cells deep with an arrival of
3,195 ps, through the round-robin tracker search and back into the MSHR file.

The ``akm_hot`` row comes from ``make pnr PNR_TARGET=synth
PNR_UNITS=akm_hot_pnr`` after two changes to the tracker. HOT_QUOTA and
HOT_THRESHOLD are registered once at the tracker's input, and the candidate
answer moved from the update stage to a new decide stage, so the quota grant
and the candidate answer no longer sit in series in one cycle. Before them,
the worst path started at the configuration input ``cfg[1776]`` and ended at
``write_data[218]`` of sub-table 3, through the quota check in
``akm_hot_quota`` (26 cells), the allocation of sub-table 1, the candidate
answer in ``akm_hot_cand`` and the write data of sub-table 3, and missed
setup at WC by 708.66 ps (90,119 cells, 11,616 flip-flops). The worst path
is now the quota grant alone. It starts at the update-stage tenant of
sub-table 0 (``alloc_tenant[0]``) and ends at ``decide_set[25]`` of the same
sub-table, 40 cells (28 of them in ``akm_hot_quota``, most of them a buffer
tree on the tenant select) with an arrival of 1,870 ps and 143.33 ps to
spare.

``akm_mig`` used to miss setup at WC by 341.25 ps. That path started at the
page input of lane 3's in-flight lookup and ran through the page compare in
``akm_mig_lookup``, slot 4, the copy scheduler in ``akm_mig_copy`` and the
issue logic of slot 3 (arrival 2,367 ps), because a lane write looked up in
the grant cycle held the copy read back. Such a read is now granted, marked by
its slot in the next cycle and dropped at the bank query, so the page compares
feed only registers. The next run missed by 277.15 ps on a path from the
tenant of the frame port's demotion offer (``frame_backward[17]``) through the
start decision in ``akm_mig_start`` and the charge into the 18-bit adders of
the token buckets (arrival 2,292 ps). The buckets now compute the next count
both with and without a charge and only select on the charge.

On the tree with bias flips the engine met setup with 139.83 ps to spare
(80,177 cells). As the design grew to about 110,900 cells it missed setup at
WC by 33.37 ps, and all 20 failing endpoints started at bit 0 of the page of
the demotion offer (``frame_backward[20]``). That path ran through the
offer's compares with the running flip's page and the pending flips' pages
(``demote_claimed``), into ``demote_ready``, the start decision and the
charge of the token buckets. The start logic now registers the offer and
accepts it at the earliest in its second cycle, so those compares start at
flops. They are made in the cycle of acceptance, against the flips of that
cycle.

That path then met setup, but the unit still missed at WC by 37.24 ps on a
path from port to port. It started at the valid of bank 2's flip request
(``flip_req_valid[2]``) and ran through the intake round robin of
``akm_mig_flip``, the select of the intake page and its 26-bit compare with
the page of the control command into ``flip_cmd_ready``. A new command to
host bias now holds the bank intake for its own cycle instead, so
``cmd_ready`` no longer looks at the bank requests. The next run missed by
31.24 ps from ``flip_req_valid[1]`` to ``flip_req_refused[3]``, 19 cells
through the round robin, the page select and the compares with the pending
flips. Every bank's request is now compared with the pending and running
flips before the pick, and the grant only selects the result.

With both changes the unit meets setup at WC with 46.49 ps to spare
(113,548 cells, ``u_flip`` grew from 11,011 to 14,225 cells with the
per-bank compares). The worst path starts at the candidate port
(``cand_forward[430]``) and runs through the start decision in
``akm_mig_start`` into ``tokens[156]`` of ``u_bucket``, 27 cells with an
arrival of 1,979.04 ps. The worst port-to-port path runs from
``frame_backward[95]`` to ``frame_forward[89]`` with 129.94 ps, and no path
of the flip ports is among the 20 worst of either kind. Hold slack before
clock tree synthesis is -58.08 ps at WC and -102.65 ps at BC, on the I/O
paths, and is not judged at this stage.

The fault reports of ``akm_ctrl`` got an input register in front of the
fault queue. Before it, the worst path started at the fault input of ingress
port 0 and ended at ``count[3]`` of ``u_faults``, through 50 cells of the
queue's ranking and counting of 16 reports, and missed setup at WC by 123.36
ps (68,214 cells, 6,383 flip-flops). With the register, an earlier tree met
setup with 30.47 ps to spare (71,396 cells) on the APB read from
``apb_paddr[6]`` to ``apb_prdata[12]``. On the tree at commit 67cf37a the
synthesis step of ``make pnr PNR_UNITS=akm_ctrl_pnr`` gave 73,498 cells and
a worst setup slack of -18.67 ps at WC (611.76 ps at BC) on the same read.
It ran from ``apb_paddr[6]`` through a buffer tree on the address, the read
select of ``u_tier_counters`` and the register read multiplexer into
``apb_prdata[7]``, 33 cells with an arrival of 2,044.20 ps. The read select
took an index that was computed from the decoded address, and the pending
carry was added to the high half after the select.

Both counter files now add the carry for every counter ahead of the read
select, which is the same add that already updates the high half, and the
tiering counters give one read value per kind (PROMOTIONS, DEMOTIONS,
DROPPED_CANDIDATES, UNTRACKED), each selected by the tenant bits of the
address alone. What is seen at the APB port is unchanged. With this change
(commit 385e3e7) the unit holds 72,430 cells and meets setup with 181.96 ps
to spare at WC and 686.26 ps at BC. The worst path now runs from
``apb_paddr[9]`` through the limit check of ``u_limits`` into
``refused_q``, 23 cells with an arrival of 1,843.17 ps. The other 19 of the
20 worst endpoints (``scripts/worst_paths.py build/pnr/akm_ctrl_pnr``) are
counter flops of ``u_counters`` and ``u_tier_counters`` reached through the
write decode, with 338.36 to 354.04 ps of slack. The worst read into
``apb_prdata`` runs from ``apb_paddr[6]`` through the read select of
``u_tier_counters`` into ``apb_prdata[19]``, 16 cells with an arrival of
1,496.43 ps and 528.87 ps of slack. We read that path with
``report_checks`` in OpenSTA from the run's netlist and
``syn/constraint.sdc``, with the slow corner libraries and the reset
excluded as in ``syn/post_synth.tcl``, and the worst slack of that session
equals the run's own. The post-synthesis hold figures are -58.08 ps (WC)
and -102.65 ps (BC), both on the ``io_clock`` paths that layout repairs.

The ``akm_frame`` row comes from ``make pnr PNR_TARGET=synth
PNR_UNITS=akm_frame_pnr`` after two changes. Before them the unit gave
141,912 cells and missed setup at WC by 572.35 ps, on a path from the
``FRAME_FIRST`` input through the CLOCK hand's line evaluation (range check,
first victim, clear mask) into the quiet counters of the bitmap cache. The
hand's clear is now registered in the bitmap cache and applied one cycle
later, and the hand registers the start of the usable range, so the
evaluation and the line update sit in different cycles. The worst path is
now elsewhere, from the engine's input ``mig_forward[23]`` through the hand's
memory request, the arbitration of the allocator's memory source and the
issue of the rebuild into ``issue_line[17]`` of ``u_rebuild``, with an
arrival of 2,021 ps and 3.41 ps to spare. This is the first attempt at the
unit's timing, and the margin is thin.

Synthesis used to spend most of its time in ABC on ``akm_frame_bitmap``,
which held the eight 512-bit lines and all their per-bit logic (sets from
four lanes, the hand's clear, the fill merge and the change detection) as one
module of about 98,000 generic gates after techmap. The flow maps every kept
module alone, and ABC's run time grows faster than the size of the module.
Each line is now a module of its own (``akm_frame_bitmap_line``, about
11,000 gates), and the cache module keeps about 19,000. In a run of the
flow's ABC script on one line module alone, outside the flow, ABC took 21 s
of CPU time. The whole Yosys step of the run above took 711 s of CPU time
(58 minutes on a machine loaded far beyond its cores). The old module was
not mapped to the end again for comparison. A run of the same script on it
outside the flow, at low priority on the loaded machine, was stopped by its
one-hour time-out before it finished, so no figure for it is given.

We timed two runs of ``make pnr PNR_TARGET=synth
PNR_UNITS=akm_frame_pnr`` on the same RTL, run 1 at commit 1f70adf and run
2 at commit e38920e, both beside a full-size synthesis and other builds at
a load average of 25 to 42 on 8 cores. The times of the flow's steps come
from its logs, and the times inside Yosys from a timestamp put on each
heading of its log as it was written. In run 2 the CPU time of every ABC
process was also sampled once a second. Both runs gave the row above
(148,116 cells, 15,537 flip-flops, 32 macros) and the same 20 worst paths.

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
dominates it. The cache module's own logic is the largest single job and
the most costly per cell (about 6 ms against 2 to 4 ms elsewhere). The eight line modules are
mapped one by one, as separate copies, and take 16.5 to 20.4 s of CPU time
each. Their wall times in run 1 spread from 13 to 46 s for the same 7,087
cells, which shows how far the wall times follow the load. The run at
commit 67cf37a needed 42 minutes to reach our timing reports, against 14.5
minutes for run 1 with the same frame allocator RTL and the same netlist
figures, and we take the difference to be the load of that machine. We found no structure in the
RTL whose change would shorten the run by much, so the RTL was not changed
for the run time.

The flow's metrics and power report took 40% of run 1, and none of our
figures come from it. In an OpenSTA session of our own on the same netlist,
with the slow corner libraries only, its timing reports took about 35 s
together and ``report_power`` took 157.6 s, and the flow reports power at
both corners. ``scripts/pnr.sh`` therefore stops ``make pnr
PNR_TARGET=synth`` and ``make synth`` at the flow's ``synth`` target,
which still runs our timing hooks (``syn/post_synth.tcl``), and run 2 is
the first run without that report.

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
the results table above (``make pnr PNR_TARGET=synth PNR_UNITS=<wrapper>``).
``scripts/pnr_report.py`` lists the submodules. It steps down from the
wrapper while one instance holds more than half of the cells, and lists the
other instances of every level it passes and the cells that synthesis
flattened into each level (``own``). A submodule's cells include those of
its own submodules, and macros are not counted as cells. Submodules below
the flow's size limit are flattened into their parent and do not show up.
The remap unit has a row from before its way RAMs moved into macros as well.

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
     - 72,430
     - 7,332
     - 0
     - ``u_faults`` 23,303, ``u_counters`` 10,478, ``u_tier_counters``
       9,766
   * - ``akm_ingress`` (port 0)
     - 45,544
     - 7,001
     - 32
     - ``u_rob`` 30,307 (``u_out`` 7,922 of them), ``u_wtrack`` 8,791,
       ``u_wr_burst`` 689
   * - ``akm_mig``
     - 113,548
     - 9,422
     - 16
     - ``u_copy`` 20,173, ``u_start`` 15,673, ``u_flip`` 14,225,
       ``u_lookup`` 10,626, ``u_bucket`` 9,947, each copy slot about 4,450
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
     - 111,263
     - 19,724
     - 106
     - ``g_port[1].u_req_in`` 29,859, ``g_port[0].u_req_in`` 29,731,
       ``g_port[1].u_grant_out`` 8,485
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
     - 343,208
     - 37,006
     - 85
     - ``u_mshr`` 100,948, ``u_decide`` 43,211, ``u_stages`` 28,857
   * - ``akm_mem_ports``
     - 135,005
     - 17,867
     - 300
     - ``g_port[1]`` 19,916, ``g_port[2]`` 19,857, ``g_port[3]`` 19,301
   * - ``akm_remap``, way RAMs in flops
     - 176,133
     - 21,080
     - 0
     - ``u_walker`` 22,675, ``g_sub[0]`` 21,183, ``g_sub[1]`` 21,055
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

Nearly all of the bank sits in ``akm_bank_pipe`` (300,126 cells), which also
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

Measured on the same tree with the same target, the unit went from 176,133
standard cells (21,782 µm²) to 102,348 cells and 32 macros (18,752 µm², of
which 7,341 µm² are the macros). The worst setup slack at WC went from
145.63 ps to 171.29 ps. The worst path did not change. It runs from the
held table write's page (``write_held_page``) through the line compare that
holds back walks of that line, the walk issue arbiter and the table address
add into the request register (``req_addr``). The core clock's hold slack at
BC before CTS went from -10.74 ps to -29.58 ps, on a path from the install
buffer's line into a way macro. Hold is repaired after CTS and is not judged
at this stage.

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

What was not run
================

``akm_ingress_regulator`` is the only unit whose layout has finished. The
control layout passed CTS once and stopped in global routing, and its third
run was stopped in placement (see the layout results above). The layouts
run one at a time with two threads, because the detailed router needed
11.9 GB even for the regulator. After control, the next in line are
``akm_mig``, ``akm_hot``, ``akm_frame``, ``akm_ingress``, ``akm_req_xbar``
and ``akm_host_agent``, and none of them has been started. They,
``akm_lane``, ``akm_remap``, ``akm_mem_ports`` and ``akm_bank`` have
synthesis figures only, so ``make gates`` has no new wrapper to check.

The lane has no area row, because it was synthesized on neither tree. The
synthesis runs at commit 67cf37a took from 7 minutes (the regulator) to 42
minutes (``akm_frame``) to reach their timing reports, two at a time beside a
full-size synthesis and other builds. The flow's closing metrics and power report, which comes after our
figures and is not used by ``scripts/pnr_report.py``, took another 18
minutes on ``akm_mig``, so it was stopped on the runs after it. ``make pnr
PNR_TARGET=synth`` no longer runs that report (see the ``akm_frame`` text
above).

On the tree at commit 2068d6f, our flow was stopped when less than 4 GB of
memory was available. The first two bank synthesis runs were stopped that
way. The third was paused once for about a minute until memory came back
and finished after 62 minutes, most of it in ABC.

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
and the reset is excluded as at the reduced size. The failing paths of the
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
run the same way on the 72,430-cell netlist of the control row above, and it
passed again with no unknown control output. The unit tests were not run on
that netlist either.
No other unit has a passing layout, so ``GATE_UNITS`` still names only the
regulator.

A top-level test on the whole synthesized netlist has not been run, and it
cannot be run on this machine (24 GB of memory and 8 cores). There is no
netlist of the whole block at the reduced size, and the synthesis rows above
add up to about 2.66 million cells for one (four banks, lanes and ingress
ports, and one of every other unit). The full-size ``make synth`` netlist
holds 3,487,555 cells. For the 73,498 cells of control, Icarus needed 63 s
and 0.74 GB to compile the netlist and 0.26 GB to run it. The Verilator
build of its unit tests took 3,169 s of CPU time (1 hour 52 minutes on the
loaded machine) with at most 1.9 GB in one process. Scaled by cell count,
Icarus alone would need about 35 GB to compile the full-size netlist, which
is more than this machine has.
