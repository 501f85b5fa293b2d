Continuous integration
======================

CI runs ``.ci/run``, which checks that every tool is present, installs the
Debian packages it lacks and then runs one make command, with ``JOBS`` set to
the number of cores unless it is given:

.. code-block:: none

   make -j$JOBS -k --output-sync=target mutants test coverage formal quality formal-sim lint elab

Verilator, slang, Yosys with ``read_slang``, SymbiYosys with
``yosys-smtbmc``, eqy, bitwuzla and ``verible-verilog-format`` are not
packaged by Debian in the versions we use, so the script stops with an error
naming the tool when one is missing. ccache is installed from Debian.

Jobs
----

The eight targets run side by side under one job limit. The top-level make
owns a jobserver with ``JOBS`` slots, and every job below it takes a slot
before it runs:

- The sub-makes of each target are started without ``-j`` when the parent
  runs under ``-j``, so they join the parent's jobserver. Run on its own, a
  target still starts its sub-make with ``-jJOBS``.
- Verilator always passes its own ``-j`` to the make it runs for the C++
  build. ``dv/jobserver_make.sh`` is given to Verilator as ``MAKE`` and drops
  that ``-j`` under a jobserver, so the compiles of a build share the limit.
- SymbiYosys joins the jobserver by itself.
- ``dv/mutants/run_mutants.py`` takes a token from the jobserver for every
  baseline and mutant it builds and runs, and returns it afterwards. Without a
  jobserver it runs ``JOBS / 2`` of them at once, as before. eqy is started
  without ``-j`` under a jobserver, so the make it runs joins the same limit.
  A build, run or proof of the runner is started under ``timeout``, which
  stops its whole process group at the time-out, so none of its compiles or
  solvers goes on outside the limit. A test run ended by SIGKILL, which a
  test never sends itself, counts as an error and not as a kill, because the
  machine sends it when memory runs out. Because make runs the runner's recipe
  even under ``make -n`` (it is marked as a sub-make to reach the jobserver),
  the runner does nothing under ``-n``, ``-q`` or ``-t``.

The targets are named longest chain first, because make starts them in that
order: ``make mutants`` and ``make test`` take the first two slots, and the
short ``make lint`` and ``make elab`` come last. Within the targets, the
slowest jobs start first: the data array, tag pipeline and MSHR unit
tests (``UNIT_FIRST``, also used for the mutant baselines), the soak,
performance and maintenance cases of the top level (``TOP_FIRST``) and the
six longest proofs (``FORMAL_FIRST``). These lists only order the work. A
name missing from them still runs.

The mutant runner keeps its own queue, taken longest chain first. A row whose
baseline has passed goes ahead of any baseline still waiting, and a row with
an equivalence proof goes ahead of the other rows, because its eqy run is the
longest single job of the target. A worker takes a job slot before it takes a
job from the queue. Until the run at ``2537699`` it took the job first, so a
job that waited for a slot from another target kept its place while the jobs
behind it ran on the runner's own slot. In that 2-core run the ``regs``
baseline, second in the queue and the head of the two eqy proofs, waited in
this way behind every other baseline and row. In the 2-core run at
``28940bc``, the first with the fix, the runner held one slot from the start
and ran its queue one job after another on it to minute 44. Its longest dip,
about 20 s at under a fifth of a core, came between the two eqy proofs.
The baselines start in this order: the top level, the tests with a row in
``equivalent.txt``, the ``UNIT_FIRST`` tests, then the tests with the most
rows. In the 8-core run at ``4871a15`` the two eqy proofs started 27 and 32
minutes in and ended the target at 44 minutes.

``-k`` lets every target finish and report after another one has failed, and
the run still fails. ``--output-sync=target`` keeps the lines of one job
together. ``make formal`` no longer removes the whole results folder, because
``make formal-sim`` writes its results into the same folder at the same time.

No seed, depth, time-out or pass rule changed. Because no more than ``JOBS``
jobs run at once, a wall-clock time-out sees about the same share of a core as
when the targets ran one after another.

Builds
------

We build each design once per set of flags and let the targets share the
results. Three points were asked of the builds to keep CI time down. We read
the Makefile, ``dv/top/top.mk``, ``dv/coverage/coverage.mk``,
``dv/quality/quality.mk``, ``dv/formal/formal.mk`` and
``dv/mutants/run_mutants.py`` to check each of them:

