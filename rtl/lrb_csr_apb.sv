// ============================================================================
// lrb_csr_apb.sv
// APB4 access capture and request builder window
// ============================================================================

module lrb_csr_apb
  import lrb_pkg::*;
#(
    parameter type win_req_t = lrb_pkg::win_req_t,
    parameter type win_rsp_t = lrb_pkg::win_rsp_t,
    parameter int unsigned WINDOW_WAIT_MAX = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic                  pready_o,

    // Captured access, held until it completes
    output logic                  taken_o,
    output logic [APB_ADDR_W-1:0] addr_o,
    output logic                  write_o,
    output logic [APB_DATA_W-1:0] wdata_o,
    output logic [           3:0] strb_o,

    // A slow read completes on its done pulse
    input logic slow_read_i,
    input logic slow_done_i,

    // Register window of the request builder
    output logic                      win_access_o,
    output logic     [APB_DATA_W-1:0] win_rdata_o,
    output logic                      win_err_o,
    output logic                      win_valid_o,
    output win_req_t                  win_o,
    input  logic                      win_rsp_valid_i,
    input  win_rsp_t                  win_rsp_i
);

  localparam logic [3:0] WIN_ROBREQ = 4'h3;

  logic [APB_ADDR_W-1:0] addr_q;
  logic                  write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [           3:0] strb_q;
  logic                  ready_q;
  logic                  taken_q;
  logic                  win_hit;
  logic                  win_req_q;
  logic                  win_wait_q;
  logic [APB_DATA_W-1:0] win_rdata_q;
  logic                  win_err_q;

  assign win_hit = (paddr_i[15:12] == WIN_ROBREQ);

  // Writes complete in the first access cycle. Reads take one wait state,
  // because the read mux over more than 700 registers is split across the
  // first access cycle and the cycle that returns the data. A transfer whose
  // setup phase fell inside reset is captured in its first access cycle and
  // then treated as if that cycle had been its setup phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q      <= '0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strb_q      <= '0;
      ready_q     <= 1'b0;
      taken_q     <= 1'b0;
      win_req_q   <= 1'b0;
      win_wait_q  <= 1'b0;
      win_rdata_q <= '0;
      win_err_q   <= 1'b0;
    end else begin
      win_req_q <= 1'b0;
      if (psel_i && !taken_q) begin
        addr_q     <= paddr_i;
        write_q    <= pwrite_i;
        wdata_q    <= pwdata_i;
        strb_q     <= pstrb_i;
        ready_q    <= pwrite_i && !win_hit;
        taken_q    <= 1'b1;
        win_req_q  <= win_hit;
        win_wait_q <= win_hit;
      end else if (ready_q) begin
        ready_q <= 1'b0;
        taken_q <= 1'b0;
      end else if (win_wait_q) begin
        if (win_rsp_valid_i) begin
          ready_q     <= 1'b1;
          win_wait_q  <= 1'b0;
          win_rdata_q <= win_rsp_i.rdata;
          win_err_q   <= win_rsp_i.err;
        end
      end else if (slow_read_i) begin
        ready_q <= slow_done_i;
      end else begin
        ready_q <= psel_i && taken_q;
        taken_q <= psel_i && taken_q;
      end
    end
  end

  assign pready_o     = ready_q;
  assign taken_o      = taken_q;
  assign addr_o       = addr_q;
  assign write_o      = write_q;
  assign wdata_o      = wdata_q;
  assign strb_o       = strb_q;

  assign win_access_o = (addr_q[15:12] == WIN_ROBREQ);
  assign win_rdata_o  = win_rdata_q;
  assign win_err_o    = win_err_q;
  assign win_valid_o  = win_req_q;
  assign win_o.write  = write_q;
  assign win_o.addr   = addr_q[11:0];
  assign win_o.wdata  = wdata_q;
  assign win_o.strb   = strb_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic slow_hit;
  assign slow_hit = (paddr_i[15:14] == 2'b01);

  a_apb_enable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !penable_i) |=> (psel_i && penable_i))
  else $error("lrb_csr_apb: setup phase not followed by an access phase");

  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && penable_i && !pready_o) |=>
      ($stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  )))
  else $error("lrb_csr_apb: APB request changed while waiting");

  a_apb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i))
  else $error("lrb_csr_apb: APB access dropped before PREADY");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> (psel_i && penable_i))
  else $error("lrb_csr_apb: PREADY outside an access phase");

  a_read_one_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !penable_i && !pwrite_i && !win_hit && !slow_hit) |=> !pready_o ##1 pready_o)
  else $error("lrb_csr_apb: read did not complete after one wait state");

  a_write_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !penable_i && pwrite_i && !win_hit) |=> pready_o)
  else $error("lrb_csr_apb: write did not complete in its first access cycle");

  a_window_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !penable_i && win_hit) |=> win_valid_o ##1 !win_valid_o)
  else $error("lrb_csr_apb: window access without exactly one request");

  a_window_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_rsp_valid_i |-> (win_wait_q && !win_req_q))
  else $error("lrb_csr_apb: window response without a request in flight");

  // Wait states of a window transfer, counted from its first access cycle
  int unsigned window_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_waits <= 0;
    end else if (psel_i && penable_i && !pready_o && win_access_o && taken_q) begin
      window_waits <= window_waits + 1;
    end else begin
      window_waits <= 0;
    end
  end

  a_window_answer_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_rsp_valid_i |=> pready_o)
  else $error("lrb_csr_apb: window answer not passed on in the next cycle");

  a_window_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_waits <= WINDOW_WAIT_MAX)
  else $error("lrb_csr_apb: window transfer past %0d wait states", WINDOW_WAIT_MAX);

  a_slow_is_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slow_read_i |-> (taken_q && !write_q && !win_access_o))
  else $error("lrb_csr_apb: slow access that is not a captured read");
`endif

endmodule
