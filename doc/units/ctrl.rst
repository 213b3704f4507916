Control
=======

Control holds the APB register file and drives the configuration bus to
every unit. It also gates traffic at start-up, collects faults into the
fault queue, counts hits and misses per tenant, counts the tiering events,
hands software bias flips to the migration engine and runs the probe engine
that serves range flushes and the page drains of flips. The register map is
in the interface specification.

APB port
--------

PREADY is high whenever the block is out of reset, so every transfer takes
two cycles. Read data and PSLVERR are captured at the end of the setup phase
and presented in the access phase, and a write takes effect at the end of
the access phase. A read therefore shows the state of the setup cycle.
PSLVERR is returned for an address that is not in the map, and for a write
refused by the configuration limits. An address whose low two bits are not
zero is not in the map, and neither is offset 0x0C of a tenant, because the
per-tenant decode checks the offset as well as the tenant range. Writes to
read-only registers are ignored without an error, and reads of write-only
registers return 0.

Configuration limits
--------------------

``akm_ctrl_limits`` judges every write of MSHR_MIN, MSHR_MAX, FRAME_MIN and
FRAME_COUNT against the rules of the specification. Summing 16 minimums on
every write would put a tree of adds behind the address decode, so we keep
running sums instead (12 bits for the MSHR minimums, 27 bits for the frame
minimums). A write of tenant ``t`` is judged on ``sum - min[t] + value``,
one three-input add, and a write of FRAME_COUNT on a compare with the frame
sum. For the rule that the MSHR minimums may take all 128 only when none is
0, a 16-bit vector of zero minimums with the written tenant's bit replaced
is enough.

The verdict is formed in the setup phase and registered with the read data,
so the access phase only gates the write strobe and raises PSLVERR. The
registers cannot change between the two phases, because a write lands only
at the end of an access phase. The sums are updated with the write they
belong to.

A refused write is reported to the fault queue through a register of its
own, as the other sources are, so it enters the queue in the cycle after the
access phase, behind the faults that the 16 sources reported in the access
cycle. Its entry carries type ``CFG_REFUSED``, source field 0 with a flag
that makes FAULT_INFO show source 16, the tenant of the register (0 for
FRAME_COUNT) and the register address in the line field.

Start-up
--------

``hl_link_up`` rises one cycle after every bank shows ``init_done``. Each
``hl_host_ready`` pulse is remembered until reset, even one that comes
before the link is up. ``cfg.traffic_enable`` rises one cycle after init
done and both remembered host ready bits are set, and STATUS shows all
four bits.

Configuration
-------------

The region registers, the tiering registers and the per-tenant tables drive
``cfg`` directly (TIER_CTRL bit 0 is ``promote_enable`` and bit 1
``demote_enable``). Every write of INGRESS_RATE or INGRESS_DEPTH raises the
tenant's ``ingress_rate[t].refill`` for one cycle, the cycle after the access
phase, in which ``cfg`` already shows the new value, and MIG_RATE and
MIG_DEPTH do the same with ``mig_rate[t].refill``. The strobe rides in the
rate field so that every unit that takes a bucket's rate also takes its
refills. It is raised for every write, whether or not the value changes,
because the buckets refill on the strobe alone. A way
mask of zero is sent to the banks as 0xFFFF, while the register reads back
the value written. ``cfg.flush_lo`` and ``cfg.flush_hi`` carry the range
latched by the last START, not the FLUSH_LO and FLUSH_HI registers, so that
software can write the next range while a flush runs without changing the
lines that way probes act on.

Fault queue
-----------

