// ============================================================================
// lrb_csr_chip.sv
// Chip count and index register, HELD and RUN
// ============================================================================

module lrb_csr_chip
  import lrb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input chip_t chip_strap_i,

    // Datapath reset and the active flag one cycle behind its release
    input logic dp_rst_ni,
    input logic dp_active_i,

    // Register write, checked by write_err_o before it is taken. The
    // strobes are those of the COUNT and INDEX bytes.
    input  logic        write_i,
    input  chip_t       value_i,
    input  logic  [1:0] strb_i,
    output logic        write_err_o,

    // RUN request, and the flush state that blocks it
    input logic run_i,
    input logic flush_start_i,
    input logic flush_busy_i,

    output chip_t chip_written_o,
    output chip_t chip_eff_o,
    output logic  held_o
);

  localparam logic [CHIP_COUNT_W-1:0] COUNT_MAX = CHIP_COUNT_W'(MAX_CHIPS);

  function automatic logic legal(input chip_t chip);
    legal = (chip.count != '0) && (chip.count <= COUNT_MAX) && ({1'b0, chip.index} < chip.count);
  endfunction

  // --------------------------------------------------------------------------
  // Written value
  // --------------------------------------------------------------------------

  chip_t chip_q;
  logic  written_q;
  chip_t chip_written;
  logic  strap_bad;

  // COUNT and INDEX change only together, so both bytes must be strobed
  assign write_err_o = (strb_i != 2'b11) || !legal(value_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      chip_q    <= CHIP_SINGLE;
    end else if (write_i) begin
      written_q <= 1'b1;
      chip_q    <= value_i;
    end
  end

  // The straps stand for the written value until the first legal write
  assign chip_written = written_q ? chip_q : chip_strap_i;
  assign strap_bad    = !written_q && !legal(chip_strap_i);

  // --------------------------------------------------------------------------
  // Value in effect
  // --------------------------------------------------------------------------

  chip_t chip_eff_q;

  // Not reset: the copy is loaded in every cycle of the datapath reset, which
  // the pin reset always asserts, so the datapath leaves reset with the value
  // written at that moment and sees it stable from then on. The datapath reset
  // is used here as data on purpose.
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      chip_eff_q <= strap_bad ? CHIP_SINGLE : chip_written;
    end
  end

  // --------------------------------------------------------------------------
  // HELD and RUN
  // --------------------------------------------------------------------------

  logic eff_multi;
  logic prev_multi_q;
  logic hold_cond;
  logic run_ok;
  logic held_q;

  assign eff_multi = (chip_eff_q.count != CHIP_COUNT_W'(1));

  // Split of the last active cycle, kept through the reset so that a change
  // from N above 1 to N = 1 still waits for RUN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_multi_q <= 1'b0;
    end else if (dp_active_i) begin
      prev_multi_q <= eff_multi;
    end
  end

  assign hold_cond = strap_bad || (chip_written.count != CHIP_COUNT_W'(1)) || eff_multi ||
      prev_multi_q;
  assign run_ok = run_i && !flush_start_i && !flush_busy_i && !strap_bad;

  // Loaded until the datapath is active, so it is settled before any link
  // word is let through
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (!dp_active_i) begin
      held_q <= hold_cond;
    end else if (run_ok) begin
      held_q <= 1'b0;
    end
  end

  assign chip_written_o = chip_written;
  assign chip_eff_o     = chip_eff_q;
  assign held_o         = held_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_eff_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) legal(chip_eff_q))
  else $error("lrb_csr_chip: value in effect out of range");

  a_eff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dp_rst_ni && $past(
      dp_rst_ni
  )) |-> $stable(
      chip_eff_q
  ))
  else $error("lrb_csr_chip: value in effect changed outside the datapath reset");

  a_written_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written_q |-> legal(chip_q))
  else $error("lrb_csr_chip: illegal value taken by a write");

  a_multi_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($rose(
      dp_active_i
  ) && eff_multi) |-> held_q)
  else $error("lrb_csr_chip: datapath released with N above 1 and not held");

  a_run_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dp_active_i && run_ok) |=> !held_q)
  else $error("lrb_csr_chip: RUN did not clear HELD");
`endif

endmodule
