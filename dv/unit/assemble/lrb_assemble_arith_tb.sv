// ============================================================================
// lrb_assemble_arith_tb.sv
// L1ID difference and stamp age against plain arithmetic
// ============================================================================

module lrb_assemble_arith_tb;
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;

  typedef logic [L1ID_W-1:0] l1id_t;
  typedef logic [STAMP_W-1:0] age_t;

  localparam int unsigned RandomPairs = 200000;
  localparam int unsigned NearPairs = 50000;
  localparam int unsigned Stamps = 100000;

  int unsigned checks = 0;
  int unsigned errors = 0;
  string       test_name;

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_sub(l1id_t a, l1id_t b);
    l1id_t want;
    l1id_t got;
    want = a - b;
    got  = l1id_sub(a, b);
    checks++;
    if (got !== want) begin
      errors++;
      $error("lrb_assemble_arith_tb: l1id_sub(%08h, %08h) = %08h, want %08h", a, b, got, want);
    end
  endtask

  task automatic check_next(l1id_t a);
    l1id_t want;
    l1id_t got;
    want = a + 1'b1;
    got  = l1id_next(a);
    checks++;
    if (got !== want) begin
      errors++;
      $error("lrb_assemble_arith_tb: l1id_next(%08h) = %08h, want %08h", a, got, want);
    end
  endtask

  task automatic check_age(age_t age, age_t limit);
    logic want;
    logic got;
    want = (age >= limit);
    got  = age_due(age, limit);
    checks++;
    if (got !== want) begin
      errors++;
      $error("lrb_assemble_arith_tb: age_due(%05h, %05h) = %b, want %b", age, limit, got, want);
    end
  endtask

  task automatic check_age_next(age_t age);
    age_t want;
    age_t got;
    want = (age == '1) ? age : age + 1'b1;
    got  = age_next(age);
    checks++;
    if (got !== want) begin
      errors++;
      $error("lrb_assemble_arith_tb: age_next(%05h) = %05h, want %05h", age, got, want);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    l1id_t corner[$];
    l1id_t a;
    age_t  stamp;
    age_t  limit;

    if (!$value$plusargs("test=%s", test_name)) test_name = "assemble_arith";

    // Carry chains of every length, and the ECR and sign boundaries
    corner = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0002,
        32'h0000_00ff,
        32'h00ff_ffff,
        32'h0100_0000,
        32'h7fff_ffff,
        32'h8000_0000,
        32'h8000_0001,
        32'hff00_0000,
        32'hffff_fffe,
        32'hffff_ffff
    };
    for (int bit_index = 0; bit_index < int'(L1ID_W); bit_index++) begin
      corner.push_back(l1id_t'(1) << bit_index);
      corner.push_back((l1id_t'(1) << bit_index) - 1'b1);
    end
    foreach (corner[i]) begin
      check_next(corner[i]);
      foreach (corner[j]) check_sub(corner[i], corner[j]);
    end

    for (int n = 0; n < int'(RandomPairs); n++) begin
      check_sub($urandom(), $urandom());
    end

    // Nearby L1IDs, as the window and sequence compares see them
    for (int n = 0; n < int'(NearPairs); n++) begin
      a = $urandom();
      check_sub(a, a + l1id_t'($urandom_range(600)) - l1id_t'(300));
      check_next(a);
    end

    // Ages around the limit, and the counter at its ends
    for (int n = 0; n < int'(Stamps); n++) begin
      limit = age_t'($urandom());
      case (n % 4)
        0: stamp = age_t'($urandom());
        1: stamp = limit;
        2: stamp = limit + 1'b1;
        default: stamp = limit - 1'b1;
      endcase
      check_age(stamp, limit);
      check_age_next(stamp);
    end
    check_age('0, '0);
    check_age('1, '1);
    check_age('0, '1);
    check_age('1, '0);
    check_age_next('0);
    check_age_next('1);
    check_age_next(age_t'('1) - 1'b1);

    if (errors == 0) begin
      $display("LRB-TEST PASS %s checks=%0d", test_name, checks);
    end else begin
      $error("lrb_assemble_arith_tb: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