All 16 fault sources may report in one cycle, and control's own refusal
report comes after them as a seventeenth input. Control registers every
report at its input, and the faults of one cycle enter the 16-entry queue
together in the next cycle, in order of source number. Each fault's slot is
the queue tail plus the number of lower-numbered sources reporting in that
cycle, so the queue is a flop array with one write port per source. A fault
that finds no free entry is dropped and sets FAULT_OVERFLOW. The input
register is there for timing, because ranking and counting 16 reports takes
most of a cycle and the reports come from other units' logic late in theirs.
It delays every fault, every drop and every FAULT_OVERFLOW by one cycle and
changes nothing else, so a fault reported in cycle t is seen by a read of
FAULT_COUNT whose setup phase is in cycle t+2 or later.
The queue is the library module ``akm_fault_queue``, which the host agent
uses too with a depth of four and a pop that frees its entry in the same
cycle.

A report of type NONE takes no entry and sets FAULT_OVERFLOW. The host agent
sends one two cycles after its own four-entry queue has dropped a report,
because its fault interface carries nothing else, and the entry at the head
of its queue goes out a cycle later than it would have.
A write to FAULT_POP removes the head in the same cycle as a push without
making room for it. FAULT_INFO and FAULT_LINE read 0 when the queue is
empty, and a pop of an empty queue does nothing. When a drop and a write of
1 to FAULT_OVERFLOW meet in one cycle, the flag stays set, and the same rule
holds for FLUSH_DONE. ``irq`` is registered, so it follows INT_STATUS and
INT_ENABLE one cycle later.

Counters
--------

Each bank reports at most one hit and one miss per cycle with its tenant.
The first stage adds up the events of every tenant (0 to 4). The second adds
that count to the low 16 bits of the counter and keeps the carry, which
reaches the high half a cycle later. A read sees the high half with a
pending carry added back in, so it is always exact. That add is made for
every counter ahead of the read select, where it is the same add that
updates the high half, because after the select it lengthened the read path
from ``apb_paddr``. An event in cycle t is seen by a read whose setup
phase is in cycle t+2 or later. A write sets the counter, and events from
the write's access cycle and the cycle before it are added on top of the
written value.

Tiering counters and status
---------------------------

PROMOTIONS and DEMOTIONS of each tenant, DROPPED_CANDIDATES and UNTRACKED
sit in ``akm_ctrl_tier_counters`` and work like the hit and miss counters.
The tenant's PROMOTIONS and DEMOTIONS are each selected by the tenant bits
of the address alone, and the register read multiplexer picks among them.
The events from ``akm_tier_stat_if`` are registered first, so the hotness
tracker's and the migration engine's drops of one cycle count 2 and UNTRACKED
takes the tracker's count of 0 to 7. The sum then goes into the low half
with its carry into the high half a cycle later. A write sets the counter,
and events from the write's access cycle and the cycle before land on top of
it. ALLOC_STATUS shows ``free_frames`` and ``rebuild_done`` one cycle late,
because both are registered before the read multiplexer.

Software flips
--------------

A write to FLIP_CMD with START set while FLIP_STATUS.BUSY is low latches
FLIP_PAGE, TO_DEVICE and TENANT into the command register of ``flip``
(``akm_flip_ctrl_if``), raises ``cmd_valid`` and sets BUSY, clearing DONE and
ERROR in the same write. ``cmd_valid`` stays high with the latched fields
until ``cmd_ready``, so software may write the next FLIP_PAGE at once. BUSY
falls at ``cmd_done``, which sets DONE and copies ``cmd_err`` into ERROR. A
START while BUSY is high and a write without START change nothing. Like
every register, FLIP_STATUS is read in the setup phase, so BUSY shows from the
first read that follows the START write.

Faults of a flip (``FLIP_ERR`` from the migration engine and ``HOST_BIAS``
from the banks) reach the fault queue through the ordinary fault inputs. The
queue drops only reports of type NONE, so every other type is stored as it
comes.

Range flush and invalidate
--------------------------

START latches FLUSH_LO, FLUSH_HI and INVALIDATE and is ignored while
FLUSH_BUSY is high. The engine then takes two cycles to subtract the range
bounds in two 16-bit halves. An empty range (FLUSH_HI below FLUSH_LO) sends
no probe and sets FLUSH_DONE right after the measurement. A range of at most
NUM_BANKS x BANK_SETS x BANK_WAYS lines (65,536, or 4,096 in the reduced
build) is walked line by line, and a larger one by way probes.

