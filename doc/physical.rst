Physical design
===============

The slice is synthesized and timed whole at full size (``make synth``), and
laid out unit by unit at 256 sets, with the four units over 40,000 cells laid
out as their parts (``make pnr``). The 256-set slice has about 370,000 cells,
the sum of the unit table below, and does not route within the time a machine
is held. Every run uses the stock OpenROAD flow with ``syn/config.mk`` and
``syn/constraint.sdc``, at 1,876 ps, with the WC and BC corners of the ASAP7
PDK.

Units
-----

Each unit was synthesized alone at 256 sets (``make budget-unit-<unit>``),
which gives its size and the port timing used for its budgets. Cell counts
include the macros, and areas are those of the synthesized netlist. The rows
of the AXI master, MSHR file and data array were synthesized before each was
divided into parts, which moved their logic into modules without changing it.
The ingress and tag pipeline rows are of the RTL before the store registered
its line matches and the commit gathered its counter valids into enables. The
present gate-level netlists (Gate-level simulation) differ from these counts by
at most about 500 cells per unit, except the ingress (61,900), the tag
pipeline (32,252), the data array (69,925), the write-back buffer (23,416)
and the response unit (12,568),
whose rows here were synthesized before those changes, the one-hot P5 selects
and the response unit's registered inputs.

.. csv-table::
   :header: "Unit", "Cells", "Macros", "Area (um2)", "Laid out"
   :widths: 26, 12, 10, 12, 40

   ``sfl_predictor``, "1,890", 16, "4,618", whole
   ``sfl_err_rec``, "4,605", 0, 688, whole
   ``sfl_stash_rsp``, "3,270", 18, "5,396", "whole, at 25% utilization"
   ``sfl_victim_sel``, "8,671", 0, 552, whole
   ``sfl_maint``, "8,684", 0, "1,192", whole
   ``sfl_sampler``, "11,584", 17, "6,026", "whole, at 25% utilization"
   ``sfl_regs``, "12,740", 0, "1,612", whole
   ``sfl_partition_ctrl``, "12,888", 0, "1,670", whole
   ``sfl_wbb``, "25,499", 10, "6,454", whole
   ``sfl_tag_pipe``, "33,728", 30, "12,358", whole
   ``sfl_axi_master``, "43,702", 0, "6,439", as parts
   ``sfl_ingress``, "59,347", 10, "11,014", as parts
   ``sfl_mshr``, "63,200", 4, "9,843", as parts
   ``sfl_data_array``, "79,801", 48, "107,015", as parts

Floorplan
~~~~~~~~~

Every unit is drawn square at 40% core utilization with a 2 um halo around
each macro, unless ``syn/config.mk`` sets a utilization or halo for that
design. A unit whose macros would take over half of the core gets 25%:

- ``sfl_stash_rsp``, whose 18 register-file macros with their halos fill 61%
  of a core at 40%. The channels between its macros then hold no cell row,
  and CTS found no site for a dummy load there (DPL-0036).
- ``sfl_sampler``, whose 17 macros would fill 53% at 40%.

``sfl_predictor`` passes at 40% with macros that fill 63% of its core.

The macro placer packs macros halo to halo, and the rows stop 2 um from every
macro (the platform's ``MACRO_ROWS_HALO_X`` and ``MACRO_ROWS_HALO_Y``), so
with the 2 um placement halo a channel between two macros holds no row. This
is what left the stash's dummy load without a site. ``sfl_wdb``,
``sfl_mshr_targets`` and ``sfl_data_way`` came out of the macro placer with
macros whose pins face such a channel or the core edge, so ``syn/config.mk``
gives them a 4 um placement halo, which leaves 4 um of rows in each channel.
The write-data buffer and the target lists are also drawn at 25%, because
their macros with the wider halos would fill over 90% of a core at 40%.

A part with wide buses can have more pins than its die edge holds, and pin
placement then stops (PPL-0024). ``syn/pre_place.tcl`` draws such a part's
core at 40% inside a wider margin (``core_margins``), sized so that about a
fifth of the pin slots on M4 and M5 stay free. The margin is set there rather
than in ``syn/config.mk``, because every edit of that file makes the
gate-level netlists' digest stale. The parts that need it are the fill
engine, the data array's access and read parts and the MSHR table (Units over
40,000 cells).

The flow sources ``syn/pre_place.tcl`` inside a procedure, so the file sets
``::sta_recovery_removal_checks_enabled`` by its global name to turn the
recovery and removal checks off before placement. A plain ``set`` would leave
those checks on until ``repair_design``. A floorplan of ``sfl_ingress_issue``
with them on reported -1,454 ps of recovery slack on the unbuffered reset net,
and RSZ-0062 from the floorplan's timing repair, and with them off its worst
slack was +40.1 ps (older RTL, before the pick moved into the request table).

In the slice both ends of a combinational path through a unit face the same
neighbour, but laid out alone the path can cross the die twice.
``syn/pre_place.tcl`` can place the buses of such a path as one pin group on
one edge (``pin_groups``). No unit has such a path across its ports now. The
only group left is the write-back buffer's P1 lookup answer
(``wbb_pipe_lookup_p1``, 7 pins), which its layouts were made with.

Clock tree
~~~~~~~~~~

CTS gives the macro clock pins a tree of their own, branched off beside the
top buffer of the register tree, and inserts delay buffers where the two trees
differ at WC. Neither the flow's parasitic estimates nor the extraction change
wire resistance and capacitance between corners, so a stage whose delay is
mostly wire shrinks far less from WC to BC than a stage of buffers. With the
flow's own arguments each macro leaf buffer of ``sfl_stash_rsp`` drives four
25 fF clock pins 26 um to 42 um away, and the two trees that are even at WC
part at BC. The macros' clock then comes after the registers', which fails
hold on the register-to-macro write data (Misses and unfinished layouts).

``syn/config.mk`` passes ``-macro_clustering_size 2`` to CTS for every top,
which gives each register file (two clock pins) or each pair of single-port
RAMs a leaf buffer of its own. ``syn/clock_latency.tcl`` runs after CTS and
writes the clock arrival at the macro and register clock pins at each corner
into the CTS log.

We compared CTS arguments on one placement of ``sfl_stash_rsp`` from the
present RTL, with placement parasitics and before hold repair. The arrivals
are at BC in ps, the late one at the macro clock pins (which captures the
write data) and the early one at the register clock pins (which launches it).

.. csv-table::
   :header: "Added to the flow's arguments", "Macro late, mean / most", "Register early, least / mean", "Worst hold", "Hold TNS (ns)"
   :widths: 36, 18, 18, 12, 12

   none, 315.0 / 349.7, 247.3 / 270.6, -77.6, -39.2
   ``-macro_clustering_size 2``, 306.7 / 357.7, 256.5 / 279.9, -66.7, -21.8
   "``-macro_clustering_size 2 -macro_clustering_max_diameter 30`` (or 10)", 308.4 / 395.1, 265.9 / 289.2, -104.2, -22.3
   ``-macro_clustering_max_diameter 20``, 319.0 / 359.0, 247.3 / 270.6, -80.9, -47.1
   ``-distance_between_buffers 20``, 335.1 / 378.6, 271.9 / 294.9, -66.7, -34.9
   ``-distance_between_buffers 40``, 312.3 / 345.7, 245.8 / 272.1, -69.2, -34.5
   ``-buf_list BUFx8_ASAP7_75t_R``, 301.2 / 331.0, 227.8 / 250.2, -81.1, -46.1
   ``-no_insertion_delay``, 389.5 / 494.3, 247.5 / 268.7, -221.2, -128.4

