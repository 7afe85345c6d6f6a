// Integer reduction datapath: an element-wise accumulator EG, then a log-step butterfly fold.
// Every source EG is combined into the accumulator element by element, with inactive elements
// replaced by the identity of the operation. The fold then combines the two halves of the
// accumulator once per cycle until one element is left, which is combined with vs1[0].
module bv_perm_red
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  bv_perm_op_e                           op_i,
    input  logic        [                    1:0] sew_i,
    input  logic                                  vm_i,
    input  logic        [             UopVlW-1:0] vl_i,
    input  logic        [               LogW-1:0] elem_log_i,
    input  logic                                  step_valid_i,
    input  logic                                  step_first_i,
    input  logic        [              StepW-1:0] step_i,
    input  logic        [                   63:0] vs1_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] vs2_i,
    input  logic        [           Cfg.Vlen-1:0] v0_i,
    input  logic                                  fold_i,
    output logic                                  done_o,
    output logic        [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic        [bv_pkg::dlen(Cfg)/8-1:0] be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned Vlen = Cfg.Vlen;
  localparam int unsigned LevelW = 3;

  logic       widen;
  logic       widen_signed;
  logic [1:0] work_sew;

  assign widen        = (op_i == PrmWredsumu) || (op_i == PrmWredsum);
  assign widen_signed = (op_i == PrmWredsum);
  assign work_sew     = widen ? sew_i + 2'd1 : sew_i;

  // One element of the operation on sign- or zero-extended 64-bit values
  function automatic logic [63:0] elem_op(bv_perm_op_e op, logic [63:0] a, logic [63:0] b);
    case (op)
      PrmRedand:  return a & b;
      PrmRedor:   return a | b;
      PrmRedxor:  return a ^ b;
      PrmRedminu: return (a < b) ? a : b;
      PrmRedmin:  return ($signed(a) < $signed(b)) ? a : b;
      PrmRedmaxu: return (a > b) ? a : b;
      PrmRedmax:  return ($signed(a) > $signed(b)) ? a : b;
      default:    return a + b;
    endcase
  endfunction

  // Element-wise operation over a whole EG at element width 8 << ew
  function automatic logic [Dlen-1:0] simd_op(bv_perm_op_e op, logic [1:0] ew, logic [Dlen-1:0] a,
                                              logic [Dlen-1:0] b);
    logic [Dlen-1:0] r;
    logic signed_ext;
    signed_ext = (op == PrmRedmin) || (op == PrmRedmax);
    r = '0;
    case (ew)
      2'd0: begin
        for (int k = 0; k < Dlen / 8; k++) begin
          r[k*8+:8] = 8'(elem_op(
              op,
              signed_ext ? 64'($signed(
                  a[k*8+:8]
              )) : 64'(a[k*8+:8]),
              signed_ext ? 64'($signed(
                  b[k*8+:8])) : 64'(b[k*8+:8])
          ));
        end
      end
      2'd1: begin
        for (int k = 0; k < Dlen / 16; k++) begin
          r[k*16+:16] = 16'(elem_op(
              op,
              signed_ext ? 64'($signed(
                  a[k*16+:16]
              )) : 64'(a[k*16+:16]),
              signed_ext ? 64'($signed(
                  b[k*16+:16])) : 64'(b[k*16+:16])
          ));
        end
      end
      2'd2: begin
        for (int k = 0; k < Dlen / 32; k++) begin
          r[k*32+:32] = 32'(elem_op(
              op,
              signed_ext ? 64'($signed(
                  a[k*32+:32]
              )) : 64'(a[k*32+:32]),
              signed_ext ? 64'($signed(
                  b[k*32+:32])) : 64'(b[k*32+:32])
          ));
        end
      end
      default: begin
        for (int k = 0; k < Dlen / 64; k++) begin
          r[k*64+:64] = elem_op(op, a[k*64+:64], b[k*64+:64]);
        end
      end
    endcase
    return r;
  endfunction

  // Bit 0 of every element at width 8 << ew
  function automatic logic [Dlen-1:0] element_lsb(logic [1:0] ew);
    logic [Dlen-1:0] r;
    r = '0;
    for (int b = 0; b < Dlen; b += 8) begin
      if ((b & ((8 << ew) - 1)) == 0) begin
        r[b] = 1'b1;
      end
    end
    return r;
  endfunction

  // Identity element replicated at width 8 << ew
  function automatic logic [Dlen-1:0] identity(bv_perm_op_e op, logic [1:0] ew);
    logic [63:0] one;
    logic [Dlen-1:0] r;
    case (op)
      PrmRedand, PrmRedminu: one = '1;
      PrmRedmin: one = (64'h1 << ((8 << ew) - 1)) - 1;
      PrmRedmax: one = 64'h1 << ((8 << ew) - 1);
      default: one = '0;
    endcase
    case (ew)
      2'd0: r = {(Dlen / 8) {one[7:0]}};
      2'd1: r = {(Dlen / 16) {one[15:0]}};
      2'd2: r = {(Dlen / 32) {one[31:0]}};
      default: r = {(Dlen / 64) {one}};
    endcase
    return r;
  endfunction

  // Active elements of this source EG
  int unsigned elem_base;
  int unsigned elem_count;
  logic [MaxElems-1:0] active;
  logic [Vlen-1:0] v0_window;
  logic [Dlen-1:0] active_bits;

  always_comb begin
    elem_base  = 32'(step_i) << elem_log_i;
    elem_count = 32'd1 << elem_log_i;
    v0_window  = v0_i >> elem_base;
    for (int unsigned k = 0; k < MaxElems; k++) begin
      active[k] = (k < elem_count) && ((elem_base + k) < 32'(vl_i)) && (vm_i || v0_window[k]);
    end
    active_bits = '0;
    for (int b = 0; b < Dlen; b++) begin
      active_bits[b] = active[(b>>3)>>sew_i];
    end
  end

  // Source EG with inactive elements replaced, widened into two halves when needed
  logic [Dlen-1:0] source;
  logic [Dlen-1:0] wide_lo;
  logic [Dlen-1:0] wide_hi;

  always_comb begin
    source  = (vs2_i & active_bits) | (identity(op_i, sew_i) & ~active_bits);
    wide_lo = '0;
    wide_hi = '0;
    case (sew_i)
      2'd0: begin
        for (int k = 0; k < Dlen / 16; k++) begin
          wide_lo[k*16+:16] = widen_signed ? 16'($signed(source[k*8+:8])) : 16'(source[k*8+:8]);
          wide_hi[k*16+:16] = widen_signed ? 16'($signed(source[Dlen/2+k*8+:8])) :
              16'(source[Dlen/2+k*8+:8]);
        end
      end
      2'd1: begin
        for (int k = 0; k < Dlen / 32; k++) begin
          wide_lo[k*32+:32] = widen_signed ? 32'($signed(source[k*16+:16])) : 32'(source[k*16+:16]);
          wide_hi[k*32+:32] = widen_signed ? 32'($signed(source[Dlen/2+k*16+:16])) :
              32'(source[Dlen/2+k*16+:16]);
        end
      end
      default: begin
        for (int k = 0; k < Dlen / 64; k++) begin
          wide_lo[k*64+:64] = widen_signed ? 64'($signed(source[k*32+:32])) : 64'(source[k*32+:32]);
          wide_hi[k*64+:64] = widen_signed ? 64'($signed(source[Dlen/2+k*32+:32])) :
              64'(source[Dlen/2+k*32+:32]);
        end
      end
    endcase
  end

  // Accumulate, then fold
  logic        [  Dlen-1:0] acc_q;
  logic        [  Dlen-1:0] acc_start;
  logic        [  Dlen-1:0] acc_step;
  logic        [  Dlen-1:0] carry_row;
  logic        [  Dlen-1:0] acc_fold;
  logic        [      63:0] scalar_q;
  logic        [LevelW-1:0] level_q;
  logic        [LevelW-1:0] levels;
  int unsigned              half_bits;

  assign levels = LevelW'(DlenLog2 - 3) - LevelW'(work_sew);
  assign half_bits = Dlen >> (32'(level_q) + 1);
  assign acc_start = step_first_i ? identity(widen ? PrmRedsum : op_i, work_sew) : acc_q;
  // The widening sum adds both halves in one carry-save row, to keep one adder in the stage
  assign carry_row = ((acc_start & wide_lo) | (acc_start & wide_hi) | (wide_lo & wide_hi)) << 1;
  assign acc_step = widen ? simd_op(
      PrmRedsum, work_sew, acc_start ^ wide_lo ^ wide_hi, carry_row & ~element_lsb(work_sew)
  ) : simd_op(
      op_i, work_sew, acc_start, source
  );
  assign acc_fold = simd_op(op_i, work_sew, acc_q, acc_q >> half_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (step_valid_i) begin
      level_q <= '0;
    end else if (fold_i && (level_q != levels)) begin
      level_q <= level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      acc_q <= acc_step;
    end else if (fold_i && (level_q != levels)) begin
      acc_q <= acc_fold;
    end
    if (step_valid_i && step_first_i) begin
      scalar_q <= vs1_i;
    end
  end

  // Element 0 of the result
  logic [Dlen-1:0] final_value;

  assign final_value = simd_op(widen ? PrmRedsum : op_i, work_sew, acc_q, Dlen'(scalar_q));
  assign done_o      = fold_i && (level_q == levels);

  always_comb begin
    data_o = final_value;
    be_o   = DlenBytes'((1 << (1 << work_sew)) - 1);
  end

endmodule
