rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/tag_pipe/files.f
