--top-module tb_sfl_tag_pipe
-GUsableWbs=1
-f rtl/common.f
rtl/sfl_pkg.sv
rtl/tag_pipe/sfl_tag_pipe_pkg.sv
rtl/tag_pipe/sfl_tag_ecc.sv
rtl/tag_pipe/sfl_tag_resolve.sv
rtl/tag_pipe/sfl_tag_prepare.sv
rtl/tag_pipe/sfl_tag_commit.sv
rtl/tag_pipe/sfl_tag_update.sv
rtl/tag_pipe/sfl_repl_update.sv
rtl/tag_pipe/sfl_commit_drain.sv
rtl/tag_pipe/sfl_tag_pipe.sv
-f rtl/chk/common_chk.f
rtl/chk/sfl_tag_pipe_chk.sv
dv/unit/tag_pipe/tb_sfl_tag_pipe.sv
