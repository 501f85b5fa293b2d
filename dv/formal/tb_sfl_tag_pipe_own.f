-f dv/unit/tag_pipe/tb_sfl_tag_pipe.f
dv/formal/sfl_tag_pipe_own_chk.sv
