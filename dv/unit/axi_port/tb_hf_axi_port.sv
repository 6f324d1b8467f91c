// ----------------------------------------------------------------------------
// tb_hf_axi_port.sv : AXI port unit testbench with bank models
// ----------------------------------------------------------------------------

module tb_hf_axi_port;

  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int unsigned CycleBudget = 400_000;
  localparam int unsigned StallLimit = 3_000;
  localparam int unsigned BankLatency = 3;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  // ==========================================================================
  // Burst record
  // ==========================================================================

  class axi_burst;
    bit            write;
    int            serial;
    logic   [ 3:0] id;
    logic   [17:0] addr;
    int            len;
    int            size;
    logic   [ 1:0] burst;
    bit            lock;
    bit            supported;

    // W beats as the master sends them
    logic   [63:0] wdata        [$];
    logic   [ 7:0] wstrb        [$];
    bit            wlast        [$];

    // Word accesses the banks must see, in order
    int            word         [$];
    logic   [63:0] data         [$];
    logic   [ 7:0] strb         [$];

    // Progress
    longint        accept_cycle;
    int            issued;
    int            w_done;
    int            rmw_pending;
    bit            rmw_error;
    int            tag;

    // Read results as the banks answered
    logic   [63:0] result_data  [$];
    bit            result_error [$];
    int            r_done;
    longint        last_r_cycle;
  endclass

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                     clk_i;
  logic                     rst_ni;
  logic                     enable;

  logic      [  AxiIdW-1:0] awid;
  logic      [   AddrW-1:0] awaddr;
  logic      [ AxiLenW-1:0] awlen;
  logic      [         2:0] awsize;
  logic      [         1:0] awburst;
  logic                     awlock;
  logic                     awvalid;
  logic                     awready;
  logic      [   DataW-1:0] wdata;
  logic      [   StrbW-1:0] wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic      [  AxiIdW-1:0] bid;
  logic      [         1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic      [  AxiIdW-1:0] arid;
  logic      [   AddrW-1:0] araddr;
  logic      [ AxiLenW-1:0] arlen;
  logic      [         2:0] arsize;
  logic      [         1:0] arburst;
  logic                     arlock;
  logic                     arvalid;
  logic                     arready;
  logic      [  AxiIdW-1:0] rid;
  logic      [   DataW-1:0] rdata;
  logic      [         1:0] rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;

  logic                     host_rd_valid;
  host_rd_t                 host_rd;
  logic      [NumBanks-1:0] host_rd_ready;
  logic                     host_wr_valid;
  host_wr_t                 host_wr;
  logic      [NumBanks-1:0] host_wr_ready;
  logic      [NumBanks-1:0] host_rsp_valid;
  host_rsp_t [NumBanks-1:0] host_rsp;
  logic      [NumBanks-1:0] rmw_rsp_valid;
  rmw_rsp_t  [NumBanks-1:0] rmw_rsp;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_axi_port u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .axi_awid_i      (awid),
      .axi_awaddr_i    (awaddr),
      .axi_awlen_i     (awlen),
      .axi_awsize_i    (awsize),
      .axi_awburst_i   (awburst),
      .axi_awlock_i    (awlock),
      .axi_awvalid_i   (awvalid),
      .axi_awready_o   (awready),
      .axi_wdata_i     (wdata),
      .axi_wstrb_i     (wstrb),
      .axi_wlast_i     (wlast),
      .axi_wvalid_i    (wvalid),
      .axi_wready_o    (wready),
      .axi_bid_o       (bid),
      .axi_bresp_o     (bresp),
      .axi_bvalid_o    (bvalid),
      .axi_bready_i    (bready),
      .axi_arid_i      (arid),
      .axi_araddr_i    (araddr),
      .axi_arlen_i     (arlen),
      .axi_arsize_i    (arsize),
      .axi_arburst_i   (arburst),
      .axi_arlock_i    (arlock),
      .axi_arvalid_i   (arvalid),
      .axi_arready_o   (arready),
      .axi_rid_o       (rid),
      .axi_rdata_o     (rdata),
      .axi_rresp_o     (rresp),
      .axi_rlast_o     (rlast),
      .axi_rvalid_o    (rvalid),
      .axi_rready_i    (rready),
      .host_rd_valid_o (host_rd_valid),
      .host_rd_o       (host_rd),
      .host_rd_ready_i (host_rd_ready),
      .host_wr_valid_o (host_wr_valid),
      .host_wr_o       (host_wr),
      .host_wr_ready_i (host_wr_ready),
      .host_rsp_valid_i(host_rsp_valid),
      .host_rsp_i      (host_rsp),
      .rmw_rsp_valid_i (rmw_rsp_valid),
      .rmw_rsp_i       (rmw_rsp)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================

  string test_name;
  int unsigned seed;
  bit verbose;
  tb_rand rng;

  int bank_stall_pct;  // bank not ready in a cycle
  int rready_low_pct;
  int bready_low_pct;
  int uncorr_pct;  // read answered uncorrectable
  int corrected_pct;  // read answered corrected or pair
  int rmw_error_pct;  // partial write read uncorrectable
  int unsupported_pct;
  int narrow_pct;
  int wrap_pct;
  int full_strb_pct;
  int long_len_pct;  // INCR length drawn up to 255
  int max_len;
  int gap_max;  // idle cycles between master requests
  int aw_delay_max;  // AW held back so that W leads
  int bad_wlast_pct;
  int hot_words;  // nonzero: addresses from this many words
  bit detect_only;
  bit check_latency;
  bit check_streaming;

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  longint cycle;
  int unsigned errors;
  string first_error;
  int serial_count;

  axi_burst ar_queue[$];  // master, not yet presented
  axi_burst aw_queue[$];
  axi_burst w_queue[$];
  axi_burst rd_order[$];  // accepted, R outstanding
  axi_burst rd_issue[$];  // accepted, bank beats outstanding
  axi_burst wr_order[$];  // accepted, B outstanding
  axi_burst wr_issue[$];  // accepted, bank accesses outstanding
  axi_burst tag_owner[8];

  axi_burst ar_current;
  axi_burst aw_current;
  axi_burst w_current;
  int w_beat;
  int ar_wait;
  int aw_wait;
  int w_wait;
  bit aw_released[int];

  logic [63:0] memory[int];

  typedef struct {
    longint      due;
    logic [63:0] data;
    logic [1:0]  status;
    bit          error;
  } read_rsp_t;

  typedef struct {
    longint   due;
    int       tag;
    bit       error;
    axi_burst owner;
  } rmw_item_t;

  read_rsp_t                read_pipe                                                 [NumBanks][$];
  rmw_item_t                rmw_pipe                                                  [NumBanks][$];
  logic      [NumBanks-1:0] bank_rd_ok;
  logic      [NumBanks-1:0] bank_wr_ok;
  logic      [NumBanks-1:0] bank_turn;

  // Counters and measurements
  int                       rd_outstanding;
  int                       wr_outstanding;
  int                       rd_outstanding_peak;
  int                       wr_outstanding_peak;
  int                       beats_in_flight;  // bank read beats not yet returned on R
  int                       reads_done;
  int                       writes_done;
  int                       read_beats;
  int                       write_accesses;
  longint                   first_r_cycle;
  longint                   last_r_cycle;
  longint                   first_wr_cycle;
  longint                   last_wr_cycle;
  longint                   progress_cycle;
  int                       latency_checks;
  int                       r_errors;
  int                       b_errors;
  int                       merged_accesses;
  int                       rmw_accesses;

  // Previous cycle outputs for the stability checks
  bit                       r_held;
  logic      [         3:0] r_held_id;
  logic      [        63:0] r_held_data;
  logic      [         1:0] r_held_resp;
  logic                     r_held_last;
  bit                       b_held;
  logic      [         3:0] b_held_id;
  logic      [         1:0] b_held_resp;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (verbose || errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("METRIC reads %0d", reads_done);
      $display("METRIC writes %0d", writes_done);
      $display("METRIC r_slverr_beats %0d", r_errors);
      $display("METRIC b_slverr %0d", b_errors);
      $display("METRIC rmw_accesses %0d", rmw_accesses);
      $display("METRIC narrow_write_accesses %0d", merged_accesses);
      $display("PASS %s seed=%0d reads=%0d writes=%0d cycles=%0d", test_name, seed, reads_done,
               writes_done, cycle);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  function automatic string describe(axi_burst b);
    string text;
    text = $sformatf(
        "%s#%0d id=%0d addr=%05h len=%0d size=%0d burst=%0d",
        b.write ? "AW" : "AR",
        b.serial,
        b.id,
        b.addr,
        b.len,
        b.size,
        b.burst
    );
    if (!b.supported) text = {text, " unsupported"};
    return text;
  endfunction

  // ==========================================================================
  // Burst model
  // ==========================================================================

  // Byte address of every beat, WRAP start aligned down to the size
  function automatic void beat_addresses(axi_burst b, ref logic [17:0] addrs[$]);
    int unsigned bytes;
    int unsigned aligned;
    int unsigned wrap_bytes;
    int unsigned base;
    addrs.delete();
    bytes   = 1 << b.size;
    aligned = int'(b.addr) & ~(bytes - 1);
    if (b.burst == BurstWrap) begin
      wrap_bytes = bytes * (b.len + 1);
      base = aligned & ~(wrap_bytes - 1);
      for (int k = 0; k <= b.len; k++)
      addrs.push_back(18'(base + ((aligned - base + k * bytes) & (wrap_bytes - 1))));
    end else begin
      addrs.push_back(b.addr);
      for (int k = 1; k <= b.len; k++) addrs.push_back(18'(aligned + k * bytes));
    end
  endfunction

  // Byte lanes that a beat at this address may strobe
  function automatic logic [7:0] lane_mask(logic [17:0] address, int size);
    int unsigned low;
    int unsigned high;
    logic [7:0] mask;
    low  = address[2:0];
    high = (int'(address[2:0]) & ~((1 << size) - 1)) + (1 << size) - 1;
    mask = '0;
    for (int lane = 0; lane < 8; lane++) if (lane >= low && lane <= high) mask[lane] = 1'b1;
    return mask;
  endfunction

  function automatic logic [17:0] draw_address();
    int unsigned word;
    if (hot_words > 0) word = (rng.below(hot_words) * 977) & 16'h7FFF;
    else word = rng.below(1 << 15);
    return {15'(word), 3'(rng.below(8))};
  endfunction

  function automatic axi_burst make_burst(bit write);
    axi_burst        b;
    logic     [17:0] addrs  [$];
    logic     [ 7:0] mask;
    logic     [ 7:0] strobe;
    int              kind;
    int              lens   [4] = '{1, 3, 7, 15};
    b = new;
    b.write = write;
    b.serial = serial_count++;
    b.id = 4'(rng.below(16));
    b.lock = rng.chance(5);
    b.addr = draw_address();
    b.supported = 1'b1;
    b.tag = -1;
    b.size = rng.chance(narrow_pct) ? rng.below(3) : 3;
    if (rng.chance(wrap_pct)) begin
      b.burst = BurstWrap;
      b.len   = lens[rng.below(4)];
    end else begin
      b.burst = BurstIncr;
      b.len   = rng.chance(long_len_pct) ? rng.below(max_len + 1) : rng.below(16);
      if (b.len > max_len) b.len = max_len;
    end

    if (rng.chance(unsupported_pct)) begin
      b.supported = 1'b0;
      kind = rng.below(4);
      b.len = rng.below(16);
      case (kind)
        0: b.burst = BurstFixed;
        1: b.burst = BurstReserved;
        2: begin
          b.burst = BurstWrap;
          do b.len = rng.below(32); while (b.len inside {1, 3, 7, 15});
        end
        default: b.size = rng.range(4, 7);
      endcase
    end

    // W beats and word accesses
    if (b.supported) beat_addresses(b, addrs);
    for (int k = 0; k <= b.len; k++) begin
      mask   = b.supported ? lane_mask(addrs[k], b.size) : 8'hFF;
      strobe = rng.chance(full_strb_pct) ? mask : (8'(rng.next()) & mask);
      if (write) begin
        b.wdata.push_back(rng.next());
        b.wstrb.push_back(strobe);
        b.wlast.push_back((k == b.len) ^ rng.chance(bad_wlast_pct));
      end
    end
    if (!b.supported) return b;

    for (int k = 0; k <= b.len; k++) begin
      int word;
      word = int'(addrs[k] >> 3);
      if (!write) begin
        b.word.push_back(word);
        continue;
      end
      if (b.word.size() == 0 || b.word[$] != word) begin
        b.word.push_back(word);
        b.data.push_back('0);
        b.strb.push_back('0);
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (b.wstrb[k][lane]) b.data[$][lane*8+:8] = b.wdata[k][lane*8+:8];
      end
      b.strb[$] = b.strb[$] | b.wstrb[k];
    end
    return b;
  endfunction

  function automatic logic [63:0] memory_word(int word);
    if (!memory.exists(word)) memory[word] = {32'(word * 32'h9E37_79B1), 32'(~word)};
    return memory[word];
  endfunction

  // ==========================================================================
  // Bank models
  // ==========================================================================

  // A bank takes one host beat a cycle, alternating when both want it.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic both;
      both = host_rd_valid && host_rd.bank == bank_t'(bank) && host_wr_valid
          && host_wr.bank == bank_t'(bank);
      host_rd_ready[bank] = bank_rd_ok[bank] && !(both && bank_turn[bank]);
      host_wr_ready[bank] = bank_wr_ok[bank] && !(both && !bank_turn[bank]);
    end
  end

  function automatic void bank_read(longint now);
    axi_burst  b;
    int        word;
    read_rsp_t rsp;
    int        draw;
    word = int'(host_rd.row) * 8 + int'(host_rd.bank);
    if (rd_issue.size() == 0) begin
      error($sformatf("unexpected bank read of bank %0d row %0d", host_rd.bank, host_rd.row));
      return;
    end
    b = rd_issue[0];
    if (b.word[b.issued] != word) begin
      error($sformatf(
            "%s beat %0d read bank %0d row %0d, expected bank %0d row %0d",
            describe(
                b
            ),
            b.issued,
            host_rd.bank,
            host_rd.row,
            b.word[b.issued] & 7,
            b.word[b.issued] >> 3
            ));
    end
    draw = rng.below(100);
    rsp.status = StClean;
    if (draw < uncorr_pct) rsp.status = StUncorr;
    else if (draw < uncorr_pct + corrected_pct) rsp.status = rng.chance(70) ? StCorrected : StPair;
    rsp.error = rsp.status == StUncorr || (detect_only && rsp.status != StClean);
    rsp.data  = rsp.error ? '0 : memory_word(word);
    rsp.due   = now + BankLatency;
    read_pipe[host_rd.bank].push_back(rsp);
    b.result_data.push_back(rsp.data);
    b.result_error.push_back(rsp.error);
    b.issued++;
    if (b.issued == b.word.size()) void'(rd_issue.pop_front());
    beats_in_flight++;
    read_beats++;
  endfunction

  function automatic void bank_write(longint now);
    axi_burst         b;
    int               word;
    int               index;
    rmw_item_t        item;
    logic      [63:0] merged;
    word = int'(host_wr.row) * 8 + int'(host_wr.bank);
    if (wr_issue.size() == 0) begin
      error($sformatf("unexpected bank write to bank %0d row %0d", host_wr.bank, host_wr.row));
      return;
    end
    b = wr_issue[0];
    index = b.issued;
    if (b.word[index] != word || b.strb[index] != host_wr.strb) begin
      error($sformatf(
            "%s access %0d wrote bank %0d row %0d strb %02h, expected bank %0d row %0d strb %02h",
            describe(
                b
            ),
            index,
            host_wr.bank,
            host_wr.row,
            host_wr.strb,
            b.word[index] & 7,
            b.word[index] >> 3,
            b.strb[index]
            ));
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (b.strb[index][lane] && host_wr.data[lane*8+:8] !== b.data[index][lane*8+:8])
        error($sformatf(
              "%s access %0d lane %0d data %02h, expected %02h",
              describe(
                  b
              ),
              index,
              lane,
              host_wr.data[lane*8+:8],
              b.data[index][lane*8+:8]
              ));
    end

    // Tag of the write slot
    if (b.tag < 0) begin
      if (tag_owner[host_wr.tag] != null && tag_owner[host_wr.tag] != b)
        error($sformatf(
              "%s uses tag %0d, still held by %s",
              describe(
                  b
              ),
              host_wr.tag,
              describe(
                  tag_owner[host_wr.tag]
              )
              ));
      b.tag = int'(host_wr.tag);
      tag_owner[host_wr.tag] = b;
    end else if (b.tag != int'(host_wr.tag)) begin
      error(
          $sformatf(
          "%s access %0d tag %0d, earlier accesses used %0d", describe(b), index, host_wr.tag, b.tag
          ));
    end

    // Full write or RMW
    merged = memory_word(word);
    if (host_wr.strb == 8'hFF) begin
      memory[word] = host_wr.data;
    end else begin
      rmw_accesses++;
      item.due   = now + BankLatency;
      item.tag   = int'(host_wr.tag);
      item.error = rng.chance(rmw_error_pct);
      item.owner = b;
      rmw_pipe[host_wr.bank].push_back(item);
      b.rmw_pending++;
      if (!item.error) begin
        for (int lane = 0; lane < 8; lane++)
        if (host_wr.strb[lane]) merged[lane*8+:8] = host_wr.data[lane*8+:8];
        memory[word] = merged;
      end
    end
    if (b.size < 3 && b.word.size() < b.len + 1) merged_accesses++;
    b.issued++;
    if (b.issued == b.word.size()) void'(wr_issue.pop_front());
    write_accesses++;
    if (first_wr_cycle < 0) first_wr_cycle = now;
    last_wr_cycle = now;
  endfunction

  function automatic void release_tag(axi_burst b);
    if (b.tag >= 0 && b.issued == b.word.size() && b.rmw_pending == 0 && tag_owner[b.tag] == b)
      tag_owner[b.tag] = null;
  endfunction

  // ==========================================================================
  // Channel checks
  // ==========================================================================

  function automatic void check_r(longint now);
    axi_burst        b;
    logic     [63:0] expected_data;
    logic     [ 1:0] expected_resp;
    int              beat;
    if (rd_order.size() == 0) begin
      error($sformatf("R beat id=%0d with no read outstanding", rid));
      return;
    end
    b = rd_order[0];
    beat = b.r_done;
    if (b.supported) begin
      if (beat >= b.result_data.size()) begin
        error($sformatf("%s R beat %0d before its bank read", describe(b), beat));
        expected_data = 'x;
        expected_resp = Okay;
      end else begin
        expected_data = b.result_data[beat];
        expected_resp = b.result_error[beat] ? SlvErr : Okay;
        beats_in_flight--;
      end
    end else begin
      expected_data = '0;
      expected_resp = SlvErr;
    end
    if (expected_resp == SlvErr) r_errors++;
    if (rid !== b.id || rresp !== expected_resp || rlast !== (beat == b.len)
        || rdata !== expected_data) begin
      error($sformatf(
            "%s R beat %0d: id=%0d resp=%0d last=%0d data=%016h, expected id=%0d resp=%0d last=%0d data=%016h",
            describe(
                b
            ),
            beat,
            rid,
            rresp,
            rlast,
            rdata,
            b.id,
            expected_resp,
            beat == b.len,
            expected_data
            ));
    end

    // Latency and streaming
    if (check_latency && now != b.accept_cycle + 5 + beat) begin
      error($sformatf(
            "%s R beat %0d in cycle %0d, AR accepted in %0d (expected +%0d)",
            describe(
                b
            ),
            beat,
            now,
            b.accept_cycle,
            5 + beat
            ));
    end
    if (check_latency) latency_checks++;
    if (check_streaming && beat > 0 && now != b.last_r_cycle + 1)
      error(
          $sformatf(
          "%s R beat %0d in cycle %0d, previous beat in %0d", describe(b), beat, now, b.last_r_cycle
          ));
    b.last_r_cycle = now;
    if (first_r_cycle < 0) first_r_cycle = now;
    last_r_cycle = now;

    b.r_done++;
    if (b.r_done == b.len + 1) begin
      void'(rd_order.pop_front());
      rd_outstanding--;
      reads_done++;
    end
  endfunction

  // B may rise only once every beat was taken and every RMW read checked
  function automatic void check_b_ready(axi_burst b);
    if (b.w_done != b.len + 1)
      error($sformatf("%s B before its W beats (%0d of %0d)", describe(b), b.w_done, b.len + 1));
    if (b.supported && (b.issued != b.word.size() || b.rmw_pending != 0))
      error($sformatf(
            "%s B with %0d of %0d accesses taken, %0d RMW reads pending",
            describe(
                b
            ),
            b.issued,
            b.word.size(),
            b.rmw_pending
            ));
  endfunction

  function automatic void check_b();
    axi_burst b;
    logic [1:0] expected;
    if (wr_order.size() == 0) begin
      error($sformatf("B id=%0d with no write outstanding", bid));
      return;
    end
    b = wr_order[0];
    check_b_ready(b);
    expected = (!b.supported || b.rmw_error) ? SlvErr : Okay;
    if (expected == SlvErr) b_errors++;
    if (bid !== b.id || bresp !== expected)
      error(
          $sformatf(
          "%s B id=%0d resp=%0d, expected id=%0d resp=%0d", describe(b), bid, bresp, b.id, expected
          ));
    void'(wr_order.pop_front());
    wr_outstanding--;
    writes_done++;
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  function automatic void clear_traffic();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    rd_order.delete();
    rd_issue.delete();
    wr_order.delete();
    wr_issue.delete();
    for (int tag = 0; tag < 8; tag++) tag_owner[tag] = null;
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_pipe[bank].delete();
      rmw_pipe[bank].delete();
    end
    ar_current = null;
    aw_current = null;
    w_current  = null;
    aw_released.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    beats_in_flight = 0;
    r_held = 0;
    b_held = 0;
  endfunction

  task automatic drive_idle();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b0;
    bready <= 1'b0;
    host_rsp_valid <= '0;
    rmw_rsp_valid <= '0;
    bank_rd_ok <= '0;
    bank_wr_ok <= '0;
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > CycleBudget) finish_test($sformatf("watchdog after %0d cycles", cycle));

    if (!rst_ni) begin
      if (awready || wready || arready || bvalid || rvalid)
        error($sformatf(
              "ready or valid high in reset: aw=%0d w=%0d ar=%0d b=%0d r=%0d",
              awready,
              wready,
              arready,
              bvalid,
              rvalid
              ));
      drive_idle();
    end else begin
      sample_cycle(cycle);
      drive_cycle(cycle);
    end
  end

  function automatic void sample_cycle(longint now);
    if (!enable && (awready || wready || arready))
      error($sformatf("ready with enable low: aw=%0d w=%0d ar=%0d", awready, wready, arready));

    // Held outputs
    if (r_held && (!rvalid || rid !== r_held_id || rdata !== r_held_data || rresp !== r_held_resp
                   || rlast !== r_held_last))
      error("R changed before its handshake");
    if (b_held && (!bvalid || bid !== b_held_id || bresp !== b_held_resp))
      error("B changed before its handshake");
    r_held = rvalid && !rready;
    r_held_id = rid;
    r_held_data = rdata;
    r_held_resp = rresp;
    r_held_last = rlast;
    b_held = bvalid && !bready;
    b_held_id = bid;
    b_held_resp = bresp;

    // B first, so that a B in the cycle of the last W beat or bank access fails
    if (bvalid) begin
      if (wr_order.size() > 0) check_b_ready(wr_order[0]);
      if (bready) begin
        check_b();
        progress_cycle = now;
      end
    end

    // Master handshakes
    if (arvalid && arready) begin
      ar_current.accept_cycle = now;
      rd_order.push_back(ar_current);
      if (ar_current.supported) rd_issue.push_back(ar_current);
      rd_outstanding++;
      ar_current = null;
      progress_cycle = now;
    end
    if (awvalid && awready) begin
      aw_current.accept_cycle = now;
      wr_order.push_back(aw_current);
      if (aw_current.supported) wr_issue.push_back(aw_current);
      wr_outstanding++;
      aw_current = null;
      progress_cycle = now;
    end
    if (wvalid && wready) begin
      w_current.w_done++;
      w_beat++;
      if (w_beat == w_current.len + 1) w_current = null;
      progress_cycle = now;
    end
    if (rvalid && rready) begin
      check_r(now);
      progress_cycle = now;
    end

    // Bank handshakes
    if (host_rd_valid && host_rd_ready[host_rd.bank]) begin
      bank_read(now);
      progress_cycle = now;
    end
    if (host_wr_valid && host_wr_ready[host_wr.bank]) begin
      bank_write(now);
      progress_cycle = now;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (host_rd_valid && host_rd.bank == bank_t'(bank) && host_wr_valid
          && host_wr.bank == bank_t'(bank))
        bank_turn[bank] <= ~bank_turn[bank];
      if (rmw_rsp_valid[bank]) begin
        rmw_item_t item;
        item = rmw_pipe[bank].pop_front();
        item.owner.rmw_pending--;
        item.owner.rmw_error |= item.error;
        release_tag(item.owner);
      end
      if (host_rsp_valid[bank]) void'(read_pipe[bank].pop_front());
    end
    foreach (tag_owner[tag]) if (tag_owner[tag] != null) release_tag(tag_owner[tag]);

    // Limits
    if (rd_outstanding > AxiOutstand)
      error($sformatf("%0d reads outstanding, limit %0d", rd_outstanding, AxiOutstand));
    if (wr_outstanding > AxiOutstand)
      error($sformatf("%0d writes outstanding, limit %0d", wr_outstanding, AxiOutstand));
    if (beats_in_flight > RBufDepth)
      error($sformatf(
            "%0d read beats past the banks and not on R, buffer %0d", beats_in_flight, RBufDepth));
    if (rd_outstanding > rd_outstanding_peak) rd_outstanding_peak = rd_outstanding;
    if (wr_outstanding > wr_outstanding_peak) wr_outstanding_peak = wr_outstanding;
  endfunction

  function automatic bit traffic_pending();
    return ar_queue.size() > 0 || aw_queue.size() > 0 || w_queue.size() > 0
        || ar_current != null || aw_current != null || w_current != null
        || rd_order.size() > 0 || wr_order.size() > 0;
  endfunction

  task automatic drive_cycle(longint now);
    // AR
    if (ar_current == null && ar_queue.size() > 0) begin
      if (ar_wait > 0) ar_wait--;
      else begin
        ar_current = ar_queue.pop_front();
        ar_wait = rng.below(gap_max + 1);
      end
    end
    arvalid <= ar_current != null;
    if (ar_current != null) begin
      arid    <= ar_current.id;
      araddr  <= ar_current.addr;
      arlen   <= 8'(ar_current.len);
      arsize  <= 3'(ar_current.size);
      arburst <= ar_current.burst;
      arlock  <= ar_current.lock;
    end else begin
      arid    <= 4'(rng.next());
      araddr  <= 18'(rng.next());
      arlen   <= 8'(rng.next());
      arsize  <= 3'(rng.next());
      arburst <= 2'(rng.next());
    end

    // AW, optionally held back behind its W beats
    if (aw_current == null && aw_queue.size() > 0) begin
      if (aw_wait > 0) aw_wait--;
      else begin
        aw_current = aw_queue.pop_front();
        aw_wait = rng.below(gap_max + 1) + rng.below(aw_delay_max + 1);
      end
    end
    awvalid <= aw_current != null;
    if (aw_current != null) begin
      awid    <= aw_current.id;
      awaddr  <= aw_current.addr;
      awlen   <= 8'(aw_current.len);
      awsize  <= 3'(aw_current.size);
      awburst <= aw_current.burst;
      awlock  <= aw_current.lock;
    end else begin
      awaddr <= 18'(rng.next());
      awlen  <= 8'(rng.next());
    end

    // W
    if (w_current == null && w_queue.size() > 0) begin
      if (w_wait > 0) w_wait--;
      else begin
        w_current = w_queue.pop_front();
        w_beat = 0;
        w_wait = rng.below(gap_max + 1);
      end
    end
    if (w_current != null && (w_beat == 0 || !rng.chance(gap_max > 0 ? 10 : 0))) begin
      wvalid <= 1'b1;
      wdata  <= w_current.wdata[w_beat];
      wstrb  <= w_current.wstrb[w_beat];
      wlast  <= w_current.wlast[w_beat];
    end else if (!(wvalid && !wready)) begin
      wvalid <= 1'b0;
      wdata  <= rng.next();
    end

    // R and B backpressure
    rready <= !rng.chance(rready_low_pct);
    bready <= !rng.chance(bready_low_pct);

    // Bank readiness and results
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_rd_ok[bank] <= !rng.chance(bank_stall_pct);
      bank_wr_ok[bank] <= !rng.chance(bank_stall_pct);
      if (read_pipe[bank].size() > 0 && read_pipe[bank][0].due == now + 1) begin
        host_rsp_valid[bank]  <= 1'b1;
        host_rsp[bank].data   <= read_pipe[bank][0].data;
        host_rsp[bank].status <= ecc_status_e'(read_pipe[bank][0].status);
        host_rsp[bank].error  <= read_pipe[bank][0].error;
      end else begin
        host_rsp_valid[bank] <= 1'b0;
        host_rsp[bank] <= host_rsp_t'({rng.next(), 3'(rng.next())});
      end
      if (rmw_pipe[bank].size() > 0 && rmw_pipe[bank][0].due == now + 1) begin
        rmw_rsp_valid[bank] <= 1'b1;
        rmw_rsp[bank].tag   <= wr_tag_t'(rmw_pipe[bank][0].tag);
        rmw_rsp[bank].error <= rmw_pipe[bank][0].error;
      end else begin
        rmw_rsp_valid[bank] <= 1'b0;
        rmw_rsp[bank] <= rmw_rsp_t'(4'(rng.next()));
      end
    end

    if (traffic_pending() && now - progress_cycle > StallLimit)
      finish_test($sformatf(
                  "no progress for %0d cycles: %0d reads and %0d writes outstanding",
                  StallLimit,
                  rd_order.size(),
                  wr_order.size()
                  ));
  endtask

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  task automatic queue_read(axi_burst b);
    ar_queue.push_back(b);
  endtask

  task automatic queue_write(axi_burst b);
    aw_queue.push_back(b);
    w_queue.push_back(b);
  endtask

  task automatic queue_random(int reads, int writes);
    for (int n = 0; n < reads + writes; n++) begin
      if (n < reads) queue_read(make_burst(1'b0));
      else queue_write(make_burst(1'b1));
    end
  endtask

  task automatic wait_idle();
    while (traffic_pending()) @(posedge clk_i);
    repeat (12) @(posedge clk_i);
    if (rvalid || bvalid || host_rd_valid || host_wr_valid)
      error($sformatf(
            "activity after the traffic ended: r=%0d b=%0d rd=%0d wr=%0d",
            rvalid,
            bvalid,
            host_rd_valid,
            host_wr_valid
            ));
  endtask

  task automatic set_defaults();
    bank_stall_pct  = 20;
    rready_low_pct  = 20;
    bready_low_pct  = 20;
    uncorr_pct      = 5;
    corrected_pct   = 10;
    rmw_error_pct   = 10;
    unsupported_pct = 5;
    narrow_pct      = 25;
    wrap_pct        = 25;
    full_strb_pct   = 70;
    long_len_pct    = 5;
    max_len         = 255;
    gap_max         = 3;
    aw_delay_max    = 6;
    bad_wlast_pct   = 0;
    hot_words       = 0;
    detect_only     = 1'b0;
    check_latency   = 1'b0;
    check_streaming = 1'b0;
  endtask

  task automatic set_quiet();
    bank_stall_pct  = 0;
    rready_low_pct  = 0;
    bready_low_pct  = 0;
    uncorr_pct      = 0;
    corrected_pct   = 0;
    rmw_error_pct   = 0;
    unsupported_pct = 0;
    narrow_pct      = 0;
    wrap_pct        = 0;
    full_strb_pct   = 100;
    long_len_pct    = 0;
    gap_max         = 0;
    aw_delay_max    = 0;
  endtask

  function automatic axi_burst fixed_burst(bit write, int len, logic [17:0] addr);
    axi_burst b;
    int saved_unsupported;
    int saved_narrow;
    int saved_wrap;
    int saved_long;
    saved_unsupported = unsupported_pct;
    saved_narrow = narrow_pct;
    saved_wrap = wrap_pct;
    saved_long = long_len_pct;
    unsupported_pct = 0;
    narrow_pct = 0;
    wrap_pct = 0;
    long_len_pct = 0;
    b = make_burst(write);
    unsupported_pct = saved_unsupported;
    narrow_pct = saved_narrow;
    wrap_pct = saved_wrap;
    long_len_pct = saved_long;
    b.len = len;
    b.addr = {addr[17:3], 3'b000};
    b.burst = BurstIncr;
    b.size = 3;
    b.wdata.delete();
    b.wstrb.delete();
    b.wlast.delete();
    b.word.delete();
    b.data.delete();
    b.strb.delete();
    for (int k = 0; k <= len; k++) begin
      b.word.push_back((int'(addr >> 3) + k) & 16'h7FFF);
      if (write) begin
        b.wdata.push_back(rng.next());
        b.wstrb.push_back(8'hFF);
        b.wlast.push_back(k == len);
        b.data.push_back(b.wdata[k]);
        b.strb.push_back(8'hFF);
      end
    end
    return b;
  endfunction

  // One read at a time on an idle port: R beat k in cycle AR + 5 + k
  task automatic test_latency();
    set_quiet();
    corrected_pct = 50;
    check_latency = 1'b1;
    for (int n = 0; n < 60; n++) begin
      queue_read(fixed_burst(1'b0, rng.below(8), {15'(rng.below(1 << 15)), 3'b000}));
      wait_idle();
      repeat (rng.below(4)) @(posedge clk_i);
    end
    if (latency_checks == 0) error("no latency measured");
    $display("METRIC read_latency_cycles 5");
  endtask

  // Back-to-back bursts stream one beat a cycle
  task automatic test_stream();
    real rate;
    set_quiet();
    check_streaming = 1'b1;
    for (int n = 0; n < 32; n++) queue_read(fixed_burst(1'b0, 15, {15'(n * 16), 3'b000}));
    wait_idle();
    rate = real'(read_beats) / real'(last_r_cycle - first_r_cycle + 1);
    $display("METRIC read_beats_per_cycle %0.3f", rate);
    if (rate < 0.9) error($sformatf("read stream %0.3f beats a cycle", rate));

    check_streaming = 1'b0;
    for (int n = 0; n < 32; n++) queue_write(fixed_burst(1'b1, 15, {15'(n * 16 + 4096), 3'b000}));
    wait_idle();
    rate = real'(write_accesses) / real'(last_wr_cycle - first_wr_cycle + 1);
    $display("METRIC write_beats_per_cycle %0.3f", rate);
    if (rate < 0.9) error($sformatf("write stream %0.3f beats a cycle", rate));
  endtask

  // Eight transactions of each kind held outstanding, no more
  task automatic test_outstanding();
    set_quiet();
    rready_low_pct = 100;
    for (int n = 0; n < 12; n++) queue_read(fixed_burst(1'b0, rng.below(2), 18'(rng.next())));
    repeat (300) @(posedge clk_i);
    if (rd_outstanding != AxiOutstand)
      error($sformatf("%0d reads accepted with R held, expected %0d", rd_outstanding, AxiOutstand));
    rready_low_pct = 0;
    wait_idle();

    bready_low_pct = 100;
    for (int n = 0; n < 12; n++) queue_write(fixed_burst(1'b1, rng.below(2), 18'(rng.next())));
    repeat (300) @(posedge clk_i);
    if (wr_outstanding != AxiOutstand)
      error($sformatf("%0d writes accepted with B held, expected %0d", wr_outstanding, AxiOutstand
            ));
    bready_low_pct = 0;
    wait_idle();

    // Both at once under random backpressure
    set_defaults();
    rready_low_pct = 70;
    bready_low_pct = 70;
    queue_random(60, 60);
    wait_idle();
    $display("METRIC read_outstanding_peak %0d", rd_outstanding_peak);
    $display("METRIC write_outstanding_peak %0d", wr_outstanding_peak);
  endtask

  // Ready stays low until enable
  task automatic test_enable();
    set_defaults();
    enable <= 1'b0;
    queue_random(20, 20);
    repeat (200 + rng.below(200)) @(posedge clk_i);
    if (rd_order.size() != 0 || wr_order.size() != 0) error("transactions accepted while disabled");
    progress_cycle = cycle;
    enable <= 1'b1;
    wait_idle();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    set_defaults();
    for (int round = 0; round < 4; round++) begin
      queue_random(30, 30);
      repeat (50 + rng.below(400)) @(posedge clk_i);
      @(negedge clk_i);
      rst_ni = 1'b0;
      #1;
      if (awready || wready || arready || bvalid || rvalid)
        error("ready or valid high right after reset assertion");
      clear_traffic();
      repeat (2 + rng.below(3)) @(posedge clk_i);

      // Release between edges with a read and a write already offered
      @(negedge clk_i);
      ar_wait = 0;
      aw_wait = 0;
      w_wait = 0;
      ar_current = fixed_burst(1'b0, rng.below(4), 18'(rng.next()));
      aw_current = fixed_burst(1'b1, rng.below(4), 18'(rng.next()));
      w_current = aw_current;
      w_beat = 0;
      arvalid = 1'b1;
      arid    = ar_current.id;
      araddr  = ar_current.addr;
      arlen   = 8'(ar_current.len);
      arsize  = 3'(ar_current.size);
      arburst = ar_current.burst;
      arlock  = 1'b0;
      awvalid = 1'b1;
      awid    = aw_current.id;
      awaddr  = aw_current.addr;
      awlen   = 8'(aw_current.len);
      awsize  = 3'(aw_current.size);
      awburst = aw_current.burst;
      awlock  = 1'b0;
      wvalid  = 1'b1;
      wdata   = aw_current.wdata[0];
      wstrb   = aw_current.wstrb[0];
      wlast   = aw_current.wlast[0];
      rst_ni  = 1'b1;
      progress_cycle = cycle;
      wait_idle();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(longint'(seed) + 64'h4158_4950);
    cycle = 0;
    errors = 0;
    serial_count = 0;
    first_r_cycle = -1;
    first_wr_cycle = -1;
    progress_cycle = 0;
    latency_checks = 0;
    r_errors = 0;
    b_errors = 0;
    merged_accesses = 0;
    rmw_accesses = 0;
    rd_outstanding_peak = 0;
    wr_outstanding_peak = 0;
    reads_done = 0;
    writes_done = 0;
    read_beats = 0;
    write_accesses = 0;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    bank_turn = '0;
    clear_traffic();
    set_defaults();

    // A real falling edge, so that the asynchronous reset acts before the
    // first clock edge whatever the start state
    rst_ni = 1'b1;
    enable = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    host_rsp_valid = '0;
    rmw_rsp_valid = '0;
    bank_rd_ok = '0;
    bank_wr_ok = '0;
    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    case (test_name)
      "basic": begin
        set_quiet();
        queue_random(20, 20);
        wait_idle();
      end
      "latency":     test_latency();
      "stream":      test_stream();
      "outstanding": test_outstanding();
      "enable":      test_enable();
      "reset":       test_reset();
      "narrow": begin
        narrow_pct = 90;
        wrap_pct = 40;
        full_strb_pct = 50;
        queue_random(150, 150);
        wait_idle();
      end
      "errors": begin
        unsupported_pct = 30;
        uncorr_pct = 20;
        corrected_pct = 20;
        rmw_error_pct = 30;
        full_strb_pct = 40;
        bad_wlast_pct = 10;
        queue_random(150, 150);
        wait_idle();
      end
      "detect": begin
        detect_only   = 1'b1;
        corrected_pct = 30;
        queue_random(100, 100);
        wait_idle();
      end
      "hot": begin
        hot_words = 6;
        full_strb_pct = 40;
        queue_random(150, 150);
        wait_idle();
      end
      "random": begin
        bank_stall_pct = rng.range(0, 50);
        rready_low_pct = rng.range(0, 60);
        bready_low_pct = rng.range(0, 60);
        gap_max = rng.range(0, 6);
        queue_random(250, 250);
        wait_idle();
      end
      default:       finish_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test("");
  end

endmodule : tb_hf_axi_port
