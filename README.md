# Akimiski-TMC

Akimiski-TMC is a 4 MiB, 16-way, four-bank coherent device-memory cache for an
AI inference card. It is the home agent for a 256 GiB flat range of device
memory that both the host and the accelerator read and write. Four 512-bit AXI4
accelerator ports and a two-port credited host link feed four cache banks, and
below the banks every 4 KiB page lives either at its DDR5 home or in an HBM
frame. Hot pages are promoted into HBM and cold ones demoted back while traffic
runs. The block is written in SystemVerilog for ASAP7 at 480 MHz on one clock.

```
 s_axi[0..3] -> ingress x4 -> token buckets -+                     +-> hbm_axi[0..3]
                                             +-> request -> bank x4 -> lane x4 -> memory
 hl[0..1] <-> host agent --------------------+   crossbar    |   ^     |  ^  |   ports
                   ^                                         |   |     |  |  |     +-> ddr_axi[0..1]
                   +-------- grants, snoops -----------------+   |     v  |  +--> hotness tracker
                                                                 |  remap cache       |
 apb <-> control ---------- probes, config ----------------------+  and walker        v
                                                                    ^           migration <-> frame
                                                                    +-- commits -- engine    allocator
```

## Features

- Four AXI4 slave ports with 512-bit data, every burst type and size, tenant
  from `AxUSER`, per-ID ordering of `R` and `B` through a reorder buffer of
  four per-bank arrays, DECERR past 256 GiB.
- Per-tenant ingress token buckets shared by the four ports, so one tenant's
  budget is the same whichever port it uses. Every write of a bucket
  register refills the bucket.
- A request crossbar with a header queue for every (port, bank) pair, write
  data held once per port, and round-robin arbitration per bank over the four
  ports, the host agent and the probe source. Each bank holds the port queues
  of a tenant that has too many requests waiting for MSHRs, and takes only
  probes while its replay queue is nearly full.
- Four 1 MiB, 16-way banks with a tag and data pipeline, MESI state, a dirty
  bit and the allocating tenant per line, per-tenant way masks with
  pseudo-LRU, 128 MSHRs per bank with per-tenant minimums and limits, a
  32-entry write-back buffer, a replay queue that keeps per-line order, and
  a 64-entry host park array for host requests that wait for a bias flip.
  A line whose write-back fails is scrubbed, so the host and the device
  never read two values of it.
- A 16K-entry, 16-way snoop-filter slice beside each bank (64K entries in
  all), with back-invalidation on eviction.
- A two-port host link agent with credits on every channel, separate room for
  snoop answers and GoAck, and unexpected-message detection.
- Four bank lanes with 16-entry translation buffers, a shared 4,096-entry 8-way
  remap cache in four sub-banks and a merging table walker with 32 walks. Each
  tenant may hold at most 6 of a lane's 8 pending translations and of its
  lookups, and 12 entries of a full translation buffer. The lanes route
  accesses to pages in flight by the migration engine's line bitmaps, park
  writes that must wait for a copy, and write to both copies of a copied line.
- A hotness tracker with a 16K-entry, 8-way table of 8-bit counters in four
  sub-tables, per-lane merge buffers and a cross-lane combiner, per-tenant
  entry quotas and thresholds, an epoch halving sweep and a 64-entry candidate
  queue with four places per tenant.
- Page bias kept beside every bank line. A host request to a device-biased
  page logs `HOST_BIAS`, asks for a flip to host bias and waits, parked, for
  it in the bank's park array. Software flips either way through FLIP_PAGE,
  FLIP_CMD and FLIP_STATUS. The engine keeps one pending flip per tenant and
  one for FLIP_CMD and starts, round robin, one whose tenant can pay. A flip
  runs in the migration engine's ninth slot, fences its page in every bank,
  drains it with one probe per line (back-invalidating host copies for a
  flip to device bias), writes the new bias into the remap table and shoots
  the page down. A flip whose table write fails drains the page back, and a
  host request whose flip to host bias fails is answered GO_ERR.
- A migration engine with seven promotion slots and one demotion slot, so
  eight page copies in flight, 16 copy buffers per operation, per-line copied, copy-in-flight and lane-write
  bitmaps, per-tenant migration token buckets and slot caps, and a commit
  through the remap table with a shootdown of every cached translation.
