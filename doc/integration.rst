Integration
===========

The slice is delivered as hand-written SystemVerilog with the top module
``sfl_slice``. It has one clock, one asynchronous reset and three interfaces:
the credit-based mesh port, a 512-bit AXI4 master and an APB4 slave. Its RAMs
sit behind two wrapper modules, which a chip team maps to its own memories.
Behaviour at the ports and the register map are given in the Sweetfern-LLC
slice interface, and this note covers what is needed to build the slice into
a chip.

Files
-----

Every file list holds paths relative to the repository root, with the package
first and the common library before the units. Each unit folder under
``rtl/`` has a ``files.f`` that puts its private package, where it has one,
ahead of its modules.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - File
     - Contents
     - Used for
   * - ``rtl/sfl_slice.f``
     - ``rtl/sfl_pkg.sv``, ``rtl/common.f``, the ``files.f`` of the eleven
       unit folders and ``rtl/sfl_slice.sv``
     - synthesis and simulation of the slice
   * - ``rtl/common.f``
     - SECDED package, encoder and decoder, the two RAM wrappers, FIFO,
       round-robin arbiter, age matrix and reset synchronizer
     - every build
   * - ``rtl/<unit>.f``
     - one unit with the package and the common library
     - unit lint, tests and layout
   * - ``rtl/chk/sfl_slice_chk.f``
     - the bound checkers of every unit and common module, and the slice's
       ownership checker
     - simulation only
   * - ``dv/macros/*.sv``
     - simulation models of the three ASAP7 macros
     - simulation with ``SFL_ASAP7_MACROS``
   * - ``syn/config.mk``, ``syn/constraint.sdc``
     - the OpenROAD flow configuration and the SDC
     - synthesis and layout
   * - ``sw/include/sfl_regs.h``
     - register offsets, fields, reset values, command codes and error types
     - software and the top-level testbench

The checkers attach themselves with ``bind``, so adding
``rtl/chk/sfl_slice_chk.f`` after ``rtl/sfl_slice.f`` is all a simulation
build needs. They must be left out of synthesis. The RTL uses packages and
packed structs across unit boundaries, and the project reads it with
Verilator, slang and Yosys with ``read_slang`` (``SYNTH_HDL_FRONTEND = slang``
in ``syn/config.mk``). No other front end has been tried.

Defines and parameters
----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Name
     - Kind
     - Default
     - Effect
   * - ``SFL_SET_BITS``
     - define
     - 11
     - Set-index bits S, 2,048 sets at 11. The layouts, gate-level runs and
       ``make quality`` build with 8 (256 sets). Only 11 and 8 are built and
       tested.
   * - ``SFL_ASAP7_MACROS``
     - define
     - not defined
     - Tiles every wrapper array over 4,096 bits onto ASAP7 macros.
       ``syn/config.mk`` defines it. Without it every array is a flop array.
   * - ``SYNTHESIS``
     - define
     - not defined in simulation
     - Leaves out the initial block that gives the flop arrays random
       contents in simulation.
   * - ``AxiIdBits``
     - parameter of ``sfl_slice``
     - 6
     - AXI ID width on both channels, 2^``AxiIdBits`` IDs on each.
       ``PARAMS.AXI_ID_W`` reads it. The top-level cases run at 6, and the
       AXI master's unit test also at 3
       (``unit/axi_master/tb_sfl_axi_master_id3``).

The other sizes in ``rtl/sfl_pkg.sv`` are fixed by the interface
specification (Sweetfern-LLC slice interface, Parameters) and are not meant to
be changed.

RAMs and macros
---------------

Every array of the slice is an instance of one of two wrappers in
``rtl/common``. The rest of the RTL never sees a memory port of its own, so a
team maps the slice to its memories by rewriting the macro branch
(``g_macro``) of these two modules.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Wrapper
     - Behaviour the slice relies on
   * - ``sfl_ram_1p``
     - One port with ``en`` and ``we``. The read data appears in the cycle
       after an enabled read. No write mask.
   * - ``sfl_ram_1r1w``
     - One read port and one write port on the same clock, with a per-bit
       write mask. The read data appears in the cycle after an enabled read,
       and a read of the address written in the same cycle returns the old
       word.

Arrays of 4,096 bits or less stay as flops in every build. With
``SFL_ASAP7_MACROS`` a larger array is tiled onto the macros below, with a
registered row select after the tiles. The arrays, their shapes and their
tile counts per unit are listed in Microarchitecture, RAMs.

.. list-table::
   :header-rows: 1
   :widths: 24 16 32 14 14

   * - Macro
     - Wrapper
     - Organization
     - Tiles at S = 11
     - Tiles at S = 8
   * - ``fakeram7_256x256``
     - ``sfl_ram_1p``
     - 256 x 256, single port, no write mask
     - 256
     - 32
   * - ``fakeram_256x64``
     - ``sfl_ram_1p``
     - 256 x 64, single port, no write mask
     - 128
     - 16
   * - ``fakeregfile_128x64``
     - ``sfl_ram_1r1w``
     - 128 x 64, one read and one write port, per-bit write mask
     - 299
     - 105

``sfl_ram_1p`` fills a word with columns of the 256-bit macro and puts a
remainder of up to 64 bits on one 64-bit macro. Only the data array uses it.
Each of its 16 way banks is split by the high set bits into sub-banks of 256
words of 576 bits, eight per way at S = 11 and one at S = 8, so that a read
and a write of one way conflict in one sub-bank only. The full-size
synthesis counted the 683 macros of the S = 11 column (``make synth``,
Physical design, Full-size synthesis), and the 14 unit netlists at 256 sets
hold the 153 of the S = 8 column (Physical design, Netlists).

Points to keep when a wrapper is mapped to other memories:

- No array needs initial contents or a reset. The initialization sweep writes
  every tag, replacement-state and predictor word after reset, and the
  simulation models start from random contents (Microarchitecture, RAMs).
- The flop arrays and the macro models hold the last read word while the
  enable is low. The RAM unit tests check read data only in the cycle after
  the read, and we have not checked whether any unit reads it later, so a
  replacement memory should also hold it.
- The slice protects tags, data and predictor entries with its own SECDED and
  needs no error correction in the memories. Errors are injected in tests
  through the RAM models (Test plan, ECC and poison).
- The ASAP7 platform ships the macros as black boxes. The models in
  ``dv/macros`` are our own. ``make lint`` and ``make elab`` check the
  macro-mapped wrappers at a tiled size, and ``unit/ram/tb_sfl_ram_macro`` of
  ``make test`` runs them against the models.

Clock and reset
---------------

``clk`` is the only clock, and every port is synchronous to its rising edge,
APB included. ``syn/constraint.sdc`` defines it at 1,876 ps (533 MHz). The
RTL holds no clock gate and no clock crossing.

``rst_n`` is an asynchronous active-low reset. ``sfl_slice`` passes it
through ``sfl_rst_sync``, two flops that assert the internal reset at once and
release it at the second rising edge with ``rst_n`` high, and that output
drives the asynchronous reset of every flop. A team replaces
``sfl_rst_sync`` with its own reset synchronizer cell. The reset tree is one
unbuffered net until the flow's repair step buffers it after global placement,
so recovery and removal are timed from then on (``syn/pre_place.tcl`` turns
them off before). The top-level cases of ``make test`` hold ``rst_n`` low
from a pulse between two clock edges up to 24 cycles, and the gate-level
reset runs for 8 cycles.

The mesh station's port toward the slice and the AXI interconnect's port must
be reset with the slice (Sweetfern-LLC slice interface, Clock and reset).

After the release the maintenance engine runs the initialization sweep over
the tags and replacement state while the predictor and sampler run their own
sweeps. When all three are done, ``STATUS.INIT_DONE`` is set and the slice
returns its 32 request and 32 write-data credits. The bound on the sweep is
given in Sweetfern-LLC slice interface, Clock and reset. Every top-level
case of ``make test`` fails if its first credit comes more than four cycles
after that bound at 2,048 sets. At 256 sets ``make gls-reset-slice`` saw the
first credit 1,028 cycles after the release and all 64 after it, on unit
netlists of older RTL (Physical design, Runs).

Constraints
-----------

``syn/constraint.sdc`` serves the full slice and every unit or part laid out
as its own top. For ``sfl_slice`` it applies only the clock and the budgets of
the slice ports:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Setting
     - Value
     - Applies to
   * - input delay, maximum and minimum
     - 560 ps, 35 ps
     - every input but ``clk``, ``rst_n`` included
   * - output delay, maximum and minimum
     - 560 ps, -10 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``clk``
   * - load
     - 4 fF
     - every output
   * - clock uncertainty and derate
     - none
     - every path, so the chip's jitter and variation margin come out of the
       reported slack

The 560 ps budgets give each side of a slice port 30% of the period. The file
gives the reasons for each value. A chip team replaces them with the budgets of
its mesh station, AXI interconnect and APB bridge.

The rest of the file holds generated port budgets, which apply only when a
unit or a part of a large unit is laid out alone. They are keyed on the design
name, so a layout of ``sfl_slice`` or of a chip ignores them. Between
``BEGIN GENERATED BUDGETS`` and ``END GENERATED BUDGETS`` is one block per
unit. ``make pnr-budgets`` synthesizes every unit at 256 sets, times its ports
with zero port delays and has ``syn/port_budget.py`` rewrite the block with
100 ps of route at each crossing (``BUDGET_ROUTE``). Each of the four units
over 40,000 cells (``sfl_mshr``, ``sfl_ingress``, ``sfl_data_array`` and
``sfl_axi_master``) has a block of part budgets of its own, rewritten by
``make pnr-part-budgets PNR_PARENT=<unit>`` from the unit's budgets and the
synthesis of its parts. Both targets need the OpenROAD flow in ``FLOW_HOME``
and run outside CI. The method is given in Physical design, Port budgets.

The budgets must be regenerated, and committed, after any change to a port
of a unit or part. ``make pnr`` stops a layout whose budgets name a bit that
is not a port of that direction, and other runs print a warning with the
count.

Bring-up
--------

The slice serves traffic with its reset configuration: every partition may
use every way with no minimum quota and a maximum of 65,535 lines, the policy
is chosen by set dueling, and prediction bypass is on. A boot sequence is
therefore short:

#. Release ``rst_n`` together with the mesh and AXI ports. The slice counts
   response credits granted on ``mesh_rsp_credit`` from the first cycle
   after reset and holds none before the mesh grants them.
#. Read ``ID`` (0x5F1C0100) and ``PARAMS`` to confirm the build, which reads
   0x0640100B at 2,048 sets with 6-bit AXI IDs. APB is served from the first
   cycle after reset.
#. Poll ``STATUS`` until ``INIT_DONE`` reads 1, or count the credit pulses at
   the mesh station. The top-level testbench waits for the 64 credits and then
   checks that ``INIT_DONE`` is set.
#. For another partition setup, write ``WAY_MASK[p]``, ``QUOTA[p]``,
   ``PART_GROUP`` and ``POLICY``, then write 1 to ``COMMIT.GO`` and poll until
   ``STATUS.COMMIT_PENDING`` reads 0. These are shadow registers, and a commit
   may be written during the sweep.
#. Write ``IRQ_ENABLE``, ``SCRUB_INTERVAL`` and ``SAMPLER_INTERVAL`` as
   wanted. They take effect at once. At reset every error type but
   ``TAG_CE`` and ``DATA_CE`` raises the interrupt, and the scrubber and
   timed sampler rotation are off.
#. For a predictor reset value other than 96, write ``PRED_RESET_VALUE`` and
   then flush each of the four groups with ``PRED_FLUSH``, writing
   ``MAINT_ARG.GROUP`` before ``MAINT_CMD`` and waiting for
   ``MAINT_STATUS.PRED_DONE`` between them. A maintenance command written
   before ``INIT_DONE`` is refused.

This sequence follows from the register map. The top-level testbench runs each
step in its cases, but not as one boot sequence. The offsets, fields and reset
values are in ``sw/include/sfl_regs.h``, which the testbench includes. Error
handling and the record fields are given in Sweetfern-LLC slice interface,
Errors and interrupt.

Neighbours
----------

The mesh station must:

- keep a credit count per channel and send at most one flit per channel per
  cycle, and only while it holds a credit
- send exactly one write-data flit per write request, in request order and
  never before its request
- sink responses and grant response credits whatever the slice does with
  requests, with at most 255 credits unspent
- tell apart the responses of a transaction ID that it reuses before the
  response, because the slice does not check IDs

The AXI interconnect and memory must:

- take single-beat INCR bursts of 64 bytes at 48-bit addresses, with read and
  write IDs from pools of their own, and W beats before, with or after their
  AW
- answer every transaction, in any order across IDs, which the slice needs
  for progress
- carry an 8-bit poison mask per line on ``RUSER`` and ``WUSER``. A memory
  system without poison ties ``axi_ruser`` to zero.

The slice does not check ``RLAST``, and it takes any nonzero response,
``EXOKAY`` included, as an error.

The APB bridge sees a slave with no wait states, except for a transfer set up
while the logic is still in reset. It raises ``PSLVERR`` for an unmapped or
misaligned address and for a write to a read-only register, and ignores
``PPROT``. ``slice_irq`` is a level. The full rules are in Sweetfern-LLC slice
interface, Clock and reset, Mesh port, AXI4 master and Register map. The
performance figures assume that the mesh grants 32 response credits and
returns each one in the cycle after its response (Sweetfern-LLC slice
interface, Performance).

Known issues
------------

``dv/known_issues.txt`` lists the tests that fail and stay in the suite. The
open items of the design and its verification are listed in Sweetfern-LLC
system-cache slice, Known issues, and in detail in Physical design (Layouts
and Gate-level simulation), Formal proofs (Not proved), Replacement quality
(Known issues) and Test plan (Soak). For integration the main ones are these:

- The slice has not been laid out whole. Units are laid out one at a time at
  256 sets. One unit and two parts miss timing, and the four units over
  40,000 cells are laid out as parts, most of which have no layout yet
  (Physical design, Layouts).
- The full-size synthesis was run on older RTL (Physical design, Full-size
  synthesis).
- The whole slice as gates has run one directed traffic test in Icarus but
  not the top-level testbench, and the gate-level runs carry no delays
  (Physical design, Gate-level simulation).
