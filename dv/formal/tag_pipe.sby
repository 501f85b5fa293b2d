[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_secded_pkg.sv sfl_secded_enc.sv sfl_secded_dec.sv sfl_ram_1r1w.sv sfl_tag_pipe_pkg.sv sfl_tag_ecc.sv sfl_tag_resolve.sv sfl_tag_prepare.sv sfl_tag_commit.sv sfl_tag_update.sv sfl_repl_update.sv sfl_commit_drain.sv sfl_tag_pipe.sv sfl_tag_pipe_own_chk.sv sfl_tag_pipe_fv.sv --top sfl_tag_pipe_fv
prep -top sfl_tag_pipe_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_secded_pkg.sv
rtl/common/sfl_secded_enc.sv
rtl/common/sfl_secded_dec.sv
dv/formal/cut/sfl_ram_1r1w.sv
rtl/tag_pipe/sfl_tag_pipe_pkg.sv
rtl/tag_pipe/sfl_tag_ecc.sv
rtl/tag_pipe/sfl_tag_resolve.sv
rtl/tag_pipe/sfl_tag_prepare.sv
rtl/tag_pipe/sfl_tag_commit.sv
rtl/tag_pipe/sfl_tag_update.sv
rtl/tag_pipe/sfl_repl_update.sv
rtl/tag_pipe/sfl_commit_drain.sv
rtl/tag_pipe/sfl_tag_pipe.sv
dv/formal/sfl_tag_pipe_own_chk.sv
dv/formal/sfl_tag_pipe_fv.sv
