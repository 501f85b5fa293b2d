rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/ingress/files.f
-f rtl/tag_pipe/files.f
-f rtl/repl/files.f
-f rtl/partition/files.f
-f rtl/data/files.f
-f rtl/mshr/files.f
-f rtl/wbb/files.f
-f rtl/axi/files.f
-f rtl/rsp/files.f
-f rtl/regs/files.f
-f rtl/maint/files.f
rtl/sfl_slice.sv
