rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/maint/files.f
