// ============================================================================
// lrb_node_farm.sv
// Second-level node models answering records with decisions
// ============================================================================

module lrb_node_farm
  import lrb_pkg::*;
  import lrb_frag_pkg::*;
#(
    parameter int unsigned NODES = 256
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  rec_fire_i,
    input  logic [    BEAT_W-1:0] rec_tdata_i,
    input  logic [    NODE_W-1:0] rec_tdest_i,
    input  logic                  rec_tlast_i,
    output logic                  dec_tvalid_o,
    input  logic                  dec_tready_i,
    output logic [DEC_DATA_W-1:0] dec_tdata_o
);

  localparam int unsigned SEQ_W = 20;

  typedef struct {
    logic [DEC_DATA_W-1:0] word;
    int unsigned           node;
  } answer_t;

  typedef struct {
    logic [DEC_DATA_W-1:0] word;
    longint unsigned       cycle;
  } sent_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned latency_mean = 200;
  int unsigned latency_min = 0;
  latency_dist_e latency_dist = LAT_EXP;
  node_mode_e mode[NODES];
  bit alive[NODES];
  bit hold = 1'b0;
  bit use_hash = 1'b1;
  bit log_en = 1'b1;
  bit check_headers = 1'b1;
  bit flush_on_reset = 1'b1;

  // Filler words whenever no answer is due, so TVALID never falls
  bit flood = 1'b0;

  // ==========================================================================
  // State and statistics
  // ==========================================================================

  answer_t pending[longint unsigned];
  answer_t out_q[$];
  sent_t sent_q[$];
  longint unsigned cycles = 0;
  longint unsigned serial = 0;

  longint unsigned records = 0;
  longint unsigned notices = 0;
  longint unsigned decisions = 0;
  longint unsigned header_errors = 0;
  longint unsigned flood_words = 0;
  longint unsigned node_received[NODES];
  longint unsigned node_answered[NODES];

  logic first_beat = 1'b1;
  rec_hdr0_t header;
  int unsigned packet_beats = 0;

  initial begin
    dec_tvalid_o = 1'b0;
    dec_tdata_o  = '0;
    for (int n = 0; n < NODES; n++) begin
      mode[n]          = NODE_ANSWER;
      alive[n]         = 1'b1;
      node_received[n] = 0;
      node_answered[n] = 0;
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================

  function automatic longint unsigned draw_latency();
    real uniform;
    case (latency_dist)
      LAT_FIXED:   return longint'(latency_mean);
      LAT_UNIFORM: return longint'($urandom_range(2 * latency_mean, 0));
      default: begin
        uniform = (real'($urandom) + 1.0) / 4294967296.0;
        return longint'(-real'(latency_mean) * $ln(uniform));
      end
    endcase
  endfunction

  function automatic logic [DECISION_W-1:0] decision_bits(logic [L1ID_W-1:0] l1id);
    logic [31:0] mixed;
    if (!use_hash) return DECISION_W'($urandom);
    mixed = (l1id ^ (l1id >> 15)) * 32'h9E37_79B1;
    return mixed[31:32-DECISION_W];
  endfunction

  function automatic void schedule(logic [DEC_DATA_W-1:0] word, int unsigned node,
                                   longint unsigned due);
    answer_t answer;
    answer.word = word;
    answer.node = node;
    pending[(due<<SEQ_W)|(serial&((64'd1<<SEQ_W)-1))] = answer;
    serial++;
  endfunction

  // Header beat 0 of a record or notice, taken by node `node`
  function automatic void answer_header(rec_hdr0_t hdr, int unsigned node);
    dec_word_t word;
    longint unsigned due;
    if (node >= NODES) return;
    node_received[node]++;
    if (!alive[node] || mode[node] == NODE_SILENT) return;
    word.forced   = 1'b0;
    word.epoch    = hdr.epoch;
    word.decision = decision_bits(hdr.l1id);
    word.gen      = hdr.gen;
    word.node     = NODE_W'(node);
    word.handle   = hdr.handle;
    word.l1id     = hdr.l1id;
    if (mode[node] == NODE_WRONG_NODE) word.node = NODE_W'((node + 1) % NODES);
    if (mode[node] == NODE_WRONG_GEN) word.gen = hdr.gen + 1'b1;
    due = cycles + 1 + latency_min + draw_latency();
    schedule(word, node, due);
    if (mode[node] == NODE_TWICE) schedule(word, node, due + 1 + draw_latency());
  endfunction

  // Garbage, or a recent word sent again as it was (duplicate) or with its
  // generation, epoch or L1ID stepped (stale)
  function automatic logic [DEC_DATA_W-1:0] flood_word();
    dec_word_t   word;
    int unsigned pick;
    int unsigned back;
    pick = $urandom_range(4);
    if (pick == 0 || sent_q.size() == 0) return {$urandom, $urandom};
    back = $urandom_range((sent_q.size() > 64) ? 63 : sent_q.size() - 1);
    word = dec_word_t'(sent_q[sent_q.size()-1-back].word);
    case (pick)
      2:       word.gen = word.gen + 1'b1;
      3:       word.epoch = word.epoch + 1'b1;
      4:       word.l1id = word.l1id + 1;
      default: ;
    endcase
    return word;
  endfunction

  // Directed word, presented after the answers already due
  task automatic send_decision(input logic [DEC_DATA_W-1:0] word);
    answer_t answer;
    answer.word = word;
    answer.node = NODES;
    out_q.push_back(answer);
  endtask

  // ==========================================================================
  // Record tap
  // ==========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      first_beat   = 1'b1;
      packet_beats = 0;
    end else if (rec_fire_i === 1'b1) begin
      packet_beats++;
      if (first_beat) begin
        header = rec_hdr0_t'(rec_tdata_i);
        if (header.kind == KIND_NOTICE) notices++;
        else records++;
        if (check_headers && header.node != rec_tdest_i) begin
          header_errors++;
          $error("lrb_node_farm: header node %0d on TDEST %0d, L1ID 0x%08h", header.node,
                 rec_tdest_i, header.l1id);
        end
        if (check_headers && header.kind != KIND_RECORD && header.kind != KIND_NOTICE) begin
          header_errors++;
          $error("lrb_node_farm: header kind %0d, L1ID 0x%08h", header.kind, header.l1id);
        end
        answer_header(header, int'(rec_tdest_i));
      end
      first_beat = rec_tlast_i;
      if (rec_tlast_i) begin
        if (check_headers && packet_beats != int'(header.beats)) begin
          header_errors++;
          $error("lrb_node_farm: %0d beats seen, length field %0d, L1ID 0x%08h", packet_beats,
                 header.beats, header.l1id);
        end
        packet_beats = 0;
      end
    end
  end

  // ==========================================================================
  // Decision master
  // ==========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_tvalid_o <= 1'b0;
      if (flush_on_reset) begin
        pending.delete();
        out_q.delete();
      end
    end else begin
      longint unsigned key;
      bit fired;
      cycles <= cycles + 1;

      // Due answers
      while (!hold && pending.first(
          key
      ) != 0 && (key >> SEQ_W) <= cycles) begin
        answer_t answer;
        answer = pending[key];
        pending.delete(key);
        if (answer.node >= NODES || alive[answer.node]) out_q.push_back(answer);
      end

      fired = dec_tvalid_o && dec_tready_i === 1'b1;
      if (fired) begin
        decisions++;
        if (log_en) sent_q.push_back('{word: dec_tdata_o, cycle: cycles});
      end
      if (!dec_tvalid_o || fired) begin
        if (out_q.size() > 0) begin
          answer_t answer;
          answer = out_q.pop_front();
          dec_tvalid_o <= 1'b1;
          dec_tdata_o  <= answer.word;
          if (answer.node < NODES) node_answered[answer.node]++;
        end else if (flood) begin
          dec_tvalid_o <= 1'b1;
          dec_tdata_o  <= flood_word();
          flood_words++;
        end else begin
          dec_tvalid_o <= 1'b0;
        end
      end
    end
  end

  function automatic int unsigned pending_count();
    return pending.size() + out_q.size();
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_tvalid_o && !dec_tready_i |=> dec_tvalid_o && $stable(
      dec_tdata_o
  ));
`endif

endmodule
