// ----------------------------------------------------------------------------
// hf_axi_pkg.sv : AXI port burst and beat records
// ----------------------------------------------------------------------------

package hf_axi_pkg;

  import hf_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned SizeW = 2;  // AxSIZE 0..3 once decoded
  localparam int unsigned WrapMaskW = 7;  // 16 beats of 8 bytes
  localparam int unsigned BankLatency = 3;  // bank L to C, in cycles
  localparam int unsigned OutstandW = $clog2(AxiOutstand + 1);
  localparam int unsigned CreditW = $clog2(RBufDepth + 1);
  localparam int unsigned RmwCountW = 3;  // partial beats in flight per slot

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [AxiIdW-1:0] axi_id_t;
  typedef logic [AxiLenW-1:0] axi_len_t;
  typedef logic [SizeW-1:0] axi_size_t;
  typedef logic [WrapMaskW-1:0] wrap_mask_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Decoded AR or AW
  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;       // aligned down to the size for WRAP
    axi_len_t   len;
    axi_size_t  size;
    logic       wrap;
    wrap_mask_t wrap_mask;  // byte offset bits that wrap
    logic       err;        // unsupported burst, no memory access
  } axi_burst_t;

  // Queued AW with its write slot
  typedef struct packed {
    axi_burst_t burst;
    wr_tag_t    tag;
  } aw_entry_t;

  // One W beat
  typedef struct packed {
    data_t data;
    strb_t strb;
  } w_beat_t;

  // Read beat tag beside the bank pipeline
  typedef struct packed {
    logic    valid;
    axi_id_t id;
    logic    last;
    logic    err;
  } rd_tag_t;

  // One R buffer entry
  typedef struct packed {
    axi_id_t   id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
  } r_beat_t;

endpackage : hf_axi_pkg
