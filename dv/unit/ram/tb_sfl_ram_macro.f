--top-module tb_sfl_ram
+define+SFL_ASAP7_MACROS
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/ram/tb_sfl_ram_1p_case.sv
dv/unit/ram/tb_sfl_ram_1r1w_case.sv
dv/unit/ram/tb_sfl_ram.sv
