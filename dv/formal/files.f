-f rtl/lrb_d.f
dv/formal/lrb_fv_close.sv
dv/formal/lrb_fv_credit.sv
dv/formal/lrb_fv_decide.sv
dv/formal/lrb_fv_pages.sv
dv/formal/lrb_fv_slots.sv
dv/formal/lrb_fv_tb.sv
