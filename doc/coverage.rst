Code coverage
#############

``make coverage`` builds every test suite (each folder under ``dv`` with a
``tb.f`` and a ``tests.txt``) with Verilator line, branch and user coverage,
runs every test of ``tests.txt`` with its own seed, and merges the data of all
runs. The figures count each source location once. A point is covered when
any instance of its module in any testbench reached it, so the unit tests and
the top-level tests add up. Only files under ``rtl`` are counted, and the
target is 90% of lines and 90% of branches.

In CI the two halves run as separate steps so that the tests are built and
run only once. ``make test COVERAGE=1`` builds every suite with coverage
into ``build/cov`` and runs every test there, with the verdicts and the
20-minute test time-out of a plain ``make test``. Its builds get one hour
instead of half an hour, because gcc is much slower on the instrumented
migration engine testbench. ``make coverage REPORT_ONLY=1`` then merges and
reports on the data of exactly the runs listed in that step's log. A plain
``make coverage`` does both in one go, with one-hour time-outs.

How the figures are counted
===========================

Verilator 5.052 places the points, and ``verilator_coverage`` merges them,
exports them and annotates the sources. We only sum its results per file.

.. list-table::
   :header-rows: 1

   * - Figure
     - What is counted
   * - lines
     - source lines that carry a line or branch point, covered when one of
       those points was reached (the DA records of
       ``verilator_coverage --write-info``)
   * - branches
     - Verilator branch points, which are both arms of every ``if`` and of
       every ``?:`` (``case`` items are line points)
   * - cover points
     - the ``cover <name> <count>`` lines that the top-level testbench prints,
       and every ``cover property`` in the design and testbenches
       (``--coverage-user``)

Note that Verilator puts no point on a continuous ``assign`` without a
condition, on a module instance, or inside a function of a package. So
``rtl/top/akm_top.sv`` and the packages (``akm_pkg``, ``akm_bank_pkg``,
``akm_lane_pkg``) appear in neither figure, and the hash and field functions
are exercised by every test but never measured. Toggle and expression
coverage are not collected.

In a coverage run a failing assertion does not stop the simulation, so the
run still writes its data. The test still fails on its first error line, and
the script lists every failed test whose data it merged. A run that ends in
``$fatal`` (the testbench watchdog does) or that is killed writes no data,
and the script then fails.

The script prints one line per file, one line per unit (folder under
``rtl``), every cover point with its count, and finally
``coverage: lines X%, branches Y% (target 90%)``. It exits non-zero when a
figure is below 90%, when a cover point of the test plan or a cover property
was never reached, when a suite did not build, when a run left no data, and
when an exclusion matches nothing. The build folder (``build/cov``) keeps
``report.txt``, ``misses.txt`` (every missed line and branch with its source
text), the merged data and the annotated sources of every file with a miss.
``--report-only`` reports again on the data of the last run.

Exclusions
==========

