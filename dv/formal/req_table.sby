[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_age_matrix.sv sfl_req_pick.sv sfl_req_table.sv sfl_req_store.sv sfl_req_table_wait_chk.sv sfl_req_table_fv.sv --top sfl_req_table_fv
prep -top sfl_req_table_fv
# The stored requests are mapped to flops, because the induction does not
# finish with them held as an SMT array.
memory_map sfl_req_table_fv/u_store.req_q

[files]
rtl/sfl_pkg.sv
dv/formal/cut/sfl_age_matrix.sv
rtl/ingress/sfl_req_pick.sv
rtl/ingress/sfl_req_table.sv
rtl/ingress/sfl_req_store.sv
dv/formal/sfl_req_table_wait_chk.sv
dv/formal/sfl_req_table_fv.sv
