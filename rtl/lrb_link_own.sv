// ============================================================================
// lrb_link_own.sv
// L1ID remainder and slot index by chip count
// ============================================================================

module lrb_link_own
  import lrb_pkg::*;
#(
    parameter cfg_t CFG   = CFG_FULL,
    parameter type  own_t = lrb_pkg::own_t
) (
    input logic clk_i,
    input logic rst_ni,

    input chip_t chip_i,

    // Link word from the receiver's input register
    input logic [L1ID_W-1:0] word_i,
    input logic              take_i,

    output logic ready_o,
    output own_t own_o
);

  localparam int unsigned DigitW = 4;
  localparam int unsigned RemW = CHIP_INDEX_W;
  localparam int unsigned ValueW = RemW + DigitW;
  localparam int unsigned SlotIdxW = (CFG.slots > 1) ? $clog2(CFG.slots) : 1;

  // Two digits per stage, from the most significant
  localparam int unsigned StageDigits = 2;
  localparam int unsigned FirstLow = L1ID_W - StageDigits * DigitW;
  localparam int unsigned MidLow = FirstLow - StageDigits * DigitW;
  localparam int unsigned LastLow = MidLow - StageDigits * DigitW;
  localparam int unsigned LastDigits = LastLow / DigitW;

  typedef struct packed {
    logic [RemW-1:0]   rem;
    logic [DigitW-1:0] quot;
  } step_t;

  // --------------------------------------------------------------------------
  // Digit step
  // --------------------------------------------------------------------------

  // (rem x 16 + digit) / count with rem below count, so the quotient digit
  // fits four bits. Subtract count x 8, x 4, x 2 and x 1 where they fit.
  function automatic step_t divide_digit(input logic [RemW-1:0] rem, input logic [DigitW-1:0] digit,
                                         input logic [CHIP_COUNT_W-1:0] count);
    logic  [  ValueW:0] value;
    logic  [  ValueW:0] part;
    logic  [ValueW+1:0] diff;
    step_t              step;
    value = {1'b0, rem, digit};
    for (int j = DigitW - 1; j >= 0; j--) begin
      part = (ValueW + 1)'(count) << j;
      // The borrow of one subtract is the compare
      diff = {1'b0, value} - {1'b0, part};
      step.quot[j] = !diff[ValueW+1];
      if (step.quot[j]) begin
        value = diff[ValueW:0];
      end
    end
    step.rem = value[RemW-1:0];
    return step;
  endfunction

  // --------------------------------------------------------------------------
  // Several digits, remainder and the low quotient digits
  // --------------------------------------------------------------------------

  // Only the remainder is kept from the upper digits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RemW-1:0] divide_rem(
      input logic [RemW-1:0] rem, input logic [L1ID_W-1:0] word, input int high,
      input int count_digits, input logic [CHIP_COUNT_W-1:0] count);
    step_t step;
    step.rem = rem;
    for (int d = 0; d < count_digits; d++) begin
      step = divide_digit(step.rem, word[high-d*DigitW-:DigitW], count);
    end
    return step.rem;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Chip count and index
  // ==========================================================================

  // A local copy takes the register's wire delay off the digit steps. The
  // value is stable out of reset, and the first L1ID comes five words after
  // reset at the earliest. Each stage has its own copy, one cycle behind the
  // one before, so that no copy drives the subtracts of more than one stage
  // and each L1ID is divided by one value throughout.
  chip_t chip_q;
  chip_t chip_mid_q;
  chip_t chip_low_q;
  chip_t chip_last_q;

  always_ff @(posedge clk_i) begin
    chip_q      <= chip_i;
    chip_mid_q  <= chip_q;
    chip_low_q  <= chip_mid_q;
    chip_last_q <= chip_low_q;
  end

  // ==========================================================================
  // First stage, on every registered link word
  // ==========================================================================

  // The stage loads in every cycle, which keeps the word check of take_i off
  // the digit steps. Only the valid flag follows take_i.
  logic                first_valid_q;
  logic [    RemW-1:0] first_rem_q;
  logic [FirstLow-1:0] first_low_q;

  always_ff @(posedge clk_i) begin
    first_rem_q <= divide_rem('0, word_i, L1ID_W - 1, StageDigits, chip_q.count);
    first_low_q <= word_i[FirstLow-1:0];
  end

  // ==========================================================================
  // Middle stages
  // ==========================================================================

  logic               mid_valid_q;
  logic [   RemW-1:0] mid_rem_q;
  logic [ MidLow-1:0] mid_low_q;
  logic               low_valid_q;
  logic [   RemW-1:0] low_rem_q;
  logic [LastLow-1:0] low_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      mid_valid_q   <= 1'b0;
      low_valid_q   <= 1'b0;
    end else begin
      first_valid_q <= take_i;
      mid_valid_q   <= first_valid_q;
      low_valid_q   <= mid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_q) begin
      mid_rem_q <= divide_rem(
          first_rem_q, L1ID_W'(first_low_q), FirstLow - 1, StageDigits, chip_mid_q.count
      );
      mid_low_q <= first_low_q[MidLow-1:0];
    end
    if (mid_valid_q) begin
      low_rem_q <= divide_rem(
          mid_rem_q, L1ID_W'(mid_low_q), MidLow - 1, StageDigits, chip_low_q.count
      );
      low_word_q <= mid_low_q[LastLow-1:0];
    end
  end

  // ==========================================================================
  // Last stage: remainder, owner and slot index
  // ==========================================================================

  // The quotient digits above the slot index are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                         last_step [LastDigits];
  logic  [LastDigits*DigitW-1:0] last_quot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    step_t step;
    step.rem  = low_rem_q;
    step.quot = '0;
    for (int d = 0; d < int'(LastDigits); d++) begin
      step = divide_digit(step.rem, low_word_q[LastLow-1-d*DigitW-:DigitW], chip_last_q.count);
      last_step[d] = step;
    end
    for (int d = 0; d < int'(LastDigits); d++) begin
      last_quot[LastLow-1-d*DigitW-:DigitW] = last_step[d].quot;
    end
  end

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (take_i) begin
      ready_q <= 1'b0;
    end else if (low_valid_q) begin
      ready_q <= 1'b1;
    end
  end

  own_t own_next;

  always_comb begin
    own_next                    = '0;
    own_next.rem                = last_step[LastDigits-1].rem;
    own_next.owner              = (last_step[LastDigits-1].rem == chip_last_q.index);
    own_next.slot[SlotIdxW-1:0] = last_quot[SlotIdxW-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q) begin
      own_o <= own_next;
    end
  end

  assign ready_o = ready_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The slot index needs no more quotient bits than the last stage makes.
  initial begin
    assert (SlotIdxW <= LastDigits * DigitW && LastDigits > 0)
    else $fatal(1, "lrb_link_own: %0d slots need more than the last stage's digits", CFG.slots);
  end

  a_chip_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chip_i.count >= CHIP_COUNT_W'(1) && chip_i.count <= CHIP_COUNT_W'(MAX_CHIPS) &&
      CHIP_COUNT_W'(chip_i.index) < chip_i.count)
  else
    $error("lrb_link_own: chip count %0d and index %0d out of range", chip_i.count, chip_i.index);

  a_take_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> !first_valid_q && !mid_valid_q && !low_valid_q)
  else $error("lrb_link_own: L1IDs closer than four cycles");

  // The result against the divide of the simulator
  logic [L1ID_W-1:0] taken_q;
  logic [L1ID_W-1:0] mid_l1id_q;
  logic [L1ID_W-1:0] low_l1id_q;
  logic [L1ID_W-1:0] result_l1id_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      taken_q <= word_i;
    end
    if (first_valid_q) begin
      mid_l1id_q <= taken_q;
    end
    if (mid_valid_q) begin
      low_l1id_q <= mid_l1id_q;
    end
    if (low_valid_q) begin
      result_l1id_q <= low_l1id_q;
    end
  end

  a_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q |-> own_o.rem == RemW'(result_l1id_q % L1ID_W'(chip_i.count)) &&
      own_o.slot == SLOT_W'((result_l1id_q / L1ID_W'(chip_i.count)) % CFG.slots) &&
      own_o.owner == (RemW'(result_l1id_q % L1ID_W'(chip_i.count)) == chip_i.index))
  else
    $error(
        "lrb_link_own: L1ID %h gave remainder %0d slot %0d", result_l1id_q, own_o.rem, own_o.slot
    );
`endif

endmodule