.. list-table::
   :header-rows: 1

   * - Point
     - State
     - How
   * - The coverage model is built once and every test runs on it.
     - done
     - ``make test`` builds each unit testbench and the top-level harness
       once, with coverage. Every top-level case depends on the one
       ``build/top/build.status`` and runs the one executable with
       ``--case``. ``make coverage`` builds nothing and only merges the data
       of those runs.
   * - Each mutant is built only into the test meant to kill it.
     - done
     - A row builds only the test named in its row: one unit testbench, or
       the top-level harness for a ``top/<case>`` row, which then runs that
       one case. The unchanged baseline of a test is built once for all its
       rows, and the top-level baseline once for all its cases.
   * - Builds are shared between targets where their flags match.
     - done where flags match, which is at the level of object files
     - No two targets build the same sources with the same flags (the list
       below), so there is no whole model to share. The compiler cache shares
       every object whose compile is the same: the Verilator runtime among
       the builds of one flag set, and the files a mutant leaves unchanged,
       from its baseline. In the 2-core run at ``28940bc`` it served 566 of
       1,310 compiles (43%).

Two savings would need the flags of two targets made equal, and we have not
made them. Building the mutant baselines and rows with coverage would let
``make test`` serve as the baseline and save 16 builds, one of them the top
level, but every row would build and run slower and ``make mutants`` would
wait for ``make test``. Binding the formal-sim checkers into the unit tests of
``make test`` would save the nine formal-sim builds, at the cost of running
every unit test with them. Neither has been tried.

