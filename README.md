# Sweetfern-LLC system-cache slice

A 2 MiB, 16-way, memory-side system-cache slice in SystemVerilog. The slice sits behind the mesh's address
hash, serves a credit-based mesh port upstream, fetches and writes back lines through a 512-bit AXI4 master,
and is configured over APB4. It is written for one 533 MHz clock on ASAP7.

```
        mesh request / write data                           APB4
                  |                                           |
           +------v------+    maintenance ops          +------v------+
           |   ingress   |<----------------------------| registers,  |
           | request tbl |                 +-----------+ err records |
           +------+------+                 |           +-------------+
                  | one issue slot         |
           +------v------+   +-------------v+   +-------------+
           | tag pipeline|<->| victim select|<->| partitions  |
           |   P0 .. P3  |   +--------------+   +-------------+
           +--+---+---+--+<-> predictor + sampler
              |   |   |
     +--------+   |   +----------+
     v            v              v
 +--------+  +---------+   +------------+
 | data   |  | MSHRs + |   | write-back |
 | array  |  | fill    |   | + tracker  |
 | P4..P7 |  | engine  |   +-----+------+
 +---+----+  +----+----+         |
     |            |        +-----v------+
 +---v------------v--+     | AXI4       |<--> memory
 | stash + response  |     | master     |
 +---------+---------+     +------------+
           |
     mesh response
```

## Features

- 2,048 sets by 16 ways of 64-byte lines, SECDED on tags and per 64-bit data granule, poison carried per
  granule on every channel.
- One issue slot per cycle into a tag pipeline of pick, P0 to P7, with a set interlock, same-line ordering from
  acceptance to commit, and retry with named wake-up events.
- 64 MSHRs with up to 8 merged targets each, 32 write-back entries and a 64-entry write tracker; a dirty victim
  is evicted only after its write-back and tracker entries are reserved.
- Learned reuse-distance replacement (predictor, 64 sampled sets, temporal-difference training, signed ETR,
  bypass) beside SRRIP on every line, chosen per partition by set dueling or forced by register.
- 16 partitions with way masks and minimum and maximum quotas, committed from shadow registers at an epoch
  boundary.
- Maintenance: clean and invalidate by address, set and way, or the whole slice, way flush-and-disable under
  traffic, predictor flush, sampler rotation, ECC scrubber, error records and an interrupt.
- AXI4 master with read and write ID pools and out-of-order returns; APB4 registers described in
  the interface specification (Sweetfern-LLC slice interface, Register map) and `sw/include/sfl_regs.h`.


## Documents

