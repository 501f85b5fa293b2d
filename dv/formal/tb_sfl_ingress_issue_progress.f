-f dv/unit/ingress/tb_sfl_ingress.f
dv/formal/sfl_ingress_issue_progress_chk.sv
