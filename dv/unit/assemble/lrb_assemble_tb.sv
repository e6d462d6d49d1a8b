// ============================================================================
// lrb_assemble_tb.sv
// Testbench for the slot pipeline and the timeout sweep
// ============================================================================

module lrb_assemble_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_REDUCED
) ();

  localparam int Links = CFG.links;
  localparam int Slots = CFG.slots;
  localparam int GroupSize = (Slots < 16) ? Slots : 16;
  localparam int LagCycles = Slots / GroupSize + 16;
  localparam int IssueToResult = 4;
  // A slot closes on time between TIMEOUT + 10 and TIMEOUT + 2 x slots + 10
  // cycles after its opening commit is taken, which the model sees four
  // cycles after the take.
  localparam int CloseEarliest = 10 - IssueToResult;
  // Chains of dropped fragments held while the page store takes none
  localparam int FreeQueue = (2 * Links > 8) ? 2 * Links : 8;
  localparam int CloseLatest = 10 - IssueToResult;
  localparam longint WatchdogCycles = 400000;
  localparam longint HoldSendLatest = 2 * Slots + 64;

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = !clk;

  logic                       commit_valid = 1'b0;
  logic                       commit_ready;
  frag_commit_t               commit;
  logic         [  Links-1:0] commit_block;
  logic                       free_valid;
  logic                       free_ready = 1'b0;
  chain_t                     free_chain;
  logic                       tclose_valid;
  logic                       tclose_ready;
  tclose_t                    tclose;
  logic                       sweep_valid;
  tclose_t                    sweep_close;
  logic                       tb_tclose_valid = 1'b0;
  tclose_t                    tb_tclose;
  logic                       open_valid;
  logic         [ SLOT_W-1:0] open_slot;
  logic         [  Slots-1:0] slot_open;
  logic         [  Slots-1:0] slot_cover;
  logic                       oldest_valid;
  logic         [ SLOT_W-1:0] oldest_slot;
  logic         [ L1ID_W-1:0] oldest_l1id;
  logic                       close_valid;
  logic                       close_ready = 1'b0;
  close_t                     close_entry;
  logic                       desc_rd = 1'b0;
  logic         [ SLOT_W-1:0] desc_slot;
  desc_t        [  Links-1:0] desc;
  logic                       release_valid = 1'b0;
  logic                       release_ready;
  logic         [ SLOT_W-1:0] release_slot;
  logic         [  Links-1:0] link_en;
  logic         [   SLOT_W:0] slots_used;
  asm_evt_t     [  Links-1:0] evt;
  asm_rpt_t                   rpt;
  logic         [STAMP_W-1:0] timeout;
  logic                       use_sweep = 1'b0;

  // Chip count and index, changed only around a reset
  int                         chips = 1;
  int                         chip_index = 0;
  chip_t                      chip;

  assign chip         = '{count: CHIP_COUNT_W'(chips), index: CHIP_INDEX_W'(chip_index)};

  assign tclose_valid = use_sweep ? sweep_valid : tb_tclose_valid;
  assign tclose       = use_sweep ? sweep_close : tb_tclose;

  lrb_assemble #(
      .CFG     (CFG),
      .commit_t(frag_commit_t),
      .chain_t (chain_t),
      .tclose_t(tclose_t),
      .close_t (close_t),
      .desc_t  (desc_t),
      .rpt_t   (asm_rpt_t)
  ) u_assemble (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .chip_i         (chip),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit),
      .commit_block_o (commit_block),
      .free_valid_o   (free_valid),
      .free_ready_i   (free_ready),
      .free_o         (free_chain),
      .tclose_valid_i (tclose_valid),
      .tclose_ready_o (tclose_ready),
      .tclose_i       (tclose),
      .open_valid_o   (open_valid),
      .open_slot_o    (open_slot),
      .slot_open_o    (slot_open),
      .slot_cover_o   (slot_cover),
      .oldest_valid_o (oldest_valid),
      .oldest_slot_o  (oldest_slot),
      .oldest_l1id_o  (oldest_l1id),
      .close_valid_o  (close_valid),
      .close_ready_i  (close_ready),
      .close_o        (close_entry),
      .desc_rd_i      (desc_rd),
      .desc_slot_i    (desc_slot),
      .desc_o         (desc),
      .release_valid_i(release_valid),
      .release_ready_o(release_ready),
      .release_slot_i (release_slot),
      .link_en_i      (link_en),
      .timeout_i      (timeout),
      .slots_used_o   (slots_used),
      .evt_o          (evt),
      .rpt_o          (rpt)
  );

  lrb_timeout #(
      .CFG     (CFG),
      .tclose_t(tclose_t)
  ) u_timeout (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timeout_i     (timeout),
      .open_valid_i  (open_valid),
      .open_slot_i   (open_slot),
      .slot_open_i   (slot_open),
      .slot_cover_i  (slot_cover),
      .oldest_valid_i(oldest_valid),
      .oldest_slot_i (oldest_slot),
      .tclose_valid_o(sweep_valid),
      .tclose_ready_i(tclose_ready),
      .tclose_o      (sweep_close)
  );

  // ==========================================================================
  // Results and checks
  // ==========================================================================

  string test_name;
  string scenario;
  int    checks = 0;
  int    errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("lrb_assemble_tb: cycle %0d: %s", cycle, what);
    end
  endfunction

  // The report carries the fragment's own L1ID and receive checks whenever
  // the link's events are set. A placed DOFL fragment that no receive check
  // explains was refused a page when it has no status words left.
  function automatic void check_rpt(int link, logic [31:0] own, rx_check_t rx, asm_evt_t want,
                                    bit no_status = 1'b0);
    asm_rpt_t exp;
    exp = '0;
    if (want != '0) begin
      exp.valid = 1'b1;
      exp.link  = LINK_W'(link);
      exp.l1id  = own;
      exp.check = rx;
      exp.evt   = want;
    end
    exp.page_refused = want.dofl && !rx.oversize && !rx.fifo_ovf && no_status;
    check(rpt.valid == exp.valid && (!exp.valid || rpt == exp), $sformatf(
          "report %p, model %p", rpt, exp));
  endfunction

  // ==========================================================================
  // Reference model of the slot rules
  // ==========================================================================

  typedef enum int {
    MS_FREE,
    MS_OPEN,
    MS_QUEUED,
    MS_RELEASED
  } mstate_e;

  typedef enum int {
    R_OPEN,
    R_JOIN,
    R_DUP,
    R_LATE,
    R_WAIT,
    R_FOREIGN,
    R_WINDOW
  } result_e;

  typedef enum int {
    K_COMMIT,
    K_CLOSE,
    K_RELEASE,
    K_AGED
  } kind_e;

  typedef struct {
    kind_e       kind;
    int          link;
    logic [31:0] l1id;
    desc_t       desc;
    int          slot;
    bit          tout;
    bit          seq;
    bit          novote;
    bit          drop;
    bit          refcand;
    bit          lapsed;
    bit          noopen;
    logic [31:0] own;
    rx_check_t   check;
    longint      issue;
  } mop_t;

  // Sequence state of a link, kept by the model
  typedef enum int {
    H_NONE,
    H_AHEAD,
    H_VOTE,
    H_TAKEN,
    H_LAPSED,
    H_NEXT,
    H_BACK
  } mhold_e;

  typedef struct {
    logic [31:0] l1id;
    int          link;
    result_e     result;
    longint      at;
    bit          evmm;
    logic [31:0] own;
  } outcome_t;

  typedef struct {
    close_t close;
    longint at;
  } close_log_t;

  // Held fragment sent back: cycles since its hold decision, and whether it
  // went at its own hold time-out
  typedef struct {
    int          link;
    logic [31:0] l1id;
    longint      at;
    longint      after;
    bit          evmm;
    bit          timed;
  } sent_log_t;

  // Look-up of the slot of L + 1 for a fragment held behind L
  typedef struct {
    int     link;
    int     slot;
    longint at;
  } probe_log_t;

  mstate_e                m_state         [Slots];
  logic       [     31:0] m_tag           [Slots];
  logic       [Links-1:0] m_present       [Slots];
  logic       [Links-1:0] m_expected      [Slots];
  desc_t                  m_desc          [Slots]           [Links];
  longint                 m_open_at       [Slots];
  longint                 m_cover_since   [Slots];
  longint                 m_cover_last    [Slots];
  longint                 m_closed_at     [logic    [31:0]];
  logic       [     31:0] m_newest;
  bit                     m_newest_valid;
  logic       [     31:0] m_last          [Links];
  bit                     m_busy          [Links];
  bit                     m_parked        [Links];
  mop_t                   m_park          [Links];
  longint                 m_park_at       [Links];
  bit                     m_wake_seen     [Links];
  longint                 m_oldest_moved;
  mop_t                   pending         [    $];
  close_t                 exp_close       [    $];
  chain_t                 exp_free        [    $];
  bit                     hist_valid      [    $];
  logic       [     31:0] hist_l1id       [    $];
  logic       [Slots-1:0] m_cover_prev;
  logic       [Links-1:0] link_en_prev;
  outcome_t               outcomes        [    $];
  close_log_t             closes          [    $];
  sent_log_t              sent            [    $];
  longint                 m_hold_cycle    [Links];
  int                     n_result        [    5];
  int                     n_tout;
  int                     n_foreign;
  int                     n_complete;
  int                     n_window_lag;
  int                     p_corrupt = 0;
  bit                     m_first         [Links];
  bit                     m_mark          [Links];
  longint                 m_hold_at       [Links];
  longint                 m_moved_at      [Links];
  bit                     m_timed         [Links];
  bit                     m_late          [Links];
  bit                     m_matched       [Links];
  bit                     m_undo          [Links];
  logic       [     31:0] m_undo_last     [Links];
  bit                     m_undo_mark     [Links];
  bit                     m_undo_first    [Links];
  logic       [     31:0] m_joint_l1id;
  longint                 m_joint_at;
  bit                     m_voted;
  bit                     m_vflag         [Slots];
  logic       [     31:0] m_vote;
  mhold_e                 m_hold_kind     [Links];
  mop_t                   m_hold          [Links];
  bit                     m_aged          [Links];
  bit                     m_hold_open     [Links];
  bit                     m_short;
  bit                     m_back_drop     [Links];
  bit                     m_probe         [Links];
  probe_log_t             probes          [    $];
  sent_log_t              back_sent       [    $];
  int                     m_probe_most;
  logic       [Links-1:0] m_en_hist       [    2];
  logic       [     31:0] m_ref;
  bit                     m_ref_valid;
  logic       [     31:0] m_ref_old;
  bit                     m_ref_old_valid;
  longint                 m_cand_since    [Links];
  bit                     m_recount_won;
  int                     n_seq           [string];
  logic       [Links-1:0] m_link_en_seen;
  longint                 m_edge;
  logic       [Links-1:0] m_rise_prev;

  function automatic mop_t new_op(kind_e kind);
    mop_t o;
    o.kind = kind;
    o.link = 0;
    o.l1id = '0;
    o.desc = '0;
    o.slot = 0;
    o.tout = 1'b0;
    o.seq = 1'b0;
    o.novote = 1'b0;
    o.drop = 1'b0;
    o.refcand = 1'b0;
    o.lapsed = 1'b0;
    o.noopen = 1'b0;
    o.own = '0;
    o.check = '0;
    o.issue = cycle;
    return o;
  endfunction

  function automatic bit newer(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return (d != 0) && !d[31];
  endfunction

  function automatic bit older(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return d[31];
  endfunction

  // Reach of the slot table, slots x N L1IDs
  function automatic bit ahead_window(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return !d[31] && (d >= 32'(Slots) * 32'(chips));
  endfunction

  // Slot of an L1ID: its quotient by N modulo the slot count
  function automatic int slot_of(logic [31:0] l1id);
    return int'((l1id / 32'(chips)) & 32'(Slots - 1));
  endfunction

  function automatic bit owned(logic [31:0] l1id);
    return (l1id % 32'(chips)) == 32'(chip_index);
  endfunction

  function automatic own_t own_of(logic [31:0] l1id);
    own_t o;
    o.rem   = CHIP_INDEX_W'(l1id % 32'(chips));
    o.slot  = SLOT_W'(slot_of(l1id));
    o.owner = owned(l1id);
    return o;
  endfunction

  function automatic void m_oldest(output bit valid, output logic [31:0] l1id);
    valid = 1'b0;
    l1id  = '0;
    for (int s = 0; s < Slots; s++) begin
      if (m_state[s] == MS_OPEN) begin
        if (!valid || older(m_tag[s], l1id)) begin
          l1id = m_tag[s];
        end
        valid = 1'b1;
      end
    end
  endfunction

  function automatic bit m_any_open();
    for (int s = 0; s < Slots; s++) begin
      if (m_state[s] == MS_OPEN) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void m_reset();
    for (int s = 0; s < Slots; s++) begin
      m_state[s]       = MS_FREE;
      m_tag[s]         = '0;
      m_present[s]     = '0;
      m_expected[s]    = '0;
      m_open_at[s]     = 0;
      m_cover_since[s] = -1;
      m_cover_last[s]  = -1;
      m_vflag[s]       = 1'b0;
    end
    m_vote = '0;
    m_closed_at.delete();
    for (int k = 0; k < Links; k++) begin
      m_last[k]      = '0;
      m_busy[k]      = 1'b0;
      m_parked[k]    = 1'b0;
      m_first[k]     = 1'b1;
      m_mark[k]      = 1'b0;
      m_hold_kind[k] = H_NONE;
      m_aged[k]      = 1'b0;
      m_hold_open[k] = 1'b0;
      m_back_drop[k] = 1'b0;
      m_probe[k]     = 1'b0;
      m_timed[k]     = 1'b0;
      m_late[k]      = 1'b0;
      m_matched[k]   = 1'b0;
      m_undo[k]      = 1'b0;
      m_moved_at[k]  = -1;
    end
    m_short         = 1'b0;
    m_joint_l1id    = '0;
    m_joint_at      = -1000;
    m_ref           = '0;
    m_ref_valid     = 1'b0;
    m_ref_old       = '0;
    m_ref_old_valid = 1'b0;
    m_link_en_seen  = '0;
    m_rise_prev     = '0;
    m_en_hist[0]    = '0;
    m_en_hist[1]    = '0;
    m_newest        = '0;
    m_newest_valid  = 1'b0;
    m_oldest_moved  = -1000;
    m_cover_prev    = '0;
    pending.delete();
    exp_close.delete();
    exp_free.delete();
    hist_valid.delete();
    hist_l1id.delete();
  endfunction

  // A released tag outside the window, for an L1ID inside it. A fragment that
  // took the reference by the vote sees only its own L1ID in its slot. A slot
  // released at a vote is also free once its tag lies a slot count or more
  // from the L1ID of the latest vote.
  function automatic bit m_stale(int s, logic [31:0] l1id);
    if (m_state[s] != MS_RELEASED) return 1'b0;
    if (m_voted) return m_tag[s] != l1id;
    if (m_vflag[s] && !m_window(m_tag[s], m_vote)) return 1'b1;
    return m_in_window_x(l1id) && !m_in_window_x(m_tag[s]);
  endfunction

  // Slot rules as the specification states them, with a stale released slot
  // taken as free
  function automatic result_e m_decide(logic [31:0] l1id, int link);
    int          s;
    bit          valid;
    logic [31:0] oldest;
    s = slot_of(l1id);
    case (m_state[s])
      MS_OPEN: begin
        if (m_tag[s] == l1id) return m_present[s][link] ? R_DUP : R_JOIN;
        return newer(l1id, m_tag[s]) ? R_WAIT : R_LATE;
      end
      MS_QUEUED: begin
        return (m_tag[s] != l1id && newer(l1id, m_tag[s])) ? R_WAIT : R_LATE;
      end
      MS_RELEASED: begin
        if (!m_stale(s, l1id) && !newer(l1id, m_tag[s])) return R_LATE;
      end
      default: ;
    endcase
    m_oldest(valid, oldest);
    if (valid && ahead_window(l1id, oldest)) return R_WAIT;
    if (valid && older(l1id, oldest) && ahead_window(m_newest, l1id)) return R_LATE;
    return R_OPEN;
  endfunction

  // A wait on the window is also right while the pointer to the oldest open
  // slot catches up with a close of the oldest slot.
  function automatic bit lag_wait(logic [31:0] l1id);
    for (int i = 0; i < hist_valid.size(); i++) begin
      if (hist_valid[i] && ahead_window(l1id, hist_l1id[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void expect_close(int s, logic [31:0] l1id, bit tout);
    close_t c;
    c         = '0;
    c.slot    = SLOT_W'(s);
    c.l1id    = l1id;
    c.present = MAX_LINKS'(m_present[s]);
    c.missing = MAX_LINKS'(m_expected[s] & link_en_prev & ~m_present[s]);
    c.tout    = tout;
    exp_close.push_back(c);
  endfunction

  // ==========================================================================
  // Reference model of the sequence rules
  // ==========================================================================

  typedef enum int {
    A_SLOT,
    A_HOLD,
    A_VOTE,
    A_PARK,
    A_BLOCK,
    A_DROP,
    A_DUP
  } mact_e;

  function automatic bit m_window(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return (d < 32'(Slots)) || (-d < 32'(Slots));
  endfunction

  // The window of the reference, and of the one before the last ECR step
  function automatic bit m_in_window(logic [31:0] a);
    return m_window(a, m_ref) || (m_ref_old_valid && m_window(a, m_ref_old));
  endfunction

  // For an incoming L1ID the window also holds the start of the next ECR
  function automatic bit m_in_window_x(logic [31:0] a);
    return m_in_window(a) ||
        (m_ref_valid && a[31:24] == m_ref[31:24] + 8'd1 && a[23:0] < 24'(Slots));
  endfunction

  function automatic void m_count(string what);
    if (n_seq.exists(what)) n_seq[what]++;
    else n_seq[what] = 1;
  endfunction

  // Enabled links holding a candidate less than a slot count from the L1ID
  function automatic int m_count_near(logic [31:0] key);
    int n;
    n = 0;
    for (int j = 0; j < Links; j++) begin
      if (m_hold_kind[j] == H_VOTE && m_en_hist[0][j] && m_window(m_hold[j].l1id, key)) begin
        n++;
      end
    end
    return n;
  endfunction

  // The vote is won at V. Candidates near V are taken, the others are judged
  // again, and every released slot is judged against V from now on.
  // Every move of G stops the hold time-out of the fragments held ahead
  function automatic void m_ref_moves();
    for (int j = 0; j < Links; j++) begin
      if (m_moved_at[j] < 0) m_moved_at[j] = m_edge - 1;
    end
  endfunction

  function automatic void m_win(logic [31:0] v);
    m_ref_moves();
    m_ref           = v;
    m_ref_valid     = 1'b1;
    m_ref_old_valid = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (m_state[s] == MS_RELEASED) m_vflag[s] = 1'b1;
    end
    m_vote = v;
    for (int j = 0; j < Links; j++) begin
      if (m_hold_kind[j] == H_VOTE && m_window(m_hold[j].l1id, v)) begin
        if ((m_edge - 1) - m_cand_since[j] >= longint'(timeout) + 1) m_count("acquired at lapse");
        m_hold_kind[j] = H_TAKEN;
        if (m_parked[j]) m_wake_seen[j] = 1'b1;
      end else if (m_hold_kind[j] == H_VOTE) begin
        m_hold_kind[j] = H_LAPSED;
        if (m_parked[j]) m_wake_seen[j] = 1'b1;
      end
    end
  endfunction

  // Judges a fragment by the link's sequence. A_PARK puts the returned
  // fragment in the park register, ready at once.
  function automatic mact_e m_sequence(mop_t op, output mop_t park_op, output bit evmm);
    int          k;
    logic [31:0] x;
    logic [31:0] last;
    logic [31:0] step;
    logic [31:0] ecr;
    logic [31:0] next;
    bit          next_win;
    mop_t        held;
    bit          fresh;
    bit          in_seq;
    int          other_before;
    k    = op.link;
    x    = op.l1id;
    last = m_last[k];
    if ($test$plusargs("seqdebug"))
      $display(
          "seq cycle %0d link %0d x %08h seq %b last %08h first %b hold %s %08h ref %08h/%b old %08h/%b",
          cycle,
          op.link,
          op.l1id,
          op.seq,
          m_last[op.link],
          m_first[op.link],
          m_hold_kind[op.link].name(),
          m_hold[op.link].l1id,
          m_ref,
          m_ref_valid,
          m_ref_old,
          m_ref_old_valid
      );
    step         = last + 1;
    ecr          = {last[31:24] + 8'd1, 24'd0};
    held         = m_hold[k];
    other_before = n_seq.exists("other") ? n_seq["other"] : 0;
    park_op      = op;
    evmm         = 1'b0;
    if (op.drop) begin
      m_count("drop");
      return A_DROP;
    end
    if (!op.seq) return A_SLOT;

    case (m_hold_kind[k])
      H_BACK: begin
        park_op        = held;
        park_op.seq    = 1'b0;
        park_op.novote = 1'b0;
        if (!newer(x, step)) begin
          m_count("back extra");
          park_op.drop = 1'b1;
        end else begin
          m_count("back");
          if (x == ecr + 1) begin
            m_count("back ecr");
            park_op.l1id = ecr;
            park_op.slot = slot_of(ecr);
          end
          m_last[k]  = park_op.l1id;
          m_first[k] = 1'b0;
          m_mark[k]  = 1'b0;
        end
        m_hold[k]      = op;
        m_hold_kind[k] = H_NEXT;
        m_aged[k]      = 1'b0;
        m_back_drop[k] = 1'b0;
        m_probe[k]     = 1'b0;
        return A_PARK;
      end
      H_AHEAD, H_TAKEN, H_LAPSED: begin
        park_op        = held;
        park_op.seq    = 1'b0;
        park_op.novote = 1'b0;
        if (m_hold_kind[k] == H_LAPSED) begin
          m_count("lapsed");
          park_op.seq    = 1'b1;
          park_op.novote = 1'b1;
          park_op.lapsed = 1'b1;
        end else if (m_hold_kind[k] == H_TAKEN || x == held.l1id + 1) begin
          m_count(m_hold_kind[k] == H_TAKEN ? "taken" : "skip");
        end else if (x == last + 2) begin
          m_count("damaged");
          park_op.l1id          = step;
          park_op.desc.err.evmm = 1'b1;
        end else if (x == ecr + 1) begin
          m_count("damaged ecr");
          park_op.l1id          = ecr;
          park_op.desc.err.evmm = 1'b1;
        end else begin
          m_count("other");
          park_op.desc.err.evmm = 1'b1;
        end
        if (m_hold_kind[k] != H_LAPSED) begin
          m_last[k]  = park_op.l1id;
          m_first[k] = 1'b0;
          m_mark[k]  = (n_seq["other"] != other_before);
        end
        park_op.slot   = slot_of(park_op.l1id);
        m_hold[k]      = op;
        m_hold_kind[k] = H_NEXT;
        m_aged[k]      = 1'b0;
        m_back_drop[k] = 1'b0;
        return A_PARK;
      end
      H_VOTE: begin
        if (x == held.l1id) begin
          m_count("candidate copy");
          return A_DUP;
        end
        if (x == held.l1id + 1 || x == {held.l1id[31:24] + 8'd1, 24'd0} || !m_ref_valid) begin
          m_count("block");
          // The link's own candidate is counted again
          if (2 * m_count_near(held.l1id) > $countones(m_en_hist[0])) begin
            m_count("acquired");
            m_count("recount win");
            m_win(held.l1id);
            m_recount_won = 1'b1;
          end
          return A_BLOCK;
        end
        m_count("unvote");
        // Judged again without a vote, or dropped as stale when the next
        // fragment is not newer than L + 1
        park_op        = held;
        park_op.seq    = 1'b1;
        park_op.novote = 1'b1;
        park_op.drop   = !(m_first[k] || !m_in_window(last)) && !newer(x, step);
        m_hold[k]      = op;
        m_hold_kind[k] = H_NEXT;
        return A_PARK;
      end
      default: ;
    endcase

    // A candidate judged again has its link's next fragment in the hold
    // register; E + 1 there shows that the link crossed the ECR.
    if (m_hold_kind[k] == H_NEXT && m_hold[k].l1id == ecr + 1) begin
      next     = ecr;
      next_win = m_in_window_x(ecr);
    end else begin
      next     = step;
      next_win = m_in_window(step);
    end
    fresh = m_first[k] || !m_ref_valid || !m_in_window(last);
    in_seq = (!m_first[k] && (x == step || x == {last[31:24] + 8'd1, 24'd0})) ||
        (fresh && m_ref_valid && m_in_window_x(x)) || (op.novote && !m_ref_valid);
    if (in_seq) begin
      m_count("in sequence");
      m_last[k] = x;
      m_first[k] = 1'b0;
      m_mark[k] = 1'b0;
      // The reference moves when the fragment is placed
      park_op.refcand = 1'b1;
      return A_SLOT;
    end
    if (!m_ref_valid || !m_in_window_x(x)) begin
      if (!op.novote && m_hold_kind[k] == H_NONE && m_en_hist[0][k]) begin
        if (2 * (m_count_near(x) + 1) > $countones(m_en_hist[0])) begin
          m_count("acquired");
          m_last[k]  = x;
          m_first[k] = 1'b0;
          m_mark[k]  = 1'b0;
          m_voted    = 1'b1;
          m_win(x);
          return A_SLOT;
        end
        m_count("vote");
        m_hold[k]       = op;
        m_hold_kind[k]  = H_VOTE;
        m_cand_since[k] = m_edge - 1;
        return A_VOTE;
      end
      if (next_win && !fresh && !op.lapsed) begin
        m_count(next == step ? "step" : "step ecr");
        park_op.seq           = 1'b0;
        park_op.l1id          = next;
        park_op.slot          = slot_of(next);
        park_op.desc.err.evmm = 1'b1;
        m_last[k]             = next;
        m_first[k]            = 1'b0;
        m_mark[k]             = 1'b0;
        return A_PARK;
      end
      m_count("window drop");
      return A_DROP;
    end
    if (!op.novote && m_hold_kind[k] == H_NONE && newer(x, step)) begin
      m_count("hold");
      m_hold[k]       = op;
      m_hold_kind[k]  = H_AHEAD;
      m_aged[k]       = 1'b0;
      m_back_drop[k]  = 1'b0;
      m_timed[k]      = 1'b0;
      m_late[k]       = 1'b0;
      m_matched[k]    = 1'b0;
      m_hold_at[k]    = m_edge - 1;
      m_hold_cycle[k] = cycle - 1;
      m_moved_at[k]   = (m_ref_valid && newer(m_ref, last)) ? m_edge - 1 : -1;
      m_hold_open[k]  = m_short && m_state[slot_of(x)] == MS_OPEN && m_tag[slot_of(x)] == x;
      return A_HOLD;
    end
    if (newer(x, step)) begin
      m_count("ahead");
      evmm       = 1'b1;
      m_last[k]  = x;
      m_first[k] = 1'b0;
      m_mark[k]  = 1'b1;
      return A_SLOT;
    end
    // Not fresh, in the window and not ahead of L: at or behind L
    if (x == last) begin
      m_count("same as last");
      return A_DUP;
    end
    if (m_mark[k]) begin
      m_count("behind marked");
      return A_SLOT;
    end
    if (!next_win || op.lapsed) begin
      m_count("behind drop");
      return A_DROP;
    end
    if (!op.novote && m_hold_kind[k] == H_NONE) begin
      m_count("behind hold");
      m_hold[k]               = op;
      m_hold[k].l1id          = step;
      m_hold[k].slot          = slot_of(step);
      m_hold[k].desc.err.evmm = 1'b1;
      m_hold_kind[k]          = H_BACK;
      m_aged[k]               = 1'b0;
      m_back_drop[k]          = 1'b0;
      m_hold_at[k]            = m_edge - 1;
      m_hold_cycle[k]         = cycle - 1;
      // With TIMEOUT at most the slot count the slot of L + 1 is looked up
      m_probe[k]              = m_short && owned(step);
      return A_HOLD;
    end
    m_count(next == step ? "behind" : "behind ecr");
    park_op.seq           = 1'b0;
    park_op.l1id          = next;
    park_op.slot          = slot_of(next);
    park_op.desc.err.evmm = 1'b1;
    m_last[k]             = next;
    m_first[k]            = 1'b0;
    m_mark[k]             = 1'b0;
    return A_PARK;
  endfunction

  // A candidate lapses once the timeout has passed since it was entered, and
  // a fragment held behind L is due for L + 1 at the same age
  function automatic void m_lapse();
    for (int k = 0; k < Links; k++) begin
      if (m_hold_kind[k] == H_BACK && (m_edge - 1) - m_hold_at[k] >= longint'(timeout)) begin
        if (!m_aged[k]) begin
          m_count("back due");
          m_back_drop[k] = 1'b1;
        end
        m_aged[k] = 1'b1;
      end
      // The design sees a move of G two cycles after its decision. A move
      // decided up to two cycles before the time-out falls due lengthens the
      // hold, and a later one does not. A hold that G was newer than L at,
      // or that saw G move in time, acts at twice the timeout.
      if (m_hold_kind[k] == H_AHEAD) begin
        longint age;
        bit     moved;
        age   = (m_edge - 1) - m_hold_at[k];
        moved = m_moved_at[k] >= 0 && m_moved_at[k] - m_hold_at[k] < longint'(timeout) - 1;
        if (!moved && age >= longint'(timeout)) begin
          if (!m_timed[k]) m_count("hold due");
          m_aged[k]  = 1'b1;
          m_timed[k] = 1'b1;
        end else if (moved && age >= 2 * longint'(timeout)) begin
          if (!m_timed[k]) m_count("late due");
          m_aged[k]  = 1'b1;
          m_timed[k] = 1'b1;
          m_late[k]  = 1'b1;
        end
        // Sent within two sweep rounds of closes and a margin, whatever the
        // traffic, once its own time-out is due
        if (m_timed[k]) begin
          check(age != (m_late[k] ? 2 : 1) * longint'(timeout) + HoldSendLatest, $sformatf(
                "link %0d still holds %08h %0d cycles after its hold", k, m_hold[k].l1id, age));
        end
      end
    end
  endfunction

  // A candidate lapses once the timeout has passed since it was entered. The
  // decision of the same edge still saw it, as the design's does.
  function automatic void m_vote_lapse();
    for (int k = 0; k < Links; k++) begin
      if (m_hold_kind[k] == H_VOTE && (m_edge - 1) - m_cand_since[k] >= longint'(timeout) + 1) begin
        m_hold_kind[k] = H_LAPSED;
        if (m_parked[k]) m_wake_seen[k] = 1'b1;
        m_count("lapse");
      end
    end
  endfunction

  function automatic void m_park_op(int k, mop_t op, bit ready, bit vote = 1'b0);
    m_parked[k]    = 1'b1;
    m_park[k]      = op;
    m_park_at[k]   = cycle;
    m_wake_seen[k] = ready;
  endfunction

  // Sends the fragment waiting behind a placed one back to be judged
  function automatic void m_next(int k);
    if (m_hold_kind[k] == H_NEXT) begin
      m_park_op(k, m_hold[k], 1'b1);
      m_hold_kind[k] = H_NONE;
    end
  endfunction

  function automatic void m_commit(mop_t op);
    mact_e act;
    mop_t  park_op;
    bit    evmm;
    m_voted = 1'b0;
    m_recount_won = 1'b0;
    act = m_sequence(op, park_op, evmm);
    if (act != A_SLOT) begin
      asm_evt_t want;
      want = '0;
      want.window_drop = (act == A_DROP);
      want.dup = (act == A_DUP);
      check(evt[op.link] == want, $sformatf(
            "link %0d L1ID %08h: events %b, sequence model %s wants %b",
            op.link,
            op.l1id,
            evt[op.link],
            act.name(),
            want
            ));
      check_rpt(op.link, op.own, op.check, want);
      check(open_valid == 1'b0, "open reported for a fragment not placed");
      if (act == A_DUP) begin
        n_result[R_DUP]++;
        outcomes.push_back('{l1id: op.l1id, link: op.link, result: R_DUP, at: cycle,
                           evmm: 1'b0, own: op.own});
      end
      case (act)
        A_DROP, A_DUP: begin
          if (op.desc.pages != '0) begin
            exp_free.push_back('{head: op.desc.head, pages: op.desc.pages});
          end
          m_busy[op.link] = 1'b0;
          m_next(op.link);
          if (m_parked[op.link]) m_busy[op.link] = 1'b1;
        end
        A_HOLD, A_VOTE: m_busy[op.link] = 1'b0;
        A_PARK: m_park_op(op.link, park_op, 1'b1);
        A_BLOCK: m_park_op(op.link, op, m_recount_won, 1'b1);
        default: ;
      endcase
      return;
    end
    if (evmm) op.desc.err.evmm = 1'b1;
    op.refcand = op.refcand || park_op.refcand;
    m_place(op);
  endfunction

  // A fragment sent by its own hold time-out that would open its slot alone
  // is dropped into WINDOW, and its link keeps L and the mark it had
  function automatic void m_hold_drop(mop_t op);
    asm_evt_t want;
    int       k;
    k                = op.link;
    want             = '0;
    want.window_drop = 1'b1;
    check(evt[k] == want, $sformatf(
          "link %0d L1ID %08h: events %b, hold time-out drop wants %b", k, op.l1id, evt[k], want));
    check_rpt(k, op.own, op.check, want);
    check(open_valid == 1'b0, "open reported for a hold time-out drop");
    m_count("timeout drop");
    outcomes.push_back('{l1id: op.l1id, link: k, result: R_WINDOW, at: cycle, evmm: 1'b0,
                       own: op.own});
    if (op.desc.pages != '0) begin
      exp_free.push_back('{head: op.desc.head, pages: op.desc.pages});
    end
    if (m_undo[k]) begin
      m_last[k]  = m_undo_last[k];
      m_mark[k]  = m_undo_mark[k];
      m_first[k] = m_undo_first[k];
    end
    m_undo[k] = 1'b0;
    if (m_hold_kind[k] == H_NEXT) m_next(k);
    else m_busy[k] = 1'b0;
  endfunction

  function automatic void m_place(mop_t op);
    result_e              r;
    int                   s;
    int                   k;
    logic     [Links-1:0] bit_k;
    asm_evt_t             want;
    asm_evt_t             got;
    bit                   any_open;
    bit                   complete;
    bit                   lagged;
    s     = op.slot;
    k     = op.link;
    bit_k = (Links)'(1) << k;
    got   = evt[k];

    // Another chip takes a lone held fragment as one that an open slot
    // holds only when its L1ID is not newer than G
    if (!owned(op.l1id) && op.noopen && m_ref_valid && newer(op.l1id, m_ref)) begin
      m_hold_drop(op);
      return;
    end
    if (!owned(op.l1id)) m_undo[k] = 1'b0;

    // A placement of another chip is dropped and takes no part in the slot
    // rules, but moves the reference as a placement does
    if (!owned(op.l1id)) begin
      want         = '0;
      want.foreign = 1'b1;
      check(got == want, $sformatf(
            "link %0d L1ID %08h: events %b, foreign drop wants %b", k, op.l1id, got, want));
      check_rpt(k, op.own, op.check, '0);
      check(open_valid == 1'b0, "open reported for a foreign placement");
      n_foreign++;
      outcomes.push_back('{l1id: op.l1id, link: k, result: R_FOREIGN, at: cycle,
                         evmm: op.desc.err.evmm, own: op.own});
      if (op.desc.pages != '0) begin
        exp_free.push_back('{head: op.desc.head, pages: op.desc.pages});
      end
      if (op.refcand && (!m_ref_valid || newer(op.l1id, m_ref))) begin
        if (m_ref_valid && op.l1id[31:24] != m_ref[31:24]) begin
          m_ref_old       = m_ref;
          m_ref_old_valid = 1'b1;
        end
        m_ref_moves();
        m_ref = op.l1id;
      end
      if (op.refcand) m_ref_valid = 1'b1;
      if (m_hold_kind[k] == H_NEXT) m_next(k);
      else m_busy[k] = 1'b0;
      return;
    end

    any_open = m_any_open();
    r        = m_decide(op.l1id, k);

    // The design may wait where the model opens only while its pointer lags
    lagged   = 1'b0;
    if (r == R_OPEN && !got.frag && !got.dup && !got.late && !got.window_drop && lag_wait(
            op.l1id
        )) begin
      r = R_WAIT;
      lagged = 1'b1;
      n_window_lag++;
    end

    if (op.noopen && r == R_OPEN) begin
      m_hold_drop(op);
      return;
    end
    if (r != R_WAIT) m_undo[k] = 1'b0;

    want      = '0;
    want.frag = (r == R_OPEN) || (r == R_JOIN);
    want.idte = want.frag && op.desc.err.idte;
    want.dofl = want.frag && op.desc.err.dofl;
    want.evmm = want.frag && op.desc.err.evmm;
    want.dup  = (r == R_DUP);
    want.late = (r == R_LATE);
    check(got == want, $sformatf(
          "link %0d L1ID %08h: events %b, model %s wants %b", k, op.l1id, got, r.name(), want));
    check_rpt(k, op.own, op.check, want, op.desc.status_count == '0);
    n_result[r]++;
    if ($test$plusargs("seqdebug"))
      $display("place cycle %0d link %0d %08h %s", cycle, k, op.l1id, r.name());
    outcomes.push_back('{l1id: op.l1id, link: k, result: r, at: cycle, evmm: op.desc.err.evmm,
                       own: op.own});

    complete = 1'b0;
    case (r)
      R_OPEN: begin
        m_state[s]       = MS_OPEN;
        m_vflag[s]       = 1'b0;
        m_tag[s]         = op.l1id;
        m_present[s]     = bit_k;
        m_expected[s]    = link_en_prev;
        m_open_at[s]     = cycle;
        m_cover_since[s] = -1;
        m_cover_last[s]  = -1;
        complete         = ((link_en_prev & ~bit_k) == '0);
        if (!m_newest_valid || newer(
                op.l1id, m_newest
            ) || (!any_open && ahead_window(
                m_newest, op.l1id
            ))) begin
          m_newest = op.l1id;
        end
        m_newest_valid = 1'b1;
      end
      R_JOIN: begin
        m_present[s] |= bit_k;
        complete = ((m_expected[s] & link_en_prev & ~m_present[s]) == '0);
        if (newer(op.l1id, m_newest)) m_newest = op.l1id;
      end
      R_DUP, R_LATE: begin
        if (op.desc.pages != '0) begin
          exp_free.push_back('{head: op.desc.head, pages: op.desc.pages});
        end
      end
      default: ;
    endcase

    if (r == R_OPEN || r == R_JOIN) begin
      m_desc[s][k] = op.desc;
      if (op.refcand && (!m_ref_valid || newer(op.l1id, m_ref))) begin
        if (m_ref_valid && op.l1id[31:24] != m_ref[31:24]) begin
          m_ref_old       = m_ref;
          m_ref_old_valid = 1'b1;
        end
        m_ref_moves();
        m_ref = op.l1id;
      end
      if (op.refcand) m_ref_valid = 1'b1;
    end
    // Short TIMEOUT: the opening decision lets the holds of its L1ID go
    if (r == R_OPEN && m_short) m_aged_l1id(op.l1id);
    if (complete) begin
      expect_close(s, op.l1id, 1'b0);
      m_state[s] = MS_QUEUED;
    end
    check(open_valid == (r == R_OPEN && !complete) && (!open_valid || (int'(open_slot) == s)),
          $sformatf("open %b slot %0d for L1ID %08h", open_valid, open_slot, op.l1id));

    if (r == R_WAIT) begin
      m_parked[k]  = 1'b1;
      m_park[k]    = op;
      m_park[k].seq = 1'b0;
      m_park[k].novote = 1'b0;
      m_park_at[k] = cycle;
      // A pointer still catching up with a recent move may wake it
      m_wake_seen[k] = lagged || (cycle - m_oldest_moved <= LagCycles);
    end else if (m_hold_kind[k] == H_NEXT) begin
      m_next(k);
    end else begin
      m_busy[k] = 1'b0;
    end
  endfunction

  function automatic void m_close(mop_t op);
    int s;
    s = op.slot;
    if (m_state[s] != MS_OPEN) return;
    if (use_sweep && op.tout) begin
      check(cycle - m_open_at[s] >= longint'(timeout) + CloseEarliest, $sformatf(
            "slot %0d closed on time after %0d cycles", s, cycle - m_open_at[s]));
    end
    if (use_sweep && !op.tout) begin
      check(m_cover_last[s] >= 0 && cycle - m_cover_last[s] <= 8, $sformatf(
            "slot %0d closed as complete without cover", s));
    end
    if (op.tout) n_tout++;
    else n_complete++;
    m_closed_at[m_tag[s]] = cycle;
    expect_close(s, m_tag[s], op.tout);
    m_state[s] = MS_QUEUED;
  endfunction

  // A held fragment whose event is open at three quarters of its timeout
  function automatic void m_aged_slot(mop_t op);
    if (m_state[op.slot] != MS_OPEN) return;
    m_aged_l1id(m_tag[op.slot]);
  endfunction

  function automatic void m_aged_l1id(logic [31:0] l1id);
    for (int k = 0; k < Links; k++) begin
      if (m_hold_kind[k] inside {H_AHEAD, H_BACK} && m_hold[k].l1id == l1id) begin
        m_aged[k]      = 1'b1;
        m_matched[k]   = 1'b1;
        m_back_drop[k] = 1'b0;
      end
    end
  endfunction

  // With TIMEOUT at most the slot count a hold decided while its slot was
  // open lets its fragment go a cycle later
  function automatic void m_hold_open_release();
    for (int k = 0; k < Links; k++) begin
      if (m_hold_open[k] && m_hold_kind[k] == H_AHEAD) begin
        m_count("open hold release");
        m_aged[k]    = 1'b1;
        m_matched[k] = 1'b1;
      end
      m_hold_open[k] = 1'b0;
    end
  endfunction

  function automatic void m_release(mop_t op);
    check(m_state[op.slot] == MS_QUEUED, $sformatf(
          "release of slot %0d in %s", op.slot, m_state[op.slot].name()));
    m_state[op.slot] = MS_RELEASED;
    for (int k = 0; k < Links; k++) begin
      if (m_parked[k] && slot_of(m_park[k].l1id) == op.slot) m_wake_seen[k] = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  typedef struct {
    logic [31:0] l1id;
    desc_t       desc;
    longint      not_before;
  } frag_t;

  typedef struct {
    longint at;
    int     slot;
    bit     tout;
  } tb_close_t;

  typedef struct {
    close_t close;
    bit     read;
    longint release_at;
  } popped_t;

  frag_t     link_q         [Links] [$];
  bit        offering;
  int        offer_link;
  tb_close_t close_plan     [    $];
  popped_t   popped         [    $];
  int        desc_wait;
  int        release_idx;
  bit        releasing;
  int        p_offer;
  int        p_close_ready;
  int        p_free_ready;
  int        release_delay;
  bit        release_random;
  bit        hold_records;
  bit        pick_oldest;
  bit        offer_in_reset;
  int        max_popped;

  function automatic desc_t random_desc();
    desc_t d;
    d              = '0;
    d.head         = PAGE_W'($urandom);
    d.pages        = FRAG_PAGES_W'($urandom_range(1, 4));
    d.words        = WCNT_W'($urandom_range(5, 61));
    d.status_count = WCNT_W'($urandom_range(0, 3));
    d.data_first   = 1'($urandom);
    d.bcid         = BCID_W'($urandom);
    d.ttype        = TTYPE_W'($urandom);
    d.err.idte     = ($urandom_range(0, 9) == 0);
    d.err.dofl     = ($urandom_range(0, 9) == 0);
    d.err.lrs      = ($urandom_range(0, 9) == 0);
    if ($urandom_range(0, 19) == 0) begin
      d.pages = '0;
      d.words = '0;
    end
    return d;
  endfunction

  function automatic void send(int link, logic [31:0] l1id, longint not_before = 0);
    frag_t f;
    f.l1id       = l1id;
    f.desc       = random_desc();
    f.not_before = not_before;
    link_q[link].push_back(f);
  endfunction

  function automatic void plan_close(longint at, int slot, bit tout = 1'b1);
    close_plan.push_back('{at: at, slot: slot, tout: tout});
  endfunction

  function automatic bit links_idle();
    for (int k = 0; k < Links; k++) begin
      if (link_q[k].size() != 0) return 1'b0;
    end
    return !offering;
  endfunction

  function automatic bit model_quiet();
    for (int k = 0; k < Links; k++) begin
      if (m_busy[k]) return 1'b0;
    end
    return (pending.size() == 0) && (exp_close.size() == 0) && (exp_free.size() == 0) &&
        (popped.size() == 0) && (close_plan.size() == 0);
  endfunction

  function automatic bit model_empty();
    for (int s = 0; s < Slots; s++) begin
      if (m_state[s] inside {MS_OPEN, MS_QUEUED}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Cycle monitor, model and drivers
  // ==========================================================================

  int                   choices            [$];
  logic   [STAMP_W-1:0] timeout_prev = '0;
  longint               timeout_set_at = 0;
  logic   [  Slots-1:0] m_open_vec;
  int                   m_used;
  int                   issues;
  mop_t                 op;
  int                   probe_want;
  int                   probe_count;
  bit                   probe_seen;
  bit                   desc_check;
  int                   desc_check_slot;
  close_t               desc_check_close;

  // The design takes the enables a cycle late
  logic   [  Links-1:0] link_en_view;
  logic   [  Links-1:0] link_en_last = '0;

  always @(posedge clk) begin
    link_en_view = link_en_last;
    link_en_last = rst_n ? link_en : '0;
    if (!rst_n) begin
      // Requests offered during a reset must not be taken
      check(!commit_ready && !release_ready && !tclose_ready, "request taken during reset");
      commit_valid    <= offer_in_reset;
      tb_tclose_valid <= offer_in_reset;
      close_ready     <= offer_in_reset;
      desc_rd         <= 1'b0;
      release_valid   <= offer_in_reset;
      free_ready      <= offer_in_reset;
      commit.link     <= LINK_W'($urandom_range(0, Links - 1));
      commit.l1id     <= $urandom;
      offering   = 1'b0;
      releasing  = 1'b0;
      desc_check = 1'b0;
      m_edge     = 0;
    end else begin
      m_edge++;
      m_hold_open_release();
      m_lapse();
      // Results of the operation issued four cycles ago
      if (pending.size() != 0 && pending[0].issue + IssueToResult == cycle) begin
        op = pending.pop_front();
        case (op.kind)
          K_COMMIT:  m_commit(op);
          K_CLOSE:   m_close(op);
          K_RELEASE: m_release(op);
          K_AGED:    m_aged_slot(op);
          default:   ;
        endcase
        if (op.kind != K_COMMIT) begin
          check(open_valid == 1'b0, "open reported for a close or release");
          check(rpt.valid == 1'b0, "report for a close or release");
        end
        for (int k = 0; k < Links; k++) begin
          if (op.kind != K_COMMIT || k != op.link) begin
            check(evt[k] == '0, $sformatf("events %b on link %0d for another decision", evt[k], k));
          end
        end
      end else begin
        check(open_valid == 1'b0, "open reported with no decision");
        check(rpt.valid == 1'b0, "report with no decision");
        for (int k = 0; k < Links; k++) begin
          check(evt[k] == '0, $sformatf("events %b on link %0d with no decision", evt[k], k));
        end
      end
      m_vote_lapse();
      if (pending.size() != 0) begin
        check(pending[0].issue + IssueToResult > cycle, "operation result missed");
      end
      for (int k = 0; k < Links; k++) begin
        if (m_rise_prev[k]) m_first[k] = 1'b1;
      end

      // State outputs against the model
      m_open_vec = '0;
      m_used = 0;
      for (int s = 0; s < Slots; s++) begin
        m_open_vec[s] = (m_state[s] == MS_OPEN);
        m_used += int'(m_state[s] inside {MS_OPEN, MS_QUEUED});
      end
      check(slot_open == m_open_vec, $sformatf("open slots %b, model %b", slot_open, m_open_vec));
      check(int'(slots_used) == m_used, $sformatf("slots used %0d, model %0d", slots_used, m_used));
      check(slot_cover == m_cover_prev, $sformatf(
            "covered slots %b, model %b", slot_cover, m_cover_prev));
      check(
          u_assemble.newest_valid_q == m_newest_valid &&
            (!m_newest_valid || u_assemble.newest_q == m_newest),
          $sformatf("newest placed L1ID %08h, model %08h", u_assemble.newest_q, m_newest));
      for (int k = 0; k < Links; k++) begin
        check(commit_block[k] == m_busy[k], $sformatf(
              "commit block %b on link %0d, model %b", commit_block[k], k, m_busy[k]));
        // L of a fragment let go ahead of L + 1 is settled by its slot decision
        check(
            u_assemble.u_seq.last_now[k] == m_last[k] ||
              (m_undo[k] && u_assemble.u_seq.last_now[k] == m_undo_last[k]),
            $sformatf(
            "last L1ID %08h on link %0d, model %08h", u_assemble.u_seq.last_now[k], k, m_last[k]));
      end
      begin
        bit          valid;
        logic [31:0] oldest;
        bit          stable;
        m_oldest(valid, oldest);
        if (hist_valid.size() != 0 &&
            (hist_valid[$] != valid || (valid && hist_l1id[$] != oldest))) begin
          m_oldest_moved = cycle;
          for (int k = 0; k < Links; k++) m_wake_seen[k] = 1'b1;
        end
        hist_valid.push_back(valid);
        hist_l1id.push_back(oldest);
        if (hist_valid.size() > LagCycles) begin
          void'(hist_valid.pop_front());
          void'(hist_l1id.pop_front());
        end
        check(oldest_valid == valid, $sformatf("oldest valid %b, model %b", oldest_valid, valid));
        check(32'(oldest_slot) == 32'(slot_of(oldest_l1id)),
              "oldest slot is not the slot of its L1ID");
        stable = (hist_valid.size() == LagCycles);
        foreach (hist_valid[i]) begin
          stable &= (hist_valid[i] == valid) && (hist_l1id[i] == oldest);
        end
        if (valid) begin
          check(!newer(oldest_l1id, oldest), $sformatf(
                "oldest %08h ahead of model %08h", oldest_l1id, oldest));
          for (int s = 0; s < Slots; s++) begin
            if (m_state[s] == MS_OPEN) begin
              check(!older(m_tag[s], oldest_l1id) && !ahead_window(m_tag[s], oldest_l1id),
                    $sformatf("open L1ID %08h outside the window of %08h", m_tag[s], oldest_l1id));
            end
          end
          if (stable) begin
            check(oldest_l1id == oldest, $sformatf(
                  "oldest %08h settled away from model %08h", oldest_l1id, oldest));
          end
        end
      end

      // Closure bounds
      if (timeout != timeout_prev) timeout_set_at = cycle;
      timeout_prev = timeout;
      m_short      = timeout <= STAMP_W'(Slots);
      for (int s = 0; s < Slots; s++) begin
        bit covered;
        covered = (m_state[s] == MS_OPEN) && ((m_expected[s] & link_en_view & ~m_present[s]) == '0);
        if (covered) begin
          m_cover_last[s] = cycle;
          if (m_cover_since[s] < 0) m_cover_since[s] = cycle;
        end else begin
          m_cover_since[s] = -1;
        end
        if (use_sweep && m_state[s] == MS_OPEN) begin
          longint due;
          due = m_open_at[s] + longint'(timeout);
          if (due < timeout_set_at) due = timeout_set_at;
          check(cycle - due < 2 * Slots + CloseLatest, $sformatf(
                "slot %0d still open %0d cycles after opening", s, cycle - m_open_at[s]));
          if (m_cover_since[s] >= 0) begin
            check(cycle - m_cover_since[s] <= 2 * Slots + 16, $sformatf(
                  "slot %0d covered for %0d cycles", s, cycle - m_cover_since[s]));
          end
        end
        m_cover_prev[s] = covered;
      end
      link_en_prev = link_en_view;

      // Look-up that this cycle owes, taken ahead of any fragment
      probe_want   = -1;
      probe_count  = 0;
      for (int k = Links - 1; k >= 0; k--) begin
        if (m_short && m_probe[k] && m_hold_kind[k] == H_BACK) begin
          probe_want = k;
          probe_count++;
        end
      end
      if (probe_count > m_probe_most) m_probe_most = probe_count;

      // Retry offered by the design
      if (u_assemble.take_retry) begin
        int k;
        k = int'(u_assemble.retry_link);
        check(m_parked[k], $sformatf("retry on link %0d with nothing waiting", k));
        check(m_wake_seen[k], $sformatf(
              "retry on link %0d with no release or move since it waited", k));
        check(
            u_assemble.retry_entry.l1id == m_park[k].l1id &&
              u_assemble.retry_entry.desc == m_park[k].desc &&
              u_assemble.retry_entry.seq == m_park[k].seq &&
              u_assemble.retry_entry.novote == m_park[k].novote &&
              u_assemble.retry_entry.drop == m_park[k].drop &&
              u_assemble.retry_entry.refcand == m_park[k].refcand &&
              (!m_park[k].seq || u_assemble.retry_entry.lapsed == m_park[k].lapsed),
            $sformatf(
            "retry on link %0d carries %08h %b%b%b%b, model %08h %b%b%b%b",
            k,
            u_assemble.retry_entry.l1id,
            u_assemble.retry_entry.seq,
            u_assemble.retry_entry.novote,
            u_assemble.retry_entry.drop,
            u_assemble.retry_entry.refcand,
            m_park[k].l1id,
            m_park[k].seq,
            m_park[k].novote,
            m_park[k].drop,
            m_park[k].refcand
            ));
        m_parked[k] = 1'b0;
        op = m_park[k];
        op.issue = cycle;
        pending.push_back(op);
      end

      // Held fragment sent back by the design
      if (u_assemble.take_held) begin
        int k;
        bit lone;
        bit shared;
        k = int'(u_assemble.held_link);
        if (m_hold_kind[k] == H_AHEAD && m_hold[k].l1id == m_joint_l1id &&
            cycle - m_joint_at <= 4) begin
          if (!m_aged[k]) m_count("joint release");
          m_aged[k]    = 1'b1;
          m_matched[k] = 1'b1;
        end
        check(
            !m_busy[k] && ((m_hold_kind[k] inside {H_AHEAD, H_BACK} && m_aged[k]) ||
                             m_hold_kind[k] inside {H_TAKEN, H_LAPSED}),
            $sformatf("held fragment of link %0d sent in %s", k, m_hold_kind[k].name()));
        op        = m_hold[k];
        op.seq    = (m_hold_kind[k] == H_LAPSED);
        op.novote = (m_hold_kind[k] == H_LAPSED);
        op.drop   = (m_hold_kind[k] == H_BACK) && m_back_drop[k];
        op.lapsed = (m_hold_kind[k] == H_LAPSED);
        op.issue  = cycle;
        // Sent by its own time-out with no other link holding its L1ID, and
        // another link enabled: it never opens its slot
        shared    = 1'b0;
        for (int j = 0; j < Links; j++) begin
          if (j != k && m_hold_kind[j] == H_AHEAD && m_hold[j].l1id == op.l1id) shared = 1'b1;
        end
        lone = m_hold_kind[k] == H_AHEAD && m_timed[k] && !m_matched[k] && !shared &&
            (m_en_hist[0] & ~((Links)'(1) << k)) != '0;
        op.noopen = lone;
        // The link is blocked until the slot decision, so L may follow then
        if (m_hold_kind[k] == H_AHEAD) begin
          m_undo[k]       = 1'b1;
          m_undo_last[k]  = m_last[k];
          m_undo_mark[k]  = m_mark[k];
          m_undo_first[k] = m_first[k];
        end
        if (m_hold_kind[k] == H_BACK) begin
          back_sent.push_back('{link: k, l1id: op.l1id, at: cycle,
                              after: cycle - m_hold_cycle[k], evmm: op.desc.err.evmm,
                              timed: op.drop});
        end
        if (m_hold_kind[k] == H_AHEAD) begin
          sent.push_back('{link: k, l1id: op.l1id, at: cycle, after: cycle - m_hold_cycle[k],
                         evmm: op.desc.err.evmm, timed: m_timed[k] && !m_matched[k]});
        end
        check(
            u_assemble.held_entry.l1id == op.l1id && u_assemble.held_entry.desc == op.desc &&
                (lone || u_assemble.held_entry.drop == op.drop),
            $sformatf(
            "held fragment of link %0d is %08h EVMM %b, model %08h EVMM %b",
            k,
            u_assemble.held_entry.l1id,
            u_assemble.held_entry.desc.err.evmm,
            op.l1id,
            op.desc.err.evmm
            ));
        if (m_hold_kind[k] == H_AHEAD && m_timed[k]) begin
          m_joint_l1id = op.l1id;
          m_joint_at   = cycle;
          for (int j = 0; j < Links; j++) begin
            if (j != k && m_hold_kind[j] == H_AHEAD && m_hold[j].l1id == op.l1id) begin
              if (!m_aged[j]) m_count("joint release");
              m_aged[j]    = 1'b1;
              m_matched[j] = 1'b1;
            end
          end
        end
        if (op.drop) begin
          m_count("back drop");
        end else if (m_hold_kind[k] != H_LAPSED) begin
          m_last[k]  = op.l1id;
          m_first[k] = 1'b0;
          m_mark[k]  = 1'b0;
          m_count(
              (m_hold_kind[k] == H_AHEAD && m_timed[k] && m_late[k] && !m_matched[k]) ?
                  "late release" :
              (m_hold_kind[k] == H_AHEAD && m_timed[k]) ? "timeout release" :
                  m_hold_kind[k] == H_AHEAD ? "aged release" :
                  m_hold_kind[k] == H_BACK ? "aged back release" : "taken release");
        end
        m_hold_kind[k] = H_NONE;
        m_aged[k]      = 1'b0;
        m_back_drop[k] = 1'b0;
        m_probe[k]     = 1'b0;
        m_timed[k]     = 1'b0;
        m_late[k]      = 1'b0;
        m_matched[k]   = 1'b0;
        m_busy[k]      = 1'b1;
        pending.push_back(op);
      end
      // Enables as the decision of the next cycle sees them
      m_en_hist[1] = m_en_hist[0];
      m_en_hist[0] = link_en_view;
      // Enable rises seen at this edge count from the next decision on
      // A fragment waiting for the vote is sent again after an enable change
      if (link_en_view != m_link_en_seen) begin
        for (int k = 0; k < Links; k++) begin
          if (m_parked[k] && m_hold_kind[k] == H_VOTE) m_wake_seen[k] = 1'b1;
        end
      end
      m_rise_prev = link_en_view & ~m_link_en_seen;
      m_link_en_seen = link_en_view;

      // Handshakes of this cycle
      issues = int'(u_assemble.take_retry) + int'(u_assemble.take_held);

      // A look-up goes in the first cycle that no close or release takes
      probe_seen = u_assemble.s0_valid && u_assemble.s0.kind == lrb_assemble_pkg::OP_AGED &&
          !(tclose_valid && tclose_ready);
      check(probe_seen == (probe_want >= 0 && !tclose_valid && !release_valid), $sformatf(
            "look-up of a slot %b, model wants one for link %0d", probe_seen, probe_want));
      if (probe_seen) begin
        op      = new_op(K_AGED);
        op.slot = int'(u_assemble.s0.slot);
        if (probe_want >= 0) begin
          check(op.slot == slot_of(m_hold[probe_want].l1id), $sformatf(
                "look-up of slot %0d for link %0d, model slot %0d of L1ID %08h",
                op.slot,
                probe_want,
                slot_of(
                    m_hold[probe_want].l1id
                ),
                m_hold[probe_want].l1id
                ));
          m_probe[probe_want] = 1'b0;
        end
        probes.push_back('{link: probe_want, slot: op.slot, at: cycle});
        pending.push_back(op);
        issues++;
      end
      if (tclose_valid && tclose_ready && tclose.kind == close_kind_e'(lrb_assemble_pkg::CLOSE_AGED))
          begin
        // Looked at only while a fragment is held
        if (u_assemble.s0_valid) begin
          op      = new_op(K_AGED);
          op.slot = int'(tclose.slot);
          pending.push_back(op);
          issues++;
        end
      end else if (tclose_valid && tclose_ready) begin
        op      = new_op(K_CLOSE);
        op.slot = int'(tclose.slot);
        op.tout = (tclose.kind == CLOSE_TIMEOUT);
        pending.push_back(op);
        issues++;
      end
      if (release_valid && release_ready) begin
        op      = new_op(K_RELEASE);
        op.slot = int'(release_slot);
        pending.push_back(op);
        issues++;
        releasing = 1'b0;
      end
      if (commit_valid && commit_ready) begin
        op       = new_op(K_COMMIT);
        op.link  = int'(commit.link);
        op.l1id  = commit.l1id;
        op.slot  = slot_of(commit.l1id);
        op.desc  = link_q[op.link][0].desc;
        op.seq   = 1'b1;
        op.own   = op.l1id;
        op.check = commit.check;
        pending.push_back(op);
        check(!m_busy[op.link], $sformatf("commit accepted for busy link %0d", op.link));
        m_busy[op.link] = 1'b1;
        void'(link_q[op.link].pop_front());
        offering = 1'b0;
        issues++;
      end
      check(issues <= 1, $sformatf("%0d operations issued in one cycle", issues));
      if (tclose_valid) check(tclose_ready, "close request refused");

      // Frees
      if (free_valid && free_ready) begin
        check(exp_free.size() != 0, "free with none expected");
        if (exp_free.size() != 0) begin
          chain_t f;
          f = exp_free.pop_front();
          check(free_chain == f, $sformatf("free %p, model %p", free_chain, f));
        end
      end
      free_ready <= ($urandom_range(0, 99) < p_free_ready);

      // Closes and descriptors
      if (desc_check) begin
        for (int k = 0; k < Links; k++) begin
          if (desc_check_close.present[k]) begin
            check(desc[k] == m_desc[desc_check_slot][k], $sformatf(
                  "descriptor of link %0d slot %0d: %p, model %p",
                  k,
                  desc_check_slot,
                  desc[k],
                  m_desc[desc_check_slot][k]
                  ));
          end
        end
        desc_check = 1'b0;
      end
      if (desc_rd) begin
        desc_check = 1'b1;
      end
      if (close_valid && close_ready) begin
        check(exp_close.size() != 0, "close with none expected");
        if (exp_close.size() != 0) begin
          close_t c;
          c = exp_close.pop_front();
          check(close_entry == c, $sformatf("close %p, model %p", close_entry, c));
        end
        closes.push_back('{close: close_entry, at: cycle});
        popped.push_back('{close: close_entry, read: 1'b0, release_at: 0});
      end
      close_ready <= !hold_records && (popped.size() + int'(close_valid && close_ready) <
          max_popped) && ($urandom_range(
          0, 99
      ) < p_close_ready);

      desc_rd <= 1'b0;
      foreach (popped[i]) begin
        if (!popped[i].read && !desc_rd && !desc_check) begin
          desc_rd   <= 1'b1;
          desc_slot <= popped[i].close.slot;
          desc_check_slot = int'(popped[i].close.slot);
          desc_check_close = popped[i].close;
          popped[i].read = 1'b1;
          popped[i].release_at = cycle + 2 + $urandom_range(0, release_delay);
          break;
        end
      end

      // Releases, in close order or in random order
      if (!releasing) begin
        int pick;
        pick = -1;
        foreach (popped[i]) begin
          if (pick < 0 && popped[i].read && popped[i].release_at <= cycle && !hold_records &&
              !(desc_check && desc_check_slot == int'(popped[i].close.slot))) begin
            pick = i;
            if (!release_random) break;
            if ($urandom_range(0, 1) == 0) pick = -1;
          end
        end
        if (pick >= 0) begin
          release_valid <= 1'b1;
          release_slot  <= popped[pick].close.slot;
          popped.delete(pick);
          releasing = 1'b1;
        end else begin
          release_valid <= 1'b0;
        end
      end

      // Close requests planned by the test
      tb_tclose_valid <= 1'b0;
      if (close_plan.size() != 0 && close_plan[0].at <= cycle + 1) begin
        tb_close_t p;
        p = close_plan.pop_front();
        tb_tclose_valid <= 1'b1;
        tb_tclose.slot  <= SLOT_W'(p.slot);
        tb_tclose.kind  <= p.tout ? CLOSE_TIMEOUT : CLOSE_COMPLETE;
      end

      // Commit offer
      if (!offering) begin
        choices.delete();
        for (int k = 0; k < Links; k++) begin
          if (link_q[k].size() != 0 && link_q[k][0].not_before <= cycle + 1 &&
              !commit_block[k] && !m_busy[k]) begin
            choices.push_back(k);
          end
        end
        if (choices.size() != 0 && $urandom_range(0, 99) < p_offer) begin
          frag_t f;
          offer_link = choices[$urandom_range(0, choices.size()-1)];
          if (pick_oldest) begin
            foreach (choices[i]) begin
              if (link_q[choices[i]][0].not_before < link_q[offer_link][0].not_before) begin
                offer_link = choices[i];
              end
            end
          end
          offering = 1'b1;
          f = link_q[offer_link][0];
          commit              <= '0;
          commit.link         <= LINK_W'(offer_link);
          commit.l1id         <= f.l1id;
          commit.own          <= own_of(f.l1id);
          commit.bcid         <= f.desc.bcid;
          commit.ttype        <= f.desc.ttype;
          commit.head         <= f.desc.head;
          commit.pages        <= f.desc.pages;
          commit.words        <= f.desc.words;
          commit.status_count <= f.desc.status_count;
          commit.data_first   <= f.desc.data_first;
          commit.err          <= f.desc.err;
          commit.check        <= rx_check_t'($urandom);
        end
      end
      commit_valid <= offering;
    end
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      for (int k = 0; k < Links; k++) begin
        $display(
            "lrb_assemble_tb: link %0d queued %0d busy %b block %b hold %s parked %b woken %b last %08h",
            k, link_q[k].size(), m_busy[k], commit_block[k], m_hold_kind[k].name(), m_parked[k],
            m_wake_seen[k], m_last[k]);
      end
      for (int k = 0; k < Links; k++) begin
        $display("lrb_assemble_tb: link %0d candidate %b L1ID %08h age %0d", k,
                 u_assemble.u_seq.u_vote.cand_q[k], u_assemble.u_seq.u_vote.l1id_q[k],
                 u_assemble.u_seq.u_vote.age_q[k]);
      end
      $fatal(1, "lrb_assemble_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================

  // Test steps run on the falling edge, away from the monitor
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_link_en(logic [Links-1:0] mask);
    @(negedge clk);
    link_en = mask;
  endtask

  task automatic reset_dut(int cycles = 4);
    #1 rst_n = 1'b0;
    for (int k = 0; k < Links; k++) link_q[k].delete();
    close_plan.delete();
    popped.delete();
    m_reset();
    wait_cycles(cycles);
    @(negedge clk);
    commit_valid    = 1'b0;
    tb_tclose_valid = 1'b0;
    release_valid   = 1'b0;
    close_ready     = 1'b0;
    free_ready      = 1'b0;
    rst_n           = 1'b1;
  endtask

  // Waits for every queued fragment to be decided and every record to be
  // taken, with a cycle limit
  task automatic drain(longint limit = 20000, bit empty = 1'b1);
    longint start;
    start = cycle;
    while (!(links_idle() && model_quiet() && (!empty || model_empty()))) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("not drained after %0d cycles", limit));
        return;
      end
    end
    wait_cycles(8);
  endtask

  function automatic int count_results(result_e r, logic [31:0] lo, logic [31:0] hi);
    int n;
    n = 0;
    foreach (outcomes[i]) begin
      if (outcomes[i].result == r && !older(outcomes[i].l1id, lo) && !newer(outcomes[i].l1id, hi))
        n++;
    end
    return n;
  endfunction

  `include "lrb_assemble_tb_tests.svh"
  `include "lrb_assemble_tb_sweep_tests.svh"
  `include "lrb_assemble_tb_late_tests.svh"
  `include "lrb_assemble_tb_seq_tests.svh"
  `include "lrb_assemble_tb_behind_tests.svh"

  initial begin
    if (!$value$plusargs("LRB_TEST=%s", test_name)) test_name = "assemble";
    if (!$value$plusargs("test=%s", scenario)) scenario = test_name;
    link_en        = '1;
    timeout        = MAX_TIMEOUT;
    use_sweep      = 1'b0;
    p_offer        = 100;
    p_close_ready  = 100;
    p_free_ready   = 100;
    release_delay  = 0;
    release_random = 1'b0;
    hold_records   = 1'b0;
    pick_oldest    = 1'b0;
    offer_in_reset = 1'b0;
    max_popped     = 4;
    n_result       = '{default: 0};
    n_tout         = 0;
    n_foreign      = 0;
    n_complete     = 0;
    n_window_lag   = 0;
    m_probe_most   = 0;
    tb_tclose      = '0;
    desc_slot      = '0;
    release_slot   = '0;
    commit         = '0;
    m_reset();
    link_en_prev = link_en;
    reset_dut();
    if (seq_scenario_known(scenario)) run_seq_scenario(scenario);
    else if (behind_scenario_known(scenario)) run_behind_scenario(scenario);
    else if (late_scenario_known(scenario)) run_late_scenario(scenario);
    else run_scenario(scenario);
    if (errors == 0 && checks > 0) begin
      $display("LRB-TEST PASS %s checks=%0d", test_name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", test_name, checks, errors);
    end
    $display(
        "lrb_assemble_tb: open %0d join %0d dup %0d late %0d wait %0d (lag %0d), closes %0d on time %0d complete",
        n_result[R_OPEN], n_result[R_JOIN], n_result[R_DUP], n_result[R_LATE], n_result[R_WAIT],
        n_window_lag, n_tout, n_complete);
    foreach (n_seq[what]) $display("lrb_assemble_tb: sequence %s %0d", what, n_seq[what]);
    $finish;
  end

endmodule
