// ============================================================================
// lrb_robreq_merge.sv
// Two alternating ROB vectors that merge an event's ranges
// ============================================================================

module lrb_robreq_merge
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD,
    parameter type event_t = lrb_pkg::req_event_t,
    localparam int unsigned Robs = CFG.rob_space,
    localparam int unsigned RobWords = Robs / PIECE_ROBS,
    localparam int unsigned WordIdxW = $clog2(RobWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // Filling, from the map
    input  logic                           fill_start_i,
    input  logic                           fill_vec_i,
    input  event_t                         fill_event_i,
    input  logic                           fill_lrs_i,
    input  logic                           lrs_vec_i,
    input  logic   [1:0]                   set_valid_i,
    input  logic   [1:0][    WordIdxW-1:0] set_word_i,
    input  logic   [1:0][2*PIECE_ROBS-1:0] set_low_i,
    input  logic   [1:0][  PIECE_ROBS-1:0] set_wrap_i,
    input  logic                           set_last_i,
    input  logic                           set_vec_i,
    output logic   [1:0]                   vec_free_o,

    // Walking
    output logic   [             1:0]               vec_ready_o,
    output logic   [             1:0][RobWords-1:0] nonempty_o,
    output event_t [             1:0]               event_o,
    input  logic                                    walk_start_i,
    input  logic                                    walk_done_i,
    input  logic                                    walk_vec_i,
    input  logic                                    fetch_i,
    input  logic   [    WordIdxW-1:0]               fetch_word_i,
    output logic   [2*PIECE_ROBS-1:0]               fetch_data_o
);

  typedef enum logic [1:0] {
    V_FREE,
    V_FILL,
    V_READY,
    V_WALK
  } vec_state_e;

  vec_state_e [1:0]                               state_q;
  logic       [1:0][RobWords-1:0][PIECE_ROBS-1:0] bits_q;
  logic       [1:0][RobWords-1:0]                 nonempty_q;
  event_t     [1:0]                               event_q;

  // ==========================================================================
  // Vector state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {V_FREE, V_FREE};
      event_q <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        if (fill_start_i && (fill_vec_i == 1'(v))) begin
          state_q[v]     <= V_FILL;
          event_q[v]     <= fill_event_i;
          event_q[v].lrs <= 1'b0;
        end
        if (fill_lrs_i && (lrs_vec_i == 1'(v))) begin
          event_q[v].lrs <= 1'b1;
        end
        if (set_last_i && (set_vec_i == 1'(v))) begin
          state_q[v] <= V_READY;
        end
        if (walk_start_i && (walk_vec_i == 1'(v))) begin
          state_q[v] <= V_WALK;
        end
        if (walk_done_i && (walk_vec_i == 1'(v))) begin
          state_q[v] <= V_FREE;
        end
      end
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_state
    assign vec_free_o[v]  = (state_q[v] == V_FREE);
    assign vec_ready_o[v] = (state_q[v] == V_READY);
  end

  assign nonempty_o = nonempty_q;
  assign event_o    = event_q;

  // ==========================================================================
  // Vector bits
  // ==========================================================================

  // Each lane sets a low window over two words and a wrapped window in word
  // zero. The OR of both lanes into every word is one flat step.
  logic [RobWords-1:0][PIECE_ROBS-1:0] set_bits;

  always_comb begin
    for (int u = 0; u < int'(RobWords); u++) begin
      set_bits[u] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (set_valid_i[lane]) begin
          if (set_word_i[lane] == WordIdxW'(u)) begin
            set_bits[u] |= set_low_i[lane][PIECE_ROBS-1:0];
          end
          if ((u > 0) && (set_word_i[lane] == WordIdxW'(u - 1))) begin
            set_bits[u] |= set_low_i[lane][2*PIECE_ROBS-1:PIECE_ROBS];
          end
          if (u == 0) begin
            set_bits[u] |= set_wrap_i[lane];
          end
        end
      end
    end
  end

  // A fetched word is cleared one cycle late, from a decoded flop, to keep
  // the walk's vector choice off the enables of every vector bit. The word
  // is never read again by its walk, and the vector is free only after it.
  logic [1:0][RobWords-1:0] clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        for (int u = 0; u < int'(RobWords); u++) begin
          clear_q[v][u] <= fetch_i && (walk_vec_i == 1'(v)) && (fetch_word_i == WordIdxW'(u));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q     <= '0;
      nonempty_q <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        if (|set_valid_i && (set_vec_i == 1'(v))) begin
          for (int u = 0; u < int'(RobWords); u++) begin
            bits_q[v][u]     <= bits_q[v][u] | set_bits[u];
            nonempty_q[v][u] <= nonempty_q[v][u] | (|set_bits[u]);
          end
        end
        if (walk_start_i && (walk_vec_i == 1'(v))) begin
          nonempty_q[v] <= '0;
        end
        for (int u = 0; u < int'(RobWords); u++) begin
          if (clear_q[v][u]) begin
            bits_q[v][u] <= '0;
          end
        end
      end
    end
  end

  // Word w and the word above it, so that a piece can run over the edge
  always_comb begin
    fetch_data_o[PIECE_ROBS-1:0] = bits_q[walk_vec_i][fetch_word_i];
    fetch_data_o[2*PIECE_ROBS-1:PIECE_ROBS] = '0;
    if (32'(fetch_word_i) < RobWords - 1) begin
      fetch_data_o[2*PIECE_ROBS-1:PIECE_ROBS] = bits_q[walk_vec_i][fetch_word_i+1'b1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_start_i |-> (state_q[fill_vec_i] == V_FREE))
  else $error("lrb_robreq_merge: fill of a vector that is not free");

  a_set_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|set_valid_i || set_last_i) |-> (state_q[set_vec_i] == V_FILL))
  else $error("lrb_robreq_merge: range set into a vector that is not filling");

  a_walk_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_start_i |-> (state_q[walk_vec_i] == V_READY))
  else $error("lrb_robreq_merge: walk of a vector that is not ready");

  a_fetch_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fetch_i || walk_done_i) |-> (state_q[walk_vec_i] == V_WALK))
  else $error("lrb_robreq_merge: fetch from a vector that is not walked");

  a_free_is_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_start_i |-> ((bits_q[fill_vec_i] == '0) && (nonempty_q[fill_vec_i] == '0)))
  else $error("lrb_robreq_merge: vector not clear when its fill starts");
`endif

endmodule
