// ----------------------------------------------------------------------------
// hf_reg_rdata.sv : register read-data multiplexer
// ----------------------------------------------------------------------------

module hf_reg_rdata
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
  import hf_reg_pkg::*;
(
    input reg_hit_t hit_i,

    // Controls
    input logic      detect_only_i,
    input logic      init_go_i,
    input policy_e   policy_i,
    input reg_word_t march_ctrl_i,
    input reg_word_t remap_index_i,
    input reg_word_t scrub_ctrl_i,
    input reg_word_t irq_enable_i,
    input logic      alloc_valid_i,

    // Status
    input logic          init_done_i,
    input logic          boot_done_i,
    input logic          boot_ran_i,
    input pass_count_t   pass_count_i,
    input march_last_t   march_last_i,
    input remap_entry_t  remap_entry_i,
    input ptr_t          remap_rc2f_i,
    input ptr_t          remap_rc1f_i,
    input change_count_t remap_changes_i,
    input scrub_pass_t   scrub_pass_count_i,
    input reg_counts_t   counts_i,
    input irq_vec_t      irq_status_i,
    input log_level_t    log_level_i,
    input log_rec_t      log_head_i,

    output reg_word_t read_word_o
);

  // ==========================================================================
  // Error-log record
  // ==========================================================================

  reg_word_t log_data0;
  reg_word_t log_data1;

  always_comb begin
    log_data0               = '0;
    log_data0[3:0]          = log_head_i.kind;
    log_data0[4+:BankW]     = log_head_i.bank;
    log_data0[7]            = log_head_i.spare;
    log_data0[8+:RowW]      = log_head_i.row;
    log_data0[20+:BitPosW]  = log_head_i.bitpos;
    log_data1               = '0;
    log_data1[CheckW-1:0]   = log_head_i.syndrome;
    log_data1[8+:LogCountW] = log_head_i.count;
    log_data1[16+:SpareW]   = log_head_i.entry;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  reg_word_t read_word;

  always_comb begin
    read_word = '0;
    unique case (1'b1)
      hit_i.id:           read_word = IdValue;
      hit_i.version:      read_word = VersionValue;
      hit_i.ecc_ctrl:     read_word = reg_word_t'(detect_only_i);
      hit_i.status:       read_word = reg_word_t'(init_done_i);
      hit_i.ce_count:     read_word = counts_i.ce_count;
      hit_i.ue_count:     read_word = counts_i.ue_count;
      hit_i.init_ctrl:    read_word = reg_word_t'(init_go_i);
      hit_i.repair_ctrl:  read_word = reg_word_t'(policy_i);
      hit_i.march_ctrl:   read_word = march_ctrl_i;
      hit_i.march_status: read_word = {pass_count_i, 14'd0, boot_ran_i, boot_done_i};
      hit_i.remap_index:  read_word = remap_index_i;
      hit_i.remap_entry:  read_word = {remap_rc1f_i, remap_rc2f_i, remap_entry_i};
      hit_i.remap_change: read_word = reg_word_t'(remap_changes_i);
      hit_i.remap_alloc:  read_word = {alloc_valid_i, 31'd0};
      hit_i.repair_count: read_word = counts_i.repair_count;
      hit_i.unrep_count:  read_word = counts_i.unrep_count;
      hit_i.march_fails:  read_word = counts_i.march_fails;
      hit_i.diag_last: begin
        read_word                 = '0;
        read_word[BankW-1:0]      = march_last_i.bank;
        read_word[4+:RowW]        = march_last_i.row;
        read_word[16+:FailCountW] = march_last_i.count;
        read_word[24+:2]          = march_last_i.cls;
      end
      hit_i.scrub_ctrl:   read_word = scrub_ctrl_i;
      hit_i.scrub_status: read_word = {scrub_pass_count_i, 16'd0};
      hit_i.scrub_ce:     read_word = counts_i.scrub_ce;
      hit_i.scrub_ue:     read_word = counts_i.scrub_ue;
      hit_i.demand_drop:  read_word = counts_i.demand_drop;
      hit_i.event_drop:   read_word = counts_i.event_drop;
      hit_i.deferred:     read_word = counts_i.deferred;
      hit_i.irq_status:   read_word = reg_word_t'(irq_status_i);
      hit_i.irq_enable:   read_word = irq_enable_i;
      hit_i.log_status:   read_word = reg_word_t'(log_level_i);
      hit_i.log_drop:     read_word = counts_i.log_drop;
      hit_i.log_data0:    read_word = log_data0;
      hit_i.log_data1:    read_word = log_data1;
      default:            read_word = '0;
    endcase
  end

  assign read_word_o = read_word;

endmodule : hf_reg_rdata
