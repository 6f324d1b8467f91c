// ----------------------------------------------------------------------------
// hf_regs.sv : APB4 control and status registers
// ----------------------------------------------------------------------------

module hf_regs
  import hf_pkg::*;
(
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // Every field of this map lies in byte lane 0
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    output logic                  detect_only_o,
    output logic                  init_go_o,
    input  logic                  init_done_i,
    input  logic [  NumBanks-1:0] host_ce_i,
    input  logic [  NumBanks-1:0] host_ue_i,
    output logic                  irq_o
);

  `include "hf_assert.svh"

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned CountW = ApbDataW;
  localparam int unsigned EventSumW = $clog2(NumBanks + 1);
  localparam int unsigned NumIrq = 1;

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
  logic mapped;

  assign hit_id = (apb_paddr_i == RegId);
  assign hit_version = (apb_paddr_i == RegVersion);
  assign hit_ecc_ctrl = (apb_paddr_i == RegEccCtrl);
  assign hit_status = (apb_paddr_i == RegStatus);
  assign hit_ce_count = (apb_paddr_i == RegHostCeCount);
  assign hit_ue_count = (apb_paddr_i == RegHostUeCount);
  assign hit_init_ctrl = (apb_paddr_i == RegInitCtrl);

  assign mapped = hit_id || hit_version || hit_ecc_ctrl || hit_status ||
                  hit_ce_count || hit_ue_count || hit_init_ctrl;

  // ==========================================================================
  // Control registers
  // ==========================================================================

  logic detect_only_q;
  logic init_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_only_q <= 1'b0;
      init_go_q     <= 1'b0;
    end else begin
      if (write_access && hit_ecc_ctrl && apb_pstrb_i[0]) begin
        detect_only_q <= apb_pwdata_i[0];
      end
      if (write_access && hit_init_ctrl && apb_pstrb_i[0]) begin
        init_go_q <= apb_pwdata_i[0];
      end
    end
  end

  assign detect_only_o = detect_only_q;
  assign init_go_o     = init_go_q;

  // ==========================================================================
  // Error counters
  // ==========================================================================

  // Bank pulses and their sum are registered ahead of the adder to keep the
  // long top-level wires and the population count out of the counter path.
  event_sum_t ce_sum_q;
  event_sum_t ue_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_sum_q <= '0;
      ue_sum_q <= '0;
    end else begin
      ce_sum_q <= event_sum_t'($countones(host_ce_i));
      ue_sum_q <= event_sum_t'($countones(host_ue_i));
    end
  end

  // A clearing write restarts the count from the events of its own cycle
  count_t ce_count_d;
  count_t ce_count_q;
  count_t ue_count_d;
  count_t ue_count_q;

  always_comb begin
    logic [CountW:0] ce_next;
    logic [CountW:0] ue_next;

    ce_next = {1'b0, ce_count_q} + (CountW + 1)'(ce_sum_q);
    ue_next = {1'b0, ue_count_q} + (CountW + 1)'(ue_sum_q);

    ce_count_d = ce_next[CountW] ? '1 : ce_next[CountW-1:0];
    ue_count_d = ue_next[CountW] ? '1 : ue_next[CountW-1:0];

    if (write_access && hit_ce_count) begin
      ce_count_d = count_t'(ce_sum_q);
    end
    if (write_access && hit_ue_count) begin
      ue_count_d = count_t'(ue_sum_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_count_q <= '0;
      ue_count_q <= '0;
    end else begin
      ce_count_q <= ce_count_d;
      ue_count_q <= ue_count_d;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  // No interrupt source exists yet, so status and enable are constant zero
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
      hit_id:        read_word = IdValue;
      hit_version:   read_word = VersionValue;
      hit_ecc_ctrl:  read_word = word_t'(detect_only_q);
      hit_status:    read_word = word_t'(init_done_i);
      hit_ce_count:  read_word = ce_count_q;
      hit_ue_count:  read_word = ue_count_q;
      hit_init_ctrl: read_word = word_t'(init_go_q);
      default:       read_word = '0;
    endcase
  end

  // Reset gates the response combinationally, so nothing is acknowledged
  // while rst_ni is low and an access held across reset completes in the
  // first cycle after release.
  assign apb_pready_o  = transfer && rst_ni;
  assign apb_pslverr_o = transfer && rst_ni && !mapped;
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

  // Counters hold at full scale
  `HF_ASSERT(CeCountSaturates, (&ce_count_q && !(write_access && hit_ce_count)) |=> &ce_count_q)
  `HF_ASSERT(UeCountSaturates, (&ue_count_q && !(write_access && hit_ue_count)) |=> &ue_count_q)
  `HF_COVER(ClearWithEvent, write_access && hit_ce_count && (ce_sum_q != '0))

endmodule : hf_regs