| document | contents |
| --- | --- |
| `doc/interface.rst` | ports, channels, ordering rules, registers: everything a verifier needs |
| `doc/microarchitecture.rst` | units, pipeline, stalls, RAMs and their macro mapping |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/protocol_model.rst` | the Murphi models of the ordering and retry protocol |
| `doc/test_plan.rst`, `doc/formal.rst`, `doc/mutants.rst`, `doc/quality.rst` | verification plan and results |
| `doc/physical.rst` | unit sizes, port budgets, cross-unit timing chains, layout and gate-level results |
| `doc/ci.rst` | how CI builds and runs the tests, and its measured times |

## Use

The test command, which CI runs (`.ci/run`, which also checks that every tool is present, with `JOBS` the
number of cores unless given). The targets run side by side and share the one job limit (Continuous integration, Jobs):

```
make -j$JOBS -k --output-sync=target mutants test coverage formal quality formal-sim lint elab
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/*.f` (the slice and each unit), waivers in `rtl/lint/verilator.vlt`, and `verible-verilog-format` (default style) leaves every file under `rtl/` unchanged |
| `make elab` | Yosys (`read_slang`) finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests in `dv/unit/`, the reference model's self-test, and the top-level cases in `dv/top/`, each built once with assertions, bound checkers and coverage |
| `make quality` | the adversarial trace families through the 256-set RTL, forced learned, forced SRRIP and dueling, against LRU, SRRIP and MIN from the model |
| `make coverage` | line, branch and cover-point coverage from the runs of `make test` |
| `make formal`, `make formal-sim` | SymbiYosys proofs, and the same properties as SVA in Verilator |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make soak SOAK_SEEDS="..."` | the soak case on more seeds and longer than in CI (outside CI) |
| `make quality-full` | the quality families on the 2,048-set RTL with traces scaled to it (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |
| `make synth` | full-size synthesis and slow-corner timing with the OpenROAD flow (outside CI) |
| `make pnr PNR_TOP=<unit>`, `make pnr-units`, `make pnr-table` | layout of one unit or a list of units at 256 sets to route and sign-off, and the table of their results (outside CI) |
| `make pnr-budgets` | per-unit port budgets from each unit's synthesized port timing, into `syn/constraint.sdc` (outside CI) |
| `make pnr-part-budgets PNR_PARENT=<unit>`, `make pnr-joint-boundaries` | port budgets of the parts of a large unit, each laid out with `make pnr PNR_TOP=<part>`, and the boundary table with a joint layout top of two units in their place (outside CI) |
| `make gls`, `make gls-top GLS_UNITS="<units>"`, `make gls-reset`, `make gls-reset-slice`, `make gls-unit GLS_UNIT=<unit>` | gate-level runs on the 256-set unit netlists: top-level cases with the named units as gates, each unit's and the whole slice's reset from X in Icarus, or a unit test (outside CI) |

Tools: Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys with `read_slang`, SymbiYosys with
bitwuzla and ABC, GNU make, g++, Python 3, and ccache from Debian when it is installed; Icarus Verilog for
`gls`; for `synth`, `pnr` and `gls` the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform.

## Measured results

Figures from the targets named beside them, on the default build (2,048 sets) unless stated.

| target | required | measured | make target |
| --- | --- | --- | --- |
| hit throughput, four requesters, random addresses, two reads per write, 4,096 lines resident | 0.95 requests per cycle | 0.991 | `make test` (`top/perf_hit_throughput`) |
| the same with every way of every set resident | 0.95 requests per cycle | 1.000 | `make test` (`top/perf_hit_throughput`) |
| idle read-hit latency, acceptance to first data beat | 14 cycles | 10 cycles | `make test` (`top/perf_read_hit_latency`) |
| streaming misses at a 120-cycle round trip, clean victims | 30 bytes per cycle | 30.26 | `make test` (`top/perf_stream_miss`) |
| the same with dirty victims | 30 bytes per cycle | 30.95 | `make test` (`top/perf_stream_dirty`) |
| configuration commit, accepted requests lost per commit | 4 | 0.0 | `make test` (`top/perf_commit_bubbles`) |
| the same counted as responses lost per commit | 4 | 3.8 | `make test` (`top/perf_commit_bubbles`) |
| way flush-and-disable at 50% load, a third of the lines dirty | 10,000 cycles | 4,446 | `make test` (`top/perf_way_disable`) |
| learned policy, share of the LRU-to-MIN miss gap closed, cyclic set at 1.25 times capacity (256-set build) | at least 50% | 95.5% (95.7% in the second half), on main at `28940bc` | `make quality` |
| learned against SRRIP misses, stream over a resident set (256-set build) | at most +2% | -1.19% (+0.00% in the second half), on main at `28940bc` | `make quality` |
| the same two targets on the 2,048-set build | at least 50%, at most +2% | 95.6% (95.9% in the second half), and +0.00% in both windows against both the model's and the RTL's SRRIP, on main at `28940bc` with all seven families run (Replacement quality, Results at 2,048 sets) | `make quality-full` |
| RTL line and branch coverage | 90% | 98.9% of line points, 99.2% of branch points (CI run at `129c117`) | `make coverage` |
| test-plan cover points | all | 89 of 89 hit | `make coverage` |
| mutants killed or proved equivalent | all but two waived | 29 killed, 2 proved equivalent, 1 waived of 32 rows (30 drawn, 2 added by hand) | `make mutants` |
| slow-corner setup slack at 1,876 ps, full size, after synthesis | 0 ps or more | +160.2 ps, no failing endpoint (967,658 cells, 683 macros), on main at `37d4e03`, before the later timing changes | `make synth` |
| unit layouts at 256 sets to sign-off, setup and hold slack at WC and BC, router DRC violations | 0 ps or more, none | 5 of 14 units pass (`sfl_predictor`, `sfl_regs`, `sfl_partition_ctrl`, and `sfl_err_rec` and `sfl_maint` in their second layouts), `sfl_stash_rsp` a miss after two (best WC setup -94.7 ps), `sfl_victim_sel` failed a first attempt, 7 not laid out | `make pnr PNR_TOP=<unit>`, `make pnr-table` |
| whole 256-set slice from its 14 unit netlists (364,921 cells, 153 macros, synthesized from main at `b003239`, whose unit sources are those of the present tree), reset from X in Icarus | control outputs known and low in reset, 32 and 32 credits | pass, 11 outputs in each of 1,417 cycles, 32 and 32 credits | `make gls-reset-slice` |
| each unit netlist (256 sets, from `b003239`), reset from X in Icarus | listed control fields known and at their reset values | 14 of 14 units pass, 111 fields, 29,415 checks; 7 of 7 reset probes caught | `make gls-reset`, `make gls-reset-probe` |
| top-level cases with unit netlists in place of their RTL (256 sets) | pass | pass: `reads` with 10 of the 14 units as gates from `b003239` (131,741 cells, 61 macros; 3,200 reads checked, memory compared after a whole-slice clean, occupancy matched). On the netlists of `37d4e03` only: `dirty_victims` with the same 10 units, `reads` and `dirty_victims` with the data array, the MSHR file or the ingress alone as gates (2,800 requests and 240 write-backs checked), and `secondary_misses` with the tag pipeline alone as gates (533 requests checked). Not run with every unit as gates | `make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"` (runs in Physical design, Gate-level simulation), `make gls` |
| gate-level unit test of the victim selector on its 4,995-cell netlist (256 sets, from `37d4e03`, before the victim selector's own quota select; not rerun on the present 8,671-cell netlist) | pass | pass, 40,041 checks | `make gls-unit GLS_UNIT=victim_sel` |
| CI, `.ci/run` on this machine with 8 cores | half an hour | 33.3 minutes and 178 minutes of CPU time with the targets side by side, every target passed (at `129c117`), with a unit layout on two cores and a gate-level run on four sharing the machine at the lowest priority (`nice 19`); `make mutants` took 30.4 minutes of it, and `make test` with `make coverage` ended last. About 30 minutes (28 to 33) expected for the present tree, by estimate from the 2-core run (Continuous integration, Run time) | `.ci/run` |
| CI on 2 cores (`JOBS=2`, `taskset -c 6,7`) | well inside two hours | 107.2 minutes and 159 minutes of CPU time, every target passed (29 mutants killed, 2 proved equivalent, 1 waived), at `2537699`, before the mutant runner's slot fix, with the load average of the whole machine at 24 to 36. About 80 to 85 minutes expected with the fix, by estimate and not by run (Continuous integration, Run time) | `.ci/run` |
| CI build folder at its peak, sampled every 30 s | under 3 GB | 1,470 MB in the 2-core run at `2537699` (1,186 MB at the end), no precompiled header or object left | `.ci/run` |

`make model` (outside CI) finds no error in either Murphi model with every fix in, and each of the five
variants with a fix removed finds its counterexample.

Error injection, the soak and the invariants run in `make test`. Fourteen top-level cases plant correctable and
uncorrectable errors in the tag RAM, data banks, predictor and sampler through a test-side backdoor bound into
the RAM models, two more drive AXI error responses and mesh protocol errors beside four requesters, and six soak seeds run every feature at once with one reset in mid-traffic, planting sampler and predictor upsets while traffic runs. Six more cases cover errors that coincide (an AXI read error on a fill with tag or data ECC errors in its line, three errors driven in one cycle at the ports), error B responses during a way disable and a whole-slice clean, saturation of the corrected-tag count, APB accesses to every address under traffic, and a reset during or just after each maintenance command and during the initialization sweep. Every random case
ends with a whole-slice clean, compares memory with the data checker's shadow and compares `OCCUPANCY` with
the tagged lines, and every case fails a write-back of a line that was not dirtied since its previous one.

## Known issues

Open items, each with its reason. `dv/known_issues.txt` lists the tests that fail today and stay in the suite.

- Layout is done unit by unit at 256 sets from one config and SDC, with per-unit port budgets, because the
  256-set slice has about 360,000 cells (Physical design, Units). `sfl_predictor`, `sfl_regs`,
  `sfl_partition_ctrl`, `sfl_err_rec` and `sfl_maint` pass `make pnr PNR_TOP=<unit>`, each with every net
  routed and no router DRC violation: the error record in its second layout now that it registers its inputs
  (setup +80.9 ps WC and +440.6 ps BC, hold +26.4 ps and +27.0 ps), the registers in their first (setup +10.9 ps
  WC and +165.4 ps BC, hold +42.4 ps and +27.8 ps), the maintenance unit in its second now that it registers a
  retried operation (setup +18.8 ps WC and +69.3 ps BC, hold +36.3 ps and +28.4 ps) and the partition
  controller in its first (setup +31.9 ps WC and +299.4 ps BC, hold +37.7 ps and +21.8 ps).
  `sfl_stash_rsp` is a miss after two attempts (best WC setup -94.7 ps, BC hold -85.1 ps). Its slot release
  input met a boundary 113 ps short, which the unit now registers, and its macros' clock tree arrives 144 ps
  after its registers' tree, which hold repair does not absorb. `sfl_victim_sel` failed setup by 388.6 ps on
  the victim and quota chain in its first layout. It now also registers its victim order in P2 (commit
  18f97d8, on a designer's branch), which leaves every boundary of the unit fitting (the result +105 ps), and
  its second layout is queued on that RTL. `sfl_wbb` is being laid out, and `sfl_sampler`, the MSHR file's
  fill engine and `sfl_tag_pipe` are queued after the victim selector. Every attempt and its cause is in Physical design, Layouts (`make pnr-table`).
- Unit-level port timing (`make pnr-budgets`) finds 7 of 97 unit boundaries that do not fit 1,876 ps with 100
  ps of route at each, and 3 that do not fit even with no route, with the MSHR join check in P2. They lie on
  three chains: the AXI read response through the MSHR file's join check and the tag pipeline's request
  outcome into the ingress (-493 ps with route, -193 ps without), the victim result through the same outcome
  (-72 ps, +128 ps) and the data array's stall request through `pipe_stall` and the ingress into the
  maintenance unit (-31 ps, +269 ps). The join check in P2 took the P3 check off the chains (-472 ps before,
  +762 ps now). The budgets split a chain's spare time equally among its units' parts. The split at the
  middle of each boundary, used for every layout so far, left a unit's combinational path in mid-chain no
  margin. The response unit's second layout failed on such a path among others (-66.8 ps), and the
  write-back buffer's missed one by 160.8 ps after global route (Physical design, Port budgets). Whole-slice synthesis optimizes across these boundaries, so the chains need registering or a
  joint layout before the tag pipeline, MSHR file and ingress can close alone (Physical design, Combinational
  boundaries). A joint layout top of two units is prepared (`syn/`), but the one tried, the victim selector
  with the partition controller, would not close its chain alone.
- The four units over 40,000 cells (`sfl_axi_master`, `sfl_data_array`, `sfl_ingress`, `sfl_mshr`) have not
  been laid out whole, because one of them needs several hours from floorplan to sign-off on this machine
  with one layout at a time. The MSHR file and the ingress are budgeted as parts along their own module
  boundaries (`make pnr-part-budgets PNR_PARENT=<unit>`, then `make pnr PNR_TOP=<part>`), but no part has
  been laid out. The ingress's request table, issue slot and maintenance lock share a one-cycle chain that is
  502 ps short across their three boundaries, so they must be laid out together, and the AXI master and the
  data array have no module boundary to split along (Physical design, Units over 40,000 cells).
- `make synth` passes with +160.2 ps of setup slack at the slow corner before placement (967,658 cells, 683
  macros), on main at `37d4e03`. The timing changes merged after it (the maintenance unit's retry register,
  the sampler's input register, the response unit's registered slot release, the victim selector's own quota
  select and the MSHR join check in P2) have not been synthesized at full size. The run took about two hours
  at a load of 20 to 30. Its worst path is inside the data array, from one error-event register through a
  fanout tree of buffers into the P6 stage register, 44 cells deep (Physical design, Full-size synthesis).
- CI took 33.3 minutes on 8 cores with the targets side by side (178 minutes of CPU time), above the half
  hour aimed at, with a unit layout and a gate-level run at the lowest priority on the same machine. The top
  level's cases with coverage ended last. On 2 cores CI took 107.2 minutes and 159 minutes of CPU time at
  `2537699`, inside the two-hour limit by 13 minutes only, because the mutant runner left its own slot idle
  for 22 minutes while one of its jobs waited for a slot from another target. The runner now takes a slot
  before it takes a job. That fix has not been through a full run. We expect about 30 minutes on 8 cores and
  80 to 85 minutes on 2, by estimate (Continuous integration, Run time).
- The top-level harness has not run with every unit as gates. A hierarchical Verilator build of all 14 unit
  netlists (one block per netlist) Verilated every block in 54 minutes, but its planning run was killed
  (signal 9, most likely out of memory) and the C++ had only begun to compile when it was stopped 61 minutes
  in (Physical design, Gate-level simulation). Each block's Verilator run parses every netlist again.
  With the tag pipeline in gates the harness cannot read the tags, so such a run can only use
  `secondary_misses`. Every unit has passed a top-level case as gates, but only alone or among the 10 units of
  `make gls`, so no run had two of the ingress, tag pipeline, data array and MSHR file as gates at once.
  The reset runs and the 10-unit `reads` run are of unit netlists synthesized from main at `b003239`, whose
  unit sources match the present tree by their recorded digests, and every `gls` target refuses a netlist
  whose digest differs from the tree. The other top-level gate runs and the victim selector's unit test are
  of the netlists of `37d4e03`, before the latest timing changes, and were not repeated.
- Formal: the issue-slot progress bound is proved for every depth by 2-induction, with four request-table
  entries in use. The MSHR free count is proved for every depth by 1-induction over a shadow count tree. The
  ingress ordering rules (10 steps) and the write-back buffer (12 steps) are still bounded. A 1-induction of the
  write-back buffer with count trees and helper invariants was not decided within the CPU budget of a task, and
  a 1-induction of the set interlock with helper invariants was not decided either.
  The ownership proof on the tag pipeline cut therefore still assumes a set interlock proved only to 10 steps,
  and cannot exclude two tracker entries for one line, which only the slice checker covers in simulation. That
  a retried entry is issued again is not proved. Its sleep and readiness rule is checked in simulation only
  (`sfl_req_table_wait_chk`). With the host at a load of 25 to 30, four proofs of `make formal` exceed the default 900 s time-out
  (see "Formal proofs", section Running).
- A two-bit tag error that flips the raw valid bit or partition field moves the wrong occupancy counter,
  which the record flags as `OCC_SUSPECT`. The same holds for an uncorrectable way that a miss overwrites as
  its victim, whose raw owner is decremented without a record of its own (`MULTIPLE` is set). A `TAG_UE`
  record gives set and way but no line address, because the stored tag is the damaged word.
- `MAINT_STATUS.WB_ERROR` is also set by an error B response taken in the cycle before the `MAINT_CMD`
  access, or in that cycle, as the interface specification states.
- Set dueling trails the better forced policy on several families. On main at `28940bc` at 256 sets
  (`make quality`) it takes 32.9% more misses on the cyclic family, 11.3% on alternating phases, 6.7% on
  aliased signatures and 4.6% on the partition mix, over the whole trace, mostly because 32 leader sets per
  policy are one set in eight at that size. At 2,048 sets (`make quality-full`, same commit) it takes 12.9%
  more on alternating phases, where the selector follows the previous phase, 8.9% on cyclic, 4.1% on the
  partition mix and 1.0% on aliased signatures.
- On the aliased-signature family the forced learned policy takes 17.6% more misses than SRRIP and 2.2% more
  than LRU at 256 sets (`make quality`), and 11.0% more than SRRIP and 5.3% more than LRU at 2,048 sets
  (`make quality-full`), both on main at `28940bc`. Dueling takes 1.0% more than SRRIP there at 2,048 sets.
  No target covers that family.
- `make quality-full` took 43 minutes of CPU and 28 minutes of wall time with `JOBS=2` on five cores on main
  at `28940bc`. On a loaded host a family gets about a quarter of a core and takes 17 to 25 minutes.
- If the way of a line being fetched takes an uncorrectable tag error while its R beat is held, the fill does
  not rewrite the tag word, so the next lookup loses the line with a write already completed to its requester
  (recorded with `DIRTY_LOSS`). The interface specification allows this, as it allows losing any dirty line to a
  tag UE. It does not say whether a stash over an uncorrectable data granule records a `DATA_UE`, and
  `top/err_fill_error_then_ecc` accepts either.
- Two of the soak's tightened checks were not reached with seed 1: the way state after a command replaces a
  way disable or enable that ended unobserved, and an error B response in the cycle before the `MAINT_CMD`
  access or in it. None of the three tightened checks has been shown to fail on a planted fault.
- Unit port timing moves by up to about 100 ps between two syntheses of nearly the same RTL, so a boundary
  with less margin (`ingress_maint_op_taken`, 28 ps) can fail in layout. The budgets of the parts of a large
  unit do not check the unit's own logic between its parts. `syn/sfl_joint_victim_part.sv` is not read by
  `make lint` or `make elab`, and for a joint top a budget line whose port is not found is skipped without a
  message.
- The soak's write-back check cannot see a duplicate write-back that leaves the line's bytes and poison
  unchanged. Lines touched by an invalidate under traffic go unchecked until the next quiet point, the
  whole-slice invalidate runs at quiet points only, and the CI seeds turn the cache over 1.29 to 1.44 times
  (5.2 to 5.3 times on the 24-phase seeds 101 to 106 of `make soak`).
