[tasks]
credits4
credits32

[options]
mode prove

[engines]
abc pdr

[script]
credits4: read_slang -D SFL_FORMAL -D SYNTHESIS -G CREDITS=4 -G FREES=1 sfl_credit_return.sv sfl_credit_return_chk.sv sfl_credit_return_fv.sv --top sfl_credit_return_fv
credits32: read_slang -D SFL_FORMAL -D SYNTHESIS -G CREDITS=32 -G FREES=3 sfl_credit_return.sv sfl_credit_return_chk.sv sfl_credit_return_fv.sv --top sfl_credit_return_fv
prep -top sfl_credit_return_fv

[files]
rtl/ingress/sfl_credit_return.sv
dv/formal/sfl_credit_return_chk.sv
dv/formal/sfl_credit_return_fv.sv
