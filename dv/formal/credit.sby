[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_credit.sv --top lrb_fv_credit
prep -top lrb_fv_credit

[files]
rtl ../../rtl
lrb_fv_credit.sv