Every bank has its own walker and probe register, so a bank that stalls
never holds up the others. In a line walk, the walker of bank b visits each
aligned group of four lines in the range once and probes the one line of
the group that hashes to bank b, skipping it at the two ends of the range
when it falls outside. In a way walk, each walker sends one way probe for
every (way, set), with ``{way, set}`` in the low bits of ``line``, 16,384
probes per bank (1,024 in the reduced build). Probes carry ``src`` =
SRC_PROBE and tenant 0, and the op follows INVALIDATE.

The walkers count the probes that each bank took and the ``probe_done``
pulses it returned. FLUSH_BUSY falls and FLUSH_DONE is set when every walker
has finished and every bank has returned as many ``probe_done`` pulses as it
took probes. We rely on the bank raising ``probe_done`` only after any
write-back that the probe caused has its B.

Flip drains
-----------

The migration engine asks for a drain with ``drain_valid``, ``drain_page``
and ``drain_to_device``, held until ``drain_ready``. A drain runs through the
same walkers as a line walk over the page's 64 lines, so every bank gets the
16 lines of the page that hash to it. The probes carry ``OP_PRB_FLIP_DEV``
when ``drain_to_device`` is set and ``OP_PRB_FLIP_HOST`` otherwise, with
``src`` = SRC_PROBE and tenant 0. ``drain_done`` pulses once, in the cycle after
every walker has finished and every bank has returned as many ``probe_done``
pulses as it took probes of the drain.

Flushes and drains share the engine and run one at a time in the order they
were asked for. A START that finds the engine busy with a drain is not
ignored. It latches its range at once (``cfg.flush_lo`` and ``cfg.flush_hi``
change), sets FLUSH_BUSY and waits, and a further START is ignored as usual.
The waiting flush remembers whether another drain was already waiting when
its START came. When the engine goes idle it takes, in this order:

#. a waiting flush with no older drain,
#. a waiting drain (``drain_ready`` is high only here),
#. a flush whose START arrives in this cycle.

A drain and a START in the same idle cycle therefore run the drain first.
For example, a START during a flip's drain runs right after that drain, and a
drain asked for after the START waits for the flush. FLUSH_BUSY and
FLUSH_DONE belong to flushes alone, so a drain never shows in STATUS or
INT_STATUS.

=================================  ========================================
Structure                          Size
=================================  ========================================
Fault queue                        16 entries of 45 bits
Configuration limit sums           12 bits and 27 bits
Hit and miss counters              16 tenants x 2 x 32 bits
Tiering counters                   16 tenants x 2 x 32 bits, 2 x 32 bits
Outstanding probe counters         16 bits per bank
Flip command register              26-bit page, direction, 4-bit tenant
=================================  ========================================

Checks and tests
----------------

Bound checkers (``akm_ctrl_chk``, ``akm_fault_queue_chk``,
``akm_ctrl_flush_chk``, ``akm_ctrl_limits_chk``) check PREADY and the probe
valid in reset, probe handshake stability, the start-up order, that every way
mask sent is non-zero, that no MSHR limit sent is 0, that the running sums
equal the sums of the registers and that the configuration keeps the limits
in every cycle, that exactly the faults that fit are taken and the dropped ones
are the newest of their cycle, that every drop is reported, that line probes
stay inside the latched range and go to their own bank, and that FLUSH_DONE
comes only with no probe outstanding. For flips they check the command
handshake, that BUSY covers every command and its done, that the probes of a
drain are exactly the 64 lines of its page with its op and bank, each once,
that ``drain_done`` comes once per drain and after the last line, that the
drain request is held until taken, and that flush probes and flip probes are
never outstanding together.

