[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang rtl/lrb_pkg.sv rtl/lrb_ram_1r1w.sv fakeregfile_32x46.sv rtl/lrb_link_own.sv rtl/lrb_link_rx.sv lrb_eqv_link_rx.sv --top lrb_eqv_link_rx
prep -top lrb_eqv_link_rx

[files]
rtl ../../../rtl
../../unit/wrappers/macros/fakeregfile_32x46.sv
lrb_eqv_link_rx.sv
