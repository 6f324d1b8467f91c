// ----------------------------------------------------------------------------
// hf_march_pkg.sv : March element, report and boot event types
// ----------------------------------------------------------------------------

package hf_march_pkg;

  import hf_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // The element engine and the scheduler each use part of the package

  // ==========================================================================
  // Sizes and patterns
  // ==========================================================================

  localparam int unsigned FailCountW = $clog2(CodeW + 1);
  localparam int unsigned MarchIntervalW = 24;
  localparam int unsigned MinInterval = 16;
  localparam int unsigned PassCountW = 16;
  localparam int unsigned WordW = RowW + BankW;
  localparam int unsigned BootFifoDepth = 2;

  // Diagnostic pair: cycles from element 0's close to element 1's first
  // access that the bank may spend on held beats
  localparam int unsigned PairChainGap = 2;

  typedef logic [FailCountW-1:0] fail_count_t;
  typedef logic [MarchIntervalW-1:0] interval_t;
  typedef logic [PassCountW-1:0] pass_count_t;
  typedef logic [WordW-1:0] word_t;

  // Codeword bit groups; 0x55.. sets the even bits
  localparam code_t EvenBits = {(CodeW / 2) {2'b01}};
  localparam code_t OddBits = {(CodeW / 2) {2'b10}};
  localparam code_t Pattern55 = EvenBits;

  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Transparent element
  // ==========================================================================

  // second: 0 writes B^O, B^1, B^E, restore; 1 writes B^E, B^1, B^O, restore
  typedef struct packed {
    row_t row;
    logic second;
    logic diag;    // element of a diagnostic pair
  } elem_cmd_t;

  typedef struct packed {
    row_t        row;
    phys_row_t   phys;
    logic        second;
    logic        diag;
    code_t       fail_mask;
    fail_count_t fail_count;  // bits set in fail_mask
    fail_count_t count0;      // expected 0, read 1
    fail_count_t count1;      // expected 1, read 0
    ecc_status_e r1_status;   // of element 0 in a pair report
    logic        pair_set;    // fault table written with the first two failing bits
  } elem_rpt_t;

  // ==========================================================================
  // Events to diagnosis
  // ==========================================================================

  typedef enum logic {
    MarchElement = 1'b0,
    MarchBoot    = 1'b1
  } march_origin_e;

  typedef struct packed {
    march_origin_e origin;
    bank_t         bank;
    elem_rpt_t     rpt;
  } march_event_t;

  // ==========================================================================
  // Status
  // ==========================================================================

  typedef enum logic [1:0] {
    ClassNone   = 2'd0,
    ClassSingle = 2'd1,
    ClassMulti  = 2'd2,
    ClassUncorr = 2'd3   // first read uncorrectable, fewer than two bits proven
  } march_class_e;

  typedef struct packed {
    march_class_e cls;
    fail_count_t  count;
    row_t         row;
    bank_t        bank;
  } march_last_t;

  // ==========================================================================
  // Boot March
  // ==========================================================================

  // One failing boot read of a home row
  typedef struct packed {
    row_t row;
    code_t fail_mask;
    logic pattern;  // background 0x55.. rather than zeros
    logic invert;  // the complement of the background was expected
  } boot_fail_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  localparam int unsigned CountLeaves = 128;

  // Adder tree over the codeword bits
  function automatic fail_count_t count_ones(code_t bits);
    logic        [CountLeaves-1:0] padded;
    fail_count_t                   node   [CountLeaves];
    padded = CountLeaves'(bits);
    for (int i = 0; i < CountLeaves; i++) begin
      node[i] = fail_count_t'(padded[i]);
    end
    for (int span = CountLeaves >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    return node[0];
  endfunction

endpackage : hf_march_pkg
