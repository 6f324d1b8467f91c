// ----------------------------------------------------------------------------
// tb_hf_ecc.sv : encoder, syndrome and corrector unit testbench
// ----------------------------------------------------------------------------

module tb_hf_ecc;

  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int unsigned CycleBudget = 200_000;

  // ==========================================================================
  // Clock, reset and devices
  // ==========================================================================

  logic        clk_i;
  logic        rst_ni;

  data_t       enc_data;
  code_t       enc_code;

  code_t       syn_code;
  syndrome_t   syn_out;

  code_t       cor_code_in;
  syndrome_t   cor_syndrome;
  logic        pair_valid;
  syndrome_t   pair_syndrome;
  bitpos_t     pair_p;
  bitpos_t     pair_q;
  code_t       cor_code_out;
  ecc_status_e cor_status;
  bitpos_t     cor_bitpos;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_ecc_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  hf_ecc_syndrome u_syndrome (
      .code_i    (syn_code),
      .syndrome_o(syn_out)
  );

  hf_ecc_correct u_correct (
      .code_i         (cor_code_in),
      .syndrome_i     (cor_syndrome),
      .pair_valid_i   (pair_valid),
      .pair_syndrome_i(pair_syndrome),
      .pair_p_i       (pair_p),
      .pair_q_i       (pair_q),
      .code_o         (cor_code_out),
      .status_o       (cor_status),
      .bitpos_o       (cor_bitpos)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  string       test_name;
  int unsigned seed;
  bit          verbose;
  tb_rand      rng;
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;
  string       first_error;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > CycleBudget) finish_test($sformatf("watchdog after %0d cycles", cycles));
  end

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (verbose || errors <= 10) $display("ERROR %s", message);
  endfunction

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("METRIC checks %0d", checks);
      $display("PASS %s seed=%0d checks=%0d", test_name, seed, checks);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  // ==========================================================================
  // Vector checks
  // ==========================================================================

  // Encode data and compare with the model
  task automatic check_encode(data_t data);
    code_t expected;
    @(negedge clk_i);
    enc_data = data;
    @(posedge clk_i);
    expected = hsiao_encode(data);
    checks++;
    if (enc_code !== expected)
      error($sformatf("encode %016h: code %018h, expected %018h", data, enc_code, expected));
  endtask

  // Present one word to the syndrome unit and to the corrector
  task automatic check_word(code_t word, bit with_pair, int p, int q, string label);
    decode_t   expected;
    syndrome_t model_syndrome;
    @(negedge clk_i);
    model_syndrome = hsiao_syndrome(word);
    syn_code       = word;
    cor_code_in    = word;
    cor_syndrome   = model_syndrome;
    pair_valid     = with_pair;
    pair_p         = bitpos_t'(with_pair ? p : 0);
    pair_q         = bitpos_t'(with_pair ? q : 0);
    pair_syndrome  = with_pair ? (hsiao_column(p) ^ hsiao_column(q)) : '0;
    @(posedge clk_i);
    expected = hsiao_decode(word, with_pair, p, q);
    checks++;
    if (syn_out !== model_syndrome)
      error($sformatf(
            "%s word %018h: syndrome %02h, expected %02h", label, word, syn_out, model_syndrome));
    if (cor_status !== ecc_status_e'(expected.status)) begin
      error($sformatf(
            "%s word %018h pair=%0d(%0d,%0d): status %0d, expected %0d",
            label,
            word,
            with_pair,
            p,
            q,
            cor_status,
            expected.status
            ));
    end else if (expected.status != StUncorr && cor_code_out !== expected.code) begin
      error(
          $sformatf(
          "%s word %018h: corrected %018h, expected %018h", label, word, cor_code_out, expected.code
          ));
    end else if (expected.status == StCorrected && int'(cor_bitpos) != expected.bitpos) begin
      error($sformatf(
            "%s word %018h: bitpos %0d, expected %0d", label, word, cor_bitpos, expected.bitpos));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Package table against the construction rule
  task automatic test_hmatrix();
    for (int i = 0; i < 72; i++) begin
      checks++;
      if (hf_ecc_pkg::HColumn[i] !== hsiao_column(i))
        error($sformatf(
              "HColumn[%0d] %02h, rule gives %02h", i, hf_ecc_pkg::HColumn[i], hsiao_column(i)));
      if ($countones(hsiao_column(i)) % 2 != 1) error($sformatf("column %0d has even weight", i));
      for (int j = 0; j < i; j++)
      if (hsiao_column(i) == hsiao_column(j)) error($sformatf("columns %0d and %0d equal", i, j));
    end
  endtask

  task automatic test_encode();
    data_t data;
    check_encode('0);
    check_encode('1);
    for (int i = 0; i < 64; i++) begin
      check_encode(data_t'(1) << i);
      check_encode(~(data_t'(1) << i));
    end
    check_encode(64'h5555_5555_5555_5555);
    check_encode(64'hAAAA_AAAA_AAAA_AAAA);
    check_encode(64'h00FF_00FF_00FF_00FF);
    for (int n = 0; n < 4000; n++) begin
      data = rng.next();
      check_encode(data);
      check_word(hsiao_encode(data), 1'b0, 0, 0, "clean");
    end
    check_word('0, 1'b0, 0, 0, "zero");
    check_word(hsiao_encode('1), 1'b0, 0, 0, "ones");
  endtask

  // Every single-bit error of random codewords
  task automatic test_single();
    code_t base;
    for (int n = 0; n < 40; n++) begin
      base = (n == 0) ? '0 : hsiao_encode(rng.next());
      for (int i = 0; i < 72; i++) check_word(base ^ (code_t'(1) << i), 1'b0, 0, 0, "single");
    end
  endtask

  // Every double-bit error, each on a fresh random codeword
  task automatic test_double();
    code_t base;
    int    count;
    count = 0;
    for (int i = 0; i < 72; i++) begin
      for (int j = i + 1; j < 72; j++) begin
        base = hsiao_encode(rng.next());
        check_word(base ^ (code_t'(1) << i) ^ (code_t'(1) << j), 1'b0, 0, 0, "double");
        count++;
      end
    end
    if (count != 2556) error($sformatf("double pattern count %0d", count));
  endtask

  // Known pairs: matching, other pair, single error and clean word with pair
  task automatic test_pair();
    code_t base;
    int    p;
    int    q;
    int    other_p;
    int    other_q;
    for (int n = 0; n < 3000; n++) begin
      base = hsiao_encode(rng.next());
      p = rng.below(72);
      do q = rng.below(72); while (q == p);
      check_word(base ^ (code_t'(1) << p) ^ (code_t'(1) << q), 1'b1, p, q, "pair");
      check_word(base ^ (code_t'(1) << p) ^ (code_t'(1) << q), 1'b1, q, p, "pair swapped");
      check_word(base ^ (code_t'(1) << p) ^ (code_t'(1) << q), 1'b0, 0, 0, "pair off");
      do begin
        other_p = rng.below(72);
        do other_q = rng.below(72); while (other_q == other_p);
      end while ((hsiao_column(
          other_p
      ) ^ hsiao_column(
          other_q
      )) == (hsiao_column(
          p
      ) ^ hsiao_column(
          q
      )));
      check_word(base ^ (code_t'(1) << p) ^ (code_t'(1) << q), 1'b1, other_p, other_q,
                 "pair mismatch");
      check_word(base ^ (code_t'(1) << rng.below(72)), 1'b1, p, q, "single with pair");
      check_word(base, 1'b1, p, q, "clean with pair");
    end
  endtask

  // A pair entry with p equal to q has a zero pair syndrome, and a zero
  // syndrome must still decode as clean.
  task automatic test_pair_same();
    code_t base;
    int    p;
    for (int n = 0; n < 200; n++) begin
      base = hsiao_encode(rng.next());
      p = rng.below(72);
      check_word(base, 1'b1, p, p, "pair p=q clean");
      check_word(base ^ (code_t'(1) << p), 1'b1, p, p, "pair p=q single");
    end
  endtask

  // Random words and multi-bit flips
  task automatic test_random();
    code_t base;
    code_t flips;
    int    p;
    int    q;
    for (int n = 0; n < 6000; n++) begin
      base  = hsiao_encode(rng.next());
      flips = '0;
      repeat (rng.range(0, 5)) flips[rng.below(72)] = 1'b1;
      if (rng.chance(20)) flips = rng.word72();
      p = rng.below(72);
      do q = rng.below(72); while (q == p);
      check_word(base ^ flips, rng.chance(30), p, q, "random");
    end
    for (int n = 0; n < 2000; n++) begin
      p = rng.below(72);
      do q = rng.below(72); while (q == p);
      check_word(rng.word72(), 1'b1, p, q, "random pair");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "encode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(longint'(seed));
    cycles = 0;
    errors = 0;
    checks = 0;
    rst_ni = 1'b0;
    enc_data = '0;
    syn_code = '0;
    cor_code_in = '0;
    cor_syndrome = '0;
    pair_valid = 1'b0;
    pair_syndrome = '0;
    pair_p = '0;
    pair_q = '0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;

    case (test_name)
      "hmatrix": test_hmatrix();
      "encode":  test_encode();
      "single":  test_single();
      "double":  test_double();
      "pair":    test_pair();
      "pair_same": test_pair_same();
      "random":  test_random();
      default:   finish_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test("");
  end

endmodule : tb_hf_ecc