One macro per leaf buffer narrows the mean gap from 44 ps to 27 ps and nearly
halves the hold TNS, but its tree is two or three buffers deep, so the latest
macro pin still comes 101 ps after the earliest register pin. A cluster
diameter of 10 um or 30 um splits the macro tree further and spreads it more,
and at 10 um without ``-macro_clustering_size`` detailed placement finds no
site for a leaf buffer between the macros (DPL-0036). ``-no_insertion_delay``
puts the macro pins into the register tree, but sink clustering leaves each
macro pin a cluster of its own, hung straight from a branch buffer with up to
ten of them. A smaller clock buffer (``-buf_list``) speeds up the register
tree at BC more than the macro tree. Latency balancing at BC instead of WC
(``sta::set_cmd_scene`` before CTS) built the same tree as the flow's
arguments.

The layout of ``sfl_stash_rsp`` from ``make pnr`` with this setting needed
1,897 hold buffers after CTS and 347 more after global route, and passes with
+1.9 ps of BC hold (Layouts). In that layout the macros' late clock at BC
comes 8.7 ps after the registers' on average and 14.3 ps at the latest pin.
``sfl_mshr_targets`` with the same setting meets BC hold with +6.6 ps, where
it had missed by 2.6 ps before the setting.

Units over 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~

``sfl_axi_master``, ``sfl_data_array``, ``sfl_ingress`` and ``sfl_mshr`` have
not been laid out whole, because a unit of this size needs several hours from
floorplan to sign-off. A smaller set count would not help, because these units
hold per-entry and per-way logic rather than per-set state.

We lay them out in parts, each one module instance of the unit laid out as its
own top (``make pnr PNR_TOP=sfl_mshr_table``). Each of these units contains
only the instances of its parts and the wires between them, so every gate of
the unit lies in some part. ``syn/syn.mk`` names the parts
(``SFL_PARTS_<unit>``), and ``make pnr-part-budgets PNR_PARENT=<unit>``
budgets their ports with ``syn/port_budget.py --parent``:

- A port between two parts is split from both parts' synthesized timing with
  100 ps of route, as between units.
- A port wired straight to a port of the unit takes the unit's own budget for
  that bit, so the parts meet the unit's neighbours as the unit does.
- A port that meets a few gates left in the unit itself (the MSHR file packs
  its 7-bit AXI accept event, the ingress 32 bits) takes the slice port budget
  of 560 ps on each side.

A part with several instances is laid out once. ``syn/port_budget.py
--parent`` budgets every instance with its own connections (each instance of
an array or a generate loop takes its slice of the buses it is wired to) and
gives each port of the part the tightest budget over its instances.

.. csv-table::
   :header: "Unit", "Part", "Cells", "Macros", "Boundaries between parts"
   :widths: 16, 22, 10, 8, 44

   ``sfl_mshr``, ``sfl_mshr_table``, "31,761", 0, "9, all fit (tightest: the fill engine's target read enable into the target lists, +304 ps)"
   ``sfl_mshr``, ``sfl_fill_engine``, "13,634", 0,
   ``sfl_mshr``, ``sfl_mshr_read_queue``, "17,101", 0,
   ``sfl_mshr``, ``sfl_mshr_targets``, 719, 4,
   ``sfl_ingress``, ``sfl_req_table``, "34,900 (older RTL)", 0, "25, all fit (tightest: the store's P0 request into the issue slot, +180 ps)"
   ``sfl_ingress``, ``sfl_req_store``, "13,088", 0,
   ``sfl_ingress``, ``sfl_ingress_mesh``, "12,322", 0,
   ``sfl_ingress``, ``sfl_ingress_issue``, 397, 0,
   ``sfl_ingress``, ``sfl_maint_lock``, "2,583", 0,
   ``sfl_ingress``, ``sfl_wdb``, 420, 10,
   ``sfl_data_array``, "``sfl_data_way_group``, 4 instances", "11,962", 12, "14, all fit (tightest: the access part's bank selects into the way groups, +106 ps)"
   ``sfl_data_array``, ``sfl_data_read``, "14,323", 0,
   ``sfl_data_array``, ``sfl_data_access``, "4,220", 0,
   ``sfl_data_array``, ``sfl_data_write``, "2,987", 0,
   ``sfl_axi_master``, ``sfl_axi_reader``, "28,171", 0, "none, the two sides share no signal"
   ``sfl_axi_master``, ``sfl_axi_writer``, "15,779", 0,

The parts are:

- MSHR file: the entry table with its lookups, the fill engine, the AR request
  queue, and the target lists with their RAM, the registered P4 write and the
  choice of target place. The table hands every entry's next target place to
  the target-list part, so the late P3 index selects it there. The table also
  claims the entry of the head R beat and registers the fields the fill engine
  needs for the walk's first cycle, so the fill engine takes one entry rather
  than the whole table. The target lists register their RAM's read data, and
  the fill engine reads each target a cycle earlier, so the data reaches F2
  when it did before (Microarchitecture, MSHRs and fills).
- Ingress: the request table (entry state, order matrices, retry waits, the
  ready vector, the oldest-ready pick with its pick register, and the
  starvation holds), the request store (the stored requests, their registered
  line compare at acceptance and the P0 read), the mesh side (pending-write queue,
  flit pairing, credit returns and error events), the issue slot (the grant
  register), the maintenance lock with the slot share, and the write-data
  buffer. The table makes the pick from its own registers and the lock's, so
  no path of the issue decision leaves a part and comes back into it within
  its cycle (Microarchitecture, Ingress).
- Data array: four way groups (four ways with their banks, macros and write
  selects, their own registered P5 selects and the select among the four),
  the access part (P4 register, bank conflicts, the held write, the fill port,
  the bank-select decode and its own copy of the P7 set and way), the read part
  (P5 register, the select among the four groups, ECC decode, merge and the P6
  registers) and the write part (P6 encoder and P7 register).
- AXI master: the read side (read ID table, AR register, R stage and R beat
  FIFO) and the write side (write ID table, AW and W slot and B stage).

Every part is under the 40,000 cells past which the requirements lay out a
block at reduced size or in smaller pieces. The figures come from
``make budget-unit-<part> PNR_SET_BITS=8`` and
``make pnr-part-budgets PNR_PARENT=<unit>`` on the present RTL.

Each part, and the two units ``sfl_regs`` and ``sfl_maint``, was run through
the stock flow to pin placement only, at 256 sets:
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk SFL_TOP=<part>
SFL_SET_BITS=8 SFL_BUDGET_CHECK=strict synth floorplan 3_2_place_iop``. This
covers synthesis, floorplan, macro placement, tap cells, the power grid, the
global placement without pins and pin placement, and stops before global
placement proper. ``syn/floorplan_check.tcl``, run on the result with the
flow's ``run`` target (``RUN_SCRIPT=syn/floorplan_check.tcl``), measures the
die and the pins and finds the side of each macro that holds its pins. A part
passes when every step ends without an error, every pin is placed and every
macro has at least one cell row beside its pins. Every budget bit of the SDC
matched a port in every run.

Cells are those of the synthesized netlist, of the present RTL unless the row
says older RTL, core and die are square, and pins are counted against the
slots that pin placement finds on M4 and M5. The floorplans of the fill
engine, the target lists, the read part and the way group are of the present
RTL. The others are of the RTL before the parts' boundaries were registered,
and those of the request table, the issue slot and the maintenance lock of a
request table that still held the stored requests. The last column gives the least time that the part's budgets leave
inside it, over its input, output and through paths, from
``syn/port_margin.py`` on the port timing that the present
``syn/constraint.sdc`` was generated from.

