// =============================================================================
// lrb_decide_accept_mon.sv
// Decision input acceptance against its specified bounds
// =============================================================================

// The bounds are those of the acceptance table of the interface
// specification: a run of TREADY low and the decisions accepted over a run
// of TVALID high, with a the allocations and h the output beats held, both
// counted over the cycles concerned and the cycle before them.
module lrb_decide_accept_mon (
    input logic clk_i,
    input logic rst_ni,
    input logic quiesce_i,
    input logic in_valid_i,
    input logic in_ready_i,
    input logic alloc_i,
    input logic retry_i,
    input logic out_valid_i,
    input logic out_ready_i
);

  localparam int RunBase = 7;
  localparam int RunBaseTaking = 6;
  localparam int ShareBase = 10;
  localparam int ShareBaseRetry = 19;

  int  checks = 0;
  int  errors = 0;

  // Figures of the run, for the test reports
  int  longest_low = 0;
  int  longest_low_taking = 0;
  int  bursts = 0;
  int  longest_burst = 0;
  real lowest_share = 1.0;
  real lowest_share_retry = 1.0;
  int  share_span = 256;

  task automatic judge(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("lrb_decide_accept_mon: %s", what);
    end
  endtask

  // ===========================================================================
  // Runs of TREADY low
  // ===========================================================================

  bit prev_alloc = 1'b0;
  bit prev_held = 1'b0;
  int low_cycles = 0;
  int low_allocs = 0;
  int low_held = 0;

  // ===========================================================================
  // Runs of TVALID high
  // ===========================================================================

  // Windows open at the rise of TVALID and every WindowStep cycles after,
  // and each is judged in every cycle until a new window takes its place
  localparam int Windows = 32;
  localparam int WindowStep = 128;

  typedef struct {
    bit open;
    int cycles;
    int taken;
    int allocs;
    int held;
    int retries;
  } window_t;

  int      burst_cycles = 0;
  window_t window           [Windows];

  task automatic close_low();
    if (low_cycles > 0) begin
      judge(low_cycles <= RunBase + low_allocs + low_held, $sformatf(
            "TREADY low for %0d cycles with %0d allocations and %0d held beats, bound %0d",
            low_cycles,
            low_allocs,
            low_held,
            RunBase + low_allocs + low_held
            ));
      if (low_held == 0) begin
        judge(low_cycles <= RunBaseTaking + low_allocs, $sformatf(
              "TREADY low for %0d cycles with %0d allocations and every beat taken, bound %0d",
              low_cycles,
              low_allocs,
              RunBaseTaking + low_allocs
              ));
        if (low_cycles > longest_low_taking) begin
          longest_low_taking = low_cycles;
        end
      end
      if (low_cycles > longest_low) begin
        longest_low = low_cycles;
      end
    end
    low_cycles = 0;
  endtask

  task automatic close_burst();
    if (burst_cycles > 0) begin
      bursts++;
      if (burst_cycles > longest_burst) begin
        longest_burst = burst_cycles;
      end
    end
    burst_cycles = 0;
    for (int w = 0; w < Windows; w++) begin
      window[w].open = 1'b0;
    end
  endtask

  task automatic judge_window(input window_t seen);
    real share;
    if (seen.held != 0) begin
      return;
    end
    if (seen.retries == 0) begin
      judge(3 * seen.taken >= seen.cycles - seen.allocs - ShareBase, $sformatf(
            "%0d decisions accepted in %0d valid cycles with %0d allocations, no retry",
            seen.taken,
            seen.cycles,
            seen.allocs
            ));
    end else begin
      judge(6 * seen.taken >= seen.cycles - seen.allocs - ShareBaseRetry, $sformatf(
            "%0d decisions accepted in %0d valid cycles with %0d allocations and retries",
            seen.taken,
            seen.cycles,
            seen.allocs
            ));
    end
    if (seen.cycles >= share_span) begin
      share = real'(seen.taken) / real'(seen.cycles);
      if ((seen.retries == 0) && (share < lowest_share)) begin
        lowest_share = share;
      end
      if ((seen.retries != 0) && (share < lowest_share_retry)) begin
        lowest_share_retry = share;
      end
    end
  endtask

  always @(posedge clk_i) begin
    bit held;
    held = out_valid_i && !out_ready_i;

    if (!rst_ni || quiesce_i) begin
      low_cycles = 0;
      close_burst();
    end else begin

      // TREADY low, judged when the run ends
      if (!in_ready_i) begin
        if (low_cycles == 0) begin
          low_allocs = int'(prev_alloc);
          low_held   = int'(prev_held);
        end
        low_cycles++;
        low_allocs += int'(alloc_i);
        low_held += int'(held);
      end else begin
        close_low();
      end

      // Decisions accepted in each open window of TVALID high
      if (in_valid_i) begin
        if (burst_cycles % WindowStep == 0) begin
          window[(burst_cycles/WindowStep)%Windows] = '{
              open: 1'b1,
              cycles: 0,
              taken: 0,
              allocs: int'(prev_alloc),
              held: int'(prev_held),
              retries: 0
          };
        end
        burst_cycles++;
        for (int w = 0; w < Windows; w++) begin
          if (window[w].open) begin
            window[w].cycles++;
            window[w].taken += int'(in_ready_i);
            window[w].allocs += int'(alloc_i);
            window[w].held += int'(held);
            window[w].retries += int'(retry_i);
            judge_window(window[w]);
          end
        end
      end else begin
        close_burst();
      end
    end

    prev_alloc = rst_ni && alloc_i;
    prev_held  = rst_ni && held;
  end

  function automatic void report(input string who);
    $display("%s: TREADY low at most %0d cycles in a row (%0d with every beat taken)", who,
             longest_low, longest_low_taking);
    $display("%s: %0d runs of TVALID, longest %0d cycles, lowest share %0.3f, with retries %0.3f",
             who, bursts, longest_burst, lowest_share, lowest_share_retry);
  endfunction

endmodule
