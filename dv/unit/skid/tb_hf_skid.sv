// ----------------------------------------------------------------------------
// tb_hf_skid.sv : skid buffer order, throughput and reset testbench
// ----------------------------------------------------------------------------

module tb_hf_skid;

  import hf_tb_pkg::*;

  localparam int unsigned Width       = 16;
  localparam int unsigned CycleBudget = 200_000;
  localparam int unsigned Beats       = 20_000;

  // ==========================================================================
  // Clock and device
  // ==========================================================================

  logic             clk_i;
  logic             rst_ni;
  logic             in_valid;
  logic [Width-1:0] in_data;
  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;
  logic             out_ready;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_skid #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_ready_i(out_ready)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  string            test_name;
  int unsigned      seed;
  tb_rand           rng;
  int unsigned      cycles;
  int unsigned      errors;
  string            first_error;

  logic [Width-1:0] expected   [$];
  int unsigned      sent;
  int unsigned      received;
  int unsigned      valid_pct;
  int unsigned      ready_pct;
  logic [Width-1:0] next_data;
  bit               stalled;
  logic [Width-1:0] stalled_data;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > CycleBudget) finish_test($sformatf("watchdog after %0d cycles", cycles));
  end

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("ERROR %s", message);
  endfunction

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("PASS %s seed=%0d beats=%0d", test_name, seed, received);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  // ==========================================================================
  // Checks at each rising edge
  // ==========================================================================

  // The ready must follow from the beats held alone, whatever the output
  // side does in the same cycle: two held beats refuse, fewer accept.
  function automatic void check_edge();
    bit take_in;
    bit take_out;

    if (!rst_ni) return;
    if (in_ready != (expected.size() < 2))
      error($sformatf("cycle %0d: ready %0b with %0d beats held", cycles, in_ready,
                      expected.size()));
    if (out_valid != (expected.size() > 0))
      error($sformatf("cycle %0d: valid %0b with %0d beats held", cycles, out_valid,
                      expected.size()));
    if (stalled && !(out_valid && out_data == stalled_data))
      error($sformatf("cycle %0d: stalled output changed", cycles));

    take_in  = in_valid && in_ready;
    take_out = out_valid && out_ready;
    if (take_out) begin
      if (out_data != expected[0])
        error($sformatf("cycle %0d: beat %h, expected %h", cycles, out_data, expected[0]));
      void'(expected.pop_front());
      received++;
    end
    if (take_in) begin
      expected.push_back(in_data);
      sent++;
      next_data = next_data + 1'b1;
    end
    stalled      = out_valid && !out_ready;
    stalled_data = out_data;
  endfunction

  // Inputs change after the edge, away from the sampling point
  task automatic drive(int unsigned count);
    repeat (count) begin
      @(posedge clk_i);
      check_edge();
      #1;
      in_valid  = rng.chance(valid_pct);
      in_data   = in_valid ? next_data : Width'(rng.next());
      out_ready = rng.chance(ready_pct);
    end
  endtask

  task automatic drain();
    valid_pct = 0;
    ready_pct = 100;
    drive(4);
    if (expected.size() != 0) error("beats left after the drain");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Valid and ready held high move one beat every cycle
  task automatic test_stream();
    int unsigned start;
    valid_pct = 100;
    ready_pct = 100;
    drive(2);
    start = received;
    drive(1000);
    if (received - start != 1000)
      error($sformatf("%0d beats in 1,000 cycles", received - start));
    drain();
  endtask

  task automatic test_random();
    while (received < Beats) begin
      valid_pct = rng.range(10, 100);
      ready_pct = rng.range(10, 100);
      drive(rng.range(1, 200));
    end
    drain();
  endtask

  // A reset empties both entries and the buffer accepts in the first cycle
  // after it
  task automatic test_reset();
    for (int round = 0; round < 40; round++) begin
      valid_pct = 90;
      ready_pct = rng.range(0, 60);
      drive(rng.range(2, 30));
      #1;
      rst_ni = 1'b0;
      #1;
      if (out_valid || !in_ready) error("beats held in reset");
      expected.delete();
      stalled = 1'b0;
      @(posedge clk_i);
      #1;
      rst_ni = 1'b1;
      in_valid  = 1'b1;
      in_data   = next_data;
      out_ready = 1'b0;
      drive(1);
      if (expected.size() != 1) error("beat in the first cycle after reset was not taken");
    end
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng       = new(seed);
    next_data = '0;
    stalled   = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    rst_ni    = 1'b0;
    repeat (2) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    unique case (test_name)
      "stream": test_stream();
      "random": test_random();
      "reset":  test_reset();
      default:  finish_test($sformatf("unknown test %s", test_name));
    endcase

    if (received == 0) finish_test("no beat was checked");
    finish_test("");
  end

endmodule : tb_hf_skid
