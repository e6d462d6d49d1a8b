// ============================================================================
// lrb_sys_model_hook.svh
// Reference model of the top-level bench on one chip
// ============================================================================

class lrb_sys_model_hook extends lrb_sys_hook;

  lrb_tb_pkg::lrb_model model;

  function new(cfg_t cfg);
    model = new(cfg);
  endfunction

  virtual function void pin_reset(longint unsigned cycle);
    if (!model.in_reset) begin
      model.pin_reset();
      model.in_reset = 1'b1;
    end
  endfunction

  virtual function void released(longint unsigned cycle);
    model.in_reset = 1'b0;
  endfunction

  virtual function void link_word(int unsigned link, logic [WORD_W-1:0] data, logic ctrl,
                                  longint unsigned cycle);
    model.link_word(int'(link), data, ctrl, cycle);
  endfunction

  virtual function void apb_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                   logic [3:0] strb, logic [31:0] rdata, bit err,
                                   longint unsigned cycle);
    model.apb_access(write, addr, wdata, strb, rdata, err, cycle);
  endfunction

  virtual function void record_start(axis_beat_t beat, longint unsigned cycle);
    model.record_header(to_beat(beat), cycle);
  endfunction

  function lrb_tb_pkg::beat_t to_beat(axis_beat_t beat);
    lrb_tb_pkg::beat_t converted;
    converted.data  = beat.tdata;
    converted.keep  = beat.tkeep;
    converted.last  = beat.tlast;
    converted.dest  = beat.tdest;
    converted.cycle = beat.cycle;
    return converted;
  endfunction

  virtual function void record(axis_packet_t packet, longint unsigned cycle);
    lrb_tb_pkg::beat_q_t beats;
    foreach (packet[i]) beats.push_back(to_beat(packet[i]));
    model.check_record(beats, cycle);
  endfunction

  virtual function void decision_in(logic [DEC_DATA_W-1:0] word, longint unsigned cycle);
    model.decision_in(word, cycle);
  endfunction

  virtual function void decision_out(logic [DEC_DATA_W-1:0] word, longint unsigned cycle);
    model.decision_out(word, cycle);
  endfunction

  virtual function void tick(longint unsigned cycle);
    model.tick(cycle);
  endfunction

  virtual function int unsigned final_checks();
    model.final_checks();
    return int'(model.errors);
  endfunction

endclass

initial begin
  for (int c = 0; c < CHIPS; c++) begin
    lrb_sys_model_hook hook;
    hook = new(CFG);
    g_hooks[c] = hook;
  end
end