.. csv-table::
   :header: "Part", "Cells", "Macros", "Core / die (um)", "Pins / slots", "Floorplan", "Least time left at a port (ps)"
   :widths: 16, 7, 6, 9, 11, 28, 23

   ``sfl_mshr_table``, "31,761", 0, 102 / 138, "4,672 / 5,688", "pass with an 18 um margin, PPL-0024 at the default (4,352 slots), older RTL", "+129.6, ``mshr_pipe_free_count``"
   ``sfl_fill_engine``, "13,634", 0, 73 / 77, "2,321 / 3,144", "pass at the default margin", "+60.4, ``data_mshr_fill_ready`` to ``mshr_axi_read_rsp_ready``"
   ``sfl_mshr_read_queue``, "17,101", 0, 76 / 80, "133 / 3,280", pass, "+212.6, ``pipe_mshr_cmd_p3``"
   ``sfl_mshr_targets``, 719, 4, 69 / 73, "311 / 2,988", "pass at 25% with a 4 um halo, at 40% and 2 um all 4 macros had their pins on a channel or edge without a row", "+100.4, ``fill_target_read_en_f0``"
   ``sfl_req_table``, "34,900", 0, 115 / 119, "784 / 4,912", "pass, older RTL", "+118.8, ``table_pipe_starve`` (older RTL, before the acceptance came off the table's long chains)"
   ``sfl_req_store``, "13,088", 0, , , not run, "+88.4, ``store_issue_req_p0``"
   ``sfl_ingress_mesh``, "12,322", 0, 64 / 68, "1,553 / 2,760", pass, "+54.6, ``mesh_req_addr`` to ``mesh_table_req``"
   ``sfl_ingress_issue``, 397, 0, 45 / 50, "432 / 2,000", "pass, older RTL", "+77.1, ``store_issue_req_p0`` to ``ingress_pipe_op_p0``"
   ``sfl_maint_lock``, "2,583", 0, 27 / 31, "464 / 1,236", "pass, older RTL", "+19.4, ``pipe_stall`` to ``ingress_maint_op_taken``"
   ``sfl_wdb``, 420, 10, 107 / 111, "1,237 / 4,560", "pass at 25% with a 4 um halo, at 40% and 2 um all 10 macros had their pins on a channel or edge without a row", "+87.3, ``ingress_pipe_stall_req``"
   ``sfl_data_way_group``, "11,962", 12, 257 / 261, "2,372 / 10,796", "pass with a 4 um halo", "+49.3, ``access_group_select``"
   ``sfl_data_read``, "14,323", 0, 71 / 157, "4,734 / 6,492", "pass with a 43 um margin", "+164.9, ``group_read_word_p5``"
   ``sfl_data_access``, "4,220", 0, 40 / 80, "2,573 / 3,264", "pass with a 20 um margin, PPL-0024 at the default (1,764 slots), older RTL", "+53.1, ``pipe_stall`` to ``access_way_select``"
   ``sfl_data_write``, "2,987", 0, 36 / 40, "1,124 / 1,596", "pass, older RTL", "+576.9, ``read_write_line_p6``"
   ``sfl_axi_reader``, "28,171", 0, 102 / 106, "1,285 / 4,340", pass, "+134.1, ``mshr_axi_read_rsp_ready``"
   ``sfl_axi_writer``, "15,779", 0, 76 / 80, "1,407 / 3,288", pass, "+355.7, ``wbb_axi_write_req_valid`` to ``axi_wbb_write_req_ready``"
   ``sfl_regs``, "12,619", 0, 63 / 67, "2,202 / 2,744", pass, "+64.3, ``apb_pstrb`` to ``regs_err_ctrl``"
   ``sfl_maint``, "9,169", 0, 57 / 61, "460 / 2,468", pass, "+126.8, ``maint_status``"

The floorplans found no PDN, MPL or TAP error. With the default margin, pin
placement stopped on the parts whose pins outnumber the slots (PPL-0024). The
fill engine's 2,321 pins would fit the default margin, but it is still drawn
inside the 55 um margin that its layout was made with, and the read part's
margin came down from 135 um to 43 um, because the boundaries that carried the
whole MSHR table and sixteen way words moved.

These ports have less than 100 ps inside their part under the present budgets:

- ``sfl_fill_engine``: ``data_mshr_fill_ready`` to
  ``mshr_axi_read_rsp_ready`` (+60.4 ps).
- ``sfl_req_store``: ``store_issue_req_p0`` (+88.4 ps).
- ``sfl_ingress_mesh``: ``mesh_req_addr`` to ``mesh_table_req`` (+54.6 ps).
- ``sfl_ingress_issue``: ``store_issue_req_p0`` to ``ingress_pipe_op_p0``
  (+77.1 ps).
- ``sfl_maint_lock``: ``pipe_stall`` to ``ingress_maint_op_taken``
  (+19.4 ps).
- ``sfl_wdb``: ``ingress_pipe_stall_req`` (+87.3 ps).
- ``sfl_data_way_group``: ``access_group_select`` (+49.3 ps) and
  ``group_read_word_p5`` (+74.0 ps).
- ``sfl_data_access``: ``pipe_stall`` to ``access_way_select`` (+53.1 ps).
- ``sfl_regs``: ``apb_pstrb``, ``apb_pwrite``, ``apb_psel`` and
  ``apb_penable`` to ``regs_err_ctrl`` (+64.3 ps to +78.3 ps).

The data array's hit response was combinational from the RAM macros through a
way group, the read part's select and ECC decode into the response unit, and
left those parts -1.0 ps and +1.4 ps. The read part now registers the
response in P6, so the response leaves the data array from a flop. With the
request table's registered line matches as well, the idle read-hit latency is
12 cycles (``top/perf_read_hit_latency``). The
target lists now hold the write-data read valid in a flop of their own,
loaded from the next state of the fill engine's room bit, so the room bit no
longer passes through the part to ``mshr_ingress_wdb_read``.
The issue slot once missed its layout on a path that had over 150 ps inside
the part in synthesis, before the pick moved into the request table, so these
margins do not settle a layout.
``sfl_regs`` passes its layout with +3.2 ps on the same APB inputs to its
error controls (``apb_psel`` to ``regs_err_ctrl``), a path that had +64.3 ps
in synthesis. The read part's through path from ``group_read_word_p5`` to
the write-back data had +70.6 ps in synthesis and missed its first layout, so
the read part now registers the write-back data (Misses and unfinished
layouts).

Port budgets
------------

The slice's own ports take the neighbour blocks' budget of 560 ps on each
side. A port between two units gets a budget from both sides, so the driver's
output delay, the route and the receiver's input delay add up to the period.
``make pnr-budgets`` works in three steps:

- Every unit is synthesized at 256 sets and timed with zero port delays
  (``syn/port_timing.tcl``). For each port bit this gives the time the unit
  needs on its side (input to register with setup, register to output with
  clock to output) and every combinational path from an input bit to an
  output bit.
- ``syn/port_budget.py`` joins the units bit by bit as ``rtl/sfl_slice.sv``
  connects them, with the error-event slices and the wake-up struct resolved
  from ``rtl/sfl_pkg.sv``. Each boundary bit gets its latest arrival and
  earliest required time over every path through it, with 100 ps of route at
  every boundary. The spare time of the worst path through a bit is shared
  equally among the units' parts of that path, where a combinational path
  through a unit counts as a part of its own. Between two registers this is
  the middle of the spare time.
- The budgets are rounded up to 5 ps and written into a generated block of
  ``syn/constraint.sdc`` keyed on the design name.

A bit keeps the budgets it already has in ``syn/constraint.sdc`` while every
unit on it still has 50 ps to spare under them, on its own paths and on every
combinational path through it. Only new bits and bits whose units no longer
fit are split again, so an RTL change moves the budgets of the changed units
and of the boundaries they no longer meet, and a layout of an unchanged unit
stays valid. ``PORT_BUDGET_FLAGS=--fresh`` splits every bit again, and
``--fresh-ports <buses>`` splits the named buses again, for a boundary that
has gained a register on one side and whose kept budgets still describe the
combinational path. The table ends with the number of bits kept. The present
budgets split three buses against the port timing of their units' present
RTL: the 64 ahead-mask bits of the starvation hold, the 25 bits of the
victim's way index and pick (``victim_pipe_result_p3``), after the victim
selector registered its pick, and the 590 bits of the write-back data
(``data_wbb_data_p6``), after the read part took over its register. Every
other unit boundary bit kept its budget. Among the ingress parts, the mesh side's accept and request bits were
split again because the request table no longer met them with 50 ps to
spare, and the 32 bits of the store's line matches with ``--fresh-ports
store_table_line_hit``, because the store registers them. The other bits
between parts kept their budgets.

