// ----------------------------------------------------------------------------
// hf_regs.sv : APB4 control and status registers
// ----------------------------------------------------------------------------

module hf_regs
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB4
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // ECC and initialization
    output logic                detect_only_o,
    output logic                init_go_o,
    input  logic                init_done_i,
    input  logic [NumBanks-1:0] host_ce_i,
    input  logic [NumBanks-1:0] host_ue_i,

    // Repair
    output policy_e    policy_o,
    output logic       alloc_valid_o,
    output alloc_req_t alloc_o,
    input  logic       alloc_ready_i,
    input  logic       repair_done_i,
    input  logic       unrepaired_i,

    // March
    output logic        march_enable_o,
    output interval_t   march_interval_o,
    input  logic        boot_done_i,
    input  logic        boot_ran_i,
    input  pass_count_t pass_count_i,
    input  logic        march_fail_i,
    input  march_last_t march_last_i,

    // Remap read-out
    output bank_t         remap_bank_o,
    output spare_t        remap_index_o,
    input  remap_entry_t  remap_entry_i,
    input  ptr_t          remap_rc2f_i,
    input  ptr_t          remap_rc1f_i,
    input  change_count_t remap_changes_i,

    // Scrub
    output logic            scrub_patrol_en_o,
    output logic            scrub_demand_en_o,
    output scrub_interval_t scrub_interval_o,
    input  scrub_pass_t     scrub_pass_count_i,
    input  logic            scrub_ce_i,
    input  logic            scrub_ue_i,
    input  lane_count_t     demand_drop_i,
    input  lane_count_t     demand_lost_i,

    // Diagnosis and bank status
    input logic                deferred_i,
    input logic [NumBanks-1:0] event_drop_i,
    input logic [NumBanks-1:0] fault_full_i,

    // Error log
    input logic     [LogPorts-1:0] log_valid_i,
    input log_rec_t [LogPorts-1:0] log_i,

    output logic irq_o
);

  `include "hf_assert.svh"

  // ==========================================================================
  // Widths and reset values
  // ==========================================================================

  localparam int unsigned CountW = ApbDataW;
  localparam int unsigned EventSumW = $clog2(NumBanks + 1);
  localparam int unsigned LogLevelW = $clog2(LogDepth + 1);
  localparam int unsigned LogDropW = $clog2(LogPorts + 1);
  localparam int unsigned IntervalLsb = 8;

  localparam interval_t IntervalReset = interval_t'(256);
  localparam scrub_interval_t ScrubIntervalReset = scrub_interval_t'(1024);

  typedef logic [ApbDataW-1:0] word_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [EventSumW-1:0] event_sum_t;
  typedef logic [LogLevelW-1:0] log_level_t;
  typedef logic [LogDropW-1:0] log_drop_t;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic transfer;
  logic write_access;
  logic read_access;

  assign transfer     = apb_psel_i && apb_penable_i;
  assign write_access = transfer && apb_pwrite_i;
  assign read_access  = transfer && !apb_pwrite_i;

  logic hit_id;
  logic hit_version;
  logic hit_ecc_ctrl;
  logic hit_status;
  logic hit_ce_count;
  logic hit_ue_count;
  logic hit_init_ctrl;
  logic hit_repair_ctrl;
  logic hit_march_ctrl;
  logic hit_march_status;
  logic hit_remap_index;
  logic hit_remap_entry;
  logic hit_remap_change;
  logic hit_remap_alloc;
  logic hit_repair_count;
  logic hit_unrep_count;
  logic hit_march_fails;
  logic hit_diag_last;
  logic hit_scrub_ctrl;
  logic hit_scrub_status;
  logic hit_scrub_ce;
  logic hit_scrub_ue;
  logic hit_demand_drop;
  logic hit_event_drop;
  logic hit_deferred;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_log_status;
  logic hit_log_drop;
  logic hit_log_data0;
  logic hit_log_data1;
  logic mapped;

  assign hit_id = (apb_paddr_i == RegId);
  assign hit_version = (apb_paddr_i == RegVersion);
  assign hit_ecc_ctrl = (apb_paddr_i == RegEccCtrl);
  assign hit_status = (apb_paddr_i == RegStatus);
  assign hit_ce_count = (apb_paddr_i == RegHostCeCount);
  assign hit_ue_count = (apb_paddr_i == RegHostUeCount);
  assign hit_init_ctrl = (apb_paddr_i == RegInitCtrl);
  assign hit_repair_ctrl = (apb_paddr_i == RegRepairCtrl);
  assign hit_march_ctrl = (apb_paddr_i == RegMarchCtrl);
  assign hit_march_status = (apb_paddr_i == RegMarchStatus);
  assign hit_remap_index = (apb_paddr_i == RegRemapIndex);
  assign hit_remap_entry = (apb_paddr_i == RegRemapEntry);
  assign hit_remap_change = (apb_paddr_i == RegRemapChange);
  assign hit_remap_alloc = (apb_paddr_i == RegRemapAlloc);
  assign hit_repair_count = (apb_paddr_i == RegRepairCount);
  assign hit_unrep_count = (apb_paddr_i == RegUnrepCount);
  assign hit_march_fails = (apb_paddr_i == RegMarchFails);
  assign hit_diag_last = (apb_paddr_i == RegDiagLast);
  assign hit_scrub_ctrl = (apb_paddr_i == RegScrubCtrl);
  assign hit_scrub_status = (apb_paddr_i == RegScrubStatus);
  assign hit_scrub_ce = (apb_paddr_i == RegScrubCe);
  assign hit_scrub_ue = (apb_paddr_i == RegScrubUe);
  assign hit_demand_drop = (apb_paddr_i == RegDemandDrop);
  assign hit_event_drop = (apb_paddr_i == RegEventDrop);
  assign hit_deferred = (apb_paddr_i == RegDeferred);
  assign hit_irq_status = (apb_paddr_i == RegIrqStatus);
  assign hit_irq_enable = (apb_paddr_i == RegIrqEnable);
  assign hit_log_status = (apb_paddr_i == RegLogStatus);
  assign hit_log_drop = (apb_paddr_i == RegLogDrop);
  assign hit_log_data0 = (apb_paddr_i == RegLogData0);
  assign hit_log_data1 = (apb_paddr_i == RegLogData1);

  assign mapped = hit_id || hit_version || hit_ecc_ctrl || hit_status || hit_ce_count ||
                  hit_ue_count || hit_init_ctrl || hit_repair_ctrl || hit_march_ctrl ||
                  hit_march_status || hit_remap_index || hit_remap_entry || hit_remap_change ||
                  hit_remap_alloc || hit_repair_count || hit_unrep_count || hit_march_fails ||
                  hit_diag_last || hit_scrub_ctrl || hit_scrub_status || hit_scrub_ce ||
                  hit_scrub_ue || hit_demand_drop || hit_event_drop || hit_deferred ||
                  hit_irq_status || hit_irq_enable || hit_log_status || hit_log_drop ||
                  hit_log_data0 || hit_log_data1;

  // Byte-lane write data merged onto the current value
  function automatic word_t lane_merge(word_t current, word_t data, logic [ApbDataW/8-1:0] strb);
    word_t merged;
    for (int lane = 0; lane < ApbDataW / 8; lane++) begin
      merged[lane*8+:8] = strb[lane] ? data[lane*8+:8] : current[lane*8+:8];
    end
    return merged;
  endfunction

  // ==========================================================================
  // Control registers
  // ==========================================================================

  logic            detect_only_q;
  logic            init_go_q;
  policy_e         policy_q;
  logic            march_enable_q;
  interval_t       march_interval_q;
  bank_t           remap_bank_q;
  spare_t          remap_index_q;
  logic            scrub_patrol_en_q;
  logic            scrub_demand_en_q;
  scrub_interval_t scrub_interval_q;
  irq_vec_t        irq_enable_q;
  word_t           march_ctrl_word;
  word_t           scrub_ctrl_word;
  word_t           irq_enable_word;
  // Reserved bits of the merged words are dropped
  // verilator lint_off UNUSEDSIGNAL
  word_t           march_ctrl_next;
  word_t           remap_index_word;
  word_t           remap_index_next;
  word_t           scrub_ctrl_next;
  word_t           irq_enable_next;
  // verilator lint_on UNUSEDSIGNAL

  assign march_ctrl_word  = {march_interval_q, 7'd0, march_enable_q};
  assign march_ctrl_next  = lane_merge(march_ctrl_word, apb_pwdata_i, apb_pstrb_i);
  assign remap_index_word = {18'd0, remap_index_q, 5'd0, remap_bank_q};
  assign remap_index_next = lane_merge(remap_index_word, apb_pwdata_i, apb_pstrb_i);
  assign scrub_ctrl_word  = {scrub_interval_q, 6'd0, scrub_demand_en_q, scrub_patrol_en_q};
  assign scrub_ctrl_next  = lane_merge(scrub_ctrl_word, apb_pwdata_i, apb_pstrb_i);
  assign irq_enable_word  = word_t'(irq_enable_q);
  assign irq_enable_next  = lane_merge(irq_enable_word, apb_pwdata_i, apb_pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_only_q     <= 1'b0;
      init_go_q         <= 1'b0;
      policy_q          <= PolicySpareWhileLast;
      march_enable_q    <= 1'b1;
      march_interval_q  <= IntervalReset;
      remap_bank_q      <= '0;
      remap_index_q     <= '0;
      scrub_patrol_en_q <= 1'b1;
      scrub_demand_en_q <= 1'b1;
      scrub_interval_q  <= ScrubIntervalReset;
      irq_enable_q      <= IrqEnableReset;
    end else begin
      if (write_access && hit_ecc_ctrl && apb_pstrb_i[0]) begin
        detect_only_q <= apb_pwdata_i[0];
      end
      if (write_access && hit_init_ctrl && apb_pstrb_i[0]) begin
        init_go_q <= apb_pwdata_i[0];
      end
      if (write_access && hit_repair_ctrl && apb_pstrb_i[0]) begin
        policy_q <= policy_e'(apb_pwdata_i[0]);
      end
      if (write_access && hit_march_ctrl) begin
        march_enable_q   <= march_ctrl_next[0];
        march_interval_q <= march_ctrl_next[IntervalLsb+:MarchIntervalW];
      end
      if (write_access && hit_remap_index) begin
        remap_bank_q  <= remap_index_next[BankW-1:0];
        remap_index_q <= remap_index_next[8+:SpareW];
      end
      if (write_access && hit_scrub_ctrl) begin
        scrub_patrol_en_q <= scrub_ctrl_next[0];
        scrub_demand_en_q <= scrub_ctrl_next[1];
        scrub_interval_q  <= scrub_ctrl_next[IntervalLsb+:ScrubIntervalW];
      end
      if (write_access && hit_irq_enable) begin
        irq_enable_q <= irq_enable_next[NumIrq-1:0];
      end
    end
  end

  assign detect_only_o     = detect_only_q;
  assign init_go_o         = init_go_q;
  assign policy_o          = policy_q;
  assign march_enable_o    = march_enable_q;
  assign march_interval_o  = march_interval_q;
  assign remap_bank_o      = remap_bank_q;
  assign remap_index_o     = remap_index_q;

  assign scrub_patrol_en_o = scrub_patrol_en_q;
  assign scrub_demand_en_o = scrub_demand_en_q;
  assign scrub_interval_o  = scrub_interval_q;

  // ==========================================================================
  // Allocation requests
  // ==========================================================================

  // One request is held until hf_diag takes it. A write that finds the
  // previous request still waiting is refused with PSLVERR.
  logic       alloc_valid_q;
  alloc_req_t alloc_q;
  logic       alloc_refused;
  logic       alloc_write;

  assign alloc_refused = write_access && hit_remap_alloc && alloc_valid_q;
  assign alloc_write   = write_access && hit_remap_alloc && !alloc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_q       <= '0;
    end else begin
      if (alloc_write) begin
        alloc_valid_q <= 1'b1;
        alloc_q <= '{
            bank: apb_pwdata_i[12+:BankW],
            row: apb_pwdata_i[RowW-1:0],
            multi: apb_pwdata_i[16]
        };
      end else if (alloc_ready_i) begin
        alloc_valid_q <= 1'b0;
      end
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_o       = alloc_q;

  // ==========================================================================
  // Event pulses
  // ==========================================================================

  // Bank pulses and their sum are registered ahead of the adder to keep the
  // long top-level wires and the population count out of the counter path.
  // The interrupt status takes the same registered pulses, so a counter and
  // its status bit change in the same cycle.
  event_sum_t ce_sum_q;
  event_sum_t ue_sum_q;
  event_sum_t event_drop_sum_q;
  logic       repair_done_q;
  logic       unrepaired_q;
  logic       march_fail_q;
  logic       scrub_ce_q;
  logic       scrub_ue_q;
  event_sum_t demand_drop_sum_q;
  logic       deferred_q;
  logic       fault_full_q;
  log_drop_t  log_drop_q;
  log_drop_t  log_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_sum_q         <= '0;
      ue_sum_q         <= '0;
      event_drop_sum_q <= '0;
      repair_done_q    <= 1'b0;
      unrepaired_q     <= 1'b0;
      march_fail_q     <= 1'b0;
      scrub_ce_q       <= 1'b0;
      scrub_ue_q       <= 1'b0;
      demand_drop_sum_q <= '0;
      deferred_q       <= 1'b0;
      fault_full_q     <= 1'b0;
      log_drop_q       <= '0;
    end else begin
      ce_sum_q         <= event_sum_t'($countones(host_ce_i));
      ue_sum_q         <= event_sum_t'($countones(host_ue_i));
      event_drop_sum_q <= event_sum_t'($countones(event_drop_i)) + event_sum_t'(demand_lost_i);
      repair_done_q    <= repair_done_i;
      unrepaired_q     <= unrepaired_i;
      march_fail_q     <= march_fail_i;
      scrub_ce_q       <= scrub_ce_i;
      scrub_ue_q       <= scrub_ue_i;
      demand_drop_sum_q <= event_sum_t'(demand_drop_i);
      deferred_q       <= deferred_i;
      fault_full_q     <= |fault_full_i;
      log_drop_q       <= log_drop;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  count_t ce_count;
  count_t ue_count;
  count_t repair_count;
  count_t unrep_count;
  count_t march_fails;
  count_t scrub_ce_count;
  count_t scrub_ue_count;
  count_t demand_drop_count;
  count_t event_drop_count;
  count_t deferred_count;
  count_t log_drop_count;

  hf_reg_counter #(
      .Width(CountW),
      .StepW(EventSumW)
  ) u_ce_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (ce_sum_q),
      .clear_i(write_access && hit_ce_count),
      .count_o(ce_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(EventSumW)
  ) u_ue_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (ue_sum_q),
      .clear_i(write_access && hit_ue_count),
      .count_o(ue_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_repair_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (repair_done_q),
      .clear_i(write_access && hit_repair_count),
      .count_o(repair_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_unrep_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (unrepaired_q),
      .clear_i(write_access && hit_unrep_count),
      .count_o(unrep_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_march_fails (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (march_fail_q),
      .clear_i(write_access && hit_march_fails),
      .count_o(march_fails)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_scrub_ce_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (scrub_ce_q),
      .clear_i(write_access && hit_scrub_ce),
      .count_o(scrub_ce_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_scrub_ue_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (scrub_ue_q),
      .clear_i(write_access && hit_scrub_ue),
      .count_o(scrub_ue_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(EventSumW)
  ) u_demand_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (demand_drop_sum_q),
      .clear_i(write_access && hit_demand_drop),
      .count_o(demand_drop_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(EventSumW)
  ) u_event_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (event_drop_sum_q),
      .clear_i(write_access && hit_event_drop),
      .count_o(event_drop_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(1)
  ) u_deferred_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (deferred_q),
      .clear_i(write_access && hit_deferred),
      .count_o(deferred_count)
  );

  hf_reg_counter #(
      .Width(CountW),
      .StepW(LogDropW)
  ) u_log_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (log_drop_q),
      .clear_i(write_access && hit_log_drop),
      .count_o(log_drop_count)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================

  log_rec_t   log_head;
  log_level_t log_level;
  logic       log_pop;
  word_t      log_data0;
  word_t      log_data1;

  // The read of ERRLOG_DATA1 removes the record in its own access phase
  assign log_pop = read_access && hit_log_data1;

  hf_reg_log #(
      .Depth(LogDepth),
      .Ports(LogPorts)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (log_valid_i),
      .rec_i  (log_i),
      .pop_i  (log_pop),
      .head_o (log_head),
      .level_o(log_level),
      .drop_o (log_drop)
  );

  always_comb begin
    log_data0               = '0;
    log_data0[3:0]          = log_head.kind;
    log_data0[4+:BankW]     = log_head.bank;
    log_data0[7]            = log_head.spare;
    log_data0[8+:RowW]      = log_head.row;
    log_data0[20+:BitPosW]  = log_head.bitpos;
    log_data1               = '0;
    log_data1[CheckW-1:0]   = log_head.syndrome;
    log_data1[8+:LogCountW] = log_head.count;
    log_data1[16+:SpareW]   = log_head.entry;
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  irq_vec_t irq_event;
  irq_vec_t irq_status;
  irq_vec_t irq_enable;
  // verilator lint_off UNUSEDSIGNAL
  word_t    irq_clear_word;
  // verilator lint_on UNUSEDSIGNAL
  irq_vec_t irq_clear;
  logic     irq_q;

  always_comb begin
    irq_event                 = '0;
    irq_event[IrqHostUe]      = (ue_sum_q != '0);
    irq_event[IrqUnrepaired]  = unrepaired_q;
    irq_event[IrqDeferred]    = deferred_q;
    irq_event[IrqLogOverflow] = (log_drop_q != '0);
    irq_event[IrqScrubUe]     = scrub_ue_q;
    irq_event[IrqRepaired]    = repair_done_q;
    irq_event[IrqMarchFail]   = march_fail_q;
    irq_event[IrqFaultFull]   = fault_full_q;
  end

  // Ones written in enabled byte lanes clear their status bits
  assign irq_clear_word = lane_merge('0, apb_pwdata_i, apb_pstrb_i);
  assign irq_clear = (write_access && hit_irq_status) ? irq_clear_word[NumIrq-1:0] : '0;

  hf_reg_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (irq_event),
      .clear_i      (irq_clear),
      .log_pending_i(log_level != '0),
      .status_o     (irq_status)
  );

  assign irq_enable = irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read data and response
  // ==========================================================================

  word_t read_word;

  always_comb begin
    read_word = '0;
    unique case (1'b1)
      hit_id:           read_word = IdValue;
      hit_version:      read_word = VersionValue;
      hit_ecc_ctrl:     read_word = word_t'(detect_only_q);
      hit_status:       read_word = word_t'(init_done_i);
      hit_ce_count:     read_word = ce_count;
      hit_ue_count:     read_word = ue_count;
      hit_init_ctrl:    read_word = word_t'(init_go_q);
      hit_repair_ctrl:  read_word = word_t'(policy_q);
      hit_march_ctrl:   read_word = march_ctrl_word;
      hit_march_status: read_word = {pass_count_i, 14'd0, boot_ran_i, boot_done_i};
      hit_remap_index:  read_word = remap_index_word;
      hit_remap_entry:  read_word = {remap_rc1f_i, remap_rc2f_i, remap_entry_i};
      hit_remap_change: read_word = word_t'(remap_changes_i);
      hit_remap_alloc:  read_word = {alloc_valid_q, 31'd0};
      hit_repair_count: read_word = repair_count;
      hit_unrep_count:  read_word = unrep_count;
      hit_march_fails:  read_word = march_fails;
      hit_diag_last: begin
        read_word                 = '0;
        read_word[BankW-1:0]      = march_last_i.bank;
        read_word[4+:RowW]        = march_last_i.row;
        read_word[16+:FailCountW] = march_last_i.count;
        read_word[24+:2]          = march_last_i.cls;
      end
      hit_scrub_ctrl:   read_word = scrub_ctrl_word;
      hit_scrub_status: read_word = {scrub_pass_count_i, 16'd0};
      hit_scrub_ce:     read_word = scrub_ce_count;
      hit_scrub_ue:     read_word = scrub_ue_count;
      hit_demand_drop:  read_word = demand_drop_count;
      hit_event_drop:   read_word = event_drop_count;
      hit_deferred:     read_word = deferred_count;
      hit_irq_status:   read_word = word_t'(irq_status);
      hit_irq_enable:   read_word = irq_enable_word;
      hit_log_status:   read_word = word_t'(log_level);
      hit_log_drop:     read_word = log_drop_count;
      hit_log_data0:    read_word = log_data0;
      hit_log_data1:    read_word = log_data1;
      default:          read_word = '0;
    endcase
  end

  // Reset gates the response combinationally, so nothing is acknowledged
  // while rst_ni is low and an access held across reset completes in the
  // first cycle after release.
  assign apb_pready_o  = transfer && rst_ni;
  assign apb_pslverr_o = transfer && rst_ni && (!mapped || alloc_refused);
  assign apb_prdata_o  = (read_access && rst_ni && mapped) ? read_word : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  logic past_live;
  logic setup_phase;
  logic access_phase;
  logic write_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_live <= 1'b0;
    end else begin
      past_live <= 1'b1;
    end
  end

  // Protocol is checked from the second cycle after reset, because an access
  // held across reset has its setup phase inside reset.
  assign setup_phase  = apb_psel_i && !apb_penable_i;
  assign access_phase = transfer && past_live;
  assign write_phase  = access_phase && apb_pwrite_i;
`endif
`endif

  // Protocol
  `HF_ASSERT(EnableNeedsSelect, apb_penable_i |-> apb_psel_i)
  `HF_ASSERT(AccessFollowsSetup, access_phase |-> $past(setup_phase))
  `HF_ASSERT(AccessAddressStable, access_phase |-> $stable({apb_paddr_i, apb_pwrite_i}))
  `HF_ASSERT(AccessWriteStable, write_phase |-> $stable({apb_pwdata_i, apb_pstrb_i}))
  `HF_ASSERT_KNOWN(SelectKnown, apb_psel_i)
  `HF_ASSERT(ControlKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, apb_paddr_i}))

  // Response
  `HF_ASSERT(ErrorWithReady, apb_pslverr_o |-> apb_pready_o)
  `HF_ASSERT(ErrorDataZero, apb_pslverr_o |-> (apb_prdata_o == '0))
  `HF_ASSERT_KNOWN(ResponseKnown, {apb_pready_o, apb_pslverr_o, irq_o})

  // Allocation handshake
  `HF_ASSERT(AllocHeld, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(alloc_o))
  `HF_COVER(AllocRefused, alloc_refused)

  // Interrupt and error log
  `HF_ASSERT(IrqFromEnabledStatus, irq_o |-> $past((irq_status & irq_enable) != '0))
  `HF_ASSERT(IrqRaisedByEnabledStatus, ((irq_status & irq_enable) != '0) |=> irq_o)
  `HF_COVER(IrqClearWithEvent, (irq_clear & irq_event) != '0)
  `HF_COVER(LogReadEmpty, log_pop && (log_level == '0))
  `HF_COVER(LogPopWithPush, log_pop && (log_level != '0) && (log_valid_i != '0))

endmodule : hf_regs
