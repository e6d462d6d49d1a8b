// =============================================================================
// tb_fifo.sv
// Random traffic and reference check for lrb_fifo
// =============================================================================

module tb_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0],
    parameter int unsigned PHASE_CYCLES = 300
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   checks_o,
    output int   errors_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned DataWidth = $bits(data_t);
  localparam bit UseRam = (DEPTH * DataWidth > 4096) && (DEPTH >= 4);

  logic                   push_valid = 1'b0;
  logic                   push_ready;
  data_t                  push_data;
  logic                   pop_valid;
  logic                   pop_ready = 1'b0;
  data_t                  pop_data;
  logic  [CountWidth-1:0] count;

  lrb_fifo #(
      .DEPTH (DEPTH),
      .data_t(data_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // ---------------------------------------------------------------------------
  // Reference model and checks
  // ---------------------------------------------------------------------------

  typedef enum int {
    PhaseRandom,
    PhaseDrain,
    PhaseBurst,
    PhaseFill,
    PhaseStream
  } phase_e;

  localparam int unsigned Phases = 5;

  data_t  model_queue         [$];
  int     cycle = 0;
  phase_e phase = PhaseRandom;
  int     stream_pops = 0;
  int     stream_cycles = 0;
  int     stream_starts = 0;
  bit     stream_fresh = 1'b1;
  bit     saw_full = 1'b0;
  int     push_run = 0;
  bit     push_on = 1'b0;
  int     pop_run = 0;
  int     gap_cases = 0;

  function automatic data_t random_data();
    logic [DataWidth-1:0] bits;
    for (int i = 0; i < int'(DataWidth); i++) begin
      bits[i] = 1'($urandom);
    end
    return data_t'(bits);
  endfunction

  task automatic check(input bit condition, input string what);
    checks_o++;
    if (!condition) begin
      errors_o++;
      $error("tb_fifo depth %0d width %0d: %s", DEPTH, DataWidth, what);
    end
  endtask

  initial begin
    checks_o  = 0;
    errors_o  = 0;
    push_data = random_data();
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model_queue.delete();
      stream_fresh = 1'b1;
      push_run     = 0;
      pop_run      = 0;
      push_valid <= 1'b0;
      pop_ready  <= 1'b0;
    end else begin
      // Ports against the model
      check(32'(count) == model_queue.size(), $sformatf(
            "count %0d, model holds %0d", count, model_queue.size()));
      check(push_ready == (model_queue.size() < DEPTH), $sformatf(
            "push_ready %0b with %0d held", push_ready, model_queue.size()));
      if (pop_valid) begin
        check(model_queue.size() > 0, "pop_valid while the model is empty");
        if (model_queue.size() > 0) begin
          check(pop_data === model_queue[0], $sformatf(
                "head %h, expected %h", pop_data, model_queue[0]));
        end
      end
      check(pop_valid == (model_queue.size() > 0), $sformatf(
            "pop_valid %0b with %0d held", pop_valid, model_queue.size()));
      if (model_queue.size() == DEPTH) begin
        saw_full = 1'b1;
      end

      // Streaming throughput
      if (phase == PhaseStream) begin
        if (stream_fresh) begin
          stream_starts++;
          stream_fresh = 1'b0;
        end
        stream_cycles++;
        if (pop_valid && pop_ready) begin
          stream_pops++;
        end
      end

      // Model update, pop before push
      if (pop_valid && pop_ready && model_queue.size() > 0) begin
        void'(model_queue.pop_front());
      end
      if (push_valid && push_ready) begin
        model_queue.push_back(push_data);
      end

      // Phase schedule
      cycle++;
      phase = phase_e'((cycle / int'(PHASE_CYCLES)) % int'(Phases));
      if (phase != PhaseStream) begin
        stream_fresh = 1'b1;
      end

      // Next stimulus
      case (phase)
        PhaseFill: begin
          push_valid <= ($urandom_range(9, 0) != 0);
          pop_ready  <= ($urandom_range(9, 0) == 0);
        end
        PhaseDrain: begin
          push_valid <= ($urandom_range(9, 0) == 0);
          pop_ready  <= ($urandom_range(9, 0) != 0);
        end
        PhaseStream: begin
          push_valid <= 1'b1;
          pop_ready  <= 1'b1;
        end
        // Push and pop each in runs of one to four cycles. Pushes pause at
        // four words held, to keep the RAM form close to its output stage.
        PhaseBurst: begin
          if (push_run == 0) begin
            push_on  = !push_on;
            push_run = $urandom_range(4, 1);
          end
          if (pop_run == 0) begin
            pop_ready <= !pop_ready;
            pop_run = $urandom_range(4, 1);
          end
          push_run--;
          pop_run--;
          push_valid <= push_on && (model_queue.size() < 4);
        end
        default: begin
          push_valid <= ($urandom_range(1, 0) != 0);
          pop_ready  <= ($urandom_range(1, 0) != 0);
        end
      endcase
      push_data <= random_data();
    end
  end

  // ---------------------------------------------------------------------------
  // Push and pop against a read in flight
  // ---------------------------------------------------------------------------

  // A push and a pop with one word in the output stage, one read from the
  // RAM on its way and the RAM empty. The push must not wait in the RAM, or
  // the head empties for a cycle while the FIFO holds a word.
  if (UseRam) begin : g_gap_cover
    always @(posedge clk_i) begin
      if (rst_ni && push_valid && push_ready && pop_valid && pop_ready &&
          u_dut.g_ram.read_pending_q && (u_dut.g_ram.ram_count_q == '0) &&
          (u_dut.g_ram.out_count_q == 2'd1)) begin
        gap_cases++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------

  // Called by the top once traffic has stopped.
  task automatic finish();
    check(saw_full, "FIFO never reached full");
    check(stream_cycles > 0, "no streaming phase ran");
    if (UseRam) begin
      check(gap_cases > 0, "no push met a pop and a read in flight with the RAM empty");
    end
    // A FIFO of one entry is full whenever it holds a word, so it runs at half rate.
    check((DEPTH > 1 ? stream_pops : 2 * stream_pops) + 4 * stream_starts >= stream_cycles,
          $sformatf("streaming popped %0d in %0d cycles", stream_pops, stream_cycles));
  endtask

endmodule