``dv/coverage_exclusions.txt`` holds one rule per line: a file pattern, the
lines it covers (``*``, a line, a range or a ``/regex/`` matched against the
source line of the point) and the reason. Exclusions are only for code that
is not built into the design or that cannot be reached by design, never to
reach the target.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ``rtl/*_chk.sv``, whole files
     - bound checker modules, which hold assertions and the bookkeeping they
       need and are not built into the design
   * - ``rtl/lib/macros/*.sv``, whole files
     - simulation models of the ASAP7 fakeram and fakeregfile macros, which
       are hard macros in layout and never synthesized

No line of the design itself is excluded.

Results
=======

The figures below come from the two steps of ``make coverage``, run one
after the other on a copy of the working tree at commit ``f85bfdf`` with
uncommitted changes under ``rtl`` and ``dv``. The first step was
``scripts/run_tests.py --coverage`` with two jobs and one-hour time-outs,
and the second was ``scripts/coverage.py --report-only`` on its data. The
run had 156 tests, of which 103 passed and 53 failed. The data of 142 runs
was merged. The other 14 runs are top-level tests that hung until the
watchdog stopped them with ``$fatal``, so they wrote no data (``dev_bias``,
``flush_under_traffic``, ``host_rdown_dirty``, ``host_vs_device_miss``,
``host_wrline_partial``, ``rand_coherence`` seeds 3 and 4,
``reset_mid_traffic`` seeds 1 and 2, ``same_id_goack``, ``sf_evict_cross``,
``snoop_clean_evict``, ``snoop_dirty_evict`` and ``snoop_rdown_shared``).
The figures therefore leave out whatever only those tests reach, and the
report step exited non-zero.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - bank
     - 98.7% (1120/1134)
     - 93.9% (327/348)
   * - ctrl
     - 100% (264/264)
     - 100% (72/72)
   * - host
     - 100% (367/367)
     - 100% (132/132)
   * - ingress
     - 100% (239/239)
     - 100% (100/100)
   * - lane
     - 100% (513/513)
     - 99.0% (198/200)
   * - lib
     - 100% (56/56)
     - 100% (34/34)
   * - mem
     - 100% (108/108)
     - 100% (44/44)
   * - xbar
     - 100% (10/10)
     - 100% (6/6)
   * - total
     - 99.4% (2677/2691)
     - 97.5% (913/936)

Every unit is above the target. Two files of the bank are below it in
branches, ``akm_bank_decide.sv`` at 86.5% (90/104) and
``akm_bank_lookup.sv`` at 87.5% (7/8). The biggest uncovered areas and the
tests that would reach them are listed below.

.. list-table:: Uncovered areas of the bank
   :header-rows: 1

   * - Area
     - Test that would reach it
   * - the claim index taken from a write-back buffer hit (the
       ``wbb_hit ? wbb_idx : wbb_free_idx`` selects of the way probe, host
       RdOwn, filter eviction and DirtyEvict paths, six arms)
     - a bank test that flushes, evicts or hands a dirty line to the host
       while an earlier write-back of the same line still waits for its B
       (long memory latency)
   * - a way probe of a dirty line that meets a port conflict
     - ``flush_under_traffic`` at the top level, which hung in this run
   * - a host RdShared or RdOwn that waits because its tenant is at its
       MSHR limit
     - the bank's ``mshr_exhaust`` with host requests of the full tenant
   * - a snoop response with dirty data for a tracker that has no
       write-back buffer slot, and a CleanEvict that meets a filter entry it
       does not own, both logged as ``FLT_HOST_UNEXPECTED``
     - a bank or top-level test whose host answers a snoop dirty or evicts a
       line out of turn
   * - the default item of the host and device op decode
     - way probes take the branch before it, so it may be unreachable, which
       was not settled for this run
   * - a tenant with an all-zero way mask, which may use every way
       (``akm_bank_lookup.sv``)
     - a bank test that writes a zero way mask for one tenant

The lane misses the two arms that route an access to a migration
destination, which only the migration engine can raise.

Cover points
------------

.. list-table:: Cover points reached in the same run
   :header-rows: 1

   * - Cover point
     - Count
   * - ``dev_read_fixed``, ``dev_read_incr``, ``dev_read_wrap``
     - 1018, 93055, 1003
   * - ``dev_write_fixed``, ``dev_write_incr``, ``dev_write_wrap``
     - 1058, 2160, 1096
   * - ``host_HREQ_RDSHARED``, ``RDOWN``, ``WRLINE``, ``DIRTYEVICT``,
       ``CLEANEVICT``
     - 325, 463, 405, 154, 210
   * - ``host_store``, ``host_silent_drop``, ``host_request_withdrawn``
     - 229, 205, 0
   * - ``snoop_inv``, ``snoop_data``, ``snoop_dirty_answer``
     - 176, 8, 6
   * - ``cross_snoop_dirty_evict``, ``cross_snoop_clean_evict``,
       ``cross_snoop_rdown_from_s``, ``cross_snoop_read_pending``,
       ``cross_snoop_wrline``
     - 0, 1, 0, 2, 160
   * - ``dev_read_slverr``, ``dev_write_slverr``, ``host_go_err``
     - 2, 1, 1
   * - ``cover_install_evict`` (``akm_remap_sub_chk``)
     - 12193

Three cover points of the test plan were not reached. The crossings
``cross_snoop_dirty_evict`` and ``cross_snoop_rdown_from_s`` are required by
``snoop_dirty_evict``, ``sf_evict_cross`` and ``snoop_rdown_shared``, which
hung in this run. ``host_request_withdrawn`` needs a host request that still
waits for a credit when a snoop takes its line, and no test aims at it. The
script reads the names from
the cover point table of the verification plan and expands ``host_HREQ_*``
over the host request opcodes of ``akm_pkg``.