The SDC counts the budget bits it applies. Under ``make pnr``
(``SFL_BUDGET_CHECK=strict``) a bit that is not a port of the design, or a
port of the other direction, stops the layout. Other runs of the flow only
print the count and the first such bits, because port timing and gate-level
netlists are synthesized before the budgets of new RTL exist.

``syn/port_budget.py`` checks that every combinational path whose two boundary
bits fit gets at least its own delay between its splits before rounding, and
stops otherwise, so every budget it writes meets this. It writes ``syn/constraint.sdc`` and the boundary table only when every boundary
fits. Otherwise it prints the table and stops, and the SDC is left as it was.

The spare time of a chain is shared among all of its parts, rather than split
at the middle of each boundary, because a middle split leaves a unit's
combinational path in mid-chain with no margin however much the chain has.
The response unit's second layout and the write-back buffer's first global
route failed on such paths, both on older RTL.

Minimum delays are 35 ps on both sides of a unit boundary. A receiver assumes
its earliest input is a flop's clock-to-output with no logic, so every driver
must hold its outputs that long.

A unit laid out alone has a clock tree of its own, so its port delays are
referenced to the clock at one of its flops (``-reference_pin``). Otherwise
the insertion delay of its tree counts as a hold violation on every input,
which stopped the one layout of the whole MSHR file in CTS (14,531 failing
endpoints).

The reference is the first clock pin of ``all_registers`` whose cell is not a
block. ``all_registers`` also returns the clock pins of the RAM macros,
because they have setup and hold checks, and the macros' tree arrives up to
about 100 ps after the flops' at BC (Clock tree). A macro reference would add
that gap to the hold margin of every input and take it from every output's
setup budget. ``syn/reference_check.tcl`` writes the constraints out with
``write_sdc`` and reads back every reference pin. At floorplan it stops the
flow when one is on a block, or when a port delay of a budgeted top has none,
and the sign-off check of ``make pnr`` fails the same way and names the pin
and its cell in the summary (``port delay reference``). ``make pnr-table``
fails a summary without that line. The layouts made before this rule have no
such line, and their reference was a flop too (Layouts).

The reference is one flop among the unit's thousands, so each port budget
also carries the skew between that flop's clock and the clock of the flop
that the port path meets inside the unit. In the routed layouts that skew is
within the spread of the register tree, about 15 ps in the small units and up
to about 80 ps in the response unit after CTS.

Combinational boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

Many boundaries are combinational on both sides. The MSHR file's lookup
returns to the tag pipeline in the same cycle, and the victim selector's P3
result, which leaves a flop of the victim selector, is combinational into
the tag pipeline's commit. The write tracker's lookup and the
stash override also answer in P1, but each starts from its own unit's copy of
the P1 request (Microarchitecture, Pipeline). We had three
choices for them:

- Lay the units out together. The tag pipeline, victim selector, partition
  controller and MSHR file make one layout of over 110,000 cells, which does
  not route in the time a machine is held.
- Register the boundary, or take the late signal off the path, where the
  receiving unit can do so without moving a latency or throughput target.
- Budget each side from its synthesized timing, as above, which keeps one
  SDC and shows every shortfall at its boundary.

We registered or cut every chain that did not fit, and budget the rest. The
chains that crossed three unit boundaries in one cycle, and the port paths
that failed a unit layout, are closed as follows (Microarchitecture,
Pipeline, Stalls and bypasses, MSHRs and fills, and Maintenance):

.. csv-table::
   :header: "Chain", "Change", "Slack now, route / no route (ps)"
   :widths: 36, 44, 20

   "AXI R beat, MSHR join check, tag pipeline outcome, ingress request table", "An MSHR is closed to joins from the cycle after its R beat is pushed into the R FIFO, so ``mshr_pipe_join_ok_p3`` is a flop of the MSHR file", "+841 / +1,041 at the join result"
   "data array stall request, ``pipe_stall``, ingress maintenance grant, maintenance unit", "The maintenance unit registers ``ingress_maint_op_taken`` and presents the next operation from a two-entry skid", "+547 / +747"
   "``pipe_stall``, data array write-data buffer read, ingress grant, fill engine, ``axi_rready``", "The data array asks for the buffer port and counts P4 against the fill port whenever P4 holds an operation, stalled or not, and the ingress serves the fill engine in its own stall cycle", "+425 / +725 at the grant, +336 / +536 at the stall request"
   "tag pipeline outcome, ingress wake-up lookup, request-table ready registers", "The request table registers the outcome and applies it one cycle after P3, counting the wait events of both cycles", "+675 / +775"
   "victim selector P3 result, tag pipeline, partition controller", "The victim selector picks in P2 and registers the one-hot pick, so its P3 result leaves a flop", "+234 / +434, RTL before the registered pick"
   "write-back buffer free entries, tag pipeline commit decision, P3 partition update", "The write-back buffer registers its free counts against each floor of the decision as four ready flags, and the tag pipeline forms the miss and the occupancy updates from the resource checks alone, apart from the decision chain", "+234 / +389 at the update"
   "P5 write-back data, write-back buffer RAM macros", "The data array's read part registers the data at the end of P5, and the write-back buffer writes its RAM from that register in P6", "+927 / +1,027 between the read part and the write-back buffer"
   "tag pipeline P1 register, write tracker CAM, tag pipeline P2 register", "The write-back buffer loads its own copy of the lookup from P0 with the pipeline's enable", "+630 / +730 at the lookup result"
   "tag pipeline P1 register, stash override, predictor row read", "The response unit loads its own copy of the opcode and partition from P0 with the pipeline's enable", "+734 / +1,034 at the override"
   "P5 response, response queue RAM macros", "Each response queue registers the push at its input and writes its RAM a cycle later", "+233 / +333"
   "maintenance retry, sampler P3 access, response unit slot release", "Each is registered at the receiving unit", "all fit"
   "mesh request, request store line compare, request table ready vector", "The store registers its line matches, and the table writes a new entry's line order in the next cycle and forms its ready vector without the acceptance", "+1,182 / +1,282 at the line matches, between parts"

