// ----------------------------------------------------------------------------
// tb_hf_sram_wrap.sv : RAM wrapper mapping testbench on macro models
// ----------------------------------------------------------------------------

module tb_hf_sram_wrap;

  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int unsigned CycleBudget = 100_000;
  localparam int unsigned RandomOps   = 40_000;

  // ==========================================================================
  // Clock and device
  // ==========================================================================

  logic      clk_i;
  logic      req;
  logic      we;
  phys_row_t addr;
  code_t     wdata;
  code_t     rdata;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_sram_wrap #(
    .BankId (0)
  ) u_dut (
    .clk_i   (clk_i),
    .req_i   (req),
    .we_i    (we),
    .addr_i  (addr),
    .wdata_i (wdata),
    .rdata_o (rdata)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  string       test_name;
  int unsigned seed;
  tb_rand      rng;
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;
  string       first_error;

  code_t       shadow      [PhysRows];
  bit          written     [PhysRows];
  bit          expect_read;
  phys_row_t   expect_row;
  bit          held_valid;
  code_t       held_word;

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
      $display("PASS %s seed=%0d checks=%0d", test_name, seed, checks);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  // ==========================================================================
  // Access and check
  // ==========================================================================

  // Read data is valid in the cycle after the edge that took the read
  task automatic access(bit write, phys_row_t row, code_t data);
    req   <= 1'b1;
    we    <= write;
    addr  <= row;
    wdata <= data;
    @(posedge clk_i);
    #1;
    if (write) begin
      shadow[row]  = data;
      written[row] = 1'b1;
    end
    expect_read = !write;
    expect_row  = row;
    check_read();
    if (write) check_held();
  endtask

  task automatic idle();
    req   <= 1'b0;
    we    <= 1'b0;
    addr  <= '0;
    wdata <= '0;
    @(posedge clk_i);
    #1;
    expect_read = 1'b0;
    check_held();
  endtask

  function automatic void check_read();
    if (!expect_read) return;
    held_valid = written[expect_row];
    held_word  = shadow[expect_row];
    if (!written[expect_row]) return;
    checks++;
    if (rdata !== shadow[expect_row]) begin
      error($sformatf("row %0d read %h expected %h", expect_row, rdata, shadow[expect_row]));
    end
  endfunction

  // Read data holds through idle and write cycles until the next read
  function automatic void check_held();
    if (!held_valid) return;
    checks++;
    if (rdata !== held_word) begin
      error($sformatf("read data %h did not hold %h", rdata, held_word));
    end
  endfunction

  function automatic code_t pattern(phys_row_t row);
    return {row[7:0], ~row, 3'b101, row, ~row, row, 8'h5A} ^ rng.word72();
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every row once, spares included, then read back in reverse
  task automatic test_sweep();
    for (int unsigned row = 0; row < PhysRows; row++) begin
      access(1'b1, phys_row_t'(row), pattern(phys_row_t'(row)));
    end
    for (int row = PhysRows - 1; row >= 0; row--) begin
      access(1'b0, phys_row_t'(row), '0);
    end
    idle();
  endtask

  // Random mix with back-to-back reads, writes and idle cycles
  task automatic test_random();
    for (int unsigned op = 0; op < RandomOps; op++) begin
      phys_row_t row;
      int unsigned region;
      region = rng.below(4);
      unique case (region)
        0:       row = phys_row_t'(rng.below(HomeRows / 2));
        1:       row = phys_row_t'(HomeRows / 2 + rng.below(HomeRows / 2));
        2:       row = phys_row_t'(HomeRows + rng.below(NumSpares));
        default: row = phys_row_t'(rng.below(PhysRows));
      endcase
      if (rng.chance(10)) begin
        idle();
      end else begin
        access(rng.chance(45), row, rng.word72());
      end
    end
    idle();
  endtask

  // Bit-level walk: every data bit of every macro slice in both polarities
  task automatic test_bits();
    phys_row_t rows[6];
    rows = '{0, 2047, 2048, 4095, 4096, 4159};
    foreach (rows[r]) begin
      for (int unsigned b = 0; b < CodeW; b++) begin
        access(1'b1, rows[r], code_t'(1) << b);
        access(1'b0, rows[r], '0);
        access(1'b1, rows[r], ~(code_t'(1) << b));
        access(1'b0, rows[r], '0);
      end
    end
    idle();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng         = new(seed);
    expect_read = 1'b0;
    held_valid  = 1'b0;
    req         = 1'b0;
    we          = 1'b0;
    addr        = '0;
    wdata       = '0;
    foreach (written[row]) written[row] = 1'b0;
    repeat (2) @(posedge clk_i);

    unique case (test_name)
      "sweep":  test_sweep();
      "random": test_random();
      "bits":   test_bits();
      default:  finish_test($sformatf("unknown test %s", test_name));
    endcase

    if (checks == 0) finish_test("no read was checked");
    finish_test("");
  end

endmodule : tb_hf_sram_wrap