- ``make lint`` runs Verilator and slang on every build in ``rtl/*.f`` and
  checks that every file under ``rtl`` is unchanged by
  ``verible-verilog-format`` with its default style. The lint tops run with
  ``-k``, so a format difference does not hide a lint error.
- ``make test`` builds every unit test and the top-level harness once, with
  assertions, the bound checkers, line and user coverage and the cover-point
  modules. The top level, the unit tests and the model self-test are
  prerequisites of one sub-make and share its jobs.
- ``make coverage`` depends on ``make test`` and only merges and checks the
  data those runs wrote. When both targets are named on one command line, as
  in CI, the tests run once and the report waits for them.
- ``make quality`` builds its own 256-set harness, because the set count is a
  build parameter.
- ``make formal-sim`` and ``make mutants`` build without coverage.
- ``make mutants`` builds each mutant only into the test named in its row. A
  unit mutant builds one unit testbench, and a top-level mutant builds the
  harness once for its case. ``make mutants MUTANT_ROWS=M19,M27`` runs only
  the rows named.

Verilator is run with ``--output-split-cfuncs 2000`` for the unit tests and
the top level. Without it the data array's bank writes form one ordered
function of about 40,000 lines, which GCC compiled for over ten minutes at
``-O2`` and which held up every top-level build. The top level is compiled at
``-O1``, with ``-O0`` for code that runs once.

Most unit and formal-sim tests run for a second or two, so their C++ is
compiled at ``-O0``, in ``make test``, ``make formal-sim`` and ``make
mutants`` alike. The tests named in ``SIM_OPTIMIZED`` run for five seconds or
more and stay at ``-O1``: the data array, ingress, MSHR and sampler unit tests
and five formal-sim tests. The Verilator runtime is compiled at ``-O1`` for
every test, so the compiler cache shares it. The mutant runner asks the
Makefile for each test's flags (``make print-sim-flags SIM_TEST=<test>``), so
a mutant is built exactly as its test is in ``make test``, without coverage.
Measured by hand with one compile job and no cache, on cores 0 to 3 at a load
average of 22 to 29:

.. list-table::
   :header-rows: 1

   * - Test
     - Build CPU at ``-O1``
     - Build CPU at ``-O0``
     - Run CPU at ``-O1``
     - Run CPU at ``-O0``
   * - ``regs/tb_sfl_regs``
     - 51 s
     - 43 s
     - 0.5 s
     - 3.2 s
   * - ``tag_pipe/tb_sfl_tag_pipe``
     - 73 s
     - 55 s
     - 1.8 s
     - 6.4 s

Of the ``tb_sfl_regs`` build, 17 s is the Verilator runtime, which the cache
holds after the first build, and 10 s the two precompiled headers. Compiling
only the code that runs once at ``-O0`` saved nothing measurable (72 s
against 73 s for ``tb_sfl_tag_pipe``). The mutant builds leave out the
precompiled headers so that the cache can hit, which cost 15 s more for
``tb_sfl_regs`` (66 s against 51 s). Verilator's makefile still compiled both
headers for such a build, because every object depends on them, although
nothing read them. ``dv/jobserver_make.sh`` now gives a build made without
them two empty stand-ins, newer than the header, so they are no longer
compiled. An ``-O`` flag in ``CFLAGS`` must be avoided, because it overrides
the level of every file class.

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

Disk
----

A CI run on the CI machine once failed with I/O errors when its build folder
reached about 15 GB, because every Verilator model kept its two precompiled
headers of about 85 MB each. The build folder is now kept small:

- Every Verilator build in CI runs its C++ build through
  ``dv/jobserver_make.sh``: the unit and formal-sim tests, the top level, the
  quality harness and every mutant baseline and row. Once the model is linked,
  or its build has failed, the script removes the precompiled headers, the
  objects and the archives. The generated sources, the logs and the executable
  stay. A later build in the same folder recompiles every object anyway,
  because each object depends on a precompiled header.
- The mutant runner cuts each baseline's folder to its logs once its tests
  have run, and each row's folders (the copies of the tree, the model and the
  eqy work folder) once the row has a verdict.
- A passed proof keeps its logs and loses its model. A failed one keeps
  everything, with its trace.
- The compiler cache lives in ``build/ccache``, limited to 1 GB.

``make gls-unit`` (outside CI) does not build through the script, so its model
keeps its headers.

``.ci/run`` measures the build folder every 30 s while make runs, writes the
samples to ``build/disk_samples.txt`` and prints the largest at the end.
In the 2-core run at ``28940bc`` (Run time) the build folder peaked at 1,229
MB, 51.6 minutes in, while the last two formal-sim tests compiled, and held
950 MB at the end. No precompiled header, object or archive was left in it.

.. list-table::
   :header-rows: 1

   * - Folder
     - At the end
   * - ``build/ccache``, the compiler cache
     - 464 MB
   * - ``build/unit``, generated sources and executables
     - 227 MB
   * - ``build/formal``, proof logs and formal-sim tests
     - 102 MB
   * - ``build/top``, the top-level harness
     - 80 MB
   * - ``build/quality``, the 256-set harness
     - 38 MB
   * - ``build/cov``, coverage data
     - 30 MB
   * - ``build/model``, the model self-test
     - 5 MB
   * - ``build/elab``, logs only
     - 4 MB
   * - ``build/mutants``, logs only
     - 3 MB

In the run at ``2537699``, before ``make elab`` removed each netlist once its
checks pass, ``build/elab`` held 242 MB at the end and the folder peaked at
1,470 MB. The compiler cache is held to 1 GB (``CCACHE_MAXSIZE``), so that a
build folder that CI keeps from run to run stays small.

Where the time went
-------------------

The last run before these changes (37 minutes 38 seconds on 8 cores, below)
ran the eight targets one after another, each with up to eight jobs. Each
target then waited for its slowest job while the other cores had nothing to
do. The span of each target comes from the times of the files it wrote in that
run's build folder:

.. list-table::
   :header-rows: 1

   * - Target
     - Span
     - Slowest job
   * - ``make lint``
     - 0.7 minutes
     - the slice
   * - ``make elab``
     - 1.7 minutes
     - the slice, alone for the last 66 s
   * - ``make test``
     - 12.2 minutes
     - the data array unit test, whose C++ build took 11 minutes. The top
       level was built in 3.6 minutes and its 64 cases were done 4.4 minutes
       later, more than 4 minutes before the data array test.
   * - ``make quality``, ``make coverage``
     - 3.8 minutes
     - the 256-set harness build, 2.7 minutes
   * - ``make formal``
     - 5.3 minutes
     - ``ingress__bmc``, 315 s of the span
   * - ``make formal-sim``
     - 2.1 minutes
     - ``tb_sfl_ingress_order``
   * - ``make mutants``
     - 11.8 minutes
     - the data array baseline, done 9 minutes after the start, then its two
       mutants

The data array unit test was on the critical path twice in that run, because
Verilator inlined every call of the bank access functions into the one
coroutine that held the stimulus, a single C++ function of 237,665 lines. Since
the testbench's bank access was changed, its largest generated file has 80,357
lines (6.4 MB). We built the whole test without coverage by hand at ``-O1``
with one compile job and no compiler cache, on cores 0 to 3 at a load average
of 22 to 29: the build took 177 s of CPU time (172 user, 6 system) and the run
12 s. The test is no longer an outlier among the unit builds, so we keep it at
``-O1``.

Run time
--------

All runs are full ``.ci/run`` runs on a fresh clone with an empty ``HOME``,
on this 8-core machine while other work shared it. The runs up to ``2537699``
also set ``CI=true``, which nothing in the tree reads. CPU time is the user and
system time of the run and every process it started, from ``/usr/bin/time``.

.. list-table::
   :header-rows: 1

   * - Run
     - Wall time
     - CPU time
     - Result
     - Rest of the machine
   * - Targets one after another, 8 cores, ``JOBS=8`` (main before these
       changes)
     - 37 minutes 38 seconds
     - 156 minutes (148 user, 8 system)
     - every target passed
     - a full-size synthesis on one core, ``make quality-full`` with
       ``JOBS=3`` for the first 23 minutes, a unit layout on two cores
   * - Targets side by side, 2 cores (``taskset -c 6,7``), ``JOBS=2``,
       commit ``fc86732`` (main at ``90c439f`` with the job handling above)
     - 83 minutes 18 seconds (4,998 s)
     - 162 minutes (153 user, 8 system)
     - every target passed
     - cores 0 to 5 fully busy with other builds, proofs and a layout
       throughout, one-minute load average 33 to 45 over the whole machine
   * - Targets side by side, 8 cores, ``JOBS=8``, commit ``4871a15``
     - 44 minutes 13 seconds (2,653 s)
     - 172 minutes (163 user, 9 system)
     - every target passed: 94 tests, both quality targets, 98.9% of line
       and 99.5% of branch points, 89 of 89 cover points, 15 proofs, 9
       formal-sim tests, 29 mutants killed, 2 proved equivalent, 1 waived
     - a unit layout on six threads (detailed routing) for the first 43
       minutes and ``make quality-full`` with ``JOBS=3`` throughout
   * - Targets side by side, 2 cores (``taskset -c 6,7``), ``JOBS=2``,
       commit ``4406adc`` (main at ``a580e82`` with the mutant queue and the
       ``-O0`` test builds)
     - 84 minutes 10 seconds (5,050 s)
     - 150 minutes (141 user, 8 system)
     - every target passed, as in the 8-core run above
     - other builds, layouts and simulations on cores 0 to 5, load average
       of the whole machine falling from 26 to 11
   * - Targets side by side, 8 cores, ``JOBS=8``, commit ``129c117``
     - 33 minutes 20 seconds (2,000 s)
     - 178 minutes (169 user, 10 system)
     - every target passed: 100 tests (75 top-level cases), both quality
       targets, 98.9% of line and 99.2% of branch points, 89 of 89 cover
       points, 15 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved
       equivalent, 1 waived
     - a unit layout on cores 4 and 5 and a gate-level synthesis and
       simulation on cores 0 to 3, both at ``nice 19``, load average 9 to 13
   * - Targets side by side, 2 cores (``taskset -c 6,7``), ``JOBS=2``,
       commit ``2537699`` (main at ``ee3579e`` with the disk changes and the
       target order above, before the mutant runner's slot fix)
     - 107 minutes 11 seconds (6,431 s)
     - 159 minutes (149 user, 10 system)
     - every target passed: 100 tests (75 top-level cases), both quality
       targets, 98.9% of line and 99.2% of branch points, 89 of 89 cover
       points, 15 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved
       equivalent, 1 waived. Build folder peak 1,470 MB
     - other builds, proofs, a full-size synthesis and a layout on cores 0
       to 5, load average of the whole machine 24 to 36, free memory down
       to 189 MB with no swap, and 6% of cores 6 and 7 taken by the
       hypervisor (steal) over the last 33 minutes
   * - Targets side by side, 2 cores (``taskset -c 6,7``), ``JOBS=2``,
       commit ``28940bc`` (main with the mutant runner's slot fix and
       ``make elab`` removing its netlists)
     - 53 minutes 18 seconds (3,198 s)
     - 103 minutes (95 user, 8 system)
     - every target passed: 102 tests (77 top-level cases), both quality
       targets, 98.9% of line and 99.2% of branch points, 89 of 89 cover
       points, 15 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved
       equivalent, 1 waived. Build folder peak 1,229 MB
     - a layout allowed cores 4 to 7, a full-size synthesis on core 3 and
       other builds and proofs on cores 0 to 2, load average of the whole
       machine about 27 at the end
   * - Targets side by side, 8 cores, ``JOBS=8``, commit ``2ed9def``
     - 24 minutes 45 seconds (1,484 s)
     - 138 minutes (129 user, 9 system)
     - every target passed: 106 tests (81 top-level cases), both quality
       targets, 98.9% of line and 99.2% of branch points, 89 of 89 cover
       points, 21 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved
       equivalent, 1 waived. Build folder peak 1,519 MB
     - a unit layout on three threads at ``nice 15`` and gate-level
       synthesis and simulation at ``nice 10`` on up to five cores, load
       average of the whole machine about 12 to 13

The 2-core run at ``28940bc`` is the first full run with the mutant runner's
slot fix (commit ``28430c6``) and with ``make elab`` removing its netlists. It
took 53 minutes 18 seconds, 67 minutes inside the two-hour limit and 3% above
half its CPU time.
``make`` itself ran for 3,194 s. We sampled cores 6 and 7 and every process
of the run every 2 s, from minute 2.3 to the end. Over those 51 minutes the
run's own processes used 97% of the two cores, other processes about 1% (the
layout was allowed cores 4 to 7), the hypervisor 0.5%, and the cores stood
idle for 1.0 core-minute in all. About half of that fell in two places: 20 s
at minute 14.5, between the two eqy proofs, when the hypervisor also took 9%
of the cores, and the last 40 s, when ``make elab`` ran alone. No mutant
baseline or row lost a file: all 16 baselines and 32 rows built, and none of
their build logs holds an error. Counting each target's processes with the
children they waited for:

.. list-table::
   :header-rows: 1

   * - Target
     - Sampled CPU time from minute 2.3
     - Minutes after the start
   * - ``make mutants``
     - 40.4 minutes
     - 0 to 43.8
   * - ``make test``
     - 35.4 minutes
     - 0 to 38.9 (the top level built by minute 4.7, its 77 cases done by
       22.2, then the unit tests)
   * - ``make formal``
     - 9.0 minutes
     - 38.9 to 46.7
   * - ``make quality``
     - 5.3 minutes (2.0 for the harness build)
     - 45.1 to 50.5
   * - ``make formal-sim``
     - 6.6 minutes
     - 46.7 to 52.0
   * - ``make coverage``
     - under 0.1 minutes
     - 51.3
   * - ``make lint``
     - 0.7 minutes
     - 51.8 to 52.6
   * - ``make elab``
     - 1.4 minutes
     - 52.0 to 53.2

With two slots, ``make mutants`` and ``make test`` each held one from the
start, and the runner ran its queue on its own slot: the top-level baseline
to minute 5.5, M31 to 10.2, the ``regs`` baseline and the eqy proofs of M20
and M23 to 19.3, then the other baselines and rows. ``make formal`` took the
slot that ``make test`` gave back, and both slots when ``make mutants`` ended.

The CPU time, 103 minutes, is 56 minutes under that of the run at
``2537699``, although the tree now has two more top-level cases. We did not
compare the runs job by job. The proofs show that the same job took less CPU
time here. Their files have not changed since ``2537699``, and ``make
formal`` took 9 minutes of sampled CPU time against 20 in that run.
``ingress__bmc``, unchanged since ``4406adc``, took 206 s against 353 s of
sampled CPU time in the run at ``4406adc``. Part of the fall therefore comes
from the state of the machine, not from the tree.

The 2-core run at ``2537699`` is inside the two-hour limit by 13 minutes, and
23 minutes slower than the run at ``4406adc``, although its 159 minutes of CPU
time are 19 minutes under the 178 of the 8-core run at ``129c117`` on the same
tests. Its wall time is 35% above half its CPU time. Most of the loss is the
mutant runner's wait for a slot (Jobs). From minute 60 to 82 the runner's only
job, the ``regs`` baseline, waited on the jobserver while the runner's own
slot stood idle, so only the proofs ran, one at a time. The ``regs`` rows and
eqy proofs then ran from minute 82 to 101. Sampled once a second, counting
each target's processes with the children they waited for:

.. list-table::
   :header-rows: 1

   * - Target
     - Sampled CPU time
     - Minutes after the start
   * - ``make mutants``
     - 65 minutes
     - 0 to 101
   * - ``make test``
     - 52 minutes
     - 0 to 61
   * - ``make formal``
     - 20 minutes
     - 61 to 83
   * - ``make quality``
     - 6 minutes for the seven families, the harness build not caught
     - 83 to 97
   * - ``make formal-sim``
     - 7 minutes
     - 101 to 107
   * - ``make elab``
     - 2 minutes
     - 103 to 105
   * - ``make lint``
     - 1 minute
     - 101 to 103
   * - ``make coverage``
     - under 0.1 minutes
     - 101

The largest jobs were the two top-level builds of ``make mutants`` without
coverage (about 450 s of CPU time for the baseline and 370 s for M31, which
took a fifth less from the compiler cache), the top level with
coverage in ``make test`` (about 420 s), and the six soak cases (63 to 88 s
each). The runner now takes a slot before it takes a job, and polls for its
own slot while it waits (commit ``28430c6``). The run at ``28940bc`` above
is the first full run with it. The rest of the idle time at ``2537699``,
about 16% of cores 6 and 7 over the last 33 minutes, we did not trace.

In the 8-core run at ``4871a15`` ``make mutants`` ran for 2,606 s of the
2,653 s and was the longest target. In the run at ``129c117`` it took 1,821 s,
and the top-level cases of ``make test`` with the coverage report ended last.
The CPU time grew by about 28 minutes over the 2-core run at ``4406adc``,
mostly from the six new top-level cases, the sampler and predictor upsets of
the soak and the count-tree proof. On 2 cores that would add about 14
minutes, which has not been measured.

The first 2-core run (commit ``fc86732``) kept both cores busy for all but
about 2.5 minutes. Its wall time is 3% above half its CPU time. Sampled once a
minute, no process outside the run was running on cores 6 or 7 except twice,
briefly. Its results were those of the serial 8-core run before it: 89 tests
passed with ``top/ecc_sampler`` failing as a listed known issue, both quality
targets met, 98.9% of line and 99.6% of branch points and 89 of 89 cover
points, 15 proofs, 9 formal-sim tests, and 27 mutants killed, 2 proved
equivalent and 1 waived.

With ``JOBS=2`` a target holds one of the two slots until it ends, so the
targets ran in about this order (times from the files each wrote):

.. list-table::
   :header-rows: 1

   * - Target
     - Minutes after the start
   * - ``make quality``
     - 0 to 10
   * - ``make test``, top level (built by minute 6, 64 cases by minute 23)
     - 0 to 23
   * - ``make formal``
     - 10 to 29
   * - ``make test``, unit tests and the model self-test
     - 23 to 53
   * - ``make formal-sim``
     - 29 to 44
   * - ``make mutants``
     - 44 to 83
   * - ``make lint``, ``make elab``, ``make coverage``
     - 53 to 69

The second 2-core run (commit ``4406adc``, main at ``a580e82`` with the
changes of this section) has the top-level mutant M31, the issue-slot
induction proof, the mutant queue and the ``-O0`` test builds. Every target
passed: 94 tests, both quality targets, 98.9% of line and 99.5% of branch
points, 89 of 89 cover points, 15 proofs, 9 formal-sim tests, and 29 mutants
killed, 2 proved equivalent and 1 waived. It took 84 minutes 10 seconds (5,050
s) and 150 minutes of CPU time (141 user, 8 system), so its wall time is 12%
above half its CPU time. Sampled once a minute, a process from outside the run
was running on core 6 or 7 at 9 of 83 samples: the layout of the moment
(allowed cores 4 to 7) at the first, a top-level simulation with no core
affinity at four, and kernel threads at the others. The load average of the
whole machine fell from 26 to 11 during the run, as other work ended.

We sampled every process of this run once a second and added up the user and
system time each had used when last seen. Those samples cover 85% of the
run's CPU time, because processes that ended within a second of their last
sample, or lived less than a second, are missed in part or whole. Per target:

.. list-table::
   :header-rows: 1

   * - Target
     - Sampled CPU time
     - Minutes after the start
   * - ``make mutants``
     - 44.6 minutes
     - 47.9 to 84.1
   * - ``make test``
     - 42.6 minutes
     - 0 to 47.7
   * - ``make formal``
     - 18.3 minutes
     - 18.4 to 38.4
   * - ``make quality``
     - 9.6 minutes
     - 0 to 12.5
   * - ``make formal-sim``
     - 8.8 minutes
     - 38.7 to 49.2
   * - ``make elab``
     - 2.5 minutes
     - 50.9 to 54.6
   * - ``make lint``
     - 0.7 minutes
     - 49.9 to 50.9
   * - ``make coverage``
     - under 0.1 minutes
     - 60.9 to 61.0

``make lint``, ``make elab`` and ``make coverage`` ran beside ``make
mutants`` and took 3.2 minutes of sampled CPU time together. The largest
single jobs, in sampled CPU time, were:

- the top-level harness without coverage as the mutant baseline (376 s) and
  again with M31 (356 s), and with coverage in ``make test`` (365 s)
- ``ingress__bmc`` (353 s), ``mshr_table__prove`` (267 s), ``wbb__bmc``
  (172 s) and ``tag_pipe__prove`` (170 s)
- the data array unit test with coverage (283 s) and as a mutant baseline
  (145 s)
- the 256-set quality harness (221 s) and its seven families (14 to 63 s
  each)
- the six soak cases (77 to 97 s each)
- the eqy proofs of M20 and M23 (158 s and 143 s sampled, an undercount,
  because each of their 1,214 partitions is a process of under a second)

No build is made twice with the same flags. The builds that repeat a design
do so with other flags or other RTL: the top level is built with coverage in
``make test``, at 256 sets in ``make quality`` and twice without coverage in
``make mutants`` (the baseline and M31), and every unit testbench that a
mutant names is built with coverage in ``make test`` and without it as a
mutant baseline. The formal-sim tests are unit testbenches with extra checkers
bound in.

On 2 cores the run is close to half its CPU time, so the CPU time is what to
cut. Against the first 2-core run, the CPU time fell from 162 to 150 minutes
although M31 and the induction proof were added, and M31 alone took 12 minutes
of it in its two builds of the top level. We put most of the fall down to the
``-O0`` builds of the short tests and part to the lighter load at the end of
the run, but we did not compare the two runs job by job. The wall time stayed
at 84 minutes, because the run's own processes used the two cores for 89% of
it, against 97% before, and we did not find where the rest went.

On 8 cores the targets run side by side and the run is bounded by its CPU time
divided by eight, about 19 minutes, and by its longest chain of jobs. The
longest chains are the mutant runner's top level (the harness built without
coverage, ``top/dirty_victims`` on it, then the harness built again with M31
and run), the regs baseline followed by the eqy proofs of M20 and M23, and
``ingress__bmc``. The queue now starts the top level and the proofs first. We
expected the 8-core run to take about 20 to 25 minutes on a machine with
nothing else on it, as an estimate from this run. The 8-core run at
``129c117`` (Run time) took 33 minutes 20 seconds, with 178 minutes of CPU
time and low-priority work beside it, so the estimate was not met. Its last
jobs to end were the top-level cases with coverage, not the mutant chains.

The 8-core run at ``2ed9def`` took 24 minutes 45 seconds, inside the half
hour, with 138 minutes of CPU time, 1.35 times its CPU time over eight. It
has four top-level cases and six proofs more than the 2-core run at
``28940bc``. That tree has not been run on 2 cores. By the ratio of the two
CPU times, the 2-core run would take about 71 minutes, which is an estimate
and not a run.

Before that run we expected about 30 minutes on 8 cores, between 28 and 33.
The 2-core run at ``2537699`` used 159 minutes of CPU time, 20 minutes on 8
cores if every core were busy, and the 8-core run at ``129c117`` took 1.5 times
its CPU time over eight. The same ratio gives 30 minutes. The target order and
the mutant runner's slot fix may bring the run closer to its CPU time, and an
8-core run has often used more CPU time than a 2-core run of a similar tree,
which would raise it. This is an estimate, not a run. The 2-core run at
``28940bc`` used 103 minutes of CPU time, which by the same ratio would give
about 19 minutes. Because the CPU time of much the same tests has varied this
much between runs, we do not change the estimate on that figure alone.