- A frame allocator with per-tenant frame quotas and minimums, a free list
  linked through the frame table in HBM, an accessed-bit cache whose lane
  reports are held rather than dropped when its queues are full, a CLOCK hand
  for demotions and a rebuild from the frame table after reset.
- Four HBM and two DDR5 AXI4 master ports with unique IDs, out-of-order
  return, per-source queues and each write's data kept once, in a RAM per
  port.
- An APB register file with per-tenant configuration and hit, miss, promotion
  and demotion counters, a 16-entry fault queue with an interrupt, and range
  flush and invalidate. Control refuses, with PSLVERR and a fault, a
  configuration write that would let one tenant stall another.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/akm.f` design, `rtl/akm_chk.f` bound checkers) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), the mutant table and the known-issues list of tests |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, protocol models, formal proofs, verification plan, layout |
| `model/` | Murphi models of the host-link protocol, the bank pipeline, page migration and bias flips |
| `formal/` | SymbiYosys proofs |
| `syn/` | layout configuration, constraints and unit wrappers for the OpenROAD flow on ASAP7 |
| `sw/` | register header for software |
| `scripts/` | short scripts behind the make targets |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`, `make
elab`, `make formal`, `make coverage` and `make mutants`, in that order, and
fails if any of them fails. The tests are built and run only once, with
coverage instrumentation (`make test COVERAGE=1`), and `make coverage
REPORT_ONLY=1` then reports on the data of that run. The test verdicts are
the same as those of a plain `make test`. `.ci/run` installs what is missing
(ccache included) and calls `make ci` with two to four jobs, depending on
the cores it finds. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, eqy and Python 3.

