rtl/tag_pipe/sfl_tag_pipe_pkg.sv
rtl/tag_pipe/sfl_tag_ecc.sv
rtl/tag_pipe/sfl_tag_resolve.sv
rtl/tag_pipe/sfl_tag_prepare.sv
rtl/tag_pipe/sfl_tag_commit.sv
rtl/tag_pipe/sfl_tag_update.sv
rtl/tag_pipe/sfl_repl_update.sv
rtl/tag_pipe/sfl_commit_drain.sv
rtl/tag_pipe/sfl_tag_pipe.sv
