[tasks]
bmc

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_ram_1r1w.sv sfl_age_matrix.sv sfl_credit_return.sv sfl_wdb.sv sfl_req_pick.sv sfl_req_table.sv sfl_req_store.sv sfl_maint_lock.sv sfl_ingress_issue.sv sfl_ingress_mesh.sv sfl_ingress.sv sfl_ingress_order_chk.sv sfl_credit_return_chk.sv sfl_age_matrix_rank_chk.sv sfl_ingress_fv.sv --top sfl_ingress_fv
prep -top sfl_ingress_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_fifo.sv
rtl/common/sfl_ram_1r1w.sv
rtl/common/sfl_age_matrix.sv
rtl/ingress/sfl_credit_return.sv
rtl/ingress/sfl_wdb.sv
rtl/ingress/sfl_req_pick.sv
rtl/ingress/sfl_req_table.sv
rtl/ingress/sfl_req_store.sv
rtl/ingress/sfl_maint_lock.sv
rtl/ingress/sfl_ingress_issue.sv
rtl/ingress/sfl_ingress_mesh.sv
rtl/ingress/sfl_ingress.sv
dv/formal/sfl_ingress_order_chk.sv
dv/formal/sfl_credit_return_chk.sv
dv/formal/sfl_age_matrix_rank_chk.sv
dv/formal/sfl_ingress_fv.sv
