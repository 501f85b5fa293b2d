Continuous integration
======================

CI runs ``.ci/run``, which checks that every tool is present, installs the
Debian packages it lacks and then runs one make command, with ``JOBS`` set to
the number of cores unless it is given::

   make -j$JOBS -k --output-sync=target mutants test coverage formal quality formal-sim lint elab

Verilator 5.052, slang, Yosys with ``read_slang``, SymbiYosys with
``yosys-smtbmc``, eqy, bitwuzla and ``verible-verilog-format`` are not packaged
by Debian in the versions we use, so the script stops with an error naming the
tool when one is missing. ccache is installed from Debian. ``-k`` lets every
target finish and report after another has failed, and the run still fails.
``--output-sync=target`` keeps the lines of one job together.

Targets
-------

- ``make lint`` runs Verilator and slang on every build in ``rtl/*.f`` and
  checks that ``verible-verilog-format`` leaves every file under ``rtl`` as it
  is. The lint tops run with ``-k``, so a format difference does not hide a
  lint error.
- ``make elab`` elaborates with Yosys and removes each netlist once its checks
  pass.
- ``make test`` builds every unit test and the top-level harness once, with
  assertions, bound checkers, line and user coverage and the cover-point
  modules, and runs the unit tests, the model self-test and every top-level
  case on those builds. A unit test passes when its simulation exits with
  status 0, the last line its testbench prints is the testbench's own summary
  (``PASS tb_sfl_fifo: <n> checks``, or the name alone), and no line starts
  with ``FAIL``, ``ERROR``, ``%Error`` or ``%Fatal`` (``dv/sim_passed.sh``).
  ``make formal-sim``, ``make gls-unit`` and the mutant runner use the same
  rule.
- ``make test TOP_TESTS=0`` leaves out the top-level cases and ends with a
  line saying so. Only the command line can set it, so a ``TOP_TESTS`` left
  in the environment cannot drop the cases from the CI command.
- ``make coverage`` builds nothing. It waits for ``make test`` and merges and
  checks the data those runs wrote.
- ``make quality`` builds its own harness at 256 sets, because the set count
  is a build parameter.
- ``make formal`` runs the SymbiYosys proofs, and ``make formal-sim`` the unit
  testbenches with the formal checkers bound in, without coverage.
- ``make mutants`` builds each mutant only into the test its row names (one
  unit testbench, or the top-level harness for a ``top/<case>`` row, which
  then runs that one case), and each test's unchanged baseline once for all
  its rows, without coverage.

Jobs
----

The eight targets run side by side under one job limit. The top-level make
owns a jobserver with ``JOBS`` slots, and every job below it takes a slot
before it runs:

- The sub-makes of each target are started without ``-j`` under a parent
  ``-j``, so they join its jobserver. Run on its own, a target starts its
  sub-make with ``-jJOBS``.
- Verilator passes its own ``-j`` to the make of its C++ build.
  ``dv/jobserver_make.sh`` is given to Verilator as ``MAKE`` and drops that
  ``-j`` under a jobserver.
- SymbiYosys joins the jobserver by itself.
- ``dv/mutants/run_mutants.py`` takes a slot before it takes a baseline or a
  mutant from its queue, and returns it afterwards. Without a jobserver it
  runs ``JOBS / 2`` at once. eqy is started without ``-j`` so that its make
  joins the same limit. Every build, run and proof of the runner runs under
  ``timeout``, which stops its whole process group. A test ended by SIGKILL
  counts as an error and not as a kill, because a test never sends it itself
  and the machine sends it when memory runs out. The runner does nothing
  under ``make -n``, ``-q`` or ``-t``, because make runs its recipe even then.

The targets are named longest chain first, because make starts them in that
order, so ``make mutants`` and ``make test`` take the first two slots and
``make lint`` and ``make elab`` come last. Within the targets the slowest jobs
start first: the data array, tag pipeline and MSHR unit tests
(``UNIT_FIRST``, also used for the mutant baselines), the soak, performance
and maintenance cases (``TOP_FIRST``) and the longest proofs
(``FORMAL_FIRST``), which start in the order of that list, ``ingress__bmc``
first. These lists only order the work, and a name missing from them still
runs. The mutant runner puts a row whose baseline has passed ahead of any
baseline still waiting, and a row with an equivalence proof ahead of
the other rows, because its eqy run is the longest single job of the target.

``make formal`` does not remove its whole results folder, because ``make
formal-sim`` writes into the same folder at the same time. Because no more
than ``JOBS`` jobs run at once, a wall-clock time-out sees about the same
share of a core as it would with the targets run one after another.

Builds
------

Each design is built once per set of flags. No two targets build the same
sources with the same flags, so the targets share object files rather than
models. When ccache is on the path, every Verilator build uses it
(``OBJCACHE=ccache``, cache in ``build/ccache``, held to 1 GB), and it serves
the Verilator runtime among the builds of one flag set and the files a mutant
leaves unchanged from its baseline. GCC's precompiled headers differ from
build to build and defeat the cache, so the mutant builds leave them out.

A mutant row gains less from the cache than its one-line fault suggests.
Verilator numbers its temporaries over the whole model, so a fault that adds
or removes one renumbers the rest, and the root class header that every model
file includes changes with them. Verilated with ``--output-groups 0``, which
keeps a file for each class rather than one group for each build job, the
fault of M31 changes 68 of the 128 C++ files and headers of the top level,
that header among them, so even then every model file would miss. In a 2-core
``.ci/run`` beside a layout, the row builds of ``make mutants`` took from 2%
(M23, whose model hit the cache in full, as did that of M20) to 103% (M14) of
the CPU time of their baseline, and M31 took 406 s against 495 s. The headers
that the mutant builds leave out also cost time: the tag pipeline testbench
took 67 s of CPU as a mutant baseline and 40 s in ``make test``, which
compiles it with coverage and with headers. These are the CPU times of each
build's processes, read from ``/proc`` every second.

Two further savings would need the flags of two targets made equal and have
not been made: building the mutants with coverage, so that ``make test``
serves as their baseline, and binding the formal-sim checkers into the unit
tests of ``make test``.

- Verilator runs with ``--output-split-cfuncs 2000`` for the unit tests and
  the top level. Without it the data array's bank writes form one function
  of tens of thousands of statements, on which GCC slows down sharply.
- The top level is compiled at ``-O1``, with ``-O0`` for code that runs
  once.
- Unit and formal-sim tests that run for a second or two are compiled at
  ``-O0``. Those in ``SIM_OPTIMIZED`` (the data array, ingress, MSHR and
  sampler unit tests and five formal-sim tests) run for five seconds or more
  and stay at ``-O1``. The Verilator runtime is compiled at ``-O1`` for every
  test, so the cache shares it.
- The mutant runner takes each test's flags from the Makefile (``make
  print-sim-flags SIM_TEST=<test>``), so a mutant is built exactly as its test
  is in ``make test``, without coverage.
- An ``-O`` flag in ``CFLAGS`` must be avoided, because it overrides the level
  of every file class.

The build folder is kept small, because the precompiled headers of every
model would otherwise fill the disk. ``dv/jobserver_make.sh`` removes the
precompiled headers, objects and archives of every CI build once the model is
linked or the build has failed, and gives a build made without headers two
empty stand-ins so that Verilator's makefile does not compile them. The
mutant runner cuts each baseline and row to its logs once it has a verdict,
and a passed proof keeps its logs only, while a failed one keeps everything
with its trace. ``make gls-unit`` (outside CI) does
not build through the script, so its model keeps its headers. ``.ci/run``
measures the build folder every 30 s into ``build/disk_samples.txt`` and
prints the largest sample at the end.

Run time
--------

The runs are full ``.ci/run`` runs on a fresh clone with an empty ``HOME``,
on an 8-core machine shared with other work, so their wall times are not
clean figures. CPU time is the user and system time of the run and every
process it started (``/usr/bin/time``).

.. csv-table::
   :header: "Run", "Wall time", "CPU time", "Build folder peak", "Result"
   :widths: 22, 14, 14, 12, 38

   "8 cores, ``JOBS=4``", "35 minutes 33 seconds (2,133 s)", "142 minutes (134 user, 7 system)", "1,355 MB", "every target passed: 154 tests (129 top-level cases), both quality targets, 99.1% of line and 99.2% of branch points, 94 of 94 cover points, 21 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved equivalent, 1 waived"
   "8 cores, ``JOBS=5``, older tree", "27 minutes 21 seconds (1,641 s)", "93 minutes (87 user, 6 system)", "1,393 MB", "every target passed: 149 tests (124 top-level cases), both quality targets, 99.1% of line and 99.2% of branch points, 94 of 94 cover points, 21 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved equivalent, 1 waived"
   "8 cores, ``JOBS=8``, older tree", "26 minutes 11 seconds (1,572 s)", "146 minutes (139 user, 7 system)", "1,430 MB", "every target passed: 129 tests (104 top-level cases), both quality targets, 99.0% of line and 99.2% of branch points, 92 of 92 cover points, 21 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved equivalent, 1 waived"
   "2 cores, ``JOBS=2``, ``taskset -c 6,7``, older tree", "151 minutes 39 seconds (9,099 s)", "175 minutes (167 user, 8 system)", "1,189 MB", "every target passed: 120 tests (95 top-level cases), both quality targets, 99.0% of line and 99.1% of branch points, 92 of 92 cover points, 21 proofs, 9 formal-sim tests, 29 mutants killed, 2 proved equivalent, 1 waived"

The first run is of the present RTL and tests, with ``JOBS=4`` beside the
synthesis of the 14 gate-level netlists and the gate-level runs, so its wall
time is an upper bound. Its CPU time over two gives about 71 minutes on a
2-core machine of its own, which is an estimate. The second run is of the tree before the
acceptance came off the request table's long chains, the registered victim
pick, the commit's early commands, the registered write-back data and the
boundary cases, with ``JOBS=5`` beside the tag pipeline's layout in detailed
routing. The
third 8-core run is of the tree before the four boundary cases and the
registered part boundaries, beside unit layouts of a few thousand cells, and
took 1.44 times its CPU time over eight.

The 2-core run is of the tree before the registered P1 lookups, the request
store and the lookup and quota cases. It shared its two cores with a
layout and a full-size synthesis at the same priority, so its processes got
1.16 of the two cores on average (its CPU time over its wall time), and its
wall time is an upper bound. On a 2-core machine of its own it would take
about half its CPU time, 88 minutes, which is an estimate. ``make mutants``
and ``make test`` held one slot each for the first 116 minutes, and the other
six targets started as ``make test`` and then ``make mutants`` (at 128
minutes) gave theirs back. The CPU time of much the same tests has varied by a
third between runs on the shared machine.

CPU time of the 2-core run by target, summed over the processes of each job
as read from ``/proc`` every second (the sum is within 1 minute of
``/usr/bin/time``):

.. csv-table::
   :header: "Target", "CPU time", "Largest parts"
   :widths: 14, 12, 74

   "``make mutants``", "66.7 minutes", "48 builds 50.6 minutes (top-level baseline 8.3, M31 6.8, 16 unit baselines 15.8, unit rows 19.8), eqy proofs of M20 and M23 11.9, runs 3.2"
   "``make test``", "57.1 minutes", "95 top-level cases 26.7 (the six soak cases 9.4), 24 unit builds 20.1, top-level build 7.3, unit runs 2.0"
   "``make formal``", "26.0 minutes", "21 proofs, the longest ``ingress__bmc`` 5.5 and ``req_table__prove`` 5.4"
   "``make formal-sim``", "10.8 minutes", "9 builds 10.3"
   "``make quality``", "8.8 minutes", "7 families 5.3, 256-set build 3.5"
   "``make elab``, ``make lint``, ``make coverage``", "5.0 minutes", "elaboration 3.4"
