-f dv/unit/age_matrix/tb_sfl_age_matrix.f
dv/formal/sfl_age_matrix_rank_chk.sv
