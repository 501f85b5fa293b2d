[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS -G Entries=16 --unroll-limit=10000 sfl_pkg.sv sfl_age_matrix.sv sfl_req_pick.sv sfl_ingress_issue_progress_chk.sv sfl_ingress_issue_fv.sv --top sfl_ingress_issue_fv
prep -top sfl_ingress_issue_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_age_matrix.sv
rtl/ingress/sfl_req_pick.sv
dv/formal/sfl_ingress_issue_progress_chk.sv
dv/formal/sfl_ingress_issue_fv.sv
