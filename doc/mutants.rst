Mutation testing
================

We measure how well the unit tests catch faults by planting one-line faults
in the RTL and checking that a test fails. These faults are deliberate test
bugs. Each one is applied only to a private copy of the repository under the
build folder, never to the RTL in ``rtl/``, and no switch in the product turns
one on.

Drawing the faults
------------------

``dv/mutants/draw_mutants.py`` draws the table once, with ``shuf`` fed by a
seeded byte stream, so the draw can be repeated exactly. The candidate lines
are the code lines of the unit RTL, that is the files of the
``rtl/<dir>/files.f`` lists and of ``rtl/common.f``, on which one operator of
the fixed list applies:

- ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped
- ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
- ``+`` and ``-`` swapped
- ``1'b1`` and ``1'b0`` swapped
- ``!`` or ``~`` dropped
- ``&`` and ``|`` swapped

Comments, declarations, parameter defaults, package localparams, loop
headers, elaboration messages and code under a preprocessor condition are not
candidates. We leave loop headers out because a bound one past the end of an
array is dropped by the simulator and by synthesis alike.

A line is control when its statement holds a branch or select condition, sets
a decision flag to a constant bit, or names a handshake, state, enable or
counter signal. Every other line is data. The script shuffles all candidate
lines once and takes the first 15 control lines and the first 15 data lines.
A second seeded ``shuf`` picks the operator of each line among those that
apply to it.

Every row names the test that should catch it. The script maps each unit to
its own unit test (``<folder>/<test>`` stands for
``dv/unit/<folder>/<test>.f``), and a library module to the test of that
module. A top-level case can also be named, as ``top/<case>``.

The table is ``dv/mutants/mutants.tsv``. It was drawn before any row was
run. A row leaves it only if its fault does not build or its line is gone, and
a later draw (``--add`` with a new seed) only appends rows.

Running
-------

``make mutants BUILD=<folder>`` runs ``dv/mutants/run_mutants.py``. It takes
the rows of the units listed in ``dv/mutants/active_units.txt``, which names
every unit whose own tests pass, so a unit's rows join the run as soon as its
tests pass and do not wait for the top level. Every named test must pass on
an unchanged copy (the baseline), and a row is run only once its test has
passed there. For each row the script copies ``rtl``, ``dv``, ``sw`` and the
Makefile, changes the one line and builds only the named test, with the
simulation flags of the Makefile. A top-level case is built from the copy by
``dv/top/top.mk`` and run with ``--case``, and the baseline builds the top
level once for all its cases. Baselines and rows share one pool of
``JOBS / 2`` workers, each building with two jobs.

When ccache is installed, the Makefile turns it on for every Verilator build.
Mutant builds do without precompiled headers, so the generated files that a
mutant leaves unchanged come from the cache of its baseline build, and the
Verilator runtime is compiled once per set of flags.

- A row whose test fails on the unchanged copy is not run and fails the run.
- A fault is killed when its test fails. The testbench's cycle watchdog
  counts as a failure.
- A build error or a wall-clock time-out is no kill and fails the run.
- A line that was moved by later edits is followed when its old text occurs
  exactly once in the file. Otherwise the row is reported as gone and fails
  the run.
- A survivor fails the run unless ``dv/mutants/equivalent.txt`` names it and
  its eqy proof passes again in this run, or ``dv/mutants/waivers.txt`` names
  it with a reason. At most two rows may be waived.

The eqy proof compares the module named in ``equivalent.txt``, read from the
unit's own file list, between an unchanged copy and the mutated copy.

Results
-------

All 32 rows run in the 8-core CI run (``.ci/run``) on the present RTL, the 30
drawn and the two added by hand below:

- 29 faults are killed. Two of the drawn ones (M07, M08) are killed by a test
  other than the one drawn, and the table names that test.
- 2 faults are proved equivalent by eqy (M20, M23).
- 1 fault is waived as equivalent (M10).

No row has been removed, because every fault builds and every line still
exists.

