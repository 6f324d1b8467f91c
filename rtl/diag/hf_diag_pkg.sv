// ----------------------------------------------------------------------------
// hf_diag_pkg.sv : diagnosis CAM and intake event types
// ----------------------------------------------------------------------------

package hf_diag_pkg;

  import hf_pkg::*;
  import hf_remap_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned DiagEntries = 32;

  // Intake requesters: bank FIFOs, hf_tmarch pass and boot reports, remap
  // completions, software, hf_scrub, hf_tmarch pair reports
  localparam int unsigned SrcMarch = NumBanks;
  localparam int unsigned SrcDoneBase = NumBanks + 1;
  localparam int unsigned SrcAlloc = 2 * NumBanks + 1;
  localparam int unsigned SrcScrub = 2 * NumBanks + 2;
  localparam int unsigned SrcPair = 2 * NumBanks + 3;
  localparam int unsigned NumSources = 2 * NumBanks + 4;

  // Intake wait bound. The intake grants a source in one cycle and takes
  // it in the next. Pair reports go first, at most one per bank in any
  // PairSpacing cycles. A source that has waited OverdueAfter cycles for a
  // grant goes ahead of uncorrectable events and is granted after at most
  // every other overdue source once, so it waits OverdueAfter +
  // OverdueOthers cycles plus the pair reports granted in between, WaitMax
  // in all, and is taken in the cycle after, TakeWaitMax cycles after it
  // first offered.
  localparam int unsigned OverdueAfter = 7;
  localparam int unsigned PairSpacing = 24;
  localparam int unsigned OverdueOthers = NumSources - 2;
  localparam int unsigned PairGrantsMax = 2 * NumBanks;
  localparam int unsigned WaitMax = OverdueAfter + OverdueOthers + PairGrantsMax;
  localparam int unsigned TakeWaitMax = WaitMax + 1;
  localparam int unsigned WaitBound = WaitMax + 1;
  localparam int unsigned WaitW = $clog2(WaitBound + 1);

  // Cycles from the intake taking the event that asks for a pair to the pair
  // offered to its bank, and from a multi-fault pair report taken to its
  // repair command accepted, for a bank with nothing pending before them
  localparam int unsigned PairIssueMax = 6;
  localparam int unsigned DispatchMax = 9;

  // Unrepaired entries are replaced only while this many are held
  localparam int unsigned RecordsKept = 16;

  // Pair wait bound: a request for a diagnostic pair is picked before this
  // many pairs of other entries
  localparam int unsigned PairWaitBound = DiagEntries;
  localparam int unsigned PairWaitW = $clog2(PairWaitBound + 1);

  // Hold-off of a flagged word read again with its flag's syndrome: one
  // epoch of a free-running counter, and the flag clears at the end of the
  // next epoch
  localparam int unsigned HoldOffW = 16;

  typedef logic [DiagEntries-1:0] entry_vec_t;

  // ==========================================================================
  // Intake event
  // ==========================================================================

  typedef enum logic [3:0] {
    EvReadable = 4'd0,  // host read corrected, or element report without bits
    EvUncorr   = 4'd1,  // host, RMW or scrub read uncorrectable
    EvElement  = 4'd2,  // transparent element with a failing bit
    EvPair     = 4'd3,  // merged report of a diagnostic pair
    EvBoot     = 4'd5,  // failing boot read of a home row
    EvDone     = 4'd6,  // remap completion
    EvAlloc    = 4'd7,  // software allocation
    EvRecur    = 4'd8,  // scrub verify read corrected again
    EvLogOnly  = 4'd9   // scrub write-back verified, logged only
  } event_kind_e;

  typedef struct packed {
    event_kind_e  kind;
    bank_t        bank;
    row_t         row;
    phys_row_t    phys;
    code_t        mask;      // failing bits of this report
    logic         multi;     // two or more bits in mask, or a multi allocation
    logic         pair_set;  // the element wrote the fault table itself
    logic         readable;  // the word read clean or correctable
    rep_outcome_e outcome;
  } diag_event_t;

  // ==========================================================================
  // CAM entry
  // ==========================================================================

  typedef enum logic [1:0] {
    DiagHardSingle = 2'd0,
    DiagHardMulti  = 2'd1,
    DiagUncorr     = 2'd2,  // read uncorrectable or error recurring, pair owed
    DiagUnrepaired = 2'd3   // multi-fault word the remap could not take
  } diag_class_e;

  typedef enum logic [2:0] {
    StIdle     = 3'd0,  // nothing to do
    StDiagWant = 3'd1,  // diagnostic element pair to request
    StDiagWait = 3'd2,  // diagnostic pair running
    StPending  = 3'd3,  // repair to dispatch
    StBusy     = 3'd4,  // repair dispatched, completion awaited
    StHeld     = 3'd5   // repair waits until the word reads correctable
  } diag_state_e;

  // Control part, reset
  typedef struct packed {
    logic        valid;
    diag_class_e cls;
    diag_state_e state;
    logic        forced;      // software allocation, dispatched whatever the policy
    logic        sent_multi;  // class of the request that is out
    logic        counted;     // already counted unrepaired
    logic        flagged;     // last pair proved no bit
    logic        epoch;       // hold-off epoch in which the flag was set
  } entry_ctl_t;

  // Data part, written on allocation
  typedef struct packed {
    bank_t     bank;
    row_t      row;
    phys_row_t phys;      // row the mask was found on
    code_t     mask;      // distinct failing bits proven on phys
    syndrome_t syndrome;  // of the read that last asked for a pair
  } entry_data_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  localparam int unsigned MaskLeaves = 128;

  // Balanced tree: at least two bits of the codeword set
  function automatic logic at_least_two(code_t bits);
    logic [MaskLeaves-1:0] any_set;
    logic [MaskLeaves-1:0] two_set;
    any_set = MaskLeaves'(bits);
    two_set = '0;
    for (int span = MaskLeaves >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        two_set[i] = two_set[2*i] | two_set[2*i+1] | (any_set[2*i] & any_set[2*i+1]);
        any_set[i] = any_set[2*i] | any_set[2*i+1];
      end
    end
    return two_set[0];
  endfunction

  // Balanced tree: position of the lowest set bit of the codeword
  function automatic bitpos_t lowest_bit(code_t bits);
    logic    [MaskLeaves-1:0] any_set;
    bitpos_t                  position[MaskLeaves];
    any_set = MaskLeaves'(bits);
    for (int i = 0; i < MaskLeaves; i++) begin
      position[i] = bitpos_t'(i);
    end
    for (int span = MaskLeaves >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        position[i] = any_set[2*i] ? position[2*i] : position[2*i+1];
        any_set[i]  = any_set[2*i] | any_set[2*i+1];
      end
    end
    return position[0];
  endfunction

  // Balanced tree: position of the second lowest set bit, which is what
  // lowest_bit gives for the codeword less its lowest set bit. No borrow
  // chain runs through the 72 bits.
  function automatic bitpos_t second_lowest_bit(code_t bits);
    logic    [MaskLeaves-1:0] any_set;
    logic    [MaskLeaves-1:0] two_set;
    bitpos_t                  first   [MaskLeaves];
    bitpos_t                  second  [MaskLeaves];
    any_set = MaskLeaves'(bits);
    two_set = '0;
    for (int i = 0; i < MaskLeaves; i++) begin
      first[i]  = bitpos_t'(i);
      second[i] = bitpos_t'(i);
    end
    for (int span = MaskLeaves >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        second[i]  = two_set[2*i] ? second[2*i] : (any_set[2*i] ? first[2*i+1] : second[2*i+1]);
        first[i]   = any_set[2*i] ? first[2*i] : first[2*i+1];
        two_set[i] = two_set[2*i] | two_set[2*i+1] | (any_set[2*i] & any_set[2*i+1]);
        any_set[i] = any_set[2*i] | any_set[2*i+1];
      end
    end
    return second[0];
  endfunction

  // One-hot of the oldest member of a set; older_than[i] lists the entries
  // older than entry i
  function automatic entry_vec_t oldest_of(entry_vec_t members,
                                           entry_vec_t [DiagEntries-1:0] older_than);
    entry_vec_t oldest;
    for (int i = 0; i < DiagEntries; i++) begin
      oldest[i] = members[i] & ~|(members & older_than[i]);
    end
    return oldest;
  endfunction

  localparam int unsigned EntryCountW = $clog2(DiagEntries + 1);

  typedef logic [EntryCountW-1:0] entry_count_t;

  // Adder tree: members of a set
  function automatic entry_count_t count_members(entry_vec_t members);
    entry_count_t node[DiagEntries];
    for (int i = 0; i < DiagEntries; i++) begin
      node[i] = entry_count_t'(members[i]);
    end
    for (int span = DiagEntries >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    return node[0];
  endfunction

  // Events that make an entry when their key is not in the CAM
  function automatic logic creates_entry(event_kind_e kind, code_t mask);
    unique case (kind)
      EvUncorr, EvRecur, EvAlloc: return 1'b1;
      EvElement, EvPair, EvBoot:  return |mask;
      default:                    return 1'b0;
    endcase
  endfunction

  // One-hot of the lowest member of a set
  function automatic entry_vec_t lowest_of(entry_vec_t members);
    return members & (~members + 1'b1);
  endfunction

endpackage : hf_diag_pkg
