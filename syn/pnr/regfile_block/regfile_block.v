// =============================================================================
// regfile_block.v
// Register files ringed by flops, for pin access
// =============================================================================

module regfile_block #(
    parameter int Macros = 6
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);

  localparam int Width = 64;

  logic [Width-1:0] state_q;
  logic [7:0] fold_q;
  logic [Width-1:0] fold[Macros+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= {state_q[Width-9:0], data_i} ^ {8'h0, state_q[Width-1:8]};
    end
  end

  assign fold[0] = '0;

  for (genvar m = 0; m < Macros; m++) begin : g_macro
    logic [Width-1:0] rdata;

    regfile_block_ring u_ring (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .state_i({state_q[m:0], state_q[Width-1:m+1]}),
        .rdata_o(rdata)
    );

    assign fold[m+1] = fold[m] ^ rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= '0;
    end else begin
      for (int b = 0; b < 8; b++) begin
        fold_q[b] <= ^fold[Macros][b*8+:8];
      end
    end
  end

  assign data_o = fold_q;

endmodule
