rtl/ingress/sfl_credit_return.sv
rtl/ingress/sfl_wdb.sv
rtl/ingress/sfl_req_pick.sv
rtl/ingress/sfl_req_table.sv
rtl/ingress/sfl_req_store.sv
rtl/ingress/sfl_maint_lock.sv
rtl/ingress/sfl_ingress_issue.sv
rtl/ingress/sfl_ingress_mesh.sv
rtl/ingress/sfl_ingress.sv
