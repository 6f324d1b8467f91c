// ----------------------------------------------------------------------------
// hf_remap_pkg.sv : remap table and repair command types
// ----------------------------------------------------------------------------

package hf_remap_pkg;

  import hf_pkg::*;

  // ==========================================================================
  // Table
  // ==========================================================================

  // RC2F runs 0 to 64 and RC1F 63 down to -1, so both carry a sign bit
  localparam int unsigned PtrW = SpareW + 2;
  localparam int unsigned ChangeW = 16;

  typedef logic signed [PtrW-1:0] ptr_t;
  typedef logic [ChangeW-1:0] change_count_t;

  typedef enum logic [1:0] {
    EntFree    = 2'd0,
    EntValid   = 2'd1,
    EntRetired = 2'd2
  } entry_state_e;

  // Read-out layout matches REMAP_ENTRY[15:0]
  typedef struct packed {
    logic         cancellable;
    logic         multi;
    entry_state_e state;
    row_t         row;
  } remap_entry_t;

  // ==========================================================================
  // Repair command and report
  // ==========================================================================

  typedef struct packed {
    row_t row;
    logic multi;   // two or more hard bits, allocated from RC2F
    logic rehome;  // word already mapped, hard bits proven in its spare
  } rep_req_t;

  typedef enum logic [1:0] {
    RepRepaired   = 2'd0,
    RepUnrepaired = 2'd1,
    RepIgnored    = 2'd2,
    RepAborted    = 2'd3   // locked read uncorrectable, nothing moved
  } rep_outcome_e;

  typedef struct packed {
    row_t         row;
    rep_outcome_e outcome;
    spare_t       index;    // entry that serves the row, when repaired or ignored
  } rep_done_t;

  // ==========================================================================
  // Internal to hf_remap
  // ==========================================================================

  // Table update from the control, applied at the next clock edge
  typedef enum logic [2:0] {
    CamNone     = 3'd0,
    CamTestPass = 3'd1,  // free entry passed its spare test
    CamTestFail = 3'd2,  // free entry failed, retire it
    CamValid    = 3'd3,  // migration write passed L
    CamFree     = 3'd4,  // copy-back write passed L, both pointers move to the entry
    CamSkip     = 3'd5,  // victim and every single entry below it join the multi region
    CamHomePass = 3'd6,  // victim home row passed its spare test
    CamHomeFail = 3'd7   // victim home row failed, the entry is not cancellable
  } cam_op_e;

  typedef struct packed {
    cam_op_e op;
    spare_t  index;
    row_t    row;
    logic    multi;
    logic    cancellable;
    logic    old_valid;    // re-home retires old_index in the same cycle
    spare_t  old_index;
  } cam_cmd_t;

  typedef enum logic [1:0] {
    SeqTest = 2'd0,  // eight raw accesses on one physical row
    SeqMove = 2'd1,  // locked read through the lookup, write of a spare
    SeqCopy = 2'd2   // locked read of a spare, home row check, write of the home row
  } seq_kind_e;

  // ==========================================================================
  // Repair chain figures
  // ==========================================================================

  // A test on the repair path reads its row three more times, so its last
  // access meets the answer of its last compare read and the next sequence
  // follows it back to back
  localparam int unsigned TestLen = 8;
  localparam int unsigned TestLongLen = 11;

  // Slots of a copy-back: locked read at 0, home row zeros and ones at 1 to 4,
  // write of the word at 8
  localparam int unsigned CopyWriteSlot = 8;
  localparam int unsigned MoveWriteSlot = 4;

  // Arbiter gap allowed between two sequences of one chain
  localparam int unsigned ChainGap = 2;

  // Chain from its first access to the spare write of the migration: a
  // copy-back, a gap, a long test, a gap, the migration
  localparam int unsigned ChainBase    = (CopyWriteSlot + 1) + ChainGap + TestLongLen + ChainGap +
                                         MoveWriteSlot;
  // One on-path failure: a further copy-back, gap, long test and gap
  localparam int unsigned ChainFailure = (CopyWriteSlot + 1) + ChainGap + TestLongLen + ChainGap;
  // A victim whose home row is tested on the path: long test and gap
  localparam int unsigned ChainHomeTest = TestLongLen + ChainGap;

  // Command accepted to the first request of the chain offered, and to a
  // chain that follows a background test cut at its next access
  localparam int unsigned OfferBound = 2;
  localparam int unsigned OfferCutBound = 3;

endpackage : hf_remap_pkg
