--top-module tb_sfl_age_matrix
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/unit/age_matrix/tb_sfl_age_matrix_case.sv
dv/unit/age_matrix/tb_sfl_age_matrix.sv
