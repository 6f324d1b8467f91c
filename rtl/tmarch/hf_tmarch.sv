// ----------------------------------------------------------------------------
// hf_tmarch.sv : test scheduler and initialization sweep
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_tmarch
  import hf_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // Straps, sampled in the first cycle after reset
  input  logic                    boot_march_en_i,
  input  logic                    init_hold_i,
  input  logic                    init_go_i,

  // MntInit port of every bank
  output logic     [NumBanks-1:0] mnt_valid_o,
  output mnt_req_t                mnt_req_o,
  input  logic     [NumBanks-1:0] mnt_ready_i,
  input  logic     [NumBanks-1:0] mnt_rsp_valid_i,
  input  mnt_rsp_t [NumBanks-1:0] mnt_rsp_i,

  output logic                    init_done_o
);

  // ==========================================================================
  // Phase control
  // ==========================================================================

  typedef enum logic [1:0] {
    PhaseStrap = 2'd0,
    PhaseHold  = 2'd1,
    PhaseSweep = 2'd2,
    PhaseDone  = 2'd3
  } phase_e;

  phase_e               phase_d, phase_q;
  row_t                 row_d, row_q;
  logic  [NumBanks-1:0] pending_d, pending_q;
  logic  [NumBanks-1:0] pending_left;
  logic                 row_complete;
  logic                 last_row;
  logic                 boot_march_q;

  assign pending_left = pending_q & ~mnt_ready_i;
  assign row_complete = (phase_q == PhaseSweep) && (pending_left == '0);
  assign last_row     = (row_q == row_t'(HomeRows - 1));

  always_comb begin
    phase_d   = phase_q;
    row_d     = row_q;
    pending_d = pending_q;

    unique case (phase_q)
      PhaseStrap: begin
        phase_d   = init_hold_i ? PhaseHold : PhaseSweep;
        pending_d = '1;
      end

      PhaseHold: begin
        if (init_go_i) begin
          phase_d = PhaseSweep;
        end
      end

      PhaseSweep: begin
        pending_d = pending_left;
        if (row_complete) begin
          if (last_row) begin
            phase_d   = PhaseDone;
            pending_d = '0;
          end else begin
            row_d     = row_q + row_t'(1);
            pending_d = '1;
          end
        end
      end

      PhaseDone: begin
        pending_d = '0;
      end

      default: begin
        phase_d = PhaseDone;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PhaseStrap;
      row_q     <= '0;
      pending_q <= '0;
    end else begin
      phase_q   <= phase_d;
      row_q     <= row_d;
      pending_q <= pending_d;
    end
  end

  // Boot March strap, held for the boot sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_march_q <= 1'b0;
    end else if (phase_q == PhaseStrap) begin
      boot_march_q <= boot_march_en_i;
    end
  end

  // ==========================================================================
  // Sweep requests
  // ==========================================================================

  // Zero data with zero check bits is a valid codeword, so the sweep writes
  // the raw zero word without going through the encoder.
  always_comb begin
    mnt_req_o       = '0;
    mnt_req_o.write = 1'b1;
    mnt_req_o.phys  = 1'b0;
    mnt_req_o.row   = phys_row_t'(row_q);
    mnt_req_o.wdata = '0;
  end

  assign mnt_valid_o = (phase_q == PhaseSweep) ? pending_q : '0;
  assign init_done_o = (phase_q == PhaseDone);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ReadyOnlyWhenOffered, (mnt_ready_i & ~mnt_valid_o) == '0)
  `HF_ASSERT(DoneIsFinal, init_done_o |=> init_done_o)
  `HF_ASSERT(SweepWritesOnly, (mnt_valid_o != '0) |-> mnt_req_o.write && !mnt_req_o.phys)

  for (genvar b = 0; b < NumBanks; b++) begin : g_rsp_check
    `HF_ASSERT(InitWriteNeverDropped,
               mnt_rsp_valid_i[b] && (mnt_rsp_i[b].src == MntInit) |-> !mnt_rsp_i[b].dropped)
  end

  // The boot March joins this unit with the repair loop; until then the strap
  // is only sampled.
  logic unused_boot_march;
  assign unused_boot_march = boot_march_q;

endmodule : hf_tmarch
