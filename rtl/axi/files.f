rtl/axi/sfl_axi_id_table.sv
rtl/axi/sfl_axi_reader.sv
rtl/axi/sfl_axi_writer.sv
rtl/axi/sfl_axi_master.sv
