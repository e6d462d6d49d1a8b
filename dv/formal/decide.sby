[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 14
prove: mode prove
prove: depth 9
cover: mode cover
cover: depth 17
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_decide.sv --top lrb_fv_decide
prep -top lrb_fv_decide

[files]
rtl ../../rtl
lrb_fv_decide.sv