The testbench ``tb_ctrl`` holds a register model typed in from the register
tables of the specification with its own model of the configuration limits,
a cycle-level model of the fault capture rules above including refused
writes, a monitor that expects a refill strobe in the cycle after every
bucket register write and at no other time, hit, miss and tiering counter models, bank models that stall probes
at random and return ``probe_done`` after random delays, and a migration
engine model that takes flip commands with random stalls, ends them after a
random delay with a random ``cmd_err``, and raises drains. The bank models
fail a test when a flush probe and a flip probe are open at once.

=================  ============================================================
Test               What it checks
=================  ============================================================
regs_reset         reset value of every register and of ``cfg``
regs_rw            random RW, RO and unmapped accesses against the
                   model, ``cfg`` after every access (FLIP_CMD is written
                   without START), PSLVERR of every limited write against the
                   model of the limits, and the refusals in the fault queue
regs_gaps          every word of the 16 per-tenant tables and of the global
                   space below 0x100, misaligned and other unmapped words,
                   read and written after traffic enable, then every register
                   read back and an empty fault queue
config_limits      reset values written back, MSHR_MAX 0 and 1, one minimum
                   of 127 and 128, sixteen minimums of 8, one of them set
                   back to 0 and the others raised to 127 and 128, frame minimums up to FRAME_COUNT and
                   FRAME_COUNT below them, each refusal with PSLVERR, the old
                   value kept and its fault, 17 refusals overflowing the queue
bucket_refill      writes of the four bucket registers with old and new
                   values, back to back, beside writes of another register,
                   with the strobe monitor on
startup            link up, host ready memory and traffic enable, cycle by cycle
faults             order, all sources in one cycle, random bursts with pops
fault_overflow     full queue, drops while popping, clear racing a drop,
                   interrupt
counters           random events, four events per cycle, writes, wrap
counter_timing     read and write timing around an event, carry into bit 16
flush_line         single line, unaligned ends, empty range, 2^17 line
                   boundary, top of the range, exactly 65,536 lines, random
                   ranges, START while busy
flush_way          one line more than the cache, whole range invalidate
flush_stall        one bank stalled during a line walk and a way walk
reset              reset in mid-flush with faults, counters and tiering events
                   running, a flip command open and a drain waiting, a read
                   in the first cycle after reset, then a flush and a drain,
                   then a reset with a drain's probes out and a new drain
                   offered in the first cycle after it
tier_counters      random tiering events with both drop sources in one cycle,
                   writes, carries into bit 16 and the wrap at 2^32
tier_regs          ALLOC_STATUS against the allocator's status, tiering
                   fields in ``cfg``
faults16           all 16 sources in one cycle, COPY_ERR or FLIP_ERR and
                   FRAME_ERR from sources 14 and 15, HOST_BIAS from the
                   banks, no overflow
host_overflow      an overflow report alone and beside 15 faults of one cycle,
                   then the host agent's queue in front of source 8 taking 5
                   to 8 reports in one cycle (the first four are queued in
                   order and FAULT_OVERFLOW is set) and exactly four (no
                   overflow)
flip_cmd           40 software flips with random page, direction, tenant,
                   reserved bits, stalls and errors: the command fields,
                   BUSY after START, DONE and ERROR after the end and
                   until the next START, START while busy ignored, a write
                   without START ignored
flip_drain         24 drains with random pages (page 0 and the last page
                   included) and directions and one bank nearly stalled:
                   64 probes, one per line, each to its bank with the
                   right op, ``drain_done`` once and only after the last
                   ``probe_done``, FLUSH_BUSY and FLUSH_DONE untouched
drain_after_flush  a drain asked for while a line or way flush runs is taken
                   only after FLUSH_DONE, and both sets of probes are exact
flush_after_drain  a START during a drain sets FLUSH_BUSY and latches its
                   range, a second START is ignored, and the flush probes
                   start after ``drain_done``. A second drain asked for
                   after the START runs after the flush, and one asked for
                   before it runs ahead of it
=================  ============================================================
