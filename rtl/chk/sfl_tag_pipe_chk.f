-f rtl/chk/common_chk.f
rtl/chk/sfl_tag_pipe_chk.sv
