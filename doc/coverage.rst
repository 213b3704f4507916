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

The figures below come from the test and coverage steps of one ``.ci/run``
(``make test COVERAGE=1`` with four jobs, then ``make coverage
REPORT_ONLY=1``), with an empty HOME on a fresh clone of commit ``0ecd962``.
All 466 runs wrote their data. 461 passed, and the five runs listed in
``dv/known_issues.txt`` failed as listed, with their coverage included. The
step passed, with 99.9% of lines and 99.3% of branches against the target of
90%.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - bank
     - 99.9% (1730/1731)
     - 98.0% (459/468)
   * - ctrl
     - 100% (473/473)
     - 100% (108/108)
   * - frame
     - 100% (845/845)
     - 100% (276/276)
   * - host
     - 100% (379/379)
     - 100% (132/132)
   * - hot
     - 99.5% (429/431)
     - 99.0% (105/106)
   * - ingress
     - 100% (365/365)
     - 99.3% (145/146)
   * - lane
     - 100% (743/743)
     - 100% (278/278)
   * - lib
     - 100% (86/86)
     - 100% (44/44)
   * - mem
     - 100% (188/188)
     - 100% (56/56)
   * - mig
     - 99.8% (873/874)
     - 99.6% (291/292)
   * - top
     - 100% (12/12)
     - 100% (4/4)
   * - xbar
     - 100% (60/60)
     - 100% (18/18)

Cover points
------------

Every cover point of the test plan and every cover property was reached in
the same run. The rarest were ``mig_quota_hand_demotion``,
``mig_copy_start_with_wb_held``, the ``mig_abort_*`` points and
``mig_reset_in_demotion`` (once each). The hotness tracker's cover
properties ``cover_queue_full``, ``cover_drop_backlog`` and
``cover_alloc_refused``, which the top-level runs alone do not reach, were
reached 100, 69 and 113,036 times.

An earlier run, on commit ``f85bfdf`` before the tiering units ran at the
top level, merged 142 of 156 runs (14 top-level tests hung and wrote no data)
and gave 99.4% of lines and 97.5% of branches over the units it built, with
three test plan cover points never reached.
