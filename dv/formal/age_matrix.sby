[tasks]
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -D SFL_FORMAL -D SYNTHESIS -G N=4 sfl_age_matrix.sv sfl_age_matrix_rank_chk.sv sfl_age_matrix_fv.sv --top sfl_age_matrix_fv
n5: read_slang -D SFL_FORMAL -D SYNTHESIS -G N=5 sfl_age_matrix.sv sfl_age_matrix_rank_chk.sv sfl_age_matrix_fv.sv --top sfl_age_matrix_fv
prep -top sfl_age_matrix_fv

[files]
rtl/common/sfl_age_matrix.sv
dv/formal/sfl_age_matrix_rank_chk.sv
dv/formal/sfl_age_matrix_fv.sv