M07 stops a maintenance clean from retrying when no write-back entry is
free. The tag pipeline testbench never runs short of write-back entries, so
``tag_pipe/tb_sfl_tag_pipe_wb_scarce`` runs the same testbench with one
usable write-back entry. It reaches that retry a few hundred times and kills
the fault. M08 stops the tag correctable-error counter. The default register
test does not read the counters, and ``regs/tb_sfl_regs_ce_clear`` does, so
it catches the fault.

M20 and M23 only widen a constant or a slice whose value is truncated back to
the same field. M10 widens the zero padding of a one-hot constant that is
truncated back to N bits. Its eqy proof splits ``sfl_req_table`` into about
11,700 partitions and did not finish in the time available, so it is waived.

``make mutants`` took 1,570 s with ``JOBS=8`` in an 8-core CI run of the
whole table. A run of the 30 drawn rows alone with ``JOBS=8`` took 696 s,
about 330 s of it in the baselines, most of that building the data array
testbench. Its rows took 1,421 s added over rows, each with about two cores,
so we estimate about 40 minutes on 2 cores, which has not been run.

Rows that follow a changed statement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

File and line in the table are those of ``dv/mutants/mutants.tsv``, as
drawn or as last updated. When a line has moved, the runner follows the
row's text if it occurs exactly once in the file. The texts of M07 and M13
occur more than once in ``sfl_tag_commit.sv``, so their rows must give the
line of the statement in the present file. Seven rows name a file other than
the one they were drawn from, because their statement sits there:

- M22 is in ``sfl_axi_id_table.sv``, the ID pool and table that each channel
  instantiates, so the one fault applies to the table of both channels. The
  row names that file and its parameter name.
- M01 and M03 are in ``sfl_axi_writer.sv`` and ``sfl_axi_reader.sv``, the
  write and read parts of the AXI master.
- M12 is in ``sfl_data_read.sv``, the data array's part from P5 to P6.
- M18 is in ``sfl_tag_prepare.sv``, which builds the new tag word in P2.
- M24 was drawn on the learned flag of a partition whose selector does not
  move in that cycle. One statement sets the flag from the registered
  selector alone. It does the same job as the drawn one and takes the same
  fault, so M24 is kept on it (the bit read two places above the selector's
  top bit) with its test, in place of leaving the table as a row whose line
  is gone.
- M26 was drawn on the select of a partition's "at or under minimum" compare
  by the step of the P3 update. The victim selector makes that select, as it
  picks each owner's compare in P2, so M26 applies the same operator to the
  owner's select and runs the victim selector test.

These rows were also run alone with the compiler cache set as
``make mutants`` sets it:

.. code-block:: sh

   env BUILD=build JOBS=2 python3 dv/mutants/run_mutants.py --rows M07,M13,M24
   env BUILD=build JOBS=1 python3 dv/mutants/run_mutants.py --rows M24,M26

Every test passed on the unchanged copy, and every fault was killed with the
first failure below. Verilator warns that the bit M24 reads lies outside the
10-bit selector and builds the fault.

.. list-table::
   :header-rows: 1

   * - Id
     - Test
     - First failure
   * - M07
     - ``tag_pipe/tb_sfl_tag_pipe_wb_scarce``
     - the testbench finds no retry of a maintenance clean that has no free
       write-back entry (``maint_retry_wb``)
   * - M13
     - ``tag_pipe/tb_sfl_tag_pipe``
     - ``sfl_tag_pipe_chk``, a write-back entry taken without its data
       command
   * - M24
     - ``partition_ctrl/tb_sfl_partition_ctrl``
     - ``sfl_partition_ctrl_chk``, just after reset, a learned flag that
       differs from its selector
   * - M26
     - ``victim_sel/tb_sfl_victim_sel``
     - ``sfl_victim_sel_chk``

Rows added by hand
~~~~~~~~~~~~~~~~~~

Two rows were written by hand after the draw. Each one shows that a bound
checker fails on a design fault of the kind it guards, so their operators are
not from the fixed list. A later ``--add`` draw appends its rows below them
and leaves the table's comment lines as they are.

