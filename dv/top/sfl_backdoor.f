dv/top/sfl_backdoor.sv
