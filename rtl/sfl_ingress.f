rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/ingress/files.f
