// ----------------------------------------------------------------------------
// hf_pkg.sv : shared parameters, types and records
// ----------------------------------------------------------------------------

package hf_pkg;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned NumBanks     = 8;
  localparam int unsigned BankW        = $clog2(NumBanks);
  localparam int unsigned HomeRows     = 4096;
  localparam int unsigned RowW         = $clog2(HomeRows);
  localparam int unsigned NumSpares    = 64;
  localparam int unsigned SpareW       = $clog2(NumSpares);
  localparam int unsigned PhysRows     = HomeRows + NumSpares;
  localparam int unsigned PhysRowW     = RowW + 1;
  localparam int unsigned DataW        = 64;
  localparam int unsigned CheckW       = 8;
  localparam int unsigned CodeW        = DataW + CheckW;
  localparam int unsigned StrbW        = DataW / 8;
  localparam int unsigned BitPosW      = $clog2(CodeW);

  // Byte address: [2:0] byte, [5:3] bank, [17:6] row
  localparam int unsigned AddrW        = 3 + BankW + RowW;
  localparam int unsigned AddrBankLsb  = 3;
  localparam int unsigned AddrRowLsb   = AddrBankLsb + BankW;

  // ==========================================================================
  // AXI port
  // ==========================================================================

  localparam int unsigned AxiIdW       = 4;
  localparam int unsigned AxiLenW      = 8;
  localparam int unsigned AxiOutstand  = 8;
  localparam int unsigned WrTagW       = $clog2(AxiOutstand);
  localparam int unsigned RBufDepth    = 8;
  localparam int unsigned WFifoDepth   = 8;

  typedef enum logic [1:0] {
    BurstFixed    = 2'b00,
    BurstIncr     = 2'b01,
    BurstWrap     = 2'b10,
    BurstReserved = 2'b11
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // Bank pipeline
  // ==========================================================================

  localparam int unsigned WifDepth     = 4;   // in-flight write table
  localparam int unsigned FaultDepth   = 4;   // known-pair fault table
  localparam int unsigned EventDepth   = 2;   // host read events towards diagnosis
  localparam int unsigned MaxSeqLen    = 12;  // longest locked sequence
  localparam int unsigned AgeLimit     = 8;   // maintenance wait before priority 3
  localparam int unsigned AgeW         = $clog2(AgeLimit + 1);
  localparam int unsigned LockAgeLimit = 16;  // lock request wait on host beats to its word
  localparam int unsigned LockAgeW     = $clog2(LockAgeLimit + 1);
  localparam int unsigned HoldLimit    = 12;  // host beat held on a locked word

  typedef logic [RowW-1:0]     row_t;
  typedef logic [PhysRowW-1:0] phys_row_t;
  typedef logic [BankW-1:0]    bank_t;
  typedef logic [DataW-1:0]    data_t;
  typedef logic [CheckW-1:0]   check_t;
  typedef logic [CodeW-1:0]    code_t;
  typedef logic [StrbW-1:0]    strb_t;
  typedef logic [BitPosW-1:0]  bitpos_t;
  typedef logic [CheckW-1:0]   syndrome_t;
  typedef logic [SpareW-1:0]   spare_t;
  typedef logic [WrTagW-1:0]   wr_tag_t;

  // Decode outcome of one codeword
  typedef enum logic [1:0] {
    EccClean     = 2'd0,
    EccCorrected = 2'd1,
    EccPair      = 2'd2,  // known fault-table pair corrected
    EccUncorr    = 2'd3
  } ecc_status_e;

  // Maintenance request ports of a bank, in round-robin order
  typedef enum logic [1:0] {
    MntInit  = 2'd0,  // initialization sweep and boot March
    MntMarch = 2'd1,  // transparent March element engine
    MntRemap = 2'd2,  // remap sequencer
    MntScrub = 2'd3   // scrub slot
  } mnt_src_e;

  localparam int unsigned NumMntSrc = 4;

  // One maintenance access offered to a bank
  typedef struct packed {
    logic      write;   // write wdata, else read
    logic      phys;    // row is physical, no remap lookup
    phys_row_t row;     // logical row in [RowW-1:0] unless phys
    code_t     wdata;   // raw codeword, written as given
    logic      first;   // opens a sequence, takes the lock when lock is set
    logic      last;    // closes the sequence and frees its lock
    logic      lock;    // the sequence holds the word lock
    logic      watch;   // arm the scrub watch on this read
    logic      cond;    // write only while the scrub watch is still armed
    logic      repair;  // the access opens a repair sequence, priority 3
    logic      chain;   // opens the next sequence of the source's own repair chain
  } mnt_req_t;

  // Result of a maintenance read, in stage C
  typedef struct packed {
    mnt_src_e    src;
    phys_row_t   row;       // physical row that was read
    code_t       raw;       // codeword as read from the array
    code_t       fixed;     // corrected codeword, raw when uncorrectable
    syndrome_t   syndrome;
    bitpos_t     bitpos;    // corrected bit when status is EccCorrected
    ecc_status_e status;
    logic        dropped;   // conditional write refused by the watch
  } mnt_rsp_t;

  // Host read beat offered to every bank
  typedef struct packed {
    bank_t bank;
    row_t  row;
  } host_rd_t;

  // Host write beat offered to every bank
  typedef struct packed {
    bank_t   bank;
    row_t    row;
    data_t   data;
    strb_t   strb;
    wr_tag_t tag;   // write transaction slot in the port
  } host_wr_t;

  // Host read result, in stage C
  typedef struct packed {
    data_t       data;    // zero when error is set
    ecc_status_e status;
    logic        error;   // uncorrectable, or any error in detect-only mode
  } host_rsp_t;

  // Outcome of the read half of a partial write, in stage C
  typedef struct packed {
    wr_tag_t tag;
    logic    error;  // write-back dropped, beat answers SLVERR
  } rmw_rsp_t;

  // Error event from a bank read
  typedef enum logic [1:0] {
    EvHostRead  = 2'd0,
    EvHostRmw   = 2'd1,
    EvMaint     = 2'd2
  } ev_origin_e;

  typedef struct packed {
    ev_origin_e  origin;
    row_t        row;       // logical row
    phys_row_t   phys;      // physical row
    ecc_status_e status;
    syndrome_t   syndrome;
    bitpos_t     bitpos;
    logic        readable;  // a read of the row merged into this event was readable
  } bank_event_t;

  // Head of an event queue in the next cycle
  typedef struct packed {
    logic valid;
    logic uncorr;
  } head_next_t;

  // Fault-table write and clear
  typedef struct packed {
    phys_row_t row;
    bitpos_t   bit_p;
    bitpos_t   bit_q;
  } fault_entry_t;

  // Remap lookup answer for one row
  typedef struct packed {
    logic   hit;
    spare_t index;
  } remap_hit_t;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam int unsigned ApbAddrW     = 12;
  localparam int unsigned ApbDataW     = 32;

  localparam logic [31:0] IdValue      = 32'h4846_4253;  // "HFBS"
  localparam logic [31:0] VersionValue = 32'h0002_0000;

  localparam logic [ApbAddrW-1:0] RegId          = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion     = 12'h004;
  localparam logic [ApbAddrW-1:0] RegEccCtrl     = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus      = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegHostCeCount = 12'h010;
  localparam logic [ApbAddrW-1:0] RegHostUeCount = 12'h014;
  localparam logic [ApbAddrW-1:0] RegInitCtrl    = 12'h018;
  localparam logic [ApbAddrW-1:0] RegRepairCtrl  = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegMarchCtrl   = 12'h020;
  localparam logic [ApbAddrW-1:0] RegMarchStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] RegRemapIndex  = 12'h028;
  localparam logic [ApbAddrW-1:0] RegRemapEntry  = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegRemapChange = 12'h030;
  localparam logic [ApbAddrW-1:0] RegRemapAlloc  = 12'h034;
  localparam logic [ApbAddrW-1:0] RegRepairCount = 12'h038;
  localparam logic [ApbAddrW-1:0] RegUnrepCount  = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegMarchFails  = 12'h040;
  localparam logic [ApbAddrW-1:0] RegDiagLast    = 12'h044;
  localparam logic [ApbAddrW-1:0] RegScrubCtrl   = 12'h048;
  localparam logic [ApbAddrW-1:0] RegScrubStatus = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegScrubCe     = 12'h050;
  localparam logic [ApbAddrW-1:0] RegScrubUe     = 12'h054;
  localparam logic [ApbAddrW-1:0] RegDemandDrop  = 12'h058;
  localparam logic [ApbAddrW-1:0] RegEventDrop   = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegDeferred    = 12'h060;
  localparam logic [ApbAddrW-1:0] RegIrqStatus   = 12'h064;
  localparam logic [ApbAddrW-1:0] RegIrqEnable   = 12'h068;
  localparam logic [ApbAddrW-1:0] RegLogStatus   = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegLogDrop     = 12'h070;
  localparam logic [ApbAddrW-1:0] RegLogData0    = 12'h074;
  localparam logic [ApbAddrW-1:0] RegLogData1    = 12'h078;

  // Repair policy
  typedef enum logic {
    PolicyUeOnly         = 1'b0,
    PolicySpareWhileLast = 1'b1
  } policy_e;

  // Software allocation request, for remap restore
  typedef struct packed {
    bank_t bank;
    row_t  row;
    logic  multi;
  } alloc_req_t;

  // ==========================================================================
  // Scrub
  // ==========================================================================

  localparam int unsigned ScrubIntervalW = 24;
  localparam int unsigned DemandDepth    = 4;
  localparam int unsigned DemandLanes    = 2;   // host and partial-write reads a cycle
  localparam int unsigned LaneCountW     = $clog2(DemandLanes + 1);
  localparam int unsigned ScrubPassW     = 16;

  typedef logic [ScrubIntervalW-1:0] scrub_interval_t;
  typedef logic [ScrubPassW-1:0]     scrub_pass_t;
  typedef logic [LaneCountW-1:0]     lane_count_t;  // demand words lost in a cycle

  // Outcome of a scrub slot that is reported to diagnosis
  typedef enum logic [1:0] {
    ScrubCorrected = 2'd0,  // corrected and written back, verify read clean
    ScrubUncorr    = 2'd1,  // slot read or verify read uncorrectable
    ScrubRecur     = 2'd2   // verify read corrected again after the write-back
  } scrub_kind_e;

  typedef struct packed {
    scrub_kind_e kind;
    bank_t       bank;
    row_t        row;       // logical row
    phys_row_t   phys;      // physical row that was read
    syndrome_t   syndrome;  // of the read that decided the kind
    bitpos_t     bitpos;    // corrected bit of that read
    logic        handover;  // host read handed over by a bank event queue
  } scrub_event_t;

  // ==========================================================================
  // Error log and interrupt
  // ==========================================================================

  localparam int unsigned LogDepth     = 32;
  localparam int unsigned LogPorts     = 2;   // records pushed a cycle at most
  localparam int unsigned LogCountW    = 8;
  localparam int unsigned LogReserve   = 4;   // places kept for urgent kinds

  typedef enum logic [3:0] {
    LogNone       = 4'd0,
    LogHostCe     = 4'd1,
    LogHostUe     = 4'd2,
    LogScrubCe    = 4'd3,
    LogScrubUe    = 4'd4,
    LogScrubRecur = 4'd5,
    LogMarch      = 4'd6,
    LogBoot       = 4'd7,
    LogRepaired   = 4'd8,
    LogUnrepaired = 4'd9,
    LogDeferred   = 4'd10
  } log_kind_e;

  // One error-log record, ERRLOG_DATA0 and ERRLOG_DATA1 as software reads them
  typedef struct packed {
    log_kind_e              kind;
    bank_t                  bank;
    logic                   spare;     // the physical row was a spare row
    row_t                   row;       // logical row
    bitpos_t                bitpos;
    syndrome_t              syndrome;
    logic [LogCountW-1:0]   count;     // failing bits of an element or boot read
    spare_t                 entry;     // remap entry of a repaired word
  } log_rec_t;

  // Kinds that may take the places kept at the end of the log
  function automatic logic log_urgent(log_kind_e kind);
    return (kind == LogHostUe) || (kind == LogScrubUe) || (kind == LogUnrepaired) ||
           (kind == LogDeferred);
  endfunction

  // IRQ_STATUS and IRQ_ENABLE bit positions
  localparam int unsigned IrqHostUe      = 0;
  localparam int unsigned IrqUnrepaired  = 1;
  localparam int unsigned IrqDeferred    = 2;
  localparam int unsigned IrqLogOverflow = 3;
  localparam int unsigned IrqLogPending  = 4;
  localparam int unsigned IrqScrubUe     = 5;
  localparam int unsigned IrqRepaired    = 6;
  localparam int unsigned IrqMarchFail   = 7;
  localparam int unsigned IrqFaultFull   = 8;
  localparam int unsigned NumIrq         = 9;

  typedef logic [NumIrq-1:0] irq_vec_t;

  localparam irq_vec_t IrqEnableReset = irq_vec_t'(1) << IrqUnrepaired;

endpackage : hf_pkg