With unit-level synthesis and 100 ps of route at each crossing, all 100
boundaries fit 1,876 ps (``make pnr-budgets``, which writes the whole table to
``build/syn/budget/boundaries.txt``). The tightest were the register block's
error controls into the error record (+137 ps) and the victim result and
partition update between the victim selector and the tag pipeline (+229 ps
each), and with no route (``syn/port_budget.py --route 0``) every boundary had
at least +237 ps (older RTL, before the registered victim pick and the read
part's write-back data register). The present ``syn/constraint.sdc`` comes
from ``syn/port_budget.py`` on port timing from ``make budget-unit-<unit>`` of
every unit and part, with the buses above split again on the timing of their
units' present RTL.

These figures come from each unit synthesized alone at 256 sets. Unit
synthesis moves a path by up to about 100 ps from one netlist of nearly the
same RTL to the next, so the tightest boundaries are not settled by them. The
full-size synthesis optimizes across unit boundaries, so its slack
(Full-size synthesis) says nothing about unit-by-unit layout.

Layouts
-------

Plain ``make pnr`` lays out the slice as 26 tops at 256 sets, one after
another. Each unit under 40,000 cells is one top, and each of the four larger
units is replaced by its parts (``SFL_PARTS_<unit>`` in ``syn/syn.mk``), so
the logic of every unit lies in exactly one layout. The way group is laid out
once for its four instances. Every top runs the stock flow with the same
``syn/config.mk`` and ``syn/constraint.sdc``. The target prints the tops and
a rough guide to the run time before it starts. It has not been run as one
command. The layouts below were each run by ``make pnr PNR_TOP=<top>``, at
most two at a time, and plain ``make pnr`` fails today on the misses and the
parts without a layout (Misses and unfinished layouts).

- Every layout runs to its end, whether or not an earlier one failed.
- ``make pnr-table`` then tabulates exactly those 26 tops.
- ``make gls-reset-slice`` and ``make gls-traffic-slice`` run last, on the
  256-set unit netlists (Gate-level simulation).
- The target fails when a layout stops, when its summary is missing or does
  not read PASS, when the table fails a top, or when either gate-level check
  fails. Each of these steps runs whatever the others gave.

``make pnr PNR_TOP=<top>`` lays out one top through the target ``pnr-top``,
which plain ``make pnr`` calls for each of its tops. A top has a work folder
(``build/syn/pnr/<top>``) and a report folder
(``build/syn/reports/pnr/<top>``) of its own, so several tops can be laid
out side by side, each by its own ``make pnr PNR_TOP=<top>``. The whole slice
is laid out only when it is named (``PNR_TOP=sfl_slice``). Only ``PNR_TOP``
on the command line names a top, so a variable left in the environment cannot
narrow plain ``make pnr`` to one layout. The reset synchronizer of
``sfl_slice`` (two flops) belongs to no unit and is in no layout.

``syn/pnr_check.tcl`` extracts the parasitics of the routed layout and writes
the sign-off reports: ``summary.txt`` (the figures of the table below, the
port delay reference and the max slew and capacitance violations),
``electrical.txt`` (each pin over a max slew or capacitance limit, empty
when there is none, and written only for the write-back buffer's present
layout among those in the table, the others giving the counts alone), the 50
worst setup and hold endpoints at each corner,
and ``setup_by_boundary.txt``,
which gives the worst path and failing endpoint count of the
register-to-register paths and of every port bus, to tell a failed port
budget from a failure in the unit's own logic. An earlier attempt of a top is
kept as ``<top>.attempt<N>``, and ``make pnr-table`` gives every attempt a
row. A top whose second attempt also fails is a MISS with its best setup
slack.

Budgets are regenerated from the port timing of every unit, so a change in
one unit moves the budgets of others after they were laid out. ``make
pnr-retime PNR_TOP=<top>`` runs the sign-off check again on the routed
database with the present ``syn/constraint.sdc``. It first synthesizes the top
from the present tree and stops unless the netlist equals the one the layout
was made from, apart from source paths.

The table gives the latest layout of each unit and part from ``make pnr
PNR_TOP=<top>`` at 256 sets. Slacks are in ps and area in um2. Every layout
of the present RTL is timed under the present budgets, by ``make pnr-retime``
where it was laid out before they were regenerated.

.. csv-table::
   :header: "Unit", "Cells", "Macros", "Area", "Util. (%)", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "Unrouted", "Result"
   :widths: 16, 7, 6, 7, 6, 7, 7, 7, 7, 5, 6, 19

   ``sfl_predictor``, "3,623", 16, "4,862", 41, +9.7, +67.4, +173.2, +17.0, 0, 0, "PASS, present RTL and budgets"
   ``sfl_stash_rsp``, "17,612", 18, "7,394", 27, +123.0, +28.6, +257.4, +1.9, 0, 0, "PASS, present RTL and budgets, after two misses on older RTL"
   ``sfl_sampler``, "12,548", 17, "6,331", 26, +30.5, +28.2, +260.0, +17.1, 0, 0, "PASS, present RTL and budgets"
   ``sfl_wbb``, "25,655", 10, "6,425", 42, +19.3, +26.4, +184.1, +5.8, 0, 0, "PASS, present RTL and budgets, second attempt on them, with its repair margins"
   ``sfl_wdb``, "2,523", 10, "3,113", 27, +63.8, +43.0, +182.1, +8.3, 0, 0, "PASS, present RTL and budgets"
   ``sfl_mshr_targets``, "1,496", 4, "1,295", 27, +56.5, +39.1, +138.5, +6.6, 0, 0, "PASS, present RTL and budgets (second attempt)"
   ``sfl_fill_engine``, "15,781", 0, "2,361", 45, +48.6, +72.4, +173.9, +29.1, 0, 0, "PASS, present RTL and budgets, second attempt"
   ``sfl_err_rec``, "6,230", 0, 807, 48, +93.9, +26.0, +424.9, +27.5, 0, 0, "PASS, present RTL and budgets"
   ``sfl_victim_sel``, "8,735", 0, 907, 42, +5.2, +55.1, +216.1, +30.8, 0, 0, "PASS, present RTL and budgets"
   ``sfl_maint``, "10,091", 0, "1,386", 43, +65.3, +30.0, +179.5, +29.1, 0, 0, "PASS, present RTL and budgets"
   ``sfl_partition_ctrl``, "15,538", 0, "1,823", 46, +31.9, +37.7, +299.4, +21.8, 0, 0, "PASS, present RTL, older budgets"
   ``sfl_regs``, "16,079", 0, "1,877", 47, +3.2, +27.4, +160.6, +26.2, 0, 0, "PASS, present RTL and budgets"
   ``sfl_data_write``, "4,042", 0, 600, 48, +335.5, +86.7, +627.6, +27.9, 0, 0, "PASS, present RTL and budgets"
   ``sfl_data_access``, "6,283", 0, 804, 51, +26.6, +16.9, +143.1, +8.2, 0, 0, "PASS, present RTL and budgets"
   ``sfl_data_read``, "18,715", 0, "2,426", 48, +5.3, +66.1, +490.7, +26.6, 0, 0, "PASS, present RTL and budgets, second attempt"
   ``sfl_maint_lock``, "3,159", 0, 386, 46, +62.3, +47.7, +294.7, +29.1, 0, 0, "PASS, present RTL and budgets"
   ``sfl_ingress_issue``, 540, 0, 66, 50, +97.2, +12.5, +107.7, +6.0, 0, 0, "PASS, present RTL and budgets, after a miss on older RTL"
   ``sfl_ingress_mesh``, "11,589", 0, "1,649", 41, +24.5, +12.5, +63.3, +6.0, 0, 0, "PASS, present RTL and budgets"
   ``sfl_req_table``, "39,112", 0, "5,158", 44, +56.0, +37.8, +161.9, +31.4, 0, 0, "PASS, present RTL and budgets, third attempt"
   ``sfl_tag_pipe``, "37,380", 30, "13,007", 42, -23.4, +12.5, +92.6, +0.6, 0, 0, "MISS, present RTL and budgets, fifth attempt, WC setup and 3 max slew violations"
   ``sfl_data_way_group``, , 12, "27,804", 42, -447.3, , , , , , "MISS, two attempts on present RTL and budgets, both stopped for lack of memory in detailed routing at 24.4 GB, WC setup after global route"

Every layout of the present RTL ran with the port delays referenced to a
flop's clock pin, and its summary names the pin. The layouts marked older were
made before that rule, when the reference was the first clock pin that
``all_registers`` returned. The top of ``sfl_partition_ctrl`` holds no
macro, so its reference was a flop's clock pin too. Older
budgets means the unit or part has been laid out on its present RTL but under
budgets made before the last regeneration, and older RTL that its sources have
changed since.

The present budgets came after the first layouts of ``sfl_wdb``,
``sfl_mshr_targets``, ``sfl_stash_rsp``, ``sfl_sampler``, ``sfl_wbb`` and
``sfl_fill_engine``, whose blocks moved by 4 to 43 lines. Under the budgets they were laid out with, the
write-data buffer had +43.8 ps of WC setup, the target lists +76.5 ps, the
write-back buffer +23.1 ps, the sampler +245.0 ps of BC setup and the fill
engine passed with +43.8 ps. Under the present budgets that first layout of
the fill engine misses WC setup by 13.2 ps on 22 endpoints from
``data_mshr_fill_ready``, so it was laid out again on them, and the second
layout is the row above. The write-back buffer's RTL has changed since, and
it was laid out again on the present RTL and budgets (Passing units). The
other four pass under the present budgets as they are. The target lists' first attempt, on the RTL before they
registered the write-data read valid, missed WC setup by 8.8 ps on the fill
engine's room bit through the part to ``mshr_ingress_wdb_read``.

Passing units
~~~~~~~~~~~~~

- The response unit passes after two misses on older RTL, now that it registers its slot
  release, its P1 request and its queue write data. Its tightest slack is
  +1.9 ps of BC hold, and its detailed routing needed 11 GB.
- The write-back buffer passes in its second attempt on the present RTL and
  budgets. It writes its ten RAM macros straight from the port
  ``data_wbb_data_p6``, whose minimum delay is 35 ps, and the macros' clock
  arrives after the reference flop's at BC (Clock tree), so its paths from
  that port into a macro's write pins lie near zero hold slack. Its first
  attempt, with the flow's repair aimed at zero slack and at the slew limit
  itself, missed BC hold by 0.3 ps on one such path after extraction and had
  27 max slew violations. ``syn/config.mk`` gives the unit a slew margin of 40%
  (``SFL_SLEW_MARGIN_sfl_wbb``) and a hold and setup margin of 10 ps
  (``SFL_REPAIR_MARGIN_sfl_wbb``) for its repairs. After global route the
  hold repair found 162 endpoints under that margin, the worst at -20.1 ps
  into a macro's write data, and inserted 282 hold buffers.
- That layout passes by +19.3 ps of WC setup, on the tag pipeline's
  write-back address (``pipe_wbb_alloc_p3``) into the tracker address
  registers, and by +5.8 ps of BC hold, on ``data_wbb_data_p6`` into a
  macro's write data, with no slew or capacitance violation. Its detailed
  routing needed 12.2 GB. It was laid out at commit 4f47f1c, whose ``rtl/``
  and ``syn/`` differ from the present ones only in comments and in a
  pin-group name that matched no port.
- The victim selector passes with its registered pick by +5.2 ps of WC
  setup, on the occupancy update (``pipe_part_update_p3``) into its pick
  register, the quota loop through the tag pipeline's commit.
- The request table passes in its third attempt, the first on the RTL that
  takes the acceptance off its long chains (below), by +56.0 ps of WC setup,
  with no slew violation. Its detailed routing needed 13.3 GB.
- The mesh side passes by +24.5 ps of WC setup and the maintenance lock by
  +62.3 ps. ``sfl_regs`` passes by +3.2 ps on the present RTL.
- The partition controller's tightest path is the occupancy update into its
  counters (``pipe_part_update_p3[46]``, +31.9 ps), with 718.8 ps to spare
  between registers.
- The sampler's tightest path is its registered access input, and its
  detailed routing needed 10 GB.

Misses and unfinished layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sfl_tag_pipe`` misses after five attempts, the last on the present RTL and
budgets. That layout, the row above, is routed with no DRC violation and
misses WC setup by 23.4 ps (TNS -70.3 ps) on 8 endpoints, all from the way
index of the victim result (``victim_pipe_result_p3[20:23]``) through the P3
commit's line select to the write-back address (``pipe_wbb_alloc_p3``). Three
max slew violations remain. Its fourth attempt, on the RTL before the
registered victim pick and the commit's early commands, missed by 61.7 ps on
47 endpoints from the victim result and 11 from the starvation hold, into the
MSHR command, the partition update and the data command, and the first three,
on older RTL, missed on the same commit paths (-77.5 ps) or, at -40.2 ps
after global route, on the write-back buffer's free entries into the
partition update.

The victim selector now picks the victim in P2 and registers the one-hot
pick, and the commit forms its commands ahead of the resource checks and
selects the victim's line by the way index (Microarchitecture, Pipeline and
Replacement). The victim result's budgets were split again for the
registered pick. We synthesized both units at 256 sets with the flow's
``synth`` target and timed them as ``syn/sta_report.tcl`` does, before the
regenerated budgets. The results are below, in ps, worst path of each group.

