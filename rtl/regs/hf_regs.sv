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

    output logic irq_o
);

  `include "hf_assert.svh"

  // ==========================================================================
  // Widths and reset values
  // ==========================================================================

  localparam int unsigned CountW = ApbDataW;
  localparam int unsigned EventSumW = $clog2(NumBanks + 1);
  localparam int unsigned IntervalLsb = 8;

  localparam interval_t IntervalReset = interval_t'(256);

  typedef logic [ApbDataW-1:0] word_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [EventSumW-1:0] event_sum_t;
  typedef logic [NumIrq-1:0] irq_t;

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

  assign mapped = hit_id || hit_version || hit_ecc_ctrl || hit_status || hit_ce_count ||
                  hit_ue_count || hit_init_ctrl || hit_repair_ctrl || hit_march_ctrl ||
                  hit_march_status || hit_remap_index || hit_remap_entry || hit_remap_change ||
                  hit_remap_alloc || hit_repair_count || hit_unrep_count || hit_march_fails ||
                  hit_diag_last;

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

  logic      detect_only_q;
  logic      init_go_q;
  policy_e   policy_q;
  logic      march_enable_q;
  interval_t march_interval_q;
  bank_t     remap_bank_q;
  spare_t    remap_index_q;
  word_t     march_ctrl_word;
  // Reserved bits of the merged words are dropped
  // verilator lint_off UNUSEDSIGNAL
  word_t     march_ctrl_next;
  word_t     remap_index_word;
  word_t     remap_index_next;
  // verilator lint_on UNUSEDSIGNAL

  assign march_ctrl_word  = {march_interval_q, 7'd0, march_enable_q};
  assign march_ctrl_next  = lane_merge(march_ctrl_word, apb_pwdata_i, apb_pstrb_i);
  assign remap_index_word = {18'd0, remap_index_q, 5'd0, remap_bank_q};
  assign remap_index_next = lane_merge(remap_index_word, apb_pwdata_i, apb_pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_only_q    <= 1'b0;
      init_go_q        <= 1'b0;
      policy_q         <= PolicySpareWhileLast;
      march_enable_q   <= 1'b1;
      march_interval_q <= IntervalReset;
      remap_bank_q     <= '0;
      remap_index_q    <= '0;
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
    end
  end

  assign detect_only_o    = detect_only_q;
  assign init_go_o        = init_go_q;
  assign policy_o         = policy_q;
  assign march_enable_o   = march_enable_q;
  assign march_interval_o = march_interval_q;
  assign remap_bank_o     = remap_bank_q;
  assign remap_index_o    = remap_index_q;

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
      alloc_valid_q <= 1'b0;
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
  // Counters
  // ==========================================================================

  // Bank pulses and their sum are registered ahead of the adder to keep the
  // long top-level wires and the population count out of the counter path.
  event_sum_t ce_sum_q;
  event_sum_t ue_sum_q;
  logic       repair_done_q;
  logic       unrepaired_q;
  logic       march_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_sum_q      <= '0;
      ue_sum_q      <= '0;
      repair_done_q <= 1'b0;
      unrepaired_q  <= 1'b0;
      march_fail_q  <= 1'b0;
    end else begin
      ce_sum_q      <= event_sum_t'($countones(host_ce_i));
      ue_sum_q      <= event_sum_t'($countones(host_ue_i));
      repair_done_q <= repair_done_i;
      unrepaired_q  <= unrepaired_i;
      march_fail_q  <= march_fail_i;
    end
  end

  count_t ce_count;
  count_t ue_count;
  count_t repair_count;
  count_t unrep_count;
  count_t march_fails;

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

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  // The interrupt sources join with the error log, so status and enable are
  // constant zero in this build
  irq_t irq_status;
  irq_t irq_enable;
  logic irq_q;

  assign irq_status = '0;
  assign irq_enable = '0;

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

endmodule : hf_regs
