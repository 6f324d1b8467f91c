// ----------------------------------------------------------------------------
// hf_fifo.sv : flop-based synchronous FIFO
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_fifo #(
    parameter int unsigned Width       = 8,
    parameter int unsigned Depth       = 8,
    // Pop with push on an empty FIFO takes the entry as it arrives
    parameter bit          PassThrough = 1'b0,
    parameter int unsigned CountW      = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Assertion disable clauses sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    output logic             full_o,

    input  logic             pop_i,
    output logic [Width-1:0] pop_data_o,
    output logic             empty_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  logic [PtrW-1:0] wr_ptr_d, wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d, rd_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic write_en;
  logic read_en;

  assign write_en = push_i;
  assign read_en  = pop_i;

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (write_en) begin
      wr_ptr_d = (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
    end

    if (read_en) begin
      rd_ptr_d = (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
    end

    if (write_en && !read_en) begin
      count_d = count_q + 1'b1;
    end else if (read_en && !write_en) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  assign full_o  = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Entries hold data only, so they carry no reset.
  logic [Width-1:0] slot_q[Depth];

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      slot_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = slot_q[rd_ptr_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(FifoNoOverflow, push_i |-> (!full_o || pop_i))
  `HF_ASSERT(FifoNoUnderflow, pop_i |-> (!empty_o || (PassThrough && push_i)))
  `HF_ASSERT(FifoCountBound, count_q <= CountW'(Depth))
  `HF_ASSERT(FifoPointersMatch,
             (count_q == '0 || count_q == CountW'(Depth)) |-> (wr_ptr_q == rd_ptr_q))
  `HF_ASSERT(FifoHeadStable, (!empty_o && !pop_i) |=> $stable(pop_data_o))
  `HF_ASSERT_KNOWN(FifoControlKnown, {push_i, pop_i})

endmodule : hf_fifo
