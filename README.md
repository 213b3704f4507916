# Akimiski-TMC

Akimiski-TMC is a 4 MiB, 16-way, four-bank coherent device-memory cache for an
AI inference card. It is the home agent for a 256 GiB flat range of device
memory that both the host and the accelerator read and write. Four 512-bit AXI4
accelerator ports and a two-port credited host link feed four cache banks, and
below the banks every 4 KiB page lives either at its DDR5 home or in an HBM
frame. The block is written in SystemVerilog for ASAP7 at 480 MHz on one clock.

```
 s_axi[0..3] -> ingress x4 -+                                      +-> hbm_axi[0..3]
                            +-> request -> bank x4 -> lane x4 -> memory
 hl[0..1] <-> host agent ---+   crossbar    |   ^       |        ports
                   ^                        |   |       v          +-> ddr_axi[0..1]
                   +--- grants, snoops -----+   |   remap cache
                                                |   and walker
 apb <-> control ------- probes, config --------+
```

## Features

- Four AXI4 slave ports with 512-bit data, every burst type and size, tenant
  from `AxUSER`, per-ID ordering of `R` and `B` through a reorder buffer of
  four per-bank arrays, DECERR past 256 GiB.
- A request crossbar with a queue for every (port, bank) pair and round-robin
  arbitration per bank over the four ports, the host agent and the probe
  source.
- Four 1 MiB, 16-way banks with a six-stage tag and data pipeline, MESI state,
  a dirty bit and the allocating tenant per line, per-tenant way masks with
  pseudo-LRU, 128 MSHRs per bank with per-tenant minimums and limits, a
  32-entry write-back buffer, and a replay queue that keeps per-line order.
- A 16K-entry, 16-way snoop-filter slice beside each bank (64K entries in
  all), with back-invalidation on eviction.
- A two-port host link agent with credits on every channel, separate room for
  snoop answers and GoAck, and unexpected-message detection.
- Four bank lanes with 16-entry translation buffers, a shared 4,096-entry 8-way
  remap cache in four sub-banks and a merging table walker.
- Four HBM and two DDR5 AXI4 master ports with unique IDs, out-of-order
  return and per-source queues.
- An APB register file with per-tenant way masks, MSHR limits and hit and miss
  counters, a 16-entry fault queue with an interrupt, and range flush and
  invalidate.

