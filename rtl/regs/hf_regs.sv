// ----------------------------------------------------------------------------
// hf_regs.sv : APB4 control and status registers
// ----------------------------------------------------------------------------

module hf_regs
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
  import hf_reg_pkg::*;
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
    output logic                           scrub_patrol_en_o,
    output logic                           scrub_demand_en_o,
    output scrub_interval_t                scrub_interval_o,
    input  scrub_pass_t                    scrub_pass_count_i,
    input  logic                           scrub_ce_i,
    input  logic                           scrub_ue_i,
    input  lane_count_t                    demand_drop_i,
    input  lane_count_t                    demand_lost_i,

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
  // Reset values
  // ==========================================================================

  localparam int unsigned IntervalLsb = 8;

  localparam interval_t IntervalReset = interval_t'(256);
  localparam scrub_interval_t ScrubIntervalReset = scrub_interval_t'(1024);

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

  reg_hit_t hit;
  reg_hit_t write_hit;

  assign hit = '{
          id: hit_id,
          version: hit_version,
          ecc_ctrl: hit_ecc_ctrl,
          status: hit_status,
          ce_count: hit_ce_count,
          ue_count: hit_ue_count,
          init_ctrl: hit_init_ctrl,
          repair_ctrl: hit_repair_ctrl,
          march_ctrl: hit_march_ctrl,
          march_status: hit_march_status,
          remap_index: hit_remap_index,
          remap_entry: hit_remap_entry,
          remap_change: hit_remap_change,
          remap_alloc: hit_remap_alloc,
          repair_count: hit_repair_count,
          unrep_count: hit_unrep_count,
          march_fails: hit_march_fails,
          diag_last: hit_diag_last,
          scrub_ctrl: hit_scrub_ctrl,
          scrub_status: hit_scrub_status,
          scrub_ce: hit_scrub_ce,
          scrub_ue: hit_scrub_ue,
          demand_drop: hit_demand_drop,
          event_drop: hit_event_drop,
          deferred: hit_deferred,
          irq_status: hit_irq_status,
          irq_enable: hit_irq_enable,
          log_status: hit_log_status,
          log_drop: hit_log_drop,
          log_data0: hit_log_data0,
          log_data1: hit_log_data1
      };

  assign mapped = (hit != '0);
  assign write_hit = write_access ? hit : '0;

  // Byte-lane write data merged onto the current value
  function automatic reg_word_t lane_merge(reg_word_t current, reg_word_t data,
                                           logic [ApbDataW/8-1:0] strb);
    reg_word_t merged;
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
  reg_word_t       march_ctrl_word;
  reg_word_t       scrub_ctrl_word;
  reg_word_t       irq_enable_word;
  // Reserved bits of the merged words are dropped
  // verilator lint_off UNUSEDSIGNAL
  reg_word_t       march_ctrl_next;
  reg_word_t       remap_index_word;
  reg_word_t       remap_index_next;
  reg_word_t       scrub_ctrl_next;
  reg_word_t       irq_enable_next;
  // verilator lint_on UNUSEDSIGNAL

  assign march_ctrl_word  = {march_interval_q, 7'd0, march_enable_q};
  assign march_ctrl_next  = lane_merge(march_ctrl_word, apb_pwdata_i, apb_pstrb_i);
  assign remap_index_word = {18'd0, remap_index_q, 5'd0, remap_bank_q};
  assign remap_index_next = lane_merge(remap_index_word, apb_pwdata_i, apb_pstrb_i);
  assign scrub_ctrl_word  = {scrub_interval_q, 6'd0, scrub_demand_en_q, scrub_patrol_en_q};
  assign scrub_ctrl_next  = lane_merge(scrub_ctrl_word, apb_pwdata_i, apb_pstrb_i);
  assign irq_enable_word  = reg_word_t'(irq_enable_q);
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
  // Event pulses and counters
  // ==========================================================================

  reg_counts_t counts;
  log_drop_t   log_drop;
  irq_vec_t    irq_event;

  hf_reg_counters u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .host_ce_i    (host_ce_i),
      .host_ue_i    (host_ue_i),
      .repair_done_i(repair_done_i),
      .unrepaired_i (unrepaired_i),
      .march_fail_i (march_fail_i),
      .scrub_ce_i   (scrub_ce_i),
      .scrub_ue_i   (scrub_ue_i),
      .demand_drop_i(demand_drop_i),
      .demand_lost_i(demand_lost_i),
      .deferred_i   (deferred_i),
      .event_drop_i (event_drop_i),
      .fault_full_i (fault_full_i),
      .log_drop_i   (log_drop),
      .clear_i      (write_hit),
      .counts_o     (counts),
      .irq_event_o  (irq_event)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================

  log_rec_t   log_head;
  log_level_t log_level;
  logic       log_pop;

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

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  irq_vec_t  irq_status;
  irq_vec_t  irq_enable;
  // verilator lint_off UNUSEDSIGNAL
  reg_word_t irq_clear_word;
  // verilator lint_on UNUSEDSIGNAL
  irq_vec_t  irq_clear;
  logic      irq_q;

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

  reg_word_t read_word;

  hf_reg_rdata u_rdata (
      .hit_i             (hit),
      .detect_only_i     (detect_only_q),
      .init_go_i         (init_go_q),
      .policy_i          (policy_q),
      .march_ctrl_i      (march_ctrl_word),
      .remap_index_i     (remap_index_word),
      .scrub_ctrl_i      (scrub_ctrl_word),
      .irq_enable_i      (irq_enable_word),
      .alloc_valid_i     (alloc_valid_q),
      .init_done_i       (init_done_i),
      .boot_done_i       (boot_done_i),
      .boot_ran_i        (boot_ran_i),
      .pass_count_i      (pass_count_i),
      .march_last_i      (march_last_i),
      .remap_entry_i     (remap_entry_i),
      .remap_rc2f_i      (remap_rc2f_i),
      .remap_rc1f_i      (remap_rc1f_i),
      .remap_changes_i   (remap_changes_i),
      .scrub_pass_count_i(scrub_pass_count_i),
      .counts_i          (counts),
      .irq_status_i      (irq_status),
      .log_level_i       (log_level),
      .log_head_i        (log_head),
      .read_word_o       (read_word)
  );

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
