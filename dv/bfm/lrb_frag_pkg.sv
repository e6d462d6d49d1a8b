// ============================================================================
// lrb_frag_pkg.sv
// Level-1 fragment builder for the link models
// ============================================================================

package lrb_frag_pkg;

  import lrb_pkg::*;

  // Link word with the control flag in bit 32
  typedef logic [WORD_W:0] link_word_t;
  typedef link_word_t link_word_q_t[$];
  typedef logic [WORD_W-1:0] word_q_t[$];

  localparam int unsigned CTRL_BIT = WORD_W;

  // Stream beat as captured by a sink, sized for the widest stream
  typedef struct {
    logic [BEAT_W-1:0] tdata;
    logic [KEEP_W-1:0] tkeep;
    logic              tlast;
    logic [NODE_W-1:0] tdest;
    longint unsigned   cycle;
  } axis_beat_t;

  typedef axis_beat_t axis_packet_t[$];

  // Node model settings
  typedef enum int unsigned {
    LAT_EXP,
    LAT_UNIFORM,
    LAT_FIXED
  } latency_dist_e;

  typedef enum int unsigned {
    NODE_ANSWER,
    NODE_TWICE,
    NODE_WRONG_NODE,
    NODE_WRONG_GEN,
    NODE_SILENT
  } node_mode_e;

  // Position of a stored word in the word queue, past the start word
  function automatic int unsigned stored_pos(int unsigned stored_index);
    return stored_index + 1;
  endfunction

  function automatic link_word_t data_word(logic [WORD_W-1:0] value);
    return {1'b0, value};
  endfunction

  function automatic link_word_t ctrl_word(logic [WORD_W-1:0] value);
    return {1'b1, value};
  endfunction

  class lrb_frag;

    // Event fields
    int unsigned               link;
    logic        [ L1ID_W-1:0] l1id;
    logic        [ BCID_W-1:0] bcid;
    logic        [TTYPE_W-1:0] ttype;
    logic        [ WORD_W-1:0] evtype;
    logic        [ WORD_W-1:0] src_id;
    logic        [ WORD_W-1:0] data       [$];
    logic        [ WORD_W-1:0] status     [$];
    bit                        data_first;

    // Register values the words are built against
    logic        [ WORD_W-1:0] start_word;
    logic        [ WORD_W-1:0] end_word;
    logic        [ WORD_W-1:0] marker;
    logic        [ WORD_W-1:0] size;
    logic        [ WORD_W-1:0] version;

    function new(int unsigned link = 0, logic [L1ID_W-1:0] l1id = '0);
      this.link       = link;
      this.l1id       = l1id;
      this.bcid       = '0;
      this.ttype      = '0;
      this.evtype     = '0;
      this.src_id     = WORD_W'(link);
      this.data_first = 1'b1;
      this.start_word = RST_START_WORD;
      this.end_word   = RST_END_WORD;
      this.marker     = RST_HDR_MARKER;
      this.size       = RST_HDR_SIZE;
      this.version    = RST_FMT_VERSION;
    endfunction

    // Random payload. Status words keep the common error bits (first word
    // 4:0, second word bit 1) clear, so a clean fragment carries no error.
    function void fill(int unsigned data_words, int unsigned status_words);
      data.delete();
      status.delete();
      repeat (data_words) data.push_back($urandom);
      for (int unsigned i = 0; i < status_words; i++) begin
        logic [WORD_W-1:0] value;
        value = $urandom;
        if (i == 0) value[STATUS0_ERR_W-1:0] = '0;
        if (i == 1) value[STATUS1_LRS_BIT] = 1'b0;
        status.push_back(value);
      end
    endfunction

    function int unsigned stored_words();
      return FRAG_HDR_WORDS + data.size() + status.size() + FRAG_TRL_WORDS;
    endfunction

    // Stored words, as the record must carry them
    function word_q_t stored();
      word_q_t words;
      words.push_back(marker);
      words.push_back(size);
      words.push_back(version);
      words.push_back(src_id);
      words.push_back(l1id);
      words.push_back(WORD_W'(bcid));
      words.push_back(WORD_W'(ttype));
      words.push_back(evtype);
      if (data_first) begin
        foreach (data[i]) words.push_back(data[i]);
        foreach (status[i]) words.push_back(status[i]);
      end else begin
        foreach (status[i]) words.push_back(status[i]);
        foreach (data[i]) words.push_back(data[i]);
      end
      words.push_back(WORD_W'(status.size()));
      words.push_back(WORD_W'(data.size()));
      words.push_back(WORD_W'(data_first));
      return words;
    endfunction

    function link_word_q_t build();
      link_word_q_t words;
      word_q_t body;
      body = stored();
      words.push_back(ctrl_word(start_word));
      foreach (body[i]) words.push_back(data_word(body[i]));
      words.push_back(ctrl_word(end_word));
      return words;
    endfunction

    function lrb_frag copy();
      lrb_frag other;
      other            = new(link, l1id);
      other.bcid       = bcid;
      other.ttype      = ttype;
      other.evtype     = evtype;
      other.src_id     = src_id;
      other.data       = data;
      other.status     = status;
      other.data_first = data_first;
      other.start_word = start_word;
      other.end_word   = end_word;
      other.marker     = marker;
      other.size       = size;
      other.version    = version;
      return other;
    endfunction

  endclass

endpackage
