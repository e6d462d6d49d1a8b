[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/lrb_d.f lrb_fv_pages.sv --top lrb_fv_pages
prep -top lrb_fv_pages

[files]
rtl ../../rtl
lrb_fv_pages.sv
