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
    output logic                        rd_voted_o,

    // Write from the decision stage
    input logic                        wr_valid_i,
    input logic        [ SlotBits-1:0] wr_slot_i,
    input slot_state_e                 wr_state_i,
    input logic        [CFG.links-1:0] wr_present_i,
    input logic        [CFG.links-1:0] wr_expected_i,
    input logic                        wr_open_i,

    // Released slots marked at a vote, but for the one placed by it
    input logic                clear_i,
    input logic [SlotBits-1:0] clear_keep_i,
    input logic                clear_keep_valid_i,

    output logic [CFG.slots-1:0] slot_open_o,
    output logic [CFG.slots-1:0] slot_cover_o,

    // Open slots as stored, and the write still on its way to them
    output logic [CFG.slots-1:0] stored_open_o,
    output logic                 write_valid_o,
    output logic [ SlotBits-1:0] write_slot_o,
    output logic                 write_open_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned Links = CFG.links;

  slot_state_e                state_q          [Slots];
  logic        [   Links-1:0] present_q        [Slots];
  logic        [   Links-1:0] expected_q       [Slots];
  logic        [   Slots-1:0] cover_q;
  logic        [   Slots-1:0] voted_q;
  logic        [   Slots-1:0] voted;
  logic                       write_q;
  logic        [SlotBits-1:0] write_slot_q;
  slot_state_e                write_state_q;
  logic        [   Links-1:0] write_present_q;
  logic        [   Links-1:0] write_expected_q;
  slot_state_e                state            [Slots];
  logic        [   Links-1:0] present          [Slots];
  logic        [   Links-1:0] expected         [Slots];

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // The decision's write is registered and reaches the slots a cycle later,
  // because the decision cannot fan out to every slot within its own cycle.
  // Every read sees the registered write, so the table reads as if written
  // at once. A clear never meets it, because the clear follows the vote's
  // decision and keeps the slot that this decision writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_slot_q     <= wr_slot_i;
    write_state_q    <= wr_state_i;
    write_present_q  <= wr_present_i;
    write_expected_q <= wr_expected_i;
  end

  always_comb begin
    foreach (state_q[s]) begin
      if (write_q && (write_slot_q == SlotBits'(s))) begin
        state[s]    = write_state_q;
        present[s]  = write_present_q;
        expected[s] = write_expected_q;
        voted[s]    = 1'b0;
      end else begin
        state[s]    = state_q[s];
        present[s]  = present_q[s];
        expected[s] = expected_q[s];
        voted[s]    = voted_q[s];
      end
    end
  end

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
      voted_q <= '0;
    end else begin
      // A marked slot keeps its state and tag, and the decision stage judges
      // its tag against the voted L1ID
      if (clear_i) begin
        foreach (state_q[s]) begin
          if ((state_q[s] == SLOT_RELEASED) &&
              !(clear_keep_valid_i && (SlotBits'(s) == clear_keep_i))) begin
            voted_q[s] <= 1'b1;
          end
        end
      end
      if (write_q) begin
        state_q[write_slot_q]    <= write_state_q;
        present_q[write_slot_q]  <= write_present_q;
        expected_q[write_slot_q] <= write_expected_q;
        voted_q[write_slot_q]    <= 1'b0;
      end
    end
  end

  // Read with the write of this cycle
  always_comb begin
    rd_state_o    = state[rd_slot_i];
    rd_present_o  = present[rd_slot_i];
    rd_expected_o = expected[rd_slot_i];
    rd_voted_o    = voted[rd_slot_i];
    if (wr_valid_i && (wr_slot_i == rd_slot_i)) begin
      rd_state_o    = wr_state_i;
      rd_present_o  = wr_present_i;
      rd_expected_o = wr_expected_i;
      rd_voted_o    = 1'b0;
    end else if (clear_i && (rd_state_o == SLOT_RELEASED) &&
                 !(clear_keep_valid_i && (rd_slot_i == clear_keep_i))) begin
      rd_voted_o = 1'b1;
    end
  end

  // ==========================================================================
  // Open and covered slots
  // ==========================================================================

  always_comb begin
    foreach (state_q[s]) begin
      slot_open_o[s]   = (state[s] == SLOT_OPEN);
      stored_open_o[s] = (state_q[s] == SLOT_OPEN);
    end
  end

  assign write_valid_o = write_q;
  assign write_slot_o  = write_slot_q;
  assign write_open_o  = (write_state_q == SLOT_OPEN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_q <= '0;
    end else begin
      foreach (state_q[s]) begin
        cover_q[s] <= (state[s] == SLOT_OPEN) && ((expected[s] & link_en_i & ~present[s]) == '0);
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
    case (state[wr_slot_i])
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
        state[wr_slot_i].name(),
        wr_state_i.name()
    );

  a_clear_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (clear_i && write_q) |-> clear_keep_valid_i && (write_slot_q == clear_keep_i))
  else $error("lrb_assemble_table: clear meets the write of slot %0d", write_slot_q);

  a_open_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_i && (wr_state_i inside {SLOT_OPEN, SLOT_QUEUED})) |-> (wr_present_i != '0))
  else $error("lrb_assemble_table: slot %0d opened or closed with no link present", wr_slot_i);

  logic [Slots-1:0] released;

  always_comb begin
    foreach (state_q[s]) released[s] = (state_q[s] == SLOT_RELEASED);
  end

  a_voted_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (voted_q & ~released) == '0)
  else
    $error("lrb_assemble_table: slots %b marked at a vote but not released", voted_q & ~released);
`endif

endmodule
