// ============================================================================
// lrb_link_rx_out.sv
// Link receiver output ring with registered accept
// ============================================================================

module lrb_link_rx_out #(
    parameter type entry_t = lrb_pkg::rx_entry_t,
    parameter int unsigned Depth = 3,
    localparam int unsigned HeldW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   load_i,
    input entry_t load_data_i,

    // Copy of the load and of its first and tail flags
    input logic flag_load_i,
    input logic flag_first_i,
    input logic flag_tail_i,

    output logic [HeldW-1:0] held_o,
    output logic             accepted_o,

    output logic   entry_valid_o,
    input  logic   entry_ready_i,
    output entry_t entry_o
);

  localparam int unsigned EntryW = $bits(entry_t);

  // ==========================================================================
  // Ring state
  // ==========================================================================

  logic               accepted_q;
  logic   [HeldW-1:0] count_q;
  logic   [Depth-1:0] head_q;
  logic   [Depth-1:0] fill_q;
  logic               shown_q;
  logic               head_first_q;
  logic               head_tail_q;
  entry_t             slot_q       [Depth];

  logic               pop;
  logic   [Depth-1:0] head_next;
  logic   [Depth-1:0] slot_first;
  logic   [Depth-1:0] slot_tail;
  entry_t             ring_head;

  // The ready of the page writer comes late, after its arbiters. It only
  // moves the head pointer and sets accepted_q. The count and the refill
  // take the accepted entry one cycle later from accepted_q.
  assign pop = entry_valid_o && entry_ready_i;
  assign held_o = count_q - HeldW'(accepted_q);
  assign accepted_o = accepted_q;
  assign head_next = {head_q[Depth-2:0], head_q[Depth-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      count_q    <= '0;
      head_q     <= Depth'(1);
      fill_q     <= Depth'(1);
    end else begin
      accepted_q <= pop;
      count_q    <= held_o + HeldW'(load_i);
      if (pop) begin
        head_q <= head_next;
      end
      if (load_i) begin
        fill_q <= {fill_q[Depth-2:0], fill_q[Depth-1]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(Depth); i++) begin
      if (load_i && fill_q[i]) begin
        slot_q[i] <= load_data_i;
      end
    end
  end

  // ==========================================================================
  // Head entry
  // ==========================================================================

  // Flags of each slot as they will stand next cycle
  always_comb begin
    for (int i = 0; i < int'(Depth); i++) begin
      if (flag_load_i && fill_q[i]) begin
        slot_first[i] = flag_first_i;
        slot_tail[i]  = flag_tail_i;
      end else begin
        slot_first[i] = slot_q[i].first;
        slot_tail[i]  = slot_q[i].tail;
      end
    end
  end

  always_comb begin
    logic [EntryW-1:0] head_bits;
    head_bits = '0;
    for (int i = 0; i < int'(Depth); i++) begin
      head_bits = head_bits | (slot_q[i] & {EntryW{head_q[i]}});
    end
    ring_head = entry_t'(head_bits);
  end

  // Valid and the first and tail flags of the head are kept in their own
  // flops, which the ready selects between the stay and advance values. They
  // start the arbitration in the page writer, so they skip the ring mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= 1'b0;
    end else if (pop) begin
      shown_q <= (held_o + HeldW'(load_i)) > HeldW'(1);
    end else begin
      shown_q <= (held_o + HeldW'(load_i)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      head_first_q <= |(slot_first & head_next);
      head_tail_q  <= |(slot_tail & head_next);
    end else begin
      head_first_q <= |(slot_first & head_q);
      head_tail_q  <= |(slot_tail & head_q);
    end
  end

  always_comb begin
    entry_o       = ring_head;
    entry_o.first = head_first_q;
    entry_o.tail  = head_tail_q;
  end

  assign entry_valid_o = shown_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_o && !entry_ready_i |=> entry_valid_o && $stable(
      entry_o
  ))
  else $error("lrb_link_rx_out: entry withdrawn or changed before ready");

  a_load_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> held_o < HeldW'(Depth))
  else $error("lrb_link_rx_out: loaded while full");

  a_flag_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_load_i == load_i &&
      (!load_i || (flag_first_i == load_data_i.first && flag_tail_i == load_data_i.tail)))
  else $error("lrb_link_rx_out: flag copy disagrees with the load");

  a_head_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_o == (held_o != '0) &&
      (!entry_valid_o || (head_first_q == ring_head.first && head_tail_q == ring_head.tail)))
  else $error("lrb_link_rx_out: head flags disagree with the ring");

  a_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      head_q
  ) && $onehot(
      fill_q
  ) && HeldW'(accepted_q) <= count_q)
  else $error("lrb_link_rx_out: ring pointers or accepted entry out of step");
`endif

endmodule
