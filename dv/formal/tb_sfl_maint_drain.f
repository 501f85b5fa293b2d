-f dv/unit/maint/tb_sfl_maint.f
dv/formal/sfl_maint_drain_chk.sv