- M31 drops the tag pipeline's check of a write tracker hit in P3. A miss on a
  line whose write-back is still in flight then installs the line and fetches
  it again. ``top/dirty_victims`` kills it at cycle 2,449 through
  ``sfl_slice_own_chk``, whose assertion that no line is installed while a
  write tracker entry holds it is the first and only failure. The data
  checker had found nothing by then. We took the tracker check rather than
  the MSHR check, because an MSHR hit is acted on twice. P2 asks for no
  victim when the lookup hits, and P3 takes the join branch before the miss
  branch, so neither change alone installs a line an MSHR holds. This was
  found by reading the RTL, and those faults were not run.
- M32 makes the sampler write its row time minus one instead of plus one.
  ``predictor/tb_sfl_sampler`` kills it in its first phase through
  ``sfl_sampler_chk`` (an entry read at age 0 or past 127), before the
  testbench's model finds a wrong update. The checker holds that rule on its
  shadow of the rows the sampler wrote, so it stays quiet on the upsets the
  same testbench plants in the row RAM.

Both rows were also run alone with ``run_mutants.py --rows M31,M32``, with
``JOBS=2`` and the compiler cache set as ``make mutants`` sets it. Both tests
passed on the unchanged copy and both faults were killed with the first
failures above, in two runs of 3,169 s and 2,217 s, most of it two top-level
builds. M31 adds two top-level builds to ``make mutants``, the baseline's and
its own.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - File and line
     - Old text
     - New text
     - Class
     - Test
     - Result
   * - M01
     - axi_master
     - ``axi/sfl_axi_writer.sv:104``
     - ``(write_slot_q.w_done || w_fire);``
     - ``(write_slot_q.w_done && w_fire);``
     - control
     - ``axi_master/tb_sfl_axi_master``
     - killed
   * - M02
     - mshr
     - ``mshr/sfl_fill_engine.sv:233``
     - ``slot_f2_d.valid  = 1'b1;``
     - ``slot_f2_d.valid  = 1'b0;``
     - control
     - ``mshr/tb_sfl_mshr``
     - killed
   * - M03
     - axi_master
     - ``axi/sfl_axi_reader.sv:133``
     - ``ar_d.valid = 1'b0;``
     - ``ar_d.valid = 1'b1;``
     - control
     - ``axi_master/tb_sfl_axi_master``
     - killed
   * - M04
     - err_rec
     - ``regs/sfl_err_rec.sv:64``
     - ``ERR_PRED_ECC: use_fields.set = 1'b1;``
     - ``ERR_PRED_ECC: use_fields.set = 1'b0;``
     - control
     - ``regs/tb_sfl_regs``
     - killed
   * - M05
     - maint
     - ``maint/sfl_maint.sv:356``
     - ``if (cache_cmd.enable_way) status_d.disabled[regs_maint_cmd.way] = 1'b0;``
     - ``if (cache_cmd.enable_way) status_d.disabled[regs_maint_cmd.way] = 1'b1;``
     - control
     - ``maint/tb_sfl_maint``
     - killed
   * - M06
     - tag_pipe
     - ``tag_pipe/sfl_tag_pipe_pkg.sv:114``
     - ``OP_WRITE_FULL:    kind.write_full = 1'b1;``
     - ``OP_WRITE_FULL:    kind.write_full = 1'b0;``
     - control
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M07
     - tag_pipe
     - ``tag_pipe/sfl_tag_commit.sv:367``
     - ``retry = 1'b1;``
     - ``retry = 1'b0;``
     - control
     - ``tag_pipe/tb_sfl_tag_pipe_wb_scarce``
     - killed (added test)
   * - M08
     - err_rec
     - ``regs/sfl_err_rec.sv:178``
     - ``tag_ce_valid = 1'b1;``
     - ``tag_ce_valid = 1'b0;``
     - control
     - ``regs/tb_sfl_regs_ce_clear``
     - killed (second test)
   * - M09
     - tag_pipe
     - ``tag_pipe/sfl_tag_pipe.sv:339``
     - ``freed_seen_p3.mshr = freed_p3_q.mshr || wake.mshr_freed[stage_p3_q.base.mshr.index];``
     - ``freed_seen_p3.mshr = freed_p3_q.mshr && wake.mshr_freed[stage_p3_q.base.mshr.index];``
     - data
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M10
     - ingress
     - ``ingress/sfl_req_table.sv:159``
     - ``assign pair_onehot = ingress_table_pair ? ({{(N-1){1'b0}}, 1'b1} << ingress_table_pair_entry) : '0;``
     - ``assign pair_onehot = ingress_table_pair ? ({{(N+1){1'b0}}, 1'b1} << ingress_table_pair_entry) : '0;``
     - control
     - ``ingress/tb_sfl_ingress``
     - waived, equivalent
   * - M11
     - tag_pipe
     - ``tag_pipe/sfl_tag_commit.sv:178``
     - ``respond = 1'b0;``
     - ``respond = 1'b1;``
     - control
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M12
     - data_array
     - ``data/sfl_data_read.sv:254``
     - ``if (!rst_n) stage_p6_q <= '0;``
     - ``if (rst_n) stage_p6_q <= '0;``
     - control
     - ``data_array/tb_sfl_data_array``
     - killed
   * - M13
     - tag_pipe
     - ``tag_pipe/sfl_tag_commit.sv:375``
     - ``to_writeback = 1'b1;``
     - ``to_writeback = 1'b0;``
     - control
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed by ``sfl_tag_pipe_chk``
   * - M14
     - data_array
     - ``data/sfl_data_line_dec.sv:12``
     - ``localparam int unsigned CodeBits = GranuleBits + GranuleCheckBits;``
     - ``localparam int unsigned CodeBits = GranuleBits - GranuleCheckBits;``
     - data
     - ``data_array/tb_sfl_data_array``
     - killed
   * - M15
     - regs
     - ``regs/sfl_regs.sv:362``
     - ``write_sampler = apb_write && name == RegSamplerInterval;``
     - ``write_sampler = apb_write || name == RegSamplerInterval;``
     - data
     - ``regs/tb_sfl_regs``
     - killed
   * - M16
     - ingress
     - ``ingress/sfl_req_table.sv:185``
     - ``line_match[j] = valid_q[j] && !done_onehot[j] && !fresh_onehot[j] && store_table_line_hit[j];``
     - ``line_match[j] = valid_q[j] || !done_onehot[j] && !fresh_onehot[j] && store_table_line_hit[j];``
     - control
     - ``ingress/tb_sfl_ingress``
     - killed
   * - M17
     - ingress
     - ``ingress/sfl_req_table.sv:211``
     - ``order_d.line_dep[i][j] = 1'b0;``
     - ``order_d.line_dep[i][j] = 1'b1;``
     - control
     - ``ingress/tb_sfl_ingress``
     - killed
   * - M18
     - tag_pipe
     - ``tag_pipe/sfl_tag_prepare.sv:73``
     - ``install_word.reused = 1'b0;``
     - ``install_word.reused = 1'b1;``
     - control
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M19
     - stash_rsp
     - ``rsp/sfl_stash_rsp.sv:122``
     - ``3'b100: slot_d.used = slot_q.used + 1'b1;``
     - ``3'b100: slot_d.used = slot_q.used - 1'b1;``
     - data
     - ``stash_rsp/tb_sfl_stash_rsp``
     - killed
   * - M20
     - regs
     - ``regs/sfl_regs.sv:82``
     - ``localparam logic [ErrKinds-1:0] IrqEnableReset = 14'h3FF4;``
     - ``localparam logic [ErrKinds+1:0] IrqEnableReset = 14'h3FF4;``
     - data
     - ``regs/tb_sfl_regs``
     - equivalent (eqy)
   * - M21
     - predictor
     - ``repl/sfl_predictor.sv:473``
     - ``err_d.index = entry_index(train_t1_q.row, !train_miss_err_t1);``
     - ``err_d.index = entry_index(train_t1_q.row, train_miss_err_t1);``
     - data
     - ``predictor/tb_sfl_predictor``
     - killed
   * - M22
     - axi_master
     - ``axi/sfl_axi_id_table.sv:102``
     - ``.wr_mask({EntryBits{1'b1}}),``
     - ``.wr_mask({EntryBits{1'b0}}),``
     - data
     - ``axi_master/tb_sfl_axi_master``
     - killed
   * - M23
     - regs
     - ``regs/sfl_regs.sv:477``
     - ``control_d.maint_set = value[SetBits-1:0];``
     - ``control_d.maint_set = value[SetBits+1:0];``
     - data
     - ``regs/tb_sfl_regs``
     - equivalent (eqy)
   * - M24
     - partition_ctrl
     - ``partition/sfl_partition_ctrl.sv:203``
     - ``part_flags.learned[p] = !counters_q[p].selector[SelectorBits-1];``
     - ``part_flags.learned[p] = !counters_q[p].selector[SelectorBits+1];``
     - data
     - ``partition_ctrl/tb_sfl_partition_ctrl``
     - killed by ``sfl_partition_ctrl_chk``
   * - M25
     - sampler
     - ``repl/sfl_sampler.sv:239``
     - ``age_s1[e] = row_s1.stamp - row_s1.entry[e].stamp;``
     - ``age_s1[e] = row_s1.stamp + row_s1.entry[e].stamp;``
     - data
     - ``predictor/tb_sfl_sampler``
     - killed
   * - M26
     - victim_sel
     - ``repl/sfl_victim_sel.sv:95``
     - ``owner_at_min_p2[w] = |(owner_step_p2[w] & part_flags.at_or_under_min[req_p2.owner[w]]);``
     - ``owner_at_min_p2[w] = |(owner_step_p2[w] | part_flags.at_or_under_min[req_p2.owner[w]]);``
     - data
     - ``victim_sel/tb_sfl_victim_sel``
     - killed by ``sfl_victim_sel_chk``
   * - M27
     - common
     - ``common/sfl_secded_dec.sv:14``
     - ``localparam int unsigned HAMMING_W = CHECK_W - 1;``
     - ``localparam int unsigned HAMMING_W = CHECK_W + 1;``
     - data
     - ``secded/tb_sfl_secded``
     - killed
   * - M28
     - regs
     - ``regs/sfl_regs.sv:366``
     - ``write_maint_arg = apb_write && name == RegMaintArg;``
     - ``write_maint_arg = apb_write || name == RegMaintArg;``
     - data
     - ``regs/tb_sfl_regs``
     - killed
   * - M29
     - tag_pipe
     - ``tag_pipe/sfl_repl_update.sv:50``
     - ``repl_new_p3.way[w].etr = repl_old_p3.way[w].etr - etr_t'(1);``
     - ``repl_new_p3.way[w].etr = repl_old_p3.way[w].etr + etr_t'(1);``
     - data
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M30
     - tag_pipe
     - ``tag_pipe/sfl_tag_update.sv:43``
     - ``.poison(1'b0),``
     - ``.poison(1'b1),``
     - data
     - ``tag_pipe/tb_sfl_tag_pipe``
     - killed
   * - M31
     - tag_pipe
     - ``tag_pipe/sfl_tag_commit.sv:213``
     - ``end else if (s2.tracker.hit) begin``
     - ``end else if (1'b0) begin``
     - control
     - ``top/dirty_victims``
     - killed by ``sfl_slice_own_chk``
   * - M32
     - sampler
     - ``repl/sfl_sampler.sv:356``
     - ``write_data_s2.stamp = eval_s2_q.stamp + 1'b1;``
     - ``write_data_s2.stamp = eval_s2_q.stamp - 1'b1;``
     - data
     - ``predictor/tb_sfl_sampler``
     - killed by ``sfl_sampler_chk``