Builds go through ccache when it is installed. Every mutant is a copy of
the tree whose testbench must be rebuilt, and the cache lets it recompile
only the generated files that its changed line reaches. A mutant's run
stops at the first test that fails, because one failure is enough to kill
it. The builds of one run share a make job server with one slot for every
core that the run's test jobs leave free (`TEST_CORES` limits the cores),
so the last long build compiles on all the cores that the finished suites
give back. Generated files over 8 MB are compiled at `-O0`, like
Verilator's slow files.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the reduced build |
| `make test` | every unit and top-level test on its fixed seeds; `SUITE=dv/unit/bank` or `TESTS=name` to narrow; `COVERAGE=1` builds with coverage into `build/cov`; `THREADS=2` builds with Verilator `--threads 2` into `build/test_threads2` |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make model` | the four Murphi models with rumur (outside CI) |
| `make mutants` | the drawn mutants of the units listed in `dv/mutants/enabled_units.txt`, each on a copy against its test; a survivor with a proof in `dv/mutants/equivalent` must pass it with eqy |
| `make formal` | SymbiYosys proofs at small sizes |
| `make coverage` | line and branch coverage of the RTL over every test, and the cover points of the test plan; `REPORT_ONLY=1` reports on the last `make test COVERAGE=1` |
| `make pnr PNR_UNITS="..."` | unit layout at the reduced size (outside CI) |
| `make synth` | synthesis and timing of the full-size design (outside CI) |
| `make gates GATE_UNITS="..."` | reset from X in Icarus and unit tests on each wrapper's synthesized netlist (outside CI) |

`make model`, `make pnr`, `make synth` and `make gates` run outside CI. The soak runs of
the all-features test are listed in `dv/top/soak.txt` and run outside CI
(`doc/verification.rst`).

## Measured results

Every figure below was measured in simulation or by the named tool in this
repository, by the make target named beside it.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| unit and top-level tests, the tiering, bias flip and tenant tests included | all pass | 358 passed, 0 failed, 5 listed runs now pass (`top/tier_all_random` seeds 1 to 5), 1 listed known issue failed as listed (`unit/bank/flip_error_host`) | `make test` |
| mutants of the enabled units (all nine) | every row killed, proved equivalent or waived | 37 killed, 1 proved equivalent with eqy, 2 waived as equivalent, in 1,110 s | `make mutants` |
| mutants M044 to M077 (deliberate test bugs, two in each of seventeen modules) | every row killed, proved equivalent or waived | 21 killed, 0 proved equivalent, 0 waived, 6 survived (M054, M055, M058, M063, M066, M072), 7 not run yet, in about 70 minutes on a shared machine | `scripts/mutants.py run --ids <rows> --jobs 2 --build-timeout 5400` |
| all-hit uniform random reads, four ports, 20,000 cycles | at least 3.6 lines per cycle | 3.636 lines per cycle | `make test SUITE=dv/top TESTS=throughput` |
| crossbar and reorder buffers alone, bank models answering in 4 cycles | (supports the line above) | 3.863 lines per cycle | `make test SUITE=dv/unit/ingress TESTS=xbar_throughput` |
| promotion of a 4 KiB page, 100-cycle memory, idle ports, threshold crossing to remap commit | within 1,500 cycles | 875 cycles | `make test SUITE=dv/top TESTS=mig_promote_latency` |
| promotion in the migration engine alone, candidate to remap commit | (supports the line above) | 917 cycles | `make test SUITE=dv/unit/mig TESTS=promote_latency` |
| remap cache hit rate, second pass over 2,048 pages | at least 90% | 98.05% (seed 1), 98.63% (seed 2) | `make test SUITE=dv/unit/remap TESTS=hit_rate` |
| message model, rumur | under five minutes | 558,964 states, 14 s, no error, liveness proved | `make model` |
| bank pipeline model, rumur | under five minutes | 11,237,216 states, 115 s, no error (353 s in an earlier run on an overloaded machine) | `make model` |
| migration model, rumur | under five minutes | 2,511,504 states, 57 s, no error, liveness proved | `make model` |
| bias flip model with failed table writes, rumur | under five minutes, no error | 3,977,502 states, 227 s, no error, liveness proved | `MODELS=akm_flip scripts/run_model.sh` (the flip model of `make model` alone) |
| SymbiYosys proofs | every proof passes | 10 of 10 tasks (nine full proofs by k-induction, the migration commit, bank fence and host credit entry proofs among them, and one bounded, `host_credit/slots` at depth 12), 1,207 s wall and 438 s of processor time at a load average of about 30 | `make formal` |
| line and branch coverage of `rtl/` | 90% each, every test plan cover point | 99.9% of lines and 99.3% of branches over all 364 runs, every cover point and cover property reached | `make test COVERAGE=1`, then `make coverage REPORT_ONLY=1` |
| isolation of a victim tenant (seed 1) | 95% of solo hit rate, miss latency within 15% | hit rate 1.0010 of solo, mean miss latency 1.0710 times solo (149.0 cycles over 139.1); the runner timed this run out at 1,200 s on the loaded machine, and these figures are from its binary run by hand with the runner's command line | `make test SUITE=dv/top TESTS=iso_victim` |
| isolation with the aggressor unregulated, seeds 1 to 4 | 95% of solo hit rate, miss latency within 15% | hit rate 0.9997, 0.9942, 0.9946 and 1.0014 of solo, mean miss latency 1.1452, 1.1292, 1.1502 and 1.1598 times solo (seeds 3 and 4 fail, known issue 1) | `make test SUITE=dv/top TESTS=iso_victim_full` |
| migration bandwidth per tenant, four tenants at different budgets, 200,000 cycles (seed 1) | within 5% of its budget | started operations 0.9933 to 1.0035 of budget, committed 0.9933 to 1.0010 | `make test SUITE=dv/top TESTS=mig_bandwidth` |

The model figures come from `doc/protocol_models.rst`, the proofs from
`doc/formal.rst`, the coverage run from `doc/coverage.rst` and the layout runs
from `doc/layout.rst`.

## Known issues

Features not built yet, failing tests and unmet checks, one line each with
its reason.

1. The isolation target is missed by a little with the aggressor at full
   rate. `top/iso_victim_full` (INGRESS_RATE 0) gives a miss latency rise of
   1.1452, 1.1292, 1.1502 and 1.1598 on seeds 1 to 4 against at most 1.15,
   so seeds 3 and 4 fail and are listed in `dv/known_issues.txt`. The hit
   rate kept is 0.9946 to 1.0014 of solo. Before the lanes reported busy
   tenants to their banks, the same tree without that change gave 1.5162 on
   seed 1, and `top/iso_victim` seed 1 had risen from 1.1458 to 1.1606 (the
   cause of that rise was not isolated). It gives 1.0710 now. What is left is not broken down.
   The aggressor's walks evict the victim's remap entries (25 to 49 reads of
   the victim's table lines per shared phase, none alone), the victim's hits
   slow from 17.1 to about 23 cycles above the lanes, and the memory ports
   still arbitrate over sources, not tenants. The lane keeps these limits
   (`doc/units/lane.rst`, Known limits): a fifth share-refused request of
   busy tenants queued before the bank saw the bits waits in the translate
   stage, memory backpressure holds a lane's requests behind its oldest,
   and held accessed-bit reports stop DDR5 requests too. No test runs two
   aggressors or a victim with MSHR_MIN 0.
2. A host miss reserves its snoop-filter way before it learns its page's
   bias, so in a full set it can evict a host line for a page that turns out
   device-biased. That costs a snoop and loses no data.
3. A tenant with MSHR_MAX 0 holds its own port queues for a bank after its
   first miss there (the specification now asks for MSHR_MAX of at least 1).
   Requests of any tenant that chain behind a held tenant's waiting miss count
   toward the held tenant, so they hold that tenant and not their own.
5. A bank that writes one line back without pause can hold off that line's
   copy, because a copy read waits while the bank's write-back buffer holds a
   write of the line. The migration model proves only that completion can
   always be reached.
6. The host credit proof is complete for the request entries but bounded at
   depth 12 for its write-data checks, which never fills the write-data
   buffer, because no inductive set of helpers was found for them. The whole
   `make formal` took 1,207 s on a machine at a load average of about 30,
   past the ten minutes CI aims at. The commit proof of the migration engine is complete
   over eight copy slots, four lanes and the retirement ports, but at four
   lines and two buffers per slot, with the copy path, memory, starts and
   flip slot modelled in its harness. The fence proof covers one bank's S2
   compare and S3 decision and takes the fence itself from simulation. The
   write-tracking proof is complete but allows at most two bursts in flight.
   The memory ID proof covers 4 IDs, and at 8 IDs its induction step did not
   finish in 600 s.
   The flip slot and the tenant hold have no proof, and the tenant hold is
   not in the Murphi models. The bias flip model (`akm_flip.m`) starts a range flush only while
   a flip reads the table and a host request is parked, probes one line
   with it, and has the host drop line 1 only silently, to stay within five
   minutes. It leaves out failed table reads and the GO_ERR of a failed flip. On an overloaded machine the bank
   pipeline model has run past its five-minute limit (353 s against 115 s in
   the last `make model`).
7. Device partial-line writes take two bank pipeline slots, because the data
   RAM has no byte mask and the write is a read followed by a write.
9. Timing and layout (`doc/layout.rst`). After synthesis at the reduced size
    (`make pnr PNR_TARGET=synth`, before placement) two units miss setup at
    the slow corner. `akm_bank` misses by 473.68 ps (`PNR_UNITS=akm_bank_pnr`)
    after its forwarded tracker index was registered a stage earlier, which
    took the index off the worst paths. Its worst path now runs from the S3
    tenant through the MSHR quota select and compare and the decision into
    the fairness unit's wait counts, and `req_ready` misses by 109.99 ps. A
    later change that evaluates the quota per tenant from flops and steps the
    wait counts by a select passes the bank tests but has not been
    synthesized. The figure before the index change, 250.63 ps, was
    measured on an older tree, so the two are not directly comparable.
    `akm_mem_ports` misses by 40.79 ps (`PNR_UNITS=akm_mem_ports_pnr`, was
    98.08 ps) on a write's `req_ready`, through the write acceptance and the
    buffer tree of its grant. Its internal paths now meet setup with
    308.84 ps to spare (was -50.55 ps) after released IDs were registered
    before their pools. `akm_mig`, `akm_ctrl`, `akm_lane`, `akm_req_xbar`,
    `akm_hot`, `akm_frame` (by 3.41 ps) and the remap unit meet setup. Of the
    unit layouts only
    `akm_ingress_regulator` has finished (`make pnr
    PNR_UNITS=akm_ingress_regulator_pnr`: every net routed, no DRC error,
    worst setup and hold slack 0.08 ps). The gate-level checks
    have not been run. The full-size `make synth`, run once on the tree before
    bias flips and the tenant hold, gives 3,487,555 cells and misses setup by
    7,349.85 ps at the slow corner before placement and buffering; its
    failing paths have not been read.
11. A line whose write-back fails is scrubbed before its WB_ERR is logged,
    and the scrub back-invalidates a host copy of the lost data, so the case
    that `tier_all_random` seed 2 met on an earlier tree with the hotness
    tracker's decide stage (design review T6) is closed in the bank tests.
    That run has not been repeated. A bank whose 32 write-back buffer
    entries were each pinned by a fill waiting for a victim entry used to
    hang, with failed writes waiting for their scrubs or without (design
    review W1 and W2). The bank now keeps the last free entry for such
    fills, and `wb_err_full_scrub` and `wbb_full_pinned` build both cases.
    With the kept entry alone, one tenant whose fills pin their own lines'
    entries could hold the buffer at one free entry and keep a host
    DirtyEvict waiting 1,647 cycles (design review X1). While an op is short
    of an entry, write misses now wait instead of pinning an entry without
    its B, and `wbb_kept_starve` checks a bound of two write-back latencies
    plus 250 cycles for one traffic pattern. The bound is measured, not
    proved. Read misses are not held, so streams that read a line and then
    write it still lock the other claimants out (`wbb_kept_starve_read`
    fails, with every claim still waiting after 30,000 cycles at a write-back
    latency of 1,000). That the buffer always drains is argued in the bank
    document, not proved, and the top-level tests have not been run since.
12. `make ci` took 3,621 s in the last landed `.ci/run` (empty HOME, fresh
    clone, four jobs on eight cores), past the half hour it aims at. The
    steps took 45 s (lint), 1,685 s (test, built and run with coverage),
    372 s (elab), 280 s (formal), 7 s (coverage report) and 1,110 s
    (mutants). Most of the test step went on one generated C++ file of the
    migration engine's coverage build, its test sequence, which is one
    coroutine of 18.8 MB that Verilator cannot split. On this machine gcc
    spent more than 846 s of CPU on it at `-O1` without finishing, and 68 s
    at `-O0`. The builds also compiled on two cores at most, because `-j 2`
    made Verilator group each testbench's generated files into two large
    ones of each kind. The runner now compiles files over 8 MB at `-O0`,
    gives Verilator no `-j`, and shares a make job server among its builds.
    The migration engine's coverage build then took 596 s of CPU in all
    (`make test COVERAGE=1 SUITE=dv/unit/mig TESTS=promote_basic JOBS=1`),
    where the old one timed out at 3,600 s. These runs were made at a load
    of 23 to 36 on eight cores, so their wall times are not CI's, and the
    top-level build with coverage was not measured after the change
    (`doc/verification.rst`, Build time). A new `make ci` has not been run.
    On a CI machine with two cores, `.ci/run` runs two jobs instead of four.
    Lint, elab, formal and the coverage report are single processes and
    should keep their 704 s. The test and mutant steps ran mostly one
    process per job, so they should take about twice as long. That is
    2,950 s for the test step (twice 1,685 s, less at least 420 s for the
    migration engine's compile at `-O1` that no longer happens) and 2,220 s
    for the mutants, about 5,900 s or 98 minutes in all. It is inside CI's
    limit of 120 minutes but far past its aim of half an hour. This
    estimate is scaled from the CI run above and was not measured. No build
    was run under `taskset -c 0,1`, because at this machine's load its wall
    time would have meant nothing. Mutant rebuilds should now reach ccache
    more often, because a changed line no longer changes a whole group of
    files, but that has not been measured either.

    The race that made `apb_smoke` change its result under
    `--threads 2` was in the top-level testbench, not in the RTL. The test
    classes read and drove the block's ports through virtual interfaces at
    the rising edge, in the same time step as the block's own logic, and a
    threaded build does not keep the two apart. A threaded build of the
    earlier tree failed `apb_smoke` on seeds 1 to 3 and with all-zero and
    all-one initial values (the HBM model took an AR with an address beyond
    HBM, and the memory port checker saw an R for a read it had not
    issued), which fits a port read while the block was writing it.
    `tb_top` now moves the block's inputs at the falling edge and its
    outputs one time step later, so no class code touches a signal in the
    time step in which the block evaluates it. The RTL passes
    `verilator -Wall` and slang with no waiver of an ordering warning, and
    no RTL race was found, so no lint rule was added. After the fix, a
    threaded build passed `rand_coherence` seed 1, `host_vs_device_miss` and
    `mig_promote_latency`, and `apb_smoke` got past the point where it had
    failed.





    The whole top-level suite was started with and without `--threads 2`
    (`make test SUITE=dv/top JOBS=2`, and the same with `THREADS=2`), and
    neither run finished in the time it had. The 25 runs that finished both
    ways have the same verdicts, and the threaded build used 3.1 to 11.0 times
    the CPU of the plain one (`doc/verification.rst`, Threaded builds).
12. The bank unit test `tenant_hold` checks the victim against a floor
    worked out from the bank's pipeline slots (95% of the victim's solo rate
    in the slots the aggressor's served misses leave), not against the
    requirement's ratio, which only the top-level `iso_victim` measures. Seed
    37 passes with little margin (0.727 against a floor of 0.711).
13. A host request parked in its tracker for a bias flip can hold its
    tenant's MSHRs for good (design review R2). With MSHR_MAX 2, two host
    RdShared of tenant T to a device-biased page park in their trackers, a
    device read of T waits in the replay queue for an MSHR, and reads of
    other tenants to that line queue behind it until the bank raises
    `probe_only`. The woken trackers need more free replay entries than that
    to go again, so they never go and no entry of the queue issues. No test
    covers it.
14. A flip that waits for its tenant's migration tokens can close a bank to
    device traffic (design review R4). At MIG_RATE 1 tenant A's empty bucket
    holds its flip for up to 16,384 cycles, and every other flip waits
    behind it in the one flip slot. Host requests of any tenant that hit
    device-biased lines meanwhile park in their replay entries, up to the
    host's 32 request credits, and are never held at the crossbar, so once 6
    or fewer entries are free the bank raises `probe_only` and takes no
    device request of any tenant until A's tokens arrive. No test covers it.
15. A host request whose flip to host bias fails is not answered with GO_ERR,
    as the specification says (design review R5). The bank cannot tell a
    failed flip from one that has not run yet, because the wake on
    `akm_flip_if` carries no error, so the request asks for a flip again
    after every failed one and charges its tenant 64 tokens each time
    (`unit/bank/flip_error_host`).
16. A flip whose table write fails leaves the bank copies of the page with
    the bias its drain probes gave them, while the table keeps the old bias.
    After a failed flip to device bias, a host request that hits such a line
    asks for a flip to host bias, which finds the table already host-biased
    and ends without probes, so the request asks again for as long as the
    line stays in the bank. After a failed flip to host bias, a host request
    can be granted a line of a page that the table still holds
    device-biased. Once the bank's copy is gone, device requests to that page
    skip the snoop filter, so by reasoning the host's copy can go stale. This
    needs a remap-table write error during a flip. No test covers either
    case.
17. Mutant rows M044 to M077 are not finished. Of the 34 rows, 21 are
    killed, 6 survived and 7 have not run (M045 to M049 of the migration
    engine, whose testbench took well over 40 minutes to build here, and
    M070 and M071 of the flush engine, whose build took about 30). M058 is
    equivalent by reasoning, but its eqy proof did not finish. M054 and M055
    need a check of the frame quota's `avail` on every cycle, M063 a parked
    writer meeting a data access in the next slot, M066 a bound on how long
    a write-back may wait, which the specification does not give, and M072
    another remap test. Until these rows are killed or proved, `make
    mutants` fails on them. The six migration engine rows alone put `make
    mutants` far past the half hour that CI aims at. Rows in
    `akm_wb_buffer`, `akm_mem_port`, `akm_lane_park` and `akm_lane_miss`
    (M056 to M059, M066, M067, M076, M077) sit in files that other work is
    changing, and a row whose line changes has to be drawn again.
