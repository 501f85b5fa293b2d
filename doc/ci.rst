Continuous integration
======================

CI runs ``.ci/run``, which checks that every tool is present, installs the
Debian packages it lacks and then runs one make command:

.. code-block:: none

   make lint elab test quality coverage formal formal-sim mutants

Verilator, slang, Yosys with ``read_slang``, SymbiYosys, eqy, bitwuzla and
``verible-verilog-format`` are not packaged by Debian in the versions we use,
so the script stops with an error naming the tool when one is missing. ccache
is installed from Debian.

Builds
------

We build each design once per set of flags and let the targets share the
results.

- ``make lint`` runs Verilator and slang on every build in ``rtl/*.f`` and
  checks that every file under ``rtl`` is unchanged by
  ``verible-verilog-format`` with its default style. The lint tops run with
  ``-k``, so a format difference does not hide a lint error.
- ``make test`` builds every unit test and the top-level harness once, with
  assertions, the bound checkers, line and user coverage and the cover-point
  modules. The top level is verilated and compiled while the unit tests build
  and run.
- ``make coverage`` depends on ``make test`` and only merges and checks the
  data those runs wrote. When both targets are named on one command line, as
  in CI, the tests run once.
- ``make quality`` builds its own 256-set harness, because the set count is a
  build parameter.
- ``make formal-sim`` and ``make mutants`` build without coverage.
- ``make mutants`` builds each mutant only into the test named in its row. A
  unit mutant builds one unit testbench, and a top-level mutant builds the
  harness once for its case.

Verilator is run with ``--output-split-cfuncs 2000`` for the unit tests and
the top level. Without it the data array's bank writes form one ordered
function of about 40,000 lines, which GCC compiled for over ten minutes at
``-O2`` and which held up every top-level build. The top level is compiled at
``-O1``, with ``-O0`` for code that runs once. An ``-O`` flag in ``CFLAGS``
must be avoided, because it overrides the level of every file class.

The top-level harness without coverage, compiled one file at a time with the
CPU time of each compile added up:

.. list-table::
   :header-rows: 1

   * - Build
     - C++ CPU time
     - Longest file
   * - unsplit, ``-O2`` (before)
     - not measured
     - over 13 minutes (seen on a build of the main branch)
   * - split at 2,000 statements, ``-O2`` everywhere
     - 395 s
     - 37 s
   * - split at 2,000 statements, ``-O1``, ``-O0`` for code that runs once
     - 201 s
     - 19 s

Verilating the harness took another 47 s of CPU time. The 44 top-level cases
took 203 s of CPU time from the ``-O2`` build, and 22 of them took 21% longer
from the ``-O1`` build (124 s against 102 s), so the lower level saves about
150 s per build of the top level and its cases. These figures come from a
build by hand with the flags of ``dv/top/top.mk``, not from a make target.

When ccache is on the path, the Makefile sets ``OBJCACHE=ccache`` for every
Verilator build, with the cache in ``build/ccache``. The Verilator runtime is
then compiled once per set of flags instead of once per test. GCC's
precompiled headers differ from build to build, so a file compiled with one
never hits the cache in another build. The mutant runner therefore builds
without them, and the generated files that a mutant leaves unchanged come from
the cache. A mutant that changes the model's header (a width, for example)
still recompiles every file.

Run time
--------

A full ``.ci/run`` on a fresh clone with an empty ``HOME`` and ``CI=true``, on
this 8-core machine with ``JOBS`` at its default of 8, took 37 minutes 38
seconds of wall time and 156 minutes of CPU time (148 user, 8 system). It
passed every target. The machine was not idle: a full-size synthesis took one
core throughout, ``make quality-full`` with ``JOBS=3`` ran during the first 23
minutes, and a unit layout used two cores. The targets, from the run's output:

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Wall time
   * - ``make lint``, ``make elab``, ``make test``
     - 89 passed, 0 failed, ``top/ecc_sampler`` failed as a listed known issue
     - about 14 minutes together
   * - ``make quality``, ``make coverage``
     - every target met, 98.9% of line and 99.6% of branch points, 89 of 89
       cover points
     - about 5 minutes together
   * - ``make formal``
     - 15 proofs passed
     - about 6 minutes (longest proof 315 s)
   * - ``make formal-sim``
     - 9 tests passed
     - about 1 minute
   * - ``make mutants``
     - 27 killed, 2 proved equivalent, 1 waived
     - 706 s

CI has not been run on 2 cores. Its CPU time halved gives 78 minutes, which is
a lower bound for a 2-core machine, not a measurement. The largest single
steps (the top-level harness build and the longest proof) each take well under
ten minutes of CPU, so we expect a 2-core run to take between 80 and 100
minutes, inside the two-hour limit but without a wide margin.

An earlier round of measurements, target by target on the host while seven
other builds and a layout kept it loaded (load average 11 to 50), is kept
below for comparison.


The figures below were taken with ``JOBS`` at its default of 8, on the shared
8-core host while other work kept it loaded. ``make elab`` ran beside
``make test``. The
load average is the one-minute figure at the start and at the end. CPU time is
the user and system time of the target and every process it started. The
2-core column is CPU time divided by two, an estimate and not a measurement,
because the host was too loaded for a run pinned to two cores to mean
anything.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - CPU time
     - Load average
     - 2 cores (estimate)
   * - ``make lint``
     - 631 s
     - 106 s
     - 34 to 40
     - 1 minute
   * - ``make elab``
     - 284 s
     - 214 s
     - 50 to 45
     - 2 minutes
   * - ``make test``
     - 2,897 s
     - 3,076 s
     - 48 to 11
     - 26 minutes
   * - ``make coverage``, after ``make test``
     - 2.4 s
     - 2.4 s
     - 11
     - under 1 minute

``make lint`` failed, as it must until ``rtl/sfl_slice.sv`` and
``rtl/sfl_pkg.sv`` are formatted, and still linted every top.

``make test`` ran with a cold compiler cache. It built the top-level harness
with coverage in 1,416 s of wall time (Verilator reported 60 s of CPU time for
verilating it), and the data array testbench was the last unit test to finish.
Five top-level cases (``maint_clean_inval``, ``perf_hit_throughput``,
``perf_stream_miss``, ``perf_stream_dirty``, ``perf_way_disable``) hit the
300 s wall-clock limit while eight cases ran beside eight unit builds on the
loaded host, and the run ended with 64 passed and 6 failed (the five and the
top-level make result). ``perf_stream_miss``, run again alone from the same
binary, passed in 26 s of CPU time with the same figure as before (30.26 bytes
per cycle). The report of ``make coverage`` on that run counted 63 runs and
gave 98.9% of line points, 99.6% of branch points and 89 of 89 cover points.

- ``make mutants`` with two rows (M19 and M27, ``JOBS=4``) took 674 s of wall
  time and 178 s of CPU time at a load average near 45. A full run was
  stopped after its baselines, so there is no figure for the 30 rows.
- ``make quality``, ``make formal`` and ``make formal-sim`` were not run
  again, because this work does not change them.
