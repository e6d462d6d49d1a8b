// ============================================================================
// lrb_tb_logcode_tests.svh
// Log codes of a refused page and a status DOFL
// ============================================================================

// ============================================================================
// top_log_dofl_codes
// ============================================================================

// Count of popped entries with one code, link and L1ID
function automatic int unsigned count_popped(err_code_e code, int unsigned link,
                                             logic [L1ID_W-1:0] l1id);
  int unsigned found;
  found = 0;
  foreach (popped[i]) begin
    if (popped[i].code == int'(code) && popped[i].link == link && popped[i].l1id == l1id) begin
      found++;
    end
  end
  return found;
endfunction

// One event on every link, with DOFL set in the first status word of the
// links of dofl_links
task automatic send_status_dofl(logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] dofl_links,
                                bit data_first, bit evmm_too = 1'b0);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = new_frag(k, l1id, bcid, ttype, 12, 3, data_first);
    if (dofl_links[k]) begin
      frag.status[0][ES_DOFL] = 1'b1;
      if (evmm_too) frag.status[0][ES_EVMM] = 1'b1;
    end
    push_job(k, JOB_SEND, frag.build());
  end
endtask

function automatic void push_words(link_word_q_t words[LINKS], logic [LINKS-1:0] mask);
  for (int k = 0; k < LINKS; k++) if (mask[k]) push_job(k, JOB_SEND, words[k]);
endfunction

// Two events carry DOFL in the first status word of two links, once with data
// first and once with status first. The reserve then covers the whole store
// and one event, so only fragments of the oldest open event, or of any event
// while none is open, get pages. Link 0 runs two events ahead of the others,
// so both its fragments are refused and placed with no word.
task automatic test_log_dofl_codes();
  logic [L1ID_W-1:0] base;
  logic [LINKS-1:0] first_links;
  logic [LINKS-1:0] dofl_links;
  logic [LINKS-1:0] other_links;
  link_word_q_t words[3][LINKS];
  int unsigned refused_entries;
  int unsigned status_entries;

  base = 32'h0700_0040;
  first_links = ALL_LINKS;
  first_links[LINKS-1] = 1'b0;
  other_links = ALL_LINKS;
  other_links[0] = 1'b0;
  dofl_links = '0;
  dofl_links[2] = 1'b1;
  dofl_links[LINKS-1] = 1'b1;

  reset_block();
  calibrate_time();
  enable_nodes(4);
  model.page_cut_allowed = 1'b1;

  // Fragments with DOFL in their own status words, pages plentiful
  send_status_dofl(base, dofl_links, 1'b1);
  send_status_dofl(base + 1, dofl_links, 1'b0, 1'b1);
  wait_links();
  drain();
  tb_check(model.page_cuts == 0, $sformatf("%0d fragments cut with the store empty", model.page_cuts
           ));

  // Reserve of every page and one event
  apb_write(REG_RESERVE, (32'd1 << 16) | 32'(CFG.pages));

  // Event base + 2 opens on every link but the last
  for (int e = 0; e < 3; e++) build_event(base + 2 + e, fixed_opts(20, 2, e % 2), words[e]);
  push_words(words[0], first_links);
  wait_links();

  // Link 0 runs ahead and is refused twice
  push_words(words[1], 1);
  push_words(words[2], 1);
  wait_links();
  repeat (100) @(posedge clk);
  expect_reg(REG_SLOTS_USED, 32'd3, '1, "with link 0 two events ahead");

  // The last link completes base + 2, so base + 3 becomes the oldest
  push_words(words[0], ~first_links);
  wait_records(model.emitted + 1);
  push_words(words[1], other_links);
  wait_records(model.emitted + 1);
  push_words(words[2], other_links);
  wait_links();
  drain();
  tb_check(model.page_cuts == 2, $sformatf(
           "%0d fragments cut, expected the two of link 0", model.page_cuts));

  // Log contents
  log_drain();
  refused_entries = count_popped(ERR_DOFL, 0, base + 3) + count_popped(ERR_DOFL, 0, base + 4);
  status_entries  = 0;
  for (int k = 0; k < LINKS; k++) begin
    if (!dofl_links[k]) continue;
    status_entries += count_popped(
        ERR_DOFL_STATUS, k, base
    ) + count_popped(
        ERR_DOFL_STATUS, k, base + 1
    );
  end
  tb_check(refused_entries == 2, $sformatf(
           "%0d DOFL entries for the refused fragments, expected 2", refused_entries));
  tb_check(status_entries == 4, $sformatf(
           "%0d DOFL_STATUS entries for the status DOFL fragments, expected 4", status_entries));
  log_compare("refused pages and status DOFL");
  check_codes_seen('{ERR_DOFL, ERR_DOFL_STATUS, ERR_EVMM});

  expect_reg(REG_FREE_PAGES, 32'(CFG.pages), '1, "after the records left");
endtask

function automatic bit is_logcode_test(string name);
  return name inside {"top_log_dofl_codes"};
endfunction

task automatic run_logcode_test(string name);
  u_apb.ready_limit = 20000;
  case (name)
    "top_log_dofl_codes": test_log_dofl_codes();
    default:              $fatal(1, "tb: no test named %s", name);
  endcase
endtask
