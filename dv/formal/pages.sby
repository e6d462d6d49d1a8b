[tasks]
counts
order

[options]
counts: mode prove
counts: depth 11
order: mode bmc
order: depth 14

[engines]
smtbmc bitwuzla

[script]
counts: read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_pages.sv --top lrb_fv_pages -G CountsOnly=1
order: read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_pages.sv --top lrb_fv_pages -G OrderOnly=1
prep -top lrb_fv_pages

[files]
rtl ../../rtl
lrb_fv_pages.sv
