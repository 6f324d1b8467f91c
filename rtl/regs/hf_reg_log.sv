// ----------------------------------------------------------------------------
// hf_reg_log.sv : error-log FIFO with two push ports
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_reg_log
  import hf_pkg::*;
#(
    parameter int unsigned Depth  = LogDepth,
    parameter int unsigned Ports  = LogPorts,
    parameter int unsigned Reserve = LogReserve,
    parameter int unsigned LevelW = $clog2(Depth + 1),
    parameter int unsigned DropW  = $clog2(Ports + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic     [Ports-1:0] push_i,
    input log_rec_t [Ports-1:0] rec_i,

    input  logic                  pop_i,
    output log_rec_t              head_o,
    output logic     [LevelW-1:0] level_o,
    output logic     [ DropW-1:0] drop_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [LevelW-1:0] level_t;
  typedef logic [DropW-1:0] slot_t;

  // ==========================================================================
  // Room and acceptance
  // ==========================================================================

  logic               empty;
  logic               pop;
  level_t             room;
  level_t             room_plain;
  logic   [Ports-1:0] accept;
  slot_t  [Ports-1:0] slot;
  slot_t              accepted;
  slot_t              dropped;

  level_t             level_d;
  level_t             level_q;
  ptr_t               wr_ptr_d;
  ptr_t               wr_ptr_q;
  ptr_t               rd_ptr_d;
  ptr_t               rd_ptr_q;

  assign empty = (level_q == '0);
  assign pop   = pop_i && !empty;

  // A pop frees its place for a record of the same cycle, so a full log that
  // is read while a record arrives takes that record instead of dropping it.
  assign room  = level_t'(Depth) - level_q + level_t'(pop);

  // The last places are kept for uncorrectable, unrepaired and deferred
  // records, so a flood of corrected reads cannot crowd them out.
  assign room_plain = (room > level_t'(Reserve)) ? room - level_t'(Reserve) : '0;

  // Records take places in port order, and a record with no place left is
  // dropped, so port 0 wins the last place.
  always_comb begin
    accepted = '0;
    dropped  = '0;
    accept   = '0;
    slot     = '0;
    for (int port = 0; port < Ports; port++) begin
      slot[port] = accepted;
      if (push_i[port]) begin
        if (level_t'(accepted) < (log_urgent(rec_i[port].kind) ? room : room_plain)) begin
          accept[port] = 1'b1;
          accepted     = accepted + 1'b1;
        end else begin
          dropped = dropped + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Pointers and level
  // ==========================================================================

  assign wr_ptr_d = wr_ptr_q + ptr_t'(accepted);
  assign rd_ptr_d = rd_ptr_q + ptr_t'(pop);
  assign level_d  = level_q + level_t'(accepted) - level_t'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Records hold data only, so they carry no reset.
  log_rec_t record_q[Depth];

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      if (accept[port]) begin
        record_q[wr_ptr_q+ptr_t'(slot[port])] <= rec_i[port];
      end
    end
  end

  assign head_o  = empty ? '0 : record_q[rd_ptr_q];
  assign level_o = level_q;
  assign drop_o  = dropped;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(LogDepthPowerOfTwo, (Depth & (Depth - 1)) == 0)
  `HF_ASSERT(LogLevelBound, level_q <= level_t'(Depth))
  `HF_ASSERT(LogPointersMatch, (wr_ptr_q - rd_ptr_q) == ptr_t'(level_q))
  `HF_ASSERT(LogFullPointersMeet, (level_q == level_t'(Depth)) |-> (wr_ptr_q == rd_ptr_q))
  `HF_ASSERT(LogNoOverflow, level_t'(accepted) <= room)
  `HF_ASSERT(LogNoUnderflow, empty |=> (rd_ptr_q == $past(rd_ptr_q)))
  `HF_ASSERT(LogDropOnlyWhenFull,
             (dropped != '0) |-> (level_d >= level_t'(Depth - Reserve)))

  for (genvar port = 0; port < Ports; port++) begin : g_port_sva
    `HF_ASSERT(LogPlainOutsideReserve,
               accept[port] && !log_urgent(rec_i[port].kind) |->
               (level_q - level_t'(pop) + level_t'(slot[port])) < level_t'(Depth - Reserve))
  end

  `HF_ASSERT(LogEveryRecordCounted, int'(accepted) + int'(dropped) == $countones(push_i))
  `HF_ASSERT(LogHeadStable, (!empty && !pop) |=> $stable(head_o))
  `HF_ASSERT(LogEmptyHeadZero, empty |-> (head_o == '0))
  `HF_ASSERT_KNOWN(LogControlKnown, {push_i, pop_i})
  `HF_ASSERT_KNOWN(LogHeadKnown, head_o)

  `HF_COVER(LogFull, level_q == level_t'(Depth))
  `HF_COVER(LogTwoPushes, accepted == slot_t'(2))
  `HF_COVER(LogPushPopFull, (level_q == level_t'(Depth)) && pop && (push_i != '0))
  `HF_COVER(LogSplitDrop, (accepted != '0) && (dropped != '0))
  `HF_COVER(LogReserveUsed, level_q > level_t'(Depth - Reserve))

endmodule : hf_reg_log
