[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 17
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_slots.sv --top lrb_fv_slots -G CloseBound=0
prep -top lrb_fv_slots

[files]
rtl ../../rtl
lrb_fv_slots.sv
