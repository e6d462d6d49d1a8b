[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 17
vcd_sim on

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_slots.sv --top lrb_fv_slots -G CloseBound=0 -G FreeClose=1
prep -top lrb_fv_slots

[files]
rtl ../../rtl
lrb_fv_slots.sv