.. csv-table::
   :header: "Paths", "RTL before", "Present RTL"
   :widths: 60, 20, 20

   "victim result to the MSHR command", +110.8, +251.5
   "victim result to the data command", +269.9, +265.8
   "victim result to the partition update", +68.9, +164.6
   "victim result to the write-back reservation", +181.4, +45.8
   "starvation hold to the partition update", +104.3, +97.9
   "starvation hold to the MSHR command", +188.4, +284.6
   "victim selector, worst path (from the partition update into its P2 register)", +59.5, +52.3

The write-back reservation's figure was timed against the way index's old
budget, and its paths are the ones that still fail after layout. The victim
result, the commit and the write-back buffer's reservation share one cycle,
so these paths need a registered boundary, such as a write-back address formed
from a registered way index. The occupancy update also stays on a one-cycle
loop from the victim selector's register through the commit back into the
victim selector's P2.

``sfl_data_way_group`` misses after two attempts on the present RTL and
budgets, both run alone. Detailed routing was stopped by the kernel for lack
of memory at 24.4 GB each time, in its first optimization iteration on eight
threads and in its fourth on four (1,099 violations left), so the part cannot
be routed on a 24 GB host. After global route it misses WC setup by 447.3 ps
from ``access_group_select`` to a macro's chip enable (``ce_in``): the
budget leaves the part about 350 ps after the access part's decode, and the
placed net from the port to the four ways' macros takes 616 ps with a 219 ps
slew. Runs to clock tree and global route of other floorplans (macros placed
by word slice, the stall applied inside each way) left it 90 to 120 ps short,
on the fill address and word into the macros and on the macros' read word to
the P5 output, whose budgets together leave too little for the wires of a
part this size. The part needs a registered boundary for the bank selects and
the fill port between the access part and the way groups.

``sfl_data_read`` failed its first attempt, on the RTL before it registered
the write-back data, by 9.9 ps of WC setup (TNS -68.4 ps) on 15 endpoints of
the through path from the way groups' P5 word (``group_read_word_p5``)
through the group select and the ECC decode to the write-back data output.
The write-back buffer registered that data at once, so the register now sits
in the read part, which hands the buffer ``data_wbb_data_p6`` from flops, and
the buffer writes the same values in the same cycle as before
(Microarchitecture, Write-backs and the write tracker). In synthesis the
part's worst path went from +70.6 ps to +164.9 ps. The second attempt passes
by +5.3 ps, on the P5 word into the P6 line register.

``sfl_req_table`` failed its first two attempts on older RTL. The second
missed WC setup by 26.9 ps (TNS -229.1 ps) on 28 endpoints from the mesh
side's accept (``ingress_table_accept``), which reached the starvation holds
through the 32-deep search of the age slots, and the enables of the 2,048
order matrix flops and the 1,024 flops of the pick's age order through a
chain of buffers. The table now takes the new entry's ahead bits beside the
search, enables the order matrices on free space, gives each age slot its own
enable and enters the new entry into the pick's age order from the fresh
register (Microarchitecture, Ingress), with the same behaviour at its ports.
In synthesis under the present budgets its worst path from the accept went
from +129.9 ps to +348.4 ps, and the third attempt passes. The first
attempt, before the store registered its line matches, missed by 55.3 ps on
the line matches into the ready vector, with 176 max slew violations on the
reset net, which the part's slew margin (``SFL_SLEW_MARGIN_sfl_req_table``)
now keeps under the limit.

The MSHR table and read queue, the request store and both AXI parts have no
layout yet.

Full-size synthesis
-------------------

