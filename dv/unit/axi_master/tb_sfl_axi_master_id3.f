--top-module tb_sfl_axi_master
-GAxiIdBits=3
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/sfl_pkg.sv
rtl/axi/sfl_axi_id_table.sv
rtl/axi/sfl_axi_reader.sv
rtl/axi/sfl_axi_writer.sv
rtl/axi/sfl_axi_master.sv
rtl/chk/sfl_axi_master_chk.sv
dv/unit/axi_master/tb_sfl_axi_master.sv
