[tasks]
miter
stream
reach
stream_reach
unconstrained

[options]
miter: mode prove
stream: mode prove
reach: mode cover
reach: depth 12
stream_reach: mode cover
stream_reach: depth 24
unconstrained: mode bmc
unconstrained: depth 16

[engines]
miter: abc pdr
stream: abc pdr
reach: smtbmc bitwuzla
stream_reach: smtbmc bitwuzla
unconstrained: smtbmc bitwuzla

[script]
miter: read_slang rtl/lrb_pkg.sv rtl/lrb_fifo.sv rtl/lrb_rr_arb.sv rtl/lrb_page_write.sv mutant/lrb_page_write.sv lrb_eqv_page_write.sv --top lrb_eqv_page_write
reach: read_slang rtl/lrb_pkg.sv rtl/lrb_fifo.sv rtl/lrb_rr_arb.sv rtl/lrb_page_write.sv mutant/lrb_page_write.sv lrb_eqv_page_write.sv --top lrb_eqv_page_write
unconstrained: read_slang rtl/lrb_pkg.sv rtl/lrb_fifo.sv rtl/lrb_rr_arb.sv rtl/lrb_page_write.sv mutant/lrb_page_write.sv lrb_eqv_page_write.sv --top lrb_eqv_page_write -G SameOwner=0
stream: read_slang rtl/lrb_pkg.sv rtl/lrb_ram_1r1w.sv fakeregfile_32x46.sv rtl/lrb_link_own.sv rtl/lrb_link_rx.sv lrb_eqv_link_stream.sv --top lrb_eqv_link_stream
stream_reach: read_slang rtl/lrb_pkg.sv rtl/lrb_ram_1r1w.sv fakeregfile_32x46.sv rtl/lrb_link_own.sv rtl/lrb_link_rx.sv lrb_eqv_link_stream.sv --top lrb_eqv_link_stream
miter: prep -top lrb_eqv_page_write
reach: prep -top lrb_eqv_page_write
unconstrained: prep -top lrb_eqv_page_write
stream: prep -top lrb_eqv_link_stream
stream_reach: prep -top lrb_eqv_link_stream

[files]
rtl ../../../rtl
mutant ../../../mutant
../../unit/wrappers/macros/fakeregfile_32x46.sv
lrb_eqv_page_write.sv
lrb_eqv_link_stream.sv