``make synth`` synthesizes the 2,048-set slice through the flow and times the
netlist with OpenSTA at the WC corner once high-fanout nets are buffered with
no wires (``syn/sta_report.tcl``). It fails on negative setup slack, and on
any warning of ``check_setup`` (an unclocked register, an unconstrained
endpoint, a combinational loop, a register with more than one clock or a port
without a delay). The report ``check_setup.txt`` must hold exactly the line
``check_setup: clean``, so a missing or empty report fails as well.

The run below is of the RTL with the registered join and maintenance-grant
chains, the write-back buffer's own input register, the registered request
outcome, the one-hot P5
selects of the data array and the large units divided into parts, before the
write-back buffer and the response unit registered their P1 lookups and before
the request store was split from the request table. It took 3 hours 45
minutes on a shared host, most of it in ABC mapping on one core. Its
``check_setup`` report was not read.

.. csv-table::
   :header: "Figure", "``make synth``"
   :widths: 40, 60

   Worst setup slack, "+139.8 ps, no failing endpoint"
   "Worst slack, register to register", +307.7 ps
   "Worst slack, input to register", +139.8 ps
   "Worst slack, register to output", +941.9 ps
   "Standard cells, after buffering", "875,474 (100,746 um2)"
   Macros, "683 (256 of 256x256, 128 of 256x64, 299 register files), 874,824 um2"

The worst path enters at ``axi_rid`` with the 560 ps budget of the slice's
AXI inputs and ends 30 cells later in the read ID pool's next-ID register
(``ids_master_next_id``), so it lies within 10% of the period under that
budget. The worst path between registers runs from a sampler row RAM macro's
read data into the sampler's evaluation register, 36 cells deep. The data
array's path from its P5 stage into the P6 line register, the worst path
before its selects were made one-hot (+92.3 ps), is no longer among the 50
worst paths.

By the liberty areas, the data array's 384 tiles take 792,542 um2 of the
macro area and the 299 register files 82,281 um2, with the 576-bit data word
across two wide tiles and one narrow tile (Microarchitecture, RAMs). The
standard cells take 11% of the cell area.

Gate-level simulation
---------------------

Synthesis of the whole 256-set slice as one netlist has not completed, so we
simulate the slice as unit netlists, each the flow's synthesis result
(``1_2_yosys.v``) of one unit at 256 sets. The ``gls`` targets synthesize a
missing netlist into the build folder, so they work from a clean clone
(``GLS_NETLIST_DIR`` names another folder). The flow's own make runs each
synthesis with ``-j1``, because its Makefile names the netlist and the SDC as
two targets of one recipe and a parallel make starts the synthesis twice.

Before synthesis the netlist rule writes a digest (``1_2_yosys.digest``), a
SHA-256 over the unit name, the size, ``syn/config.mk`` and every file of the
unit's file list. Every ``gls`` target stops when the digest is missing or
differs from the tree, so a netlist is never simulated against other RTL. The
digest leaves out ``syn/constraint.sdc``, because synthesis takes its period
from ``syn/config.mk``, and the versions of the flow scripts and Yosys.
``dv/gls/gls_prep.py`` also checks every netlist port against slang's
elaboration of the unit by name, direction and width.

- ``make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"`` builds the
  top-level harness at 256 sets with those units as gates and the rest in RTL.
  The checkers bound into a replaced unit are left out, and so are the slice's
  ownership checker once the tag pipeline, MSHR file or write-back buffer is
  gates, and its P1 copy checker once the tag pipeline, write-back buffer or
  response unit is gates, because they read inside those units. The two flops the netlists use
  (``DFFASRHQNx1`` and ``DFFHQx4``) come from ``dv/gls/sfl_gls_flops.v``,
  because Verilator turns the table primitives of the platform's flop models
  into code for every instance.
- ``make gls-reset`` runs an Icarus testbench per unit netlist, with its
  sequence and checks in ``dv/gls/sfl_gls_reset_unit.svh``, on the
  control fields listed in ``dv/gls/controls.txt`` (valids, readies, credits,
  grants, enables, free counts and interrupt-like outputs). Every net, flop
  and macro word starts at X, and ``rst_n`` is low from time zero. The fields
  are checked once with the clock held low for 20 ns, which tests the
  asynchronous reset alone. The clock then runs 8 cycles in reset and 256
  after it, and each field must be known at every falling edge and at its
  reset value until the first one after the release.
- ``make gls-reset-slice`` does the same for the whole slice, built from all
  14 unit netlists with the slice's RTL wiring and reset synchronizer. Its 11
  control outputs (credits, valids, readies, ``apb_pready``, ``apb_pslverr``
  and ``slice_irq``) must be low in reset and known in every cycle, and 32
  request and 32 write-data credits must come back within 1,408 cycles.
- ``make gls-traffic-slice`` runs one directed test
  (``dv/gls/sfl_gls_traffic_tb.sv``) through the mesh port of the same
  whole-slice build in Icarus, and ``make gls-traffic-rtl`` runs the same
  testbench on the 256-set RTL in Verilator with the bound checkers. The
  testbench starts from X as the reset check does, reads ``ID`` and
  ``PARAMS``, waits for ``STATUS.INIT_DONE`` and the 32 request and 32
  write-data credits, and grants 32 response credits. It then sends a
  full-line write of each of 20 lines in each of four sets, so that at least
  four dirty victims per set are written back, partial writes to two of those
  lines per set and to four lines of other sets, a read of each of the 88
  lines, and last a ``CLEAN_ALL`` over APB, polled until ``CACHE_DONE``.
- The expected data of ``gls-traffic-*`` comes from the testbench's own image
  of the 88 lines, updated as each request is sent. Its AXI slave follows the
  AXI4 rules and the constants of the interface specification. It drops
  ``ARREADY``, ``AWREADY`` and ``WREADY`` in about one cycle in four, answers
  reads 16 to 47 cycles after AR and out of order, and applies every W beat
  with its strobes. The testbench checks the data, status, opcode and poison
  of every response, that the slice never returns more request or write-data
  credits than the 32 of each channel and that all are back at the end, that
  no response is sent without a response credit, the 11 control outputs for X in every cycle, AXI IDs and lines
  free at every AR and AW, every valid and payload held until its handshake,
  at least 16 write-backs before the clean, ``MAINT_STATUS`` and
  ``ERR_STATUS`` after it, and every line of memory against the image. It
  fails on any of these and at a watchdog of 16,000 cycles. The Verilator
  build starts from random values, so it first clocks four cycles with
  ``rst_n`` high and assertions off, as the top-level harness does.
- ``make gls-reset-probe`` ties high the reset pin of the flop nearest to each
  ``<unit>:<field>`` of ``GLS_PROBES`` in a copy of the netlist, and passes
  only when the testbench then reports an error.
- ``make gls-unit GLS_UNIT=<unit>`` runs a unit's own test on its netlist,
  without its bound checker, and judges it as ``make test`` does
  (Continuous integration, Targets).
- ``make gls`` runs the three reset targets on every unit, the traffic test
  on the whole slice, and ``gls-top`` with the 10 units of
  ``GLS_TOP_DEFAULT``, the most that the harness has run with together.

Netlists
~~~~~~~~

The present set was synthesized from the present tree by the netlist rule at
256 sets, and its digests match the tree. It holds 367,952 standard cells and
153 macros, every unit of it passed its reset check, 111 fields (1,606 bits)
and 29,415 checks in all, and the whole-slice runs (``gls-reset-slice`` and
``gls-traffic-slice``) use it. The previous set, of the
RTL before the MSHR target lists registered their write-data read and before
the starvation holds, differs from the present one in the ingress, tag
pipeline, victim selector, data array, write-back buffer and MSHR file, and
the older set carries the RTL before the victim selector registered its order
in P2.

