// Element helpers shared by the integer lane datapaths
package bv_simd_pkg;

  localparam int unsigned LaneW = 64;
  localparam int unsigned MaxElems = 8;

  typedef logic [LaneW-1:0] word_t;
  typedef logic [MaxElems-1:0] elem_bits_t;

  // Low element of value repeated across the lane word; size is log2 of element bytes
  function automatic word_t broadcast(logic [63:0] value, logic [1:0] size);
    unique case (size)
      2'd0: return {8{value[7:0]}};
      2'd1: return {4{value[15:0]}};
      2'd2: return {2{value[31:0]}};
      default: return value;
    endcase
  endfunction

  // One bit per element spread over the element's bits
  function automatic word_t expand_bits(elem_bits_t bits, logic [1:0] size);
    word_t out;
    for (int b = 0; b < LaneW; b++) begin
      unique case (size)
        2'd0: out[b] = bits[b/8];
        2'd1: out[b] = bits[b/16];
        2'd2: out[b] = bits[b/32];
        default: out[b] = bits[0];
      endcase
    end
    return out;
  endfunction

  function automatic elem_bits_t top_bits(word_t value, logic [1:0] size);
    elem_bits_t out;
    out = '0;
    unique case (size)
      2'd0: for (int e = 0; e < 8; e++) out[e] = value[e*8+7];
      2'd1: for (int e = 0; e < 4; e++) out[e] = value[e*16+15];
      2'd2: for (int e = 0; e < 2; e++) out[e] = value[e*32+31];
      default: out[0] = value[63];
    endcase
    return out;
  endfunction

  function automatic elem_bits_t zero_elems(word_t value, logic [1:0] size);
    elem_bits_t byte_zero;
    elem_bits_t out;
    for (int k = 0; k < 8; k++) byte_zero[k] = (value[k*8+:8] == '0);
    out = '0;
    unique case (size)
      2'd0: out = byte_zero;
      2'd1: for (int e = 0; e < 4; e++) out[e] = &byte_zero[e*2+:2];
      2'd2: for (int e = 0; e < 2; e++) out[e] = &byte_zero[e*4+:4];
      default: out[0] = &byte_zero;
    endcase
    return out;
  endfunction

  // Elements present at this size
  function automatic elem_bits_t elem_mask(logic [1:0] size);
    return elem_bits_t'(8'hff >> (8 - (8 >> size)));
  endfunction

  // Log-depth count of leading zeros, 64 for a zero word
  function automatic logic [6:0] count_leading_zeros(word_t value);
    logic [6:0] count;
    word_t v;
    count = '0;
    v = value;
    for (int level = 5; level >= 0; level--) begin
      if ((v >> (LaneW - (1 << level))) == '0) begin
        count = count + 7'(1 << level);
        v = v << (1 << level);
      end
    end
    if (!v[LaneW-1]) count = count + 7'd1;
    return count;
  endfunction

endpackage
