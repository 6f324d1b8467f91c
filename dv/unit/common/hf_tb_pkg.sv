// ----------------------------------------------------------------------------
// hf_tb_pkg.sv : unit testbench random source and Hsiao model
// ----------------------------------------------------------------------------

package hf_tb_pkg;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // Own generator so that a seed gives the same stimulus on every simulator.
  class tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678_9ABC_DEF1;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Uniform in 0 .. limit-1
    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) return 0;
      value = next() >> 16;
      return int'(value % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [71:0] word72();
      return {next() [7:0], next()};
    endfunction
  endclass

  // ==========================================================================
  // Hsiao (72,64) model
  // ==========================================================================

  // Data bits 0..55 take the weight-3 bytes in increasing order, data bits
  // 56..63 take 8'h1F rotated left by 0..7, check bit j takes 1 << j.
  function automatic logic [7:0] build_column(int unsigned bit_index);
    int unsigned count;
    logic [7:0] rotated;
    count = 0;
    if (bit_index < 56) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == 3) begin
          if (count == bit_index) return value[7:0];
          count++;
        end
      end
    end else if (bit_index < 64) begin
      rotated = 8'h1F;
      for (int step = 0; step < int'(bit_index) - 56; step++) rotated = {rotated[6:0], rotated[7]};
      return rotated;
    end
    return 8'(1 << (bit_index - 64));
  endfunction

  logic [7:0] column_table[72];
  bit column_ready = 1'b0;

  function automatic logic [7:0] hsiao_column(int unsigned bit_index);
    if (!column_ready) begin
      for (int i = 0; i < 72; i++) column_table[i] = build_column(i);
      column_ready = 1'b1;
    end
    return column_table[bit_index];
  endfunction

  function automatic logic [7:0] hsiao_syndrome(logic [71:0] code);
    logic [7:0] syndrome;
    syndrome = '0;
    for (int i = 0; i < 72; i++) if (code[i]) syndrome ^= hsiao_column(i);
    return syndrome;
  endfunction

  function automatic logic [71:0] hsiao_encode(logic [63:0] data);
    logic [7:0] check;
    check = '0;
    for (int i = 0; i < 64; i++) if (data[i]) check ^= hsiao_column(i);
    return {check, data};
  endfunction

  // Status codes follow hf_pkg::ecc_status_e
  localparam logic [1:0] StClean = 2'd0;
  localparam logic [1:0] StCorrected = 2'd1;
  localparam logic [1:0] StPair = 2'd2;
  localparam logic [1:0] StUncorr = 2'd3;

  typedef struct {
    logic [71:0] code;
    logic [1:0]  status;
    int          bitpos;
  } decode_t;

  // Decode with an optional known pair (p, q)
  function automatic decode_t hsiao_decode(logic [71:0] code, bit pair_valid, int p, int q);
    decode_t    result;
    logic [7:0] syndrome;
    syndrome = hsiao_syndrome(code);
    result.code = code;
    result.status = StUncorr;
    result.bitpos = -1;
    if (syndrome == 0) begin
      result.status = StClean;
      return result;
    end
    for (int i = 0; i < 72; i++) begin
      if (syndrome == hsiao_column(i)) begin
        result.code[i] = ~code[i];
        result.status  = StCorrected;
        result.bitpos  = i;
        return result;
      end
    end
    if (pair_valid && p != q && syndrome == (hsiao_column(p) ^ hsiao_column(q))) begin
      result.code[p] = ~code[p];
      result.code[q] = ~code[q];
      result.status  = StPair;
    end
    return result;
  endfunction

endpackage : hf_tb_pkg