.. csv-table::
   :header: "Unit", "Cells", "Macros", "Reset from X (``make gls-reset``)"
   :widths: 24, 12, 10, 54

   ``sfl_ingress``, "61,900", 10, "PASS, 9 fields (84 bits), 2,385 checks"
   ``sfl_tag_pipe``, "32,252", 30, "PASS, 18 fields, 4,770 checks"
   ``sfl_victim_sel``, "8,400", 0, "PASS, 3 fields, 795 checks"
   ``sfl_partition_ctrl``, "12,888", 0, "PASS, 2 fields (768 bits), 530 checks"
   ``sfl_data_array``, "69,925", 48, "PASS, 7 fields, 1,855 checks"
   ``sfl_mshr``, "63,141", 4, "PASS, 11 fields (80 bits), 2,915 checks"
   ``sfl_wbb``, "23,416", 10, "PASS, 8 fields (208 bits), 2,120 checks"
   ``sfl_axi_master``, "43,390", 0, "PASS, 12 fields, 3,180 checks"
   ``sfl_predictor``, "1,874", 16, "PASS, 5 fields, 1,325 checks"
   ``sfl_sampler``, "11,805", 17, "PASS, 3 fields (34 bits), 795 checks"
   ``sfl_maint``, "9,169", 0, "PASS, 13 fields (43 bits), 3,445 checks"
   ``sfl_stash_rsp``, "12,568", 18, "PASS, 5 fields, 1,325 checks"
   ``sfl_regs``, "12,619", 0, "PASS, 11 fields (292 bits), 2,915 checks"
   ``sfl_err_rec``, "4,605", 0, "PASS, 4 fields (47 bits), 1,060 checks"

Two fields of the tag pipeline are not in the list, its write tracker lookup
and its response-slot reserve, because both are formed from the P0 operation
alone, an input the reset testbench holds at zero, so they could not show a
missing reset.

Runs
~~~~

.. csv-table::
   :header: "Run", "Netlists", "Result"
   :widths: 36, 12, 52

   ``make gls-reset``, present, "PASS, 14 of 14 units (table above)"
   ``make gls-reset-probe``, previous, "PASS, 7 of 7 probes caught (``slice_irq``, ``slice_req_credit``, ``axi_arvalid``, ``slice_rsp_valid``, ``apb_pready``, the victim selector's ``found`` and the partition occupancy), each as an X of the probed field before the first clock edge. The ingress probe was run again with ``GLS_PROBES`` on an ingress netlist of the RTL before the acceptance came off the request table's long chains, and so was a probe of ``ingress_pipe_starve``, whose lowest bit is the write-back hold's first ahead bit. Both were caught"
   ``make gls-reset-slice``, present, "PASS, the 11 control outputs known in each of 1,417 cycles and low in reset, 32 request and 32 write-data credits back, the first 1,028 cycles after the release"
   ``make gls-traffic-slice``, present, "PASS, 180 requests sent, 88 reads and 92 completions checked, 88 AXI writes (66 before the clean, where at least 16 are required) and 73 AXI reads, the 88 lines matched in memory after a clean of 4,160 cycles, 70,397 checks in 5,657 cycles"
   ``make gls-traffic-rtl``, "none (the RTL of the previous set)", "PASS, the same counts, a clean of 4,161 cycles, 70,409 checks in 5,662 cycles"
   "``make gls-top`` with the 10 units of ``GLS_TOP_DEFAULT`` (142,999 cells, 61 macros), ``GLS_CASES=""reads dirty_victims""``", previous, "PASS. ``reads`` checked 3,200 reads against the harness's memory, compared a whole-slice clean of 4,160 cycles with memory and matched the occupancy of 890 lines, in 10,527 cycles. ``dirty_victims`` checked 1,004 reads and 1,796 completions, compared 240 write-backs and then the whole-slice clean with memory, and matched the occupancy of 240 lines, in 13,237 cycles"
   "``make gls-top GLS_UNITS=""sfl_data_array sfl_mshr""``, ``GLS_CASES=""reads dirty_victims""``", previous, "PASS, both units as gates together (130,961 cells, 52 macros), the figures of the 10-unit run"
   "``make gls-top GLS_UNITS=""sfl_ingress sfl_tag_pipe""``, ``GLS_CASES=secondary_misses``", previous, "PASS, both units as gates together (86,921 cells, 40 macros). 378 reads and 159 completions checked, and each of 20 bursts of eight reads to one missing line made exactly one AXI read, in 21,129 cycles"
   ``make gls-unit GLS_UNIT=victim_sel``, previous, "PASS, 40,041 checks on the 8,492-cell netlist"
   "``make gls-top`` with ``sfl_data_array``, ``sfl_mshr``, ``sfl_ingress`` or ``sfl_tag_pipe`` alone", older, "PASS, ``reads`` and ``dirty_victims`` with each of the first three, ``secondary_misses`` with the tag pipeline"
   "``make gls-top GLS_UNITS=all``, ``secondary_misses``", older, "not finished in two attempts (below)"

The ``gls-top`` runs and the victim selector's unit test were not repeated on
the present set. ``make gls`` as one command was not run, because its parts
were run one by one. ``make gls-traffic-slice`` took 23 minutes on a shared
host, and ``make gls-reset-slice`` and ``make gls-traffic-slice`` each held
4.1 GB in an earlier run.

Not run or not covered
~~~~~~~~~~~~~~~~~~~~~~

- The top-level harness, with its random cases and reference model, has not
  run with every unit as gates, in two attempts of the flat build
  (``make gls-top GLS_UNITS=all``, which runs ``secondary_misses``). The first held 3.5 GB and had not finished
  Verilating after 22 CPU minutes. The second held 3.5 GB for its first 59
  minutes, then 6.7 GB, and was stopped after 60 CPU minutes of Verilation,
  with no C++ written, to keep memory for a layout beside it. The 10-unit
  build Verilates in 10 CPU minutes, so one of Verilator's stages grows faster
  than the design. The hierarchical build
  (``GLS_HIERARCHY=--hierarchical``) was killed in its planning run at 3.4 GB,
  most likely out of memory, and its C++ compile was stopped before it
  finished. Icarus cannot take the harness's place, because the harness is C++
  built around the Verilated model, so the whole slice in gates runs only the
  directed traffic test.
- In the harness, at most two of the ingress, tag pipeline, data array and MSHR
  file have run as gates at once.
- The traffic test is one fixed sequence on the reset configuration. It sends
  no stash, unknown opcode, poison or error response, and no maintenance
  command but ``CLEAN_ALL``. It checks data and memory, not victim choice,
  occupancy or the replacement state, and a read that the slice bypasses is
  checked like any other read.
- With the tag pipeline in gates the harness finds no tag RAM, so every case
  that ends with a whole-slice clean fails its occupancy check. Those runs use
  ``secondary_misses``, which has no final clean and writes nothing back.
  ``apb_reset_values`` expects the 2,048-set ``PARAMS`` value, and the cases
  that compare against the reference model (``exact_*``, ``write_through``,
  ``bypass``) build it for 2,048 sets, so none of them runs on gates. Only
  ``reads``, ``dirty_victims`` and ``secondary_misses`` have.
- The cell models carry no delays, so timing is not simulated.
- The reset check reads only the listed control fields, so a flop left out of
  reset is seen only when its X reaches one. On an earlier tag pipeline
  netlist, tying off the reset of the flop nearest to
  ``pipe_data_cmd_p3.valid`` left that field known behind reset flops, and the
  check passed. On the tag pipeline netlist of the RTL before the commit's
counter enables it also passed with the
  reset of the commit drain flop behind ``pipe_ingress_hold`` tied off, and
  with those of the 34 flops of the retry register tied off by hand, because
  with every input at zero their X never reaches a listed field. That
  register drives no output, so it cannot be listed.
- The probes were run on unit netlists only, not on the whole slice.
- The Verilator flop models are two-state, so a start from X is checked only
  in Icarus, and the Verilator runs start from random values.
- Only seed 1 was run.
- The digest covers the whole of ``syn/config.mk``, so an edit there that does
  not shape a unit netlist (a comment, for example) still makes every netlist be
  synthesized again.
