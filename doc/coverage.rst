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

The run of this tree did not finish. ``make test COVERAGE=1 JOBS=2
TEST_TIMEOUT=3600 BUILD_TIMEOUT=3600`` was started on commit ``e1c0236``
(``rtl`` and ``dv`` are unchanged since) on a machine with a load average
near 20 on eight cores. Building the 16 suites took most of the time (905 s
for the top-level testbench alone), and by 03:06 only 35 of the
345 runs had finished, all of them top-level runs and each with
``TEST PASSED`` and no error line. The unit suites had not started their
runs, and the migration engine testbench was still being built, so ``make
coverage REPORT_ONLY=1`` could not be run. The figures
below were made from the data files of the finished runs with the counting
of ``scripts/coverage.py`` and its exclusions. They are a lower bound for
the whole run, not a result of ``make coverage``, and the coverage step of
``make ci`` has never passed.

.. list-table:: Coverage per unit over the finished runs
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - bank
     - 96.6% (1364/1412)
     - 93.2% (384/412)
   * - ctrl
     - 94.4% (391/414)
     - 92.8% (78/84)
   * - frame
     - 98.8% (743/752)
     - 95.9% (236/246)
   * - host
     - 99.1% (364/367)
     - 99.2% (125/126)
   * - hot
     - 99.2% (397/400)
     - 99.0% (103/104)
   * - ingress
     - 98.8% (356/360)
     - 96.5% (141/146)
   * - lane
     - 99.3% (619/623)
     - 98.0% (245/250)
   * - lib
     - 100.0% (83/83)
     - 100.0% (42/42)
   * - mem
     - 100.0% (115/115)
     - 100.0% (48/48)
   * - mig
     - 96.7% (756/781)
     - 94.8% (237/250)
   * - xbar
     - 100.0% (60/60)
     - 100.0% (18/18)
   * - total
     - 97.7% (5248/5367)
     - 96.0% (1657/1726)

Every figure comes from the top-level runs alone, and both totals are
already above the target. The lowest units are the control unit (94.4% of
lines and 92.8% of branches) and the bank (93.2% of branches). Their unit
tests will add to these.

Cover points
------------

Every cover point of the test plan was reached in the finished runs. These
cover properties were not, and they may be reached by the unit tests of the
hotness tracker, which had not run.

* cover properties: ``rtl/hot/akm_hot_chk.sv:102 cover_queue_full``,
  ``rtl/hot/akm_hot_sub_chk.sv:48 cover_drop_backlog``,
  ``rtl/hot/akm_hot_sub_chk.sv:90 cover_alloc_refused``

An earlier run, on commit ``f85bfdf`` before the tiering units ran at the
top level, merged 142 of 156 runs (14 top-level tests hung and wrote no data)
and gave 99.4% of lines and 97.5% of branches over the units it built, with
three test plan cover points never reached.
