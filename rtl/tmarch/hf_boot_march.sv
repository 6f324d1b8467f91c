// ----------------------------------------------------------------------------
// hf_boot_march.sv : destructive March C- over every bank at boot
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_boot_march
  import hf_pkg::*;
  import hf_march_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic start_i,
    output logic spare_done_o,
    output logic done_o,

    // MntInit port of every bank
    output logic     [NumBanks-1:0] mnt_valid_o,
    output mnt_req_t                mnt_req_o,
    input  logic     [NumBanks-1:0] mnt_ready_i,
    input  logic     [NumBanks-1:0] mnt_rsp_valid_i,
    input  mnt_rsp_t [NumBanks-1:0] mnt_rsp_i,

    // Failing spare rows
    output logic   [NumBanks-1:0] retire_valid_o,
    output spare_t [NumBanks-1:0] retire_index_o,

    // Failing home rows, one queue per bank
    output logic       [NumBanks-1:0] fail_valid_o,
    output boot_fail_t [NumBanks-1:0] fail_o,
    input  logic       [NumBanks-1:0] fail_ready_i
);

  // ==========================================================================
  // March C- elements
  // ==========================================================================

  typedef enum logic [2:0] {
    ElemFill     = 3'd0,  // any order: w0
    ElemUpZero   = 3'd1,  // up: r0, w1
    ElemUpOne    = 3'd2,  // up: r1, w0
    ElemDownZero = 3'd3,  // down: r0, w1
    ElemDownOne  = 3'd4,  // down: r1, w0
    ElemCheck    = 3'd5   // any order: r0
  } elem_e;

  typedef enum logic [2:0] {
    StateIdle       = 3'd0,
    StateSpare      = 3'd1,
    StateSpareDrain = 3'd2,
    StateHome       = 3'd3,
    StateHomeDrain  = 3'd4,
    StateDone       = 3'd5
  } state_e;

  localparam row_t LastHome = row_t'(HomeRows - 1);
  localparam row_t LastSpare = row_t'(NumSpares - 1);
  localparam int unsigned CountW = $clog2(BootFifoDepth + 1);
  localparam int unsigned PipeDepth = 3;

  typedef logic [CountW-1:0] count_t;

  // Read expected back, carried to stage C
  typedef struct packed {
    logic read;
    logic pattern;
    logic invert;
  } issued_t;

  state_e state_d, state_q;
  elem_e elem_d, elem_q;
  // The 0x55.. background runs first, so every row ends holding the zero
  // codeword. A single-fault row, dispatched when the March ends, then reads
  // correctable instead of uncorrectable March data.
  logic pattern_d, pattern_q;
  row_t row_d, row_q;
  logic op_d, op_q;
  logic [NumBanks-1:0] pending_d, pending_q;

  // ==========================================================================
  // Current access
  // ==========================================================================

  function automatic logic read_of(elem_e elem, logic op);
    return (elem == ElemCheck) || ((elem != ElemFill) && !op);
  endfunction

  function automatic logic invert_of(elem_e elem, logic op);
    unique case (elem)
      ElemUpZero, ElemDownZero: return op;
      ElemUpOne, ElemDownOne:   return !op;
      default:                  return 1'b0;
    endcase
  endfunction

  logic running;
  logic spare_part;
  logic two_ops;
  logic down;
  logic op_read;
  logic op_invert;
  row_t next_first_row;
  row_t last_row;
  mnt_req_t req_d, req_q;

  assign running    = (state_q == StateSpare) || (state_q == StateHome);
  assign spare_part = (state_q == StateSpare);
  assign two_ops    = (elem_q != ElemFill) && (elem_q != ElemCheck);
  assign down       = (elem_q == ElemDownZero) || (elem_q == ElemDownOne);
  assign op_read    = read_of(elem_q, op_q);
  assign op_invert  = invert_of(elem_q, op_q);
  assign last_row   = spare_part ? LastSpare : LastHome;

  // The request leaves a register, built from the next step, because it fans
  // out to the slot arbiters of all banks. It is zero outside the March.
  always_comb begin
    req_d = '0;
    if ((state_d == StateSpare) || (state_d == StateHome)) begin
      req_d.write = !read_of(elem_d, op_d);
      req_d.phys  = 1'b1;
      req_d.row   = phys_row_t'(row_d);
      if (state_d == StateSpare) begin
        req_d.row = phys_row_t'(HomeRows) | phys_row_t'(row_d);
      end
      req_d.wdata = (pattern_d ? Pattern55 : '0) ^ (invert_of(elem_d, op_d) ? '1 : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  assign mnt_req_o = req_q;

  // ==========================================================================
  // Per-bank issue, compare and queues
  // ==========================================================================

  logic [NumBanks-1:0] credit;
  logic [NumBanks-1:0] bank_idle;
  logic [NumBanks-1:0] queue_empty;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [CountW-1:0] inflight_d, inflight_q;
    issued_t [PipeDepth:1] pipe_q;
    issued_t issued;
    logic read_grant;
    logic answer;
    code_t expected;
    code_t mismatch;
    logic failed;
    logic spare_row;
    count_t queue_count;
    logic queue_full;
    logic queue_empty_bank;
    boot_fail_t entry;
    logic retire_q;
    spare_t retire_index_q;

    assign read_grant = mnt_valid_o[b] && mnt_ready_i[b] && op_read;
    assign issued = '{read: read_grant, pattern: pattern_q, invert: op_invert};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_q <= '0;
      end else begin
        pipe_q <= {pipe_q[PipeDepth-1:1], issued};
      end
    end

    // Reads answer in C, three cycles after their grant
    assign answer = pipe_q[PipeDepth].read;
    assign expected  = (pipe_q[PipeDepth].pattern ? Pattern55 : '0) ^
                       (pipe_q[PipeDepth].invert ? '1 : '0);
    assign mismatch = mnt_rsp_i[b].raw ^ expected;
    assign failed = answer && (mismatch != '0);
    assign spare_row = mnt_rsp_i[b].row[PhysRowW-1];

    always_comb begin
      inflight_d = inflight_q;
      if (read_grant && !answer) begin
        inflight_d = inflight_q + 1'b1;
      end else if (answer && !read_grant) begin
        inflight_d = inflight_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q <= '0;
      end else begin
        inflight_q <= inflight_d;
      end
    end

    // A read is issued only with room for its answer, so the March stalls
    // instead of dropping a failure while diagnosis is busy.
    assign credit[b] = (({1'b0, inflight_q} + {1'b0, queue_count}) < (CountW + 1)'(BootFifoDepth));
    assign bank_idle[b] = (inflight_q == '0) && !retire_q;
    assign queue_empty[b] = queue_empty_bank;

    // Failing spare row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retire_q       <= 1'b0;
        retire_index_q <= '0;
      end else begin
        retire_q       <= failed && spare_row;
        retire_index_q <= mnt_rsp_i[b].row[SpareW-1:0];
      end
    end

    assign retire_valid_o[b] = retire_q;
    assign retire_index_o[b] = retire_index_q;

    // Failing home row
    assign entry = '{
            row: mnt_rsp_i[b].row[RowW-1:0],
            fail_mask: mismatch,
            pattern: pipe_q[PipeDepth].pattern,
            invert: pipe_q[PipeDepth].invert
        };

    hf_fifo #(
        .Width($bits(boot_fail_t)),
        .Depth(BootFifoDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (failed && !spare_row),
        .push_data_i(entry),
        .full_o     (queue_full),
        .pop_i      (fail_valid_o[b] && fail_ready_i[b]),
        .pop_data_o (fail_o[b]),
        .empty_o    (queue_empty_bank),
        .count_o    (queue_count)
    );

    assign fail_valid_o[b] = !queue_empty_bank;

    `HF_ASSERT(AnswerIsOurs_A, answer |-> mnt_rsp_valid_i[b] && (mnt_rsp_i[b].src == MntInit))
    `HF_ASSERT(QueueRoom_A, failed && !spare_row |-> !queue_full)
    `HF_ASSERT(InflightBound_A, inflight_q <= CountW'(BootFifoDepth))
    `HF_COVER(SpareRetired_C, retire_q)
    `HF_COVER(QueueStall_C, mnt_valid_o[b] == 1'b0 && pending_q[b] && running)
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [NumBanks-1:0] pending_left;
  logic                step_done;
  logic                row_end;
  logic                elem_end;
  logic                part_end;

  assign mnt_valid_o    = running ? (pending_q & (op_read ? credit : '1)) : '0;
  assign pending_left   = pending_q & ~(mnt_valid_o & mnt_ready_i);
  assign step_done      = running && (pending_left == '0);
  assign row_end        = !(two_ops && !op_q);
  assign elem_end       = row_end && (row_q == (down ? row_t'(0) : last_row));
  assign part_end       = elem_end && (elem_q == ElemCheck) && !pattern_q;

  assign next_first_row = ((elem_q == ElemUpOne) || (elem_q == ElemDownZero)) ? last_row : '0;

  always_comb begin
    state_d   = state_q;
    elem_d    = elem_q;
    pattern_d = pattern_q;
    row_d     = row_q;
    op_d      = op_q;
    pending_d = running ? pending_left : '0;

    if (step_done) begin
      pending_d = '1;
      if (!row_end) begin
        op_d = 1'b1;
      end else if (!elem_end) begin
        op_d  = 1'b0;
        row_d = down ? row_q - row_t'(1) : row_q + row_t'(1);
      end else begin
        // The element after this one starts at the top when it runs down
        op_d  = 1'b0;
        row_d = next_first_row;
        if (elem_q == ElemCheck) begin
          elem_d    = ElemFill;
          pattern_d = !pattern_q;
        end else begin
          elem_d = elem_e'(elem_q + 3'd1);
        end
      end
    end

    unique case (state_q)
      StateIdle: begin
        if (start_i) begin
          state_d   = StateSpare;
          elem_d    = ElemFill;
          pattern_d = 1'b1;
          row_d     = '0;
          op_d      = 1'b0;
          pending_d = '1;
        end
      end

      StateSpare: begin
        if (step_done && part_end) begin
          state_d   = StateSpareDrain;
          pending_d = '0;
        end
      end

      // Retire pulses of the last spare reads go out before any home row
      StateSpareDrain: begin
        if (bank_idle == '1) begin
          state_d   = StateHome;
          elem_d    = ElemFill;
          pattern_d = 1'b1;
          row_d     = '0;
          op_d      = 1'b0;
          pending_d = '1;
        end
      end

      StateHome: begin
        if (step_done && part_end) begin
          state_d   = StateHomeDrain;
          pending_d = '0;
        end
      end

      StateHomeDrain: begin
        if ((bank_idle == '1) && (queue_empty == '1)) begin
          state_d = StateDone;
        end
      end

      StateDone: begin
        pending_d = '0;
      end

      default: begin
        state_d = StateDone;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StateIdle;
      elem_q    <= ElemFill;
      pattern_q <= 1'b0;
      row_q     <= '0;
      op_q      <= 1'b0;
      pending_q <= '0;
    end else begin
      state_q   <= state_d;
      elem_q    <= elem_d;
      pattern_q <= pattern_d;
      row_q     <= row_d;
      op_q      <= op_d;
      pending_q <= pending_d;
    end
  end

  assign spare_done_o = (state_q == StateHome) || (state_q == StateHomeDrain) ||
                        (state_q == StateDone);
  assign done_o = (state_q == StateDone);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ReadyWhenOffered_A, (mnt_ready_i & ~mnt_valid_o) == '0)
  `HF_ASSERT(PhysOnly_A, (mnt_valid_o != '0) |-> mnt_req_o.phys && !mnt_req_o.first)
  `HF_ASSERT(RequestKind_A, running |-> mnt_req_o.write == !op_read)
  `HF_ASSERT(RequestRow_A, running |-> mnt_req_o.row == {spare_part, row_q})
  `HF_ASSERT(RowInPart_A, running |-> row_q <= last_row)
  `HF_ASSERT(StartWhenIdle_A, start_i |-> state_q == StateIdle)
  `HF_ASSERT(RetireOnlySpares_A, (retire_valid_o != '0) |-> !spare_done_o)
  `HF_ASSERT(DoneIsFinal_A, done_o |=> done_o)
  `HF_ASSERT_KNOWN(ValidKnown_A, {mnt_valid_o, retire_valid_o, fail_valid_o})

  `HF_COVER(HomeFail_C, fail_valid_o != '0)
  `HF_COVER(BootDone_C, done_o)

endmodule : hf_boot_march
