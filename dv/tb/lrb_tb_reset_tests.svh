// ============================================================================
// lrb_tb_reset_tests.svh
// Pin reset release order of the two reset chains
// ============================================================================

// ============================================================================
// Watch from the rise of rst_n to RUN
// ============================================================================

bit              release_watch = 1'b0;
longint unsigned release_watch_cycles = 0;
longint unsigned release_xoff_low = 0;
longint unsigned release_busy_low = 0;

always @(posedge clk) begin
  if (release_watch && rst_n === 1'b1) begin
    release_watch_cycles++;
    if (!xoff_all(1'b1)) release_xoff_low++;
    if (busy !== 1'b1) release_busy_low++;
  end
end

// A chain runs while its reset input is high and its hold is low
function automatic bit chain_running(bit datapath);
  if (datapath) return u_dut.u_dp_rst.rst_ni === 1'b1 && u_dut.u_dp_rst.soft_rst_i === 1'b0;
  return u_dut.u_core_rst.rst_ni === 1'b1 && u_dut.u_core_rst.soft_rst_i === 1'b0;
endfunction

// Cycles that each chain spends between the start of its run and its
// release, and the datapath's release counted from rst_n
int unsigned chain_cycles[2];
int unsigned datapath_cycles;

always @(negedge clk) begin
  if (release_watch && rst_n === 1'b1) begin
    if (chain_running(1'b0) && u_dut.u_core_rst.rst_no !== 1'b1) chain_cycles[0]++;
    if (chain_running(1'b1) && u_dut.u_dp_rst.rst_no !== 1'b1) chain_cycles[1]++;
    if (u_dut.u_dp_rst.rst_no !== 1'b1) datapath_cycles++;
  end
end

// ============================================================================
// Common tasks
// ============================================================================

// A metastable first flop that resolves late releases its chain one cycle
// later than usual. Two-state simulation never shows that, so the first flop
// of the chosen synchronizer is forced low over the first edge of its run,
// and then left to the chain. The force sits in a process
// of its own because Verilator refuses it inside a task kept out of line.
bit   late_datapath = 1'b0;
event late_flop;

always @(late_flop) begin
  if (late_datapath) force u_dut.u_dp_rst.sync_q = 2'b00;
  else force u_dut.u_core_rst.sync_q = 2'b00;
  @(negedge clk);
  if (late_datapath) release u_dut.u_dp_rst.sync_q;
  else release u_dut.u_core_rst.sync_q;
end

task automatic late_first_flop(bit datapath);
  logic [1:0] state;
  do begin
    @(negedge clk);
  end while (!chain_running(
      datapath
  ));
  state = datapath ? u_dut.u_dp_rst.sync_q : u_dut.u_core_rst.sync_q;
  tb_check(state == 2'b00, $sformatf(
           "%s synchronizer at 0b%b before its first edge out of reset",
           datapath ? "datapath" : "register",
           state
           ));
  late_datapath = datapath;
  ->late_flop;
  @(negedge clk);
endtask

typedef enum int {
  CHAIN_NONE,
  CHAIN_REGISTERS_LATE,
  CHAIN_DATAPATH_LATE
} chain_late_e;

// Pin reset watched up to the release, with the links held or not
task automatic watched_reset(chain_late_e late);
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  release_watch        = 1'b1;
  release_watch_cycles = 0;
  release_xoff_low     = 0;
  release_busy_low     = 0;
  chain_cycles         = '{0, 0};
  datapath_cycles      = 0;
  rst_n <= 1'b1;
  if (late != CHAIN_NONE) late_first_flop(late == CHAIN_DATAPATH_LATE);
  if (model.hold_at_release()) begin
    wait_held();
  end else begin
    while (model.in_reset && release_watch_cycles < 200) @(posedge clk);
    tb_check(!model.in_reset, "XOFF still raised 200 cycles after the pin reset with N 1");
  end
  release_watch = model.chip_held;

  // The forced flop costs its own chain exactly one cycle
  tb_check(
      chain_cycles[0] == ((late == CHAIN_REGISTERS_LATE) ? 3 : 2) &&
               chain_cycles[1] == ((late == CHAIN_DATAPATH_LATE) ? 3 : 2),
      $sformatf(
      "%s: register chain %0d cycles, datapath chain %0d",
      late.name(),
      chain_cycles[0],
      chain_cycles[1]
      ));
  $display(
      "tb: %s, register chain %0d cycles, datapath chain %0d, datapath chain out %0d cycles after rst_n",
      late.name(), chain_cycles[0], chain_cycles[1], datapath_cycles);
endtask

// Events from first on every link, and the share of this chip among them
task automatic release_traffic(logic [L1ID_W-1:0] first, int unsigned chips, string what);
  event_opts_t opts;
  rec_info_t info;
  logic [L1ID_W-1:0] owned_first;
  opts = default_opts();
  opts.max_data = 12;
  enable_nodes(8);
  model.records.delete();
  send_events(first, 4, opts);
  drain();
  check_share(chips, 0, owned_in(first, 4, chips, 0), what);
  owned_first = first + 32'((chips - first % chips) % chips);
  tb_check(find_record(owned_first, info), $sformatf(
           "%s: no record for L1ID 0x%08h", what, owned_first));
  tb_check(!info.tout && info.present[LINKS-1:0] == ALL_LINKS, $sformatf(
           "%s: record 0x%08h with TOUT %0b, links 0x%0h",
           what,
           owned_first,
           info.tout,
           info.present[LINKS-1:0]
           ));
endtask

// With the links held: words driven onto every link are discarded, STATUS
// keeps the held value, and RUN then lets traffic through
task automatic held_release(logic [L1ID_W-1:0] first, string what);
  logic [31:0] held_status;
  held_status = (32'd1 << STATUS_HELD) | (32'd1 << STATUS_BUSY);
  expect_reg(REG_STATUS, held_status, '1, $sformatf("%s, at the release", what));

  // One event of this chip and a fragment cut short, driven past XOFF
  @(negedge clk);
  direct_event(first, fixed_opts(6, 1, 1));
  begin
    link_word_t words[LINKS][$];
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = new_frag(k, first + 2, BCID_W'(7), TTYPE_W'(2), 6, 1, 1'b1);
      words[k] = frag.build();
      while (words[k].size() > 6) void'(words[k].pop_back());
    end
    direct_slow(words, ALL_LINKS, 1);
  end
  repeat (200) @(posedge clk);
  expect_reg(REG_STATUS, held_status, '1, $sformatf("%s, after words on the links", what));
  expect_reg(REG_SLOTS_USED, 32'h0, '1, $sformatf("%s, after words on the links", what));
  expect_reg(REG_FREE_PAGES, 32'(CFG.pages), '1, $sformatf("%s, after words on the links", what));
  enable_nodes(8);
  repeat (64) @(posedge clk);
  expect_reg(REG_STATUS, held_status, '1, $sformatf("%s, with nodes enabled", what));

  // Every cycle from the rise of rst_n up to RUN
  release_watch = 1'b0;
  tb_check(release_xoff_low == 0 && release_busy_low == 0, $sformatf(
           "%s: XOFF low on some link in %0d and BUSY low in %0d of %0d cycles before RUN",
           what,
           release_xoff_low,
           release_busy_low,
           release_watch_cycles
           ));
  run_chip();
  expect_held(1'b0, $sformatf("%s, after RUN", what));
  release_traffic(first, 2, what);
endtask

// ============================================================================
// top_reset_release
// ============================================================================

task automatic test_reset_release();
  read_foreign = 1'b1;

  // Plain pin reset, one chip
  set_straps(1, 0);
  watched_reset(CHAIN_NONE);
  expect_held(1'b0, "after the pin reset with N 1");
  release_traffic(32'h0000_0100, 1, "N 1");
  check_quiet_registers();

  // Plain pin reset, N 2
  set_straps(2, 0);
  watched_reset(CHAIN_NONE);
  held_release(32'h0000_0200, "N 2");
  check_quiet_registers();

  // Register chain one cycle behind the datapath chain
  set_straps(2, 0);
  watched_reset(CHAIN_REGISTERS_LATE);
  held_release(32'h0000_0300, "N 2, register chain late");
  check_quiet_registers();

  // Datapath chain one cycle behind the register chain
  set_straps(2, 0);
  watched_reset(CHAIN_DATAPATH_LATE);
  held_release(32'h0000_0400, "N 2, datapath chain late");
  check_quiet_registers();
  $display("tb: %0d held cycles watched", held_cycles);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_reset_test(string name);
  return name inside {"top_reset_release", "top_reset_release_r"};
endfunction

task automatic run_reset_test(string name);
  case (name)
    "top_reset_release", "top_reset_release_r": test_reset_release();
    default: $fatal(1, "tb: no reset test named %s", name);
  endcase
endtask
