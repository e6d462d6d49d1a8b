// ============================================================================
// lrb_sys_model_hook.svh
// Reference model of the top-level bench on one chip
// ============================================================================

class lrb_sys_model_hook extends lrb_sys_hook;

  lrb_tb_pkg::lrb_model model;

  function new(cfg_t cfg, int unsigned count, int unsigned index);
    model = new(cfg, count, index);
  endfunction

  virtual function void pin_reset(longint unsigned cycle);
    if (!model.in_reset) begin
      model.pin_reset();
      model.in_reset = 1'b1;
    end
  endfunction

  // XOFF fell. With the links held, the end of the reset or flush was
  // already taken from a STATUS read, so only the release at N = 1 is left.
  virtual function void released(longint unsigned cycle);
    if (model.in_reset) model.leave_reset(cycle);
    if (model.flush_pending) model.flush_done(cycle);
    model.check(!model.chip_held, $sformatf(
                "XOFF fell at %0d with the links held (N %0d written, %0d in effect)",
                cycle,
                model.written_count,
                model.chip_count
                ));
  endfunction

  // Decision input ready again: the datapath left the reset or flush, which
  // the model otherwise learns from a later STATUS read while held
  virtual function void datapath_running(longint unsigned cycle);
    if (model.in_reset && model.hold_at_release()) model.leave_reset(cycle);
    else if (model.flush_pending && model.hold_at_release(1'b1)) model.flush_done(cycle);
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

  virtual function void monitor_ready(int unsigned pct, longint unsigned cycle);
    model.mon_ready(pct, cycle);
  endfunction

  virtual function void stream_stalled(longint unsigned cycle);
    model.stream_stalled(cycle);
  endfunction

  virtual function void stream_moved(longint unsigned cycle);
    model.view_activity(cycle);
  endfunction

  virtual function void decision_held(longint unsigned cycle);
    model.view_activity(cycle);
    model.dec_held++;
  endfunction

  virtual function void xoff(longint unsigned cycle);
    model.xoff_seen = 1'b1;
    model.last_xoff = cycle;
  endfunction

  virtual function void tick(longint unsigned cycle);
    model.tick(cycle);
  endfunction

  virtual function int unsigned final_checks();
    model.final_checks();
    return int'(model.errors);
  endfunction

endclass

// ============================================================================
// Model per chip
// ============================================================================

// Tests whose traffic the model follows. The others keep the system checks
// alone, for the reasons given in the known-issues list.
function automatic bit model_wanted(string name);
  return name inside {"sys_model_n1", "sys_basic_n2", "sys_basic_n3", "sys_basic_n16",
                      "sys_ecr_wrap_n3", "sys_ecr_wrap_n16", "sys_throughput_n3",
                      "sys_throughput_n3_long", "sys_robust_n3", "sys_robust_n3_long",
                      "sys_latency_n3", "sys_empty_max_n2", "sys_l1id_wrap_n2",
                      "sys_timed_out_n2", "sys_pages_n2", "sys_damage_first_n16",
                      "sys_link_masked_n2", "sys_change_n", "sys_reset_one_n3",
                      "sys_hold_g_newer_n2", "sys_hold_g_newer_n3", "sys_hold_g_moved_n2",
                      "sys_hold_g_moved_n3", "sys_hold_mark_n1", "sys_hold_mark_n2",
                      "sys_hold_mark_n3", "sys_hold_two_records_n1", "sys_hold_two_records_n2",
                      "sys_hold_two_records_n3", "sys_hold_silent_n2", "sys_hold_silent_n3",
                      "sys_hold_join_n2", "sys_hold_join_n3", "sys_hold_behind_open_n2",
                      "sys_hold_behind_open_n3"};
endfunction

function automatic void attach_models(string name);
  if (!model_wanted(name)) return;
  for (int c = 0; c < CHIPS; c++) begin
    lrb_sys_model_hook hook;
    hook = new(CFG, CHIPS, c);
    g_hooks[c] = hook;
  end
endfunction

function automatic lrb_tb_pkg::lrb_model chip_model(int unsigned c);
  lrb_sys_model_hook hook;
  if (g_hooks[c] == null || !$cast(hook, g_hooks[c])) return null;
  return hook.model;
endfunction

// Counters, FOREIGN included, and datapath registers of every chip against
// its model once the system is quiet
task automatic check_model_registers();
  for (int c = 0; c < CHIPS; c++) begin
    lrb_tb_pkg::lrb_model model;
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] slack;
    logic [15:0] quiet_regs[3];
    quiet_regs = '{
        lrb_tb_pkg::REG_SLOTS_USED,
        lrb_tb_pkg::REG_FREE_PAGES,
        lrb_tb_pkg::REG_DEC_USED
    };
    model = chip_model(c);
    if (model == null || !attached[c]) continue;
    model.mon_resolve(1'b1);
    for (int k = 0; k < LINKS; k++) begin
      for (int i = 0; i < lrb_tb_pkg::LINK_COUNTERS; i++) begin
        logic [15:0] addr;
        addr = SYS_REG_LINK_CNT + 16'(64 * k + 4 * i);
        read_reg(c, addr, value);
        void'(model.predict_quiet(addr, want));
        slack = 32'(model.counter_slack(addr));
        board.check(value >= want && value - want <= slack, $sformatf(
                    "chip %0d link %0d counter %s reads %0d, model %0d to %0d",
                    c,
                    k,
                    lrb_tb_pkg::link_counter_name(
                        i
                    ),
                    value,
                    want,
                    want + slack
                    ));
      end
    end
    if (model.choices.size() > 0) begin
      logic [31:0] discards[4];
      read_reg(c, SYS_REG_BLOCK_CNT + 16'(4 * lrb_tb_pkg::BC_DEC_UNKNOWN), discards[0]);
      read_reg(c, SYS_REG_BLOCK_CNT + 16'(4 * lrb_tb_pkg::BC_DEC_STALE), discards[1]);
      read_reg(c, SYS_REG_BLOCK_CNT + 16'(4 * lrb_tb_pkg::BC_DEC_DUPLICATE), discards[2]);
      read_reg(c, SYS_REG_BLOCK_CNT + 16'(4 * lrb_tb_pkg::BC_DEC_WRONG_NODE), discards[3]);
      model.settle_by_counters(discards);
    end
    for (int i = 0; i < lrb_tb_pkg::BLOCK_COUNTERS; i++) begin
      logic [15:0] addr;
      addr = SYS_REG_BLOCK_CNT + 16'(4 * i);
      read_reg(c, addr, value);
      void'(model.predict_quiet(addr, want));
      board.check(value === want, $sformatf(
                  "chip %0d block counter %s reads %0d, model %0d",
                  c,
                  lrb_tb_pkg::block_counter_name(
                      i
                  ),
                  value,
                  want
                  ));
    end
    foreach (quiet_regs[i]) begin
      read_reg(c, quiet_regs[i], value);
      void'(model.predict_quiet(quiet_regs[i], want));
      board.check(value === want, $sformatf(
                  "chip %0d register 0x%04h reads %0d, model %0d", c, quiet_regs[i], value, want));
    end
    for (int n = 0; n < NODES; n++) begin
      logic [15:0] addr;
      addr = lrb_tb_pkg::REG_NODE_STAT + 16'(4 * n);
      read_reg(c, addr, value);
      void'(model.predict_quiet(addr, want));
      board.check(value[16:0] === want[16:0], $sformatf(
                  "chip %0d node %0d NODE_STAT reads 0x%08h, model 0x%08h", c, n, value, want));
    end
    $display("sys: chip %0d model: %0d records, %0d checks", c, model.emitted, model.checks);
  end
endtask
