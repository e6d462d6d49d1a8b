// ============================================================================
// lrb_assemble_table.sv
// Slot states, present and expected masks
// ============================================================================

module lrb_assemble_table
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    localparam int unsigned SlotBits = $clog2(CFG.slots)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [CFG.links-1:0] link_en_i,

    // Read for the decision stage
    input  logic        [ SlotBits-1:0] rd_slot_i,
    output slot_state_e                 rd_state_o,
    output logic        [CFG.links-1:0] rd_present_o,
    output logic        [CFG.links-1:0] rd_expected_o,

    // Write from the decision stage
    input logic                        wr_valid_i,
    input logic        [ SlotBits-1:0] wr_slot_i,
    input slot_state_e                 wr_state_i,
    input logic        [CFG.links-1:0] wr_present_i,
    input logic        [CFG.links-1:0] wr_expected_i,
    input logic                        wr_open_i,

    output logic [CFG.slots-1:0] slot_open_o,
    output logic [CFG.slots-1:0] slot_cover_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned Links = CFG.links;

  slot_state_e             state_q   [Slots];
  logic        [Links-1:0] present_q [Slots];
  logic        [Links-1:0] expected_q[Slots];
  logic        [Slots-1:0] cover_q;

  // ==========================================================================
  // Slot storage
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (state_q[s]) begin
        state_q[s]    <= SLOT_FREE;
        present_q[s]  <= '0;
        expected_q[s] <= '0;
      end
    end else if (wr_valid_i) begin
      state_q[wr_slot_i]    <= wr_state_i;
      present_q[wr_slot_i]  <= wr_present_i;
      expected_q[wr_slot_i] <= wr_expected_i;
    end
  end

  // Read with the write of this cycle
  always_comb begin
    rd_state_o    = state_q[rd_slot_i];
    rd_present_o  = present_q[rd_slot_i];
    rd_expected_o = expected_q[rd_slot_i];
    if (wr_valid_i && (wr_slot_i == rd_slot_i)) begin
      rd_state_o    = wr_state_i;
      rd_present_o  = wr_present_i;
      rd_expected_o = wr_expected_i;
    end
  end

  // ==========================================================================
  // Open and covered slots
  // ==========================================================================

  always_comb begin
    foreach (state_q[s]) begin
      slot_open_o[s] = (state_q[s] == SLOT_OPEN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_q <= '0;
    end else begin
      foreach (state_q[s]) begin
        cover_q[s] <= (state_q[s] == SLOT_OPEN) &&
            ((expected_q[s] & link_en_i & ~present_q[s]) == '0);
      end
    end
  end

  assign slot_cover_o = cover_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic wr_legal;

  always_comb begin
    case (state_q[wr_slot_i])
      SLOT_FREE:     wr_legal = (wr_state_i inside {SLOT_OPEN, SLOT_QUEUED}) && wr_open_i;
      SLOT_OPEN:     wr_legal = (wr_state_i inside {SLOT_OPEN, SLOT_QUEUED}) && !wr_open_i;
      SLOT_QUEUED:   wr_legal = (wr_state_i == SLOT_RELEASED) && !wr_open_i;
      SLOT_RELEASED: wr_legal = (wr_state_i inside {SLOT_OPEN, SLOT_QUEUED}) && wr_open_i;
      default:       wr_legal = 1'b0;
    endcase
  end

  a_write_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> wr_legal)
  else
    $error(
        "lrb_assemble_table: slot %0d moves from %s to %s",
        wr_slot_i,
        state_q[wr_slot_i].name(),
        wr_state_i.name()
    );

  a_open_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_i && (wr_state_i inside {SLOT_OPEN, SLOT_QUEUED})) |-> (wr_present_i != '0))
  else $error("lrb_assemble_table: slot %0d opened or closed with no link present", wr_slot_i);
`endif

endmodule
