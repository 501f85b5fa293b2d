--top-module tb_sfl_ingress
rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/ingress/sfl_credit_return.sv
rtl/ingress/sfl_wdb.sv
rtl/ingress/sfl_req_pick.sv
rtl/ingress/sfl_req_table.sv
rtl/ingress/sfl_req_store.sv
rtl/ingress/sfl_maint_lock.sv
rtl/ingress/sfl_ingress_issue.sv
rtl/ingress/sfl_ingress_mesh.sv
rtl/ingress/sfl_ingress.sv
rtl/chk/sfl_ingress_chk.sv
dv/unit/ingress/tb_sfl_ingress.sv
