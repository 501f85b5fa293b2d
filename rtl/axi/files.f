rtl/axi/sfl_axi_master.sv
