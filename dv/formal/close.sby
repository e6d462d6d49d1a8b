[tasks]
sweep
assembler

[options]
mode prove
sweep: depth 10
assembler: depth 8

[engines]
sweep: smtbmc bitwuzla
assembler: smtbmc yices

[script]
sweep: read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_close.sv --top lrb_fv_close
sweep: prep -top lrb_fv_close
assembler: read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_slots.sv --top lrb_fv_slots -G CloseBound=1
assembler: prep -top lrb_fv_slots

[files]
rtl ../../rtl
lrb_fv_close.sv
lrb_fv_slots.sv
