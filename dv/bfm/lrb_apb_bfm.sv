// ============================================================================
// lrb_apb_bfm.sv
// APB4 requester for register access
// ============================================================================

module lrb_apb_bfm (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [15:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  // Cycles an access may wait for PREADY before it is reported
  int unsigned ready_limit = 1000;
  longint unsigned accesses = 0;
  longint unsigned errors = 0;
  bit busy = 1'b0;

  // Access-phase cycles of the last transfer, one when PREADY came at once
  int unsigned access_cycles = 0;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // ==========================================================================
  // Transfer
  // ==========================================================================

  // Setup phase in the cycle after the call, access phase until PREADY.
  // Calls from several processes are served one at a time.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited;
    bit timed_out;
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(posedge clk_i);
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? strb : '0;
    pprot_o   <= '0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    timed_out = 1'b0;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > ready_limit) begin
        $error("lrb_apb_bfm: no PREADY after %0d cycles at 0x%04h", ready_limit, addr);
        timed_out = 1'b1;
        break;
      end
    end while (pready_i !== 1'b1);
    rdata = prdata_i;
    err = timed_out || (pslverr_i === 1'b1);
    access_cycles = waited;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    accesses++;
    if (err) errors++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  // Accesses that must not fail
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, 4'hF, err);
    if (err) $error("lrb_apb_bfm: PSLVERR on write of 0x%08h to 0x%04h", data, addr);
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) $error("lrb_apb_bfm: PSLVERR on read of 0x%04h", addr);
  endtask

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  enable_needs_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_o |-> psel_o);

  setup_then_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_o && !penable_o |=> psel_o && penable_o);

  stable_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_o && !(penable_o && pready_i) |=> $stable(
      {pwrite_o, paddr_o, pwdata_o, pstrb_o, pprot_o}
  ));

  held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_o && penable_o && !pready_i |=> psel_o && penable_o);

  response_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_o && penable_o |-> !$isunknown(
      {pready_i, pready_i && pslverr_i}
  ));

  read_data_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_o && penable_o && pready_i && !pwrite_o && !pslverr_i |-> !$isunknown(
      prdata_i
  ));
`endif

endmodule
