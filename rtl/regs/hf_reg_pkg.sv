// ----------------------------------------------------------------------------
// hf_reg_pkg.sv : register decode and counter types
// ----------------------------------------------------------------------------

package hf_reg_pkg;

  import hf_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned RegCountW  = ApbDataW;
  localparam int unsigned EventSumW  = $clog2(NumBanks + 1);
  localparam int unsigned LogLevelW  = $clog2(LogDepth + 1);
  localparam int unsigned LogDropW   = $clog2(LogPorts + 1);

  typedef logic [ApbDataW-1:0]  reg_word_t;
  typedef logic [RegCountW-1:0] reg_count_t;
  typedef logic [EventSumW-1:0] event_sum_t;
  typedef logic [LogLevelW-1:0] log_level_t;
  typedef logic [LogDropW-1:0]  log_drop_t;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef struct packed {
    logic id;
    logic version;
    logic ecc_ctrl;
    logic status;
    logic ce_count;
    logic ue_count;
    logic init_ctrl;
    logic repair_ctrl;
    logic march_ctrl;
    logic march_status;
    logic remap_index;
    logic remap_entry;
    logic remap_change;
    logic remap_alloc;
    logic repair_count;
    logic unrep_count;
    logic march_fails;
    logic diag_last;
    logic scrub_ctrl;
    logic scrub_status;
    logic scrub_ce;
    logic scrub_ue;
    logic demand_drop;
    logic event_drop;
    logic deferred;
    logic irq_status;
    logic irq_enable;
    logic log_status;
    logic log_drop;
    logic log_data0;
    logic log_data1;
  } reg_hit_t;

  // ==========================================================================
  // Event counters
  // ==========================================================================

  typedef struct packed {
    reg_count_t ce_count;
    reg_count_t ue_count;
    reg_count_t repair_count;
    reg_count_t unrep_count;
    reg_count_t march_fails;
    reg_count_t scrub_ce;
    reg_count_t scrub_ue;
    reg_count_t demand_drop;
    reg_count_t event_drop;
    reg_count_t deferred;
    reg_count_t log_drop;
  } reg_counts_t;

endpackage : hf_reg_pkg
