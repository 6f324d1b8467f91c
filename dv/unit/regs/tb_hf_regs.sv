// ----------------------------------------------------------------------------
// tb_hf_regs.sv : register file, error log and interrupt testbench
// ----------------------------------------------------------------------------

module tb_hf_regs;

  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
  import hf_tb_pkg::*;

  localparam int unsigned CycleBudget = 400_000;
  localparam int unsigned RandomCycles = 40_000;
  localparam int unsigned Saturated = 32'hFFFF_FFFF;

  typedef logic [ApbDataW-1:0] word_t;

  // Counters of the register map, in the order of the model's arrays
  typedef enum int unsigned {
    CntHostCe,
    CntHostUe,
    CntRepair,
    CntUnrepaired,
    CntMarchFail,
    CntScrubCe,
    CntScrubUe,
    CntDemandDrop,
    CntEventDrop,
    CntDeferred,
    CntLogDrop,
    NumCounters
  } counter_e;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                             clk_i;
  logic                             rst_ni;

  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic            [  ApbAddrW-1:0] paddr;
  word_t                            pwdata;
  logic            [ApbDataW/8-1:0] pstrb;
  word_t                            prdata;
  logic                             pready;
  logic                             pslverr;

  logic            [  NumBanks-1:0] host_ce;
  logic            [  NumBanks-1:0] host_ue;
  logic                             repair_done;
  logic                             unrepaired;
  logic                             march_fail;
  logic                             scrub_ce;
  logic                             scrub_ue;
  lane_count_t                      demand_drop;
  lane_count_t                      demand_lost;
  logic                             deferred;
  logic            [  NumBanks-1:0] event_drop;
  logic            [  NumBanks-1:0] fault_full;
  scrub_pass_t                      scrub_pass_count;
  logic            [  LogPorts-1:0] log_valid;
  log_rec_t        [  LogPorts-1:0] log_rec;

  logic                             scrub_patrol_en;
  logic                             scrub_demand_en;
  scrub_interval_t                  scrub_interval;
  logic                             irq;

  logic                             alloc_valid;
  alloc_req_t                       alloc;
  logic                             alloc_ready;

  // Outputs that this bench does not look at
  logic                             detect_only;
  logic                             init_go;
  policy_e                          policy;
  logic                             march_enable;
  interval_t                        march_interval;
  bank_t                            remap_bank;
  spare_t                           remap_index;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_regs u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_psel_i        (psel),
      .apb_penable_i     (penable),
      .apb_pwrite_i      (pwrite),
      .apb_paddr_i       (paddr),
      .apb_pwdata_i      (pwdata),
      .apb_pstrb_i       (pstrb),
      .apb_prdata_o      (prdata),
      .apb_pready_o      (pready),
      .apb_pslverr_o     (pslverr),
      .detect_only_o     (detect_only),
      .init_go_o         (init_go),
      .init_done_i       (1'b1),
      .host_ce_i         (host_ce),
      .host_ue_i         (host_ue),
      .policy_o          (policy),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .alloc_ready_i     (alloc_ready),
      .repair_done_i     (repair_done),
      .unrepaired_i      (unrepaired),
      .march_enable_o    (march_enable),
      .march_interval_o  (march_interval),
      .boot_done_i       (1'b1),
      .boot_ran_i        (1'b0),
      .pass_count_i      ('0),
      .march_fail_i      (march_fail),
      .march_last_i      ('0),
      .remap_bank_o      (remap_bank),
      .remap_index_o     (remap_index),
      .remap_entry_i     ('0),
      .remap_rc2f_i      ('0),
      .remap_rc1f_i      ('0),
      .remap_changes_i   ('0),
      .scrub_patrol_en_o (scrub_patrol_en),
      .scrub_demand_en_o (scrub_demand_en),
      .scrub_interval_o  (scrub_interval),
      .scrub_pass_count_i(scrub_pass_count),
      .scrub_ce_i        (scrub_ce),
      .scrub_ue_i        (scrub_ue),
      .demand_drop_i     (demand_drop),
      .demand_lost_i     (demand_lost),
      .deferred_i        (deferred),
      .event_drop_i      (event_drop),
      .fault_full_i      (fault_full),
      .log_valid_i       (log_valid),
      .log_i             (log_rec),
      .irq_o             (irq)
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
  int unsigned reads_checked;
  int unsigned refused_writes;
  int unsigned records_read;
  int unsigned records_dropped;
  int unsigned full_pops_with_push;
  string       first_error;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > CycleBudget) finish_test($sformatf("watchdog after %0d cycles", cycles));
  end

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (verbose || errors <= 10) $display("ERROR %0d: %s", cycles, message);
  endfunction

  function automatic void expect_that(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("METRIC checks %0d", checks);
      $display("METRIC log_records_read %0d", records_read);
      $display("METRIC log_records_dropped %0d", records_dropped);
      $display("METRIC log_pops_with_push_at_full %0d", full_pops_with_push);
      $display("PASS %s seed=%0d checks=%0d reads=%0d", test_name, seed, checks, reads_checked);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // The model follows the interface specification, sections 9.1 to 9.6. The
  // event inputs are registered once inside the block, so an event is seen
  // by an APB read whose access phase starts two cycles after its pulse, and
  // irq_o follows the status and enable registers one cycle later.
  log_rec_t        model_log      [          $];
  irq_vec_t        model_sticky;
  irq_vec_t        model_enable;
  logic            model_irq;
  logic            model_patrol;
  logic            model_demand;
  scrub_interval_t model_interval;
  longint unsigned model_count    [NumCounters];
  int unsigned     pending_step   [NumCounters];
  irq_vec_t        pending_irq;
  bit              model_live;

  function automatic logic [ApbAddrW-1:0] counter_address(counter_e counter);
    unique case (counter)
      CntHostCe:     return RegHostCeCount;
      CntHostUe:     return RegHostUeCount;
      CntRepair:     return RegRepairCount;
      CntUnrepaired: return RegUnrepCount;
      CntMarchFail:  return RegMarchFails;
      CntScrubCe:    return RegScrubCe;
      CntScrubUe:    return RegScrubUe;
      CntDemandDrop: return RegDemandDrop;
      CntEventDrop:  return RegEventDrop;
      CntDeferred:   return RegDeferred;
      default:       return RegLogDrop;
    endcase
  endfunction

  // Controls that this bench reads but never writes
  function automatic bit fixed_control(logic [ApbAddrW-1:0] address);
    return address inside {RegEccCtrl, RegInitCtrl, RegRepairCtrl, RegMarchCtrl, RegRemapIndex,
                           RegRemapAlloc};
  endfunction

  function automatic bit is_mapped(logic [ApbAddrW-1:0] address);
    return address[1:0] == 2'b00 && address <= RegLogData1;
  endfunction

  // Record words as software reads them, from the field table of the log
  function automatic word_t record_word0(log_rec_t record);
    word_t word;
    word        = '0;
    word[3:0]   = record.kind;
    word[6:4]   = record.bank;
    word[7]     = record.spare;
    word[19:8]  = record.row;
    word[26:20] = record.bitpos;
    return word;
  endfunction

  function automatic word_t record_word1(log_rec_t record);
    word_t word;
    word        = '0;
    word[7:0]   = record.syndrome;
    word[15:8]  = record.count;
    word[21:16] = record.entry;
    return word;
  endfunction

  function automatic word_t lanes(logic [ApbDataW/8-1:0] strobes);
    word_t mask;
    for (int lane = 0; lane < ApbDataW / 8; lane++) mask[lane*8+:8] = {8{strobes[lane]}};
    return mask;
  endfunction

  function automatic irq_vec_t status_view();
    irq_vec_t view;
    view                = model_sticky;
    view[IrqLogPending] = (model_log.size() != 0);
    return view;
  endfunction

  function automatic word_t scrub_ctrl_word();
    return {model_interval, 6'd0, model_demand, model_patrol};
  endfunction

  // Expected read data of the registers this bench drives
  function automatic word_t expected_read(logic [ApbAddrW-1:0] address);
    for (int counter = 0; counter < NumCounters; counter++) begin
      if (address == counter_address(counter_e'(counter))) return word_t'(model_count[counter]);
    end
    unique case (address)
      RegId:          return IdValue;
      RegVersion:     return VersionValue;
      RegStatus:      return 32'h1;
      RegRepairCtrl:  return 32'h1;
      RegMarchCtrl:   return 32'h0001_0001;
      RegMarchStatus: return 32'h1;
      RegScrubCtrl:   return scrub_ctrl_word();
      RegScrubStatus: return {scrub_pass_count, 16'd0};
      RegRemapAlloc:  return {alloc_valid, 31'd0};
      RegIrqStatus:   return word_t'(status_view());
      RegIrqEnable:   return word_t'(model_enable);
      RegLogStatus:   return word_t'(model_log.size());
      RegLogData0:    return model_log.size() != 0 ? record_word0(model_log[0]) : '0;
      RegLogData1:    return model_log.size() != 0 ? record_word1(model_log[0]) : '0;
      default:        return '0;
    endcase
  endfunction

  function automatic void model_reset();
    model_log.delete();
    model_sticky   = '0;
    model_enable   = IrqEnableReset;
    model_irq      = 1'b0;
    model_patrol   = 1'b1;
    model_demand   = 1'b1;
    model_interval = scrub_interval_t'(1024);
    pending_irq    = '0;
    for (int counter = 0; counter < NumCounters; counter++) begin
      model_count[counter]  = 0;
      pending_step[counter] = 0;
    end
  endfunction

  // Compare the port with the model, then advance the model by one clock
  function automatic void model_cycle();
    bit          access;
    bit          write;
    word_t       merged;
    irq_vec_t    clear;
    irq_vec_t    raised;
    int unsigned drops;
    int unsigned step   [NumCounters];

    access = psel && penable;
    write  = access && pwrite;

    // response
    expect_that(irq == model_irq, $sformatf("irq_o %0b, expected %0b", irq, model_irq));
    expect_that(
        scrub_patrol_en == model_patrol && scrub_demand_en == model_demand &&
                    scrub_interval == model_interval,
        $sformatf("scrub controls %0b %0b %0d", scrub_patrol_en, scrub_demand_en, scrub_interval));
    if (access) begin
      expect_that(pready, "PREADY low in an access phase");
      expect_that(pslverr == (!is_mapped(paddr) || (write && paddr == RegRemapAlloc && alloc_valid)),
                  $sformatf(
                  "PSLVERR %0b on %s of 0x%03h", pslverr, write ? "write" : "read", paddr));
      if (write && paddr == RegRemapAlloc && pslverr) refused_writes++;
      if (!write) begin
        reads_checked++;
        expect_that(
            prdata === expected_read(paddr), $sformatf(
            "read of 0x%03h returned 0x%08h, expected 0x%08h", paddr, prdata, expected_read(paddr)
            ));
      end
    end

    // interrupt output and counters take the state before this edge
    model_irq = |(status_view() & model_enable);
    for (int counter = 0; counter < NumCounters; counter++) begin
      if (write && paddr == counter_address(counter_e'(counter))) begin
        model_count[counter] = pending_step[counter];
      end else begin
        model_count[counter] += pending_step[counter];
        if (model_count[counter] > Saturated) model_count[counter] = Saturated;
      end
    end

    // interrupt status, a clear loses to an event of the same edge
    clear = '0;
    if (write && paddr == RegIrqStatus) clear = irq_vec_t'(pwdata & lanes(pstrb));
    model_sticky = (model_sticky & ~clear) | pending_irq;
    model_sticky[IrqLogPending] = 1'b0;

    // control registers
    if (write && paddr == RegScrubCtrl) begin
      merged         = (scrub_ctrl_word() & ~lanes(pstrb)) | (pwdata & lanes(pstrb));
      model_patrol   = merged[0];
      model_demand   = merged[1];
      model_interval = merged[31:8];
    end
    if (write && paddr == RegIrqEnable) begin
      merged       = (word_t'(model_enable) & ~lanes(pstrb)) | (pwdata & lanes(pstrb));
      model_enable = irq_vec_t'(merged);
    end

    // error log: the pop frees its place before the records of its cycle
    if (access && !write && paddr == RegLogData1 && model_log.size() != 0) begin
      if (model_log.size() == LogDepth && log_valid != '0) full_pops_with_push++;
      void'(model_log.pop_front());
      records_read++;
    end
    drops = 0;
    for (int port = 0; port < LogPorts; port++) begin
      if (log_valid[port]) begin
        if (model_log.size() < (log_urgent(log_rec[port].kind) ? LogDepth : LogDepth - LogReserve))
          model_log.push_back(log_rec[port]);
        else drops++;
      end
    end
    records_dropped += drops;

    // events of this cycle count from the next edge
    step[CntHostCe]        = $countones(host_ce);
    step[CntHostUe]        = $countones(host_ue);
    step[CntRepair]        = repair_done;
    step[CntUnrepaired]    = unrepaired;
    step[CntMarchFail]     = march_fail;
    step[CntScrubCe]       = scrub_ce;
    step[CntScrubUe]       = scrub_ue;
    step[CntDemandDrop]    = demand_drop;
    step[CntEventDrop]     = $countones(event_drop) + demand_lost;
    step[CntDeferred]      = deferred;
    step[CntLogDrop]       = drops;
    pending_step           = step;

    raised                 = '0;
    raised[IrqHostUe]      = (host_ue != '0);
    raised[IrqUnrepaired]  = unrepaired;
    raised[IrqDeferred]    = deferred;
    raised[IrqLogOverflow] = (drops != 0);
    raised[IrqScrubUe]     = scrub_ue;
    raised[IrqRepaired]    = repair_done;
    raised[IrqMarchFail]   = march_fail;
    raised[IrqFaultFull]   = (fault_full != '0);
    pending_irq            = raised;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_that(!pready && !pslverr && !irq, "PREADY, PSLVERR or irq_o high in reset");
    end else if (model_live) begin
      model_cycle();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic void events_idle();
    host_ce     = '0;
    host_ue     = '0;
    repair_done = 1'b0;
    unrepaired  = 1'b0;
    march_fail  = 1'b0;
    scrub_ce    = 1'b0;
    scrub_ue    = 1'b0;
    demand_drop = '0;
    demand_lost = '0;
    deferred    = 1'b0;
    event_drop  = '0;
    fault_full  = '0;
    log_valid   = '0;
    log_rec     = '0;
  endfunction

  function automatic log_rec_t random_record();
    return log_rec_t'(rng.next());
  endfunction

  // Records of the kinds that may take the kept places, and of every other
  function automatic log_rec_t urgent_record();
    log_kind_e kinds[4] = '{LogHostUe, LogScrubUe, LogUnrepaired, LogDeferred};
    log_rec_t  record;
    record      = random_record();
    record.kind = kinds[rng.below(4)];
    return record;
  endfunction

  function automatic log_rec_t plain_record();
    log_kind_e kinds[6] = '{LogHostCe, LogScrubCe, LogScrubRecur, LogMarch, LogBoot, LogRepaired};
    log_rec_t  record;
    record      = random_record();
    record.kind = kinds[rng.below(6)];
    return record;
  endfunction

  bit push_urgent;  // push() draws urgent kinds only

  function automatic void random_events(int unsigned percent);
    host_ce     = rng.chance(percent) ? NumBanks'(rng.next()) : '0;
    host_ue     = rng.chance(percent) ? NumBanks'(rng.next()) : '0;
    repair_done = rng.chance(percent);
    unrepaired  = rng.chance(percent);
    march_fail  = rng.chance(percent);
    scrub_ce    = rng.chance(percent);
    scrub_ue    = rng.chance(percent);
    demand_drop = rng.chance(percent) ? lane_count_t'(rng.below(DemandLanes + 1)) : '0;
    demand_lost = rng.chance(percent) ? lane_count_t'(rng.below(DemandLanes + 1 - demand_drop)) : '0;
    deferred    = rng.chance(percent);
    event_drop  = rng.chance(percent) ? NumBanks'(rng.next()) : '0;
    fault_full  = rng.chance(percent) ? NumBanks'(rng.next()) : '0;
  endfunction

  function automatic void random_records(int unsigned percent);
    for (int port = 0; port < LogPorts; port++) begin
      log_valid[port] = rng.chance(percent);
      log_rec[port]   = log_valid[port] ? random_record() : '0;
    end
  endfunction

  task automatic idle(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk_i);
      events_idle();
    end
  endtask

  // One APB transfer, setup and access phase, with no wait states expected
  task automatic apb(bit write, logic [ApbAddrW-1:0] address, word_t data = '0,
                     logic [ApbDataW/8-1:0] strobes = '1, output word_t result);
    @(negedge clk_i);
    events_idle();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? data : word_t'(rng.next());
    pstrb   = write ? strobes : '0;
    @(negedge clk_i);
    penable = 1'b1;
    @(posedge clk_i);
    result = prdata;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [ApbAddrW-1:0] address, word_t data,
                           logic [ApbDataW/8-1:0] strobes = '1);
    word_t unused;
    apb(1'b1, address, data, strobes, unused);
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] address, output word_t data);
    apb(1'b0, address, '0, '0, data);
  endtask

  task automatic expect_register(logic [ApbAddrW-1:0] address, word_t value, string name);
    word_t data;
    apb_read(address, data);
    expect_that(data === value, $sformatf("%s reads 0x%08h, expected 0x%08h", name, data, value));
  endtask

  // Push records on the given ports in one cycle
  task automatic push(logic [LogPorts-1:0] ports, output log_rec_t records[LogPorts]);
    @(negedge clk_i);
    events_idle();
    for (int port = 0; port < LogPorts; port++) begin
      records[port]   = push_urgent ? urgent_record() : random_record();
      log_valid[port] = ports[port];
      log_rec[port]   = records[port];
    end
    @(negedge clk_i);
    events_idle();
  endtask

  // Read one record through DATA0 and DATA1
  task automatic pop_record(output word_t word0, output word_t word1);
    apb_read(RegLogData0, word0);
    apb_read(RegLogData1, word1);
  endtask

  task automatic reset_block();
    @(negedge clk_i);
    rst_ni     = 1'b0;
    model_live = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    events_idle();
    repeat (3) @(negedge clk_i);
    model_reset();
    rst_ni     = 1'b1;
    model_live = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Reset values, lanes of the new controls and unmapped neighbours
  task automatic test_map();
    word_t data;
    logic [ApbAddrW-1:0] unmapped[$];
    expect_register(RegScrubCtrl, 32'h0004_0003, "SCRUB_CTRL");
    expect_register(RegIrqEnable, 32'h0000_0002, "IRQ_ENABLE");
    expect_register(RegIrqStatus, 32'h0, "IRQ_STATUS");
    expect_register(RegLogStatus, 32'h0, "ERRLOG_STATUS");
    for (int lane = 0; lane < 4; lane++) begin
      apb_write(RegScrubCtrl, 32'hFFFF_FFFF, 4'(1 << lane));
      apb_write(RegIrqEnable, 32'hFFFF_FFFF, 4'(1 << lane));
    end
    expect_register(RegScrubCtrl, 32'hFFFF_FF03, "SCRUB_CTRL after ones in every lane");
    expect_register(RegIrqEnable, 32'h0000_01FF, "IRQ_ENABLE after ones in every lane");
    apb_write(RegScrubCtrl, 32'h0, 4'b0010);
    expect_register(RegScrubCtrl, 32'hFFFF_0003, "SCRUB_CTRL after zeros in lane 1");
    apb_write(RegIrqEnable, 32'h0, 4'b0001);
    expect_register(RegIrqEnable, 32'h0000_0100, "IRQ_ENABLE after zeros in lane 0");
    apb_write(RegIrqEnable, 32'h0, 4'b0000);
    expect_register(RegIrqEnable, 32'h0000_0100, "IRQ_ENABLE after a write with no lanes");
    scrub_pass_count = 16'hA5C3;
    expect_register(RegScrubStatus, 32'hA5C3_0000, "SCRUB_STATUS");
    unmapped = '{12'h07C, 12'h080, 12'h049, 12'h066, 12'h06B, 12'h079, 12'h07A, 12'h07B, 12'hFFC};
    foreach (unmapped[index]) begin
      apb_write(unmapped[index], 32'hFFFF_FFFF);
      apb_read(unmapped[index], data);
    end
    for (int address = 0; address <= 12'h07C; address += 4) apb_read(address, data);
  endtask

  // Fill, overflow, one place for two records, push with pop at full, drain
  task automatic test_log();
    word_t    word0;
    word_t    word1;
    log_rec_t records[LogPorts];
    log_rec_t first;

    // urgent kinds, so that the log fills to its last place
    push_urgent = 1'b1;

    // empty log
    expect_register(RegLogData1, 32'h0, "ERRLOG_DATA1 of the empty log");
    expect_register(RegLogStatus, 32'h0, "ERRLOG_STATUS after a read of the empty log");

    // one record on port 1 alone, then both ports
    push(2'b10, records);
    first = records[1];
    push(2'b11, records);
    expect_register(RegLogStatus, 32'd3, "ERRLOG_STATUS after three records");
    pop_record(word0, word1);
    expect_that(word0 == record_word0(first) && word1 == record_word1(first),
                "port 1 record alone is not the head");
    pop_record(word0, word1);
    expect_that(word0 == record_word0(records[0]), "port 0 record does not come first");

    // fill to the top, then two records find it full
    while (model_log.size() < LogDepth) begin
      push(model_log.size() == LogDepth - 1 ? 2'b01 : 2'b11, records);
    end
    expect_register(RegLogStatus, LogDepth, "ERRLOG_STATUS when full");
    push(2'b11, records);
    idle(2);
    expect_register(RegLogDrop, 32'd2, "ERRLOG_DROP_COUNT after two drops");
    expect_register(RegIrqStatus, 32'h18, "IRQ_STATUS after drops on a full log");

    // one place and two records: port 0 enters
    pop_record(word0, word1);
    push(2'b11, records);
    expect_register(RegLogDrop, 32'd3, "ERRLOG_DROP_COUNT after one place for two records");

    // pop and push in one cycle on a full log: the record is taken
    for (int round = 0; round < 3; round++) begin
      apb_read(RegLogData0, word0);
      @(negedge clk_i);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = RegLogData1;
      @(negedge clk_i);
      penable    = 1'b1;
      log_valid  = 2'b01;
      log_rec[0] = urgent_record();
      records[0] = log_rec[0];
      @(negedge clk_i);
      psel    = 1'b0;
      penable = 1'b0;
      events_idle();
    end
    expect_register(RegLogStatus, LogDepth, "ERRLOG_STATUS after pops with pushes at full");
    expect_register(RegLogDrop, 32'd3, "ERRLOG_DROP_COUNT after pops with pushes at full");

    // clear LOG_OVERFLOW, LOG_PENDING stays while records are held
    apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    expect_register(RegIrqStatus, 32'h10, "IRQ_STATUS after a clear with records held");

    // drain with traffic on the ports now and then
    while (model_log.size() != 0) begin
      pop_record(word0, word1);
      if (model_log.size() < LogDepth - 2 && rng.chance(20)) push(2'(rng.next()), records);
    end
    expect_register(RegIrqStatus, 32'h0, "IRQ_STATUS of the empty log");
    expect_register(RegLogData0, 32'h0, "ERRLOG_DATA0 of the drained log");

    // any write clears the drop counter and pops nothing
    push(2'b01, records);
    apb_write(RegLogDrop, 32'h0, 4'b0000);
    apb_write(RegLogData1, 32'hFFFF_FFFF);
    expect_register(RegLogDrop, 32'h0, "ERRLOG_DROP_COUNT after a write");
    expect_register(RegLogStatus, 32'd1, "ERRLOG_STATUS after a write of DATA1");

    // the last places are kept for urgent kinds
    pop_record(word0, word1);
    push_urgent = 1'b0;
    for (int count = 0; count < LogDepth - LogReserve; count++) begin
      @(negedge clk_i);
      log_valid  = 2'b01;
      log_rec[0] = plain_record();
      @(negedge clk_i);
      events_idle();
    end
    expect_register(RegLogStatus, LogDepth - LogReserve, "ERRLOG_STATUS with the kept places free");
    @(negedge clk_i);
    log_valid  = 2'b11;
    log_rec[0] = plain_record();
    log_rec[1] = urgent_record();
    records[1] = log_rec[1];
    @(negedge clk_i);
    events_idle();
    idle(2);
    expect_register(RegLogStatus, LogDepth - LogReserve + 1,
                    "ERRLOG_STATUS after a plain and an urgent record at the kept places");
    expect_register(RegLogDrop, 32'd1, "ERRLOG_DROP_COUNT after a plain record at the kept places");
    while (model_log.size() < LogDepth) begin
      @(negedge clk_i);
      log_valid  = 2'b01;
      log_rec[0] = urgent_record();
      @(negedge clk_i);
      events_idle();
    end
    expect_register(RegLogStatus, LogDepth, "ERRLOG_STATUS filled by urgent records");
    for (int count = 0; count < LogDepth - LogReserve; count++) pop_record(word0, word1);
    pop_record(word0, word1);
    expect_that(word0 == record_word0(records[1]) && word1 == record_word1(records[1]),
                "urgent record at the kept places is not where it entered");
    while (model_log.size() != 0) pop_record(word0, word1);
  endtask

  // Every source, lanes of the clear, set against clear, enable and irq_o
  task automatic test_irq();
    word_t data;

    // each source sets its own bit and raises irq_o only when enabled
    apb_write(RegIrqEnable, 32'h0);
    for (int source = 0; source < NumIrq; source++) begin
      if (source == IrqLogPending || source == IrqLogOverflow) continue;
      @(negedge clk_i);
      unique case (source)
        IrqHostUe:     host_ue[rng.below(NumBanks)] = 1'b1;
        IrqUnrepaired: unrepaired = 1'b1;
        IrqDeferred:   deferred = 1'b1;
        IrqScrubUe:    scrub_ue = 1'b1;
        IrqRepaired:   repair_done = 1'b1;
        IrqMarchFail:  march_fail = 1'b1;
        default:       fault_full[rng.below(NumBanks)] = 1'b1;
      endcase
      idle(4);
      expect_register(RegIrqStatus, 32'(1) << source, $sformatf(
                      "IRQ_STATUS after source %0d", source));
      expect_that(!irq, $sformatf("irq_o high for disabled source %0d", source));
      apb_write(RegIrqEnable, 32'(1) << source);
      idle(2);
      expect_that(irq, $sformatf("irq_o low for enabled source %0d", source));
      apb_write(RegIrqStatus, 32'(1) << source);
      idle(2);
      expect_that(!irq, $sformatf("irq_o high after clearing source %0d", source));
      apb_write(RegIrqEnable, 32'h0);
    end

    // FAULT_FULL sits in lane 1 and ignores a clear in lane 0
    @(negedge clk_i);
    fault_full = '1;
    idle(3);
    apb_write(RegIrqStatus, 32'hFFFF_FFFF, 4'b1101);
    expect_register(RegIrqStatus, 32'h100, "FAULT_FULL after a clear without lane 1");
    apb_write(RegIrqStatus, 32'h0000_0100, 4'b0010);
    expect_register(RegIrqStatus, 32'h0, "FAULT_FULL after a clear in lane 1");

    // an event next to a clearing write leaves the bit set
    for (int offset = 0; offset < 3; offset++) begin
      @(negedge clk_i);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = RegIrqStatus;
      pwdata = 32'hFFFF_FFFF;
      pstrb  = 4'hF;
      if (offset == 0) scrub_ue = 1'b1;
      @(negedge clk_i);
      events_idle();
      penable = 1'b1;
      if (offset == 1) scrub_ue = 1'b1;
      @(negedge clk_i);
      events_idle();
      psel    = 1'b0;
      penable = 1'b0;
      if (offset == 2) scrub_ue = 1'b1;
      idle(3);
      apb_read(RegIrqStatus, data);
      expect_that(data[IrqScrubUe], $sformatf("SCRUB_UE lost to a clear, event offset %0d", offset
                  ));
      apb_write(RegIrqStatus, 32'hFFFF_FFFF);
    end

    // enabling a bit that is already set raises irq_o at once
    @(negedge clk_i);
    march_fail = 1'b1;
    idle(4);
    expect_that(!irq, "irq_o high with MARCH_FAIL disabled");
    apb_write(RegIrqEnable, 32'(1) << IrqMarchFail);
    idle(1);
    expect_that(irq, "irq_o low after enabling a set MARCH_FAIL");

    // LOG_PENDING is a level that a write does not clear
    apb_write(RegIrqEnable, 32'(1) << IrqLogPending);
    begin
      log_rec_t records[LogPorts];
      push(2'b01, records);
    end
    idle(2);
    expect_that(irq, "irq_o low with a record pending");
    apb_write(RegIrqStatus, 32'(1) << IrqLogPending);
    expect_register(RegIrqStatus, 32'h90, "LOG_PENDING after a clearing write");
    apb_read(RegLogData1, data);
    idle(2);
    expect_that(!irq, "irq_o high after the log emptied");
  endtask

  // Counters: sums of the bank pulses, clears with any strobes
  task automatic test_counters();
    for (int round = 0; round < 200; round++) begin
      @(negedge clk_i);
      random_events(30);
      if (rng.chance(10)) begin
        event_drop  = '1;
        demand_lost = lane_count_t'(DemandLanes);
      end
      if (rng.chance(10)) begin
        word_t data;
        counter_e counter = counter_e'(rng.below(NumCounters));
        if (rng.chance(50))
          apb_write(counter_address(counter), word_t'(rng.next()), 4'(rng.next()));
        else apb_read(counter_address(counter), data);
      end
    end
    repeat (20) begin
      @(negedge clk_i);
      random_events(50);
    end
    idle(3);
    for (int counter = 0; counter < NumCounters; counter++) begin
      word_t data;
      apb_read(counter_address(counter_e'(counter)), data);
      expect_that(counter == CntLogDrop || data != 0, $sformatf("counter %0d did not count", counter
                  ));
    end
  endtask

  // Reset with a transfer and events in flight, then an access in cycle 1
  task automatic test_reset();
    word_t data;
    for (int round = 0; round < 4; round++) begin
      log_rec_t records[LogPorts];
      for (int step = 0; step < 40 + rng.below(40); step++) push(2'b11, records);
      apb_write(RegScrubCtrl, 32'h0000_1000);
      apb_write(RegIrqEnable, 32'h1FF);
      @(negedge clk_i);
      random_events(100);
      psel   = 1'b1;
      pwrite = 1'b0;
      paddr  = RegLogData1;
      @(negedge clk_i);
      penable = 1'b1;
      rst_ni = 1'b0;
      model_live = 1'b0;
      repeat (2 + rng.below(3)) @(negedge clk_i);
      psel    = 1'b0;
      penable = 1'b0;
      events_idle();
      @(negedge clk_i);
      model_reset();
      rst_ni     = 1'b1;
      model_live = 1'b1;
      // setup phase in cycle 1
      psel       = 1'b1;
      penable    = 1'b0;
      pwrite     = 1'b0;
      paddr      = RegLogStatus;
      @(negedge clk_i);
      penable = 1'b1;
      @(posedge clk_i);
      expect_that(pready && prdata == 0, "ERRLOG_STATUS in the first access after reset");
      @(negedge clk_i);
      psel    = 1'b0;
      penable = 1'b0;
      expect_register(RegScrubCtrl, 32'h0004_0003, "SCRUB_CTRL after reset");
      expect_register(RegIrqEnable, 32'h0000_0002, "IRQ_ENABLE after reset");
      expect_register(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
      expect_register(RegLogDrop, 32'h0, "ERRLOG_DROP_COUNT after reset");
    end
    apb_read(RegLogData0, data);
  endtask

  // Allocation requests held by diagnosis, a refused write, and release
  task automatic test_alloc();
    word_t first;
    word_t second;
    first  = 32'h0001_0000 | (word_t'(3) << 12) | word_t'(12'h5A5);
    second = (word_t'(6) << 12) | word_t'(12'h0C3);
    alloc_ready = 1'b0;
    apb_write(RegRemapAlloc, first);
    idle();
    expect_that(alloc_valid && alloc.bank == 3 && alloc.row == 12'h5A5 && alloc.multi,
                "first allocation not offered as written");
    expect_register(RegRemapAlloc, 32'h8000_0000, "REMAP_ALLOC with a request waiting");
    apb_write(RegRemapAlloc, second);
    idle(3);
    expect_that(alloc_valid && alloc.bank == 3 && alloc.row == 12'h5A5 && alloc.multi,
                "refused write changed the waiting request");
    alloc_ready = 1'b1;
    idle();
    expect_that(!alloc_valid, "request still offered after it was taken");
    expect_register(RegRemapAlloc, 32'h0, "REMAP_ALLOC after the request was taken");
    apb_write(RegRemapAlloc, second);
    idle();
    expect_that(!alloc_valid, "request offered while taken at once");
    alloc_ready = 1'b0;
    apb_write(RegRemapAlloc, second);
    idle();
    expect_that(alloc_valid && alloc.bank == 6 && alloc.row == 12'h0C3 && !alloc.multi,
                "second allocation not offered as written");
    alloc_ready = 1'b1;
    idle();
  endtask

  // Everything at random against the model
  task automatic test_random();
    for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
      int unsigned choice;
      bit filling;
      filling = (cycle / 2000) % 2 == 0;
      @(negedge clk_i);
      random_events(3);
      random_records(filling ? 20 : 1);
      choice = rng.below(100);
      if (choice < 25) begin
        word_t data;
        logic [ApbAddrW-1:0] address;
        int unsigned pick;
        bit write;
        pick  = rng.below(100);
        write = rng.chance(30);
        if (pick < 35) begin
          address = RegLogData1;
          write   = rng.chance(5);
        end else if (pick < 45) address = RegLogData0;
        else if (pick < 55) address = RegIrqStatus;
        else if (pick < 60) address = RegIrqEnable;
        else if (pick < 65) address = RegScrubCtrl;
        else if (pick < 70) address = RegLogStatus;
        else if (pick < 85) address = counter_address(counter_e'(rng.below(NumCounters)));
        else if (pick < 90) address = 12'(RegScrubCtrl + 4 * rng.below(13));
        else address = 12'(rng.below(1 << ApbAddrW));
        if (fixed_control(address)) write = 1'b0;
        apb(write, address, word_t'(rng.next()), 4'(rng.next()), data);
      end
    end
    idle(4);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(seed);
    // A real falling edge, so that the asynchronous reset acts before the
    // first clock edge whatever the start state
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    model_live = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    alloc_ready = 1'b1;
    pwdata = '0;
    pstrb = '0;
    scrub_pass_count = '0;
    events_idle();
    reset_block();

    unique case (test_name)
      "map":      test_map();
      "log":      test_log();
      "irq":      test_irq();
      "counters": test_counters();
      "reset":    test_reset();
      "random":   test_random();
      "alloc":    test_alloc();
      default:    finish_test($sformatf("unknown test %s", test_name));
    endcase

    idle(2);
    if (reads_checked == 0) finish_test("no read was checked");
    if (test_name == "alloc" && refused_writes == 0) finish_test("no allocation write was refused");
    if (test_name == "log" && full_pops_with_push == 0) finish_test("no pop met a push at full");
    if (test_name == "random" && (records_read == 0 || records_dropped == 0)) begin
      finish_test($sformatf(
                  "random run read %0d and dropped %0d records", records_read, records_dropped));
    end
    finish_test("");
  end

endmodule : tb_hf_regs