The hotness tracker, the migration engine, the frame allocator, bias flips and
the ingress token buckets are specified in `doc/interface.rst` but not built
yet (see the known issues).

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/akm.f` design, `rtl/akm_chk.f` bound checkers) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), the mutant table and the known-issues list of tests |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, protocol models, verification plan |
| `model/` | Murphi models of the host-link protocol and the bank pipeline |
| `syn/` | layout configuration and constraints for the OpenROAD flow on ASAP7 |
| `sw/` | register header for software |
| `scripts/` | short scripts behind the make targets |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`
and `make mutants` and fails if any of them fails. `.ci/run` installs what is
missing and calls it. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, and Python 3.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the reduced build |
| `make test` | every unit and top-level test on its fixed seeds; `SUITE=dv/unit/bank` or `TESTS=name` to narrow |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make model` | the two Murphi models with rumur (outside CI) |
| `make mutants` | the drawn mutants of the units listed in `dv/mutants/enabled_units.txt`, each on a copy against its test |
| `make formal` | SymbiYosys proofs at small sizes (outside CI) |
| `make coverage` | line and branch coverage of the RTL over every test (outside CI) |
| `make pnr PNR_UNITS="..."` | unit layout at the reduced size (outside CI) |
| `make synth` | synthesis and timing of the full-size design (outside CI) |

`make formal`, `make coverage`, `make model`, `make pnr` and `make synth` are
not part of `make ci` yet, because not every unit of the block exists.

## Measured results

Every figure below was measured in simulation or by the named tool in this
repository, by the make target named beside it. Targets of the requirements
that need units not built yet are listed as not measured.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| top-level tests, random host and device coherence traffic and directed crossings | all pass | 22 of 23 pass; `apb_tiering` fails (known issue 2) | `make test SUITE=dv/top` |
| unit and top-level tests | all pass | 169 passed, 0 failed, 1 listed known issue | `make test` |
| all-hit uniform random reads, four ports, 20,000 cycles | at least 3.6 lines per cycle | 3.656 lines per cycle | `make test SUITE=dv/top TESTS=throughput` |
| crossbar and reorder buffers alone, bank models answering in 4 cycles | (supports the line above) | 3.863 lines per cycle | `make test SUITE=dv/unit/ingress TESTS=xbar_throughput` |
| remap cache hit rate, second pass over 2,048 pages | at least 90% | 98.05% (seed 1), 98.63% (seed 2) | `make test SUITE=dv/unit/remap TESTS=hit_rate` |
| message model, rumur | under five minutes | 558,964 states, 22 s, no error, liveness proved | `make model` |
| bank pipeline model, rumur | under five minutes | 11,237,216 states, 225 s, no error | `make model` |
| SymbiYosys proofs | every proof passes | 7 of 7 tasks pass (five full proofs, two bounded at depth 12) | `make formal` |
| isolation of a victim tenant | 95% of solo hit rate, miss latency within 15% | not measured | needs the ingress token buckets |
| promotion latency | within 1,500 cycles | not measured | needs the migration engine |
| migration bandwidth per tenant | within 5% of its budget | not measured | needs the migration engine |

The model figures come from `doc/protocol_models.rst`, the proofs from
`doc/formal.rst`, the coverage run from `doc/coverage.rst` and the layout runs
from `doc/layout.rst`.

## Known issues

Features not built yet, failing tests and unmet checks, one line each with
its reason.

1. The hotness tracker, the migration engine (promotion, demotion, copied
   bitmaps, commit), the frame allocator, bias flips and the per-tenant
   ingress and migration token buckets are not built. The lanes' hotness and
   accessed-bit reports end unused at the top, and the in-flight page lookup
   always misses.
2. The tiering registers of the register map are not implemented: the global
   ones (0x080 to 0x0B4) answer PSLVERR and the per-tenant ones read zero, so
   `top/apb_tiering` fails (listed in `dv/known_issues.txt`).
3. A host request to a device-biased page is served as if the page were
   host-biased, without the bias flip that the specification requires, and
   `HOST_BIAS` is never raised.
4. Isolation gap in the bank: requests that wait for an MSHR (tenant at its
   limit or shared pool empty) occupy replay entries, so one tenant with more
   than about 32 such requests to one bank holds the bank's input for every
   tenant until its own fills return. No test covers it. The fix needs a
   per-tenant hold signal from the bank to the crossbar.
5. The bank's mutants are not in `make mutants` yet: M003 and M022 survive
   every bank test (no test catches a changed round-robin pointer for
   write-back error reports, or a miscount of requests in flight against the
   replay reserve for probes). M001 and M013 are waived as equivalent in
   `dv/mutants/waived.txt`.
6. `make coverage` has not passed end to end. Its one run, on an earlier tree,
   measured 99.4% of lines and 97.5% of branches, but 14 top-level runs that
   failed at the time left no data and three test-plan cover points were not
   reached (`doc/coverage.rst`). Verilator puts no coverage point on package
   functions or on `akm_top`, so those are not measured.
7. Layout and timing (`doc/layout.rst`): no unit layout has finished. The
   control unit's layout stopped in detailed routing. After synthesis at the
   reduced size (`make pnr PNR_TARGET=synth`), `akm_bank` misses setup at the
   slow corner by 1,182 ps (a 68-cell path from the S1 register through the
   MSHR file twice in one cycle), `akm_mem_ports` is refused by the flow
   because its 4,192-bit response register array is inferred as a memory, and
   `akm_remap` and `akm_req_xbar` have cell counts only. `akm_ctrl`,
   `akm_ingress`, `akm_lane` and `akm_host_agent` meet setup after synthesis.
   The full-size `make synth` has not finished, and the gate-level checks (a
   top-level test on the netlist, reset from X in Icarus) have not been run.
8. The SymbiYosys proof of the copied-bitmap and commit logic is not written,
   because the migration engine does not exist. The host credit proof is
   bounded at depth 12 for its per-entry checks, the write-tracking proof is
   bounded at depth 12 with two IDs, and the memory ID proof covers 4 IDs.
9. Device partial-line writes take two bank pipeline slots, because the data
   RAM has no byte mask and the write is a read followed by a write. Full-line
   writes and reads take one.
10. The host agent keeps its own 4-entry fault queue, which drops its newest
    fault when full without setting FAULT_OVERFLOW.
11. The lanes do not handle the migration engine's `write_both` and
    `write_wait` answers yet, send one remap table write at a time, and log
    walk faults with tenant 0.
12. `make ci` takes longer than the ten minutes it aims at: one `.ci/run` on
    this machine took about 30 minutes (tests about 11, elab about 8, mutants
    about 9, read from the times the steps were seen to start),
    mostly in the top-level build, the whole-design `make elab` and the
    rebuilds for each mutant. Simulating with `--threads 2` changed the result of `apb_smoke`,
    so all builds are single-threaded until that race is understood.
13. Design-review findings 4 to 8 and 11 to 16, and cases b to e of the second
    review, concern units that are not built. Their rules are in the
    specification and their tests are named in `doc/design_review.rst`.
14. `make mutants` is far past the half hour that CI aims at once the
    migration engine's rows run. Every mutant rebuilds its suite, and the
    engine's testbench takes about 17 minutes to build here, so its baseline
    and four rows took 49 minutes with two workers. The other enabled units
    took 38 minutes with one worker (20 rows, all killed).
