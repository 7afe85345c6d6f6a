// Integer reduction datapath: an element-wise accumulator EG, then a log-step butterfly fold.
// Every source EG is combined into the accumulator element by element, with inactive elements
// replaced by the identity of the operation. The fold then combines the two halves of the
// accumulator once per cycle until one element is left, which is combined with vs1[0]. A source
// EG is registered once its inactive elements are replaced and accumulated in the next cycle, so
// the fold starts a cycle after the last step.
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
    input  logic        [bv_pkg::dlen(Cfg)/8-1:0] v0_elems_i,    // v0 bits of this EG
    input  logic                                  fold_i,
    output logic                                  next_o,        // done_o follows
    output logic                                  done_o,
    output logic        [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic        [bv_pkg::dlen(Cfg)/8-1:0] be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned LevelW = 3;

  // Step register: the source EG with its inactive elements replaced, and the operation
  logic                   stage_valid_q;
  logic                   stage_first_q;
  logic        [Dlen-1:0] stage_source_q;
  bv_perm_op_e            op_q;
  logic        [     1:0] sew_q;
  logic                   fold_go;

  logic                   widen;
  logic                   widen_signed;
  logic        [     1:0] work_sew;

  assign widen        = (op_q == PrmWredsumu) || (op_q == PrmWredsum);
  assign widen_signed = (op_q == PrmWredsum);
  assign work_sew     = widen ? sew_q + 2'd1 : sew_q;

  // Element-wise operation over a whole EG at element width 8 << ew. Every 64-bit word is added
  // as 72 bits with a spare bit above each byte: the spare bit passes the carry on inside an
  // element and stops it at an element boundary, where it also takes the element's carry out.
  // Min and max subtract on the same adder and read the borrow from there.
  function automatic logic [Dlen-1:0] simd_op(bv_perm_op_e op, logic [1:0] ew, logic [Dlen-1:0] a,
                                              logic [Dlen-1:0] b);
    logic [Dlen-1:0] r;
    logic subtract;
    logic signed_cmp;
    subtract   = op inside {PrmRedminu, PrmRedmin, PrmRedmaxu, PrmRedmax};
    signed_cmp = op inside {PrmRedmin, PrmRedmax};
    for (int unsigned w = 0; w < Dlen / 64; w++) begin
      logic [71:0] wide_a;
      logic [71:0] wide_b;
      logic [71:0] sum;
      logic [ 7:0] less;
      for (int unsigned j = 0; j < 8; j++) begin
        logic top;
        top = ((j + 1) & ((1 << ew) - 1)) == 0;
        wide_a[9*j+:8] = a[64*w+8*j+:8];
        wide_b[9*j+:8] = subtract ? ~b[64*w+8*j+:8] : b[64*w+8*j+:8];
        wide_a[9*j+8] = subtract || !top;
        wide_b[9*j+8] = subtract && top;
      end
      sum = wide_a + wide_b + 72'(subtract);

      // Borrow of each element, seen from every byte of it
      for (int unsigned j = 0; j < 8; j++) begin
        logic [2:0] top_byte;
        logic a_sign;
        logic b_sign;
        top_byte = 3'(j) | 3'((1 << ew) - 1);
        a_sign   = a[64*w+8*top_byte+7];
        b_sign   = b[64*w+8*top_byte+7];
        less[j]  = (signed_cmp && (a_sign != b_sign)) ? a_sign : !sum[9*top_byte+8];
      end

      for (int unsigned j = 0; j < 8; j++) begin
        logic [7:0] a_byte;
        logic [7:0] b_byte;
        a_byte = a[64*w+8*j+:8];
        b_byte = b[64*w+8*j+:8];
        case (op)
          PrmRedand: r[64*w+8*j+:8] = a_byte & b_byte;
          PrmRedor: r[64*w+8*j+:8] = a_byte | b_byte;
          PrmRedxor: r[64*w+8*j+:8] = a_byte ^ b_byte;
          PrmRedminu, PrmRedmin: r[64*w+8*j+:8] = less[j] ? a_byte : b_byte;
          PrmRedmaxu, PrmRedmax: r[64*w+8*j+:8] = less[j] ? b_byte : a_byte;
          default: r[64*w+8*j+:8] = sum[9*j+:8];
        endcase
      end
    end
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
  logic [MaxElems-1:0] in_count;
  logic [MaxElems-1:0] active;
  logic [    Dlen-1:0] active_bits;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      in_count[k] = (k >> elem_log_i) == 0;
    end
    active = in_count & MaxElems'(elems_below(ElemW'(vl_i), step_i, elem_log_i)) &
        (v0_elems_i | {MaxElems{vm_i}});
    for (int b = 0; b < Dlen; b++) begin
      active_bits[b] = active[(b>>3)>>sew_i];
    end
  end

  // Source EG with inactive elements replaced, registered with the operation
  logic [Dlen-1:0] source;

  assign source = (vs2_i & active_bits) | (identity(op_i, sew_i) & ~active_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_first_q <= 1'b0;
      op_q          <= PrmRedsum;
      sew_q         <= '0;
    end else begin
      stage_valid_q <= step_valid_i;
      if (step_valid_i) begin
        stage_first_q <= step_first_i;
        op_q          <= op_i;
        sew_q         <= sew_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      stage_source_q <= source;
    end
  end

  // Registered source, widened into two halves when needed
  logic [Dlen-1:0] wide_lo;
  logic [Dlen-1:0] wide_hi;

  always_comb begin
    wide_lo = '0;
    wide_hi = '0;
    case (sew_q)
      2'd0: begin
        for (int k = 0; k < Dlen / 16; k++) begin
          wide_lo[k*16+:16] = widen_signed ? 16'($signed(stage_source_q[k*8+:8])) :
              16'(stage_source_q[k*8+:8]);
          wide_hi[k*16+:16] = widen_signed ? 16'($signed(stage_source_q[Dlen/2+k*8+:8])) :
              16'(stage_source_q[Dlen/2+k*8+:8]);
        end
      end
      2'd1: begin
        for (int k = 0; k < Dlen / 32; k++) begin
          wide_lo[k*32+:32] = widen_signed ? 32'($signed(stage_source_q[k*16+:16])) :
              32'(stage_source_q[k*16+:16]);
          wide_hi[k*32+:32] = widen_signed ? 32'($signed(stage_source_q[Dlen/2+k*16+:16])) :
              32'(stage_source_q[Dlen/2+k*16+:16]);
        end
      end
      default: begin
        for (int k = 0; k < Dlen / 64; k++) begin
          wide_lo[k*64+:64] = widen_signed ? 64'($signed(stage_source_q[k*32+:32])) :
              64'(stage_source_q[k*32+:32]);
          wide_hi[k*64+:64] = widen_signed ? 64'($signed(stage_source_q[Dlen/2+k*32+:32])) :
              64'(stage_source_q[Dlen/2+k*32+:32]);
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
  logic        [  Dlen-1:0] acc_half;
  logic        [  Dlen-1:0] step_a;
  logic        [  Dlen-1:0] step_b;
  logic        [  Dlen-1:0] fold_b;
  bv_perm_op_e              red_op;

  assign levels = LevelW'(DlenLog2 - 3) - LevelW'(work_sew);

  // Upper half of the live part of the accumulator, one case per fold level
  always_comb begin
    acc_half = '0;
    for (int unsigned l = 0; l < DlenLog2 - 3; l++) begin
      if (level_q == LevelW'(l)) begin
        acc_half = acc_q >> (Dlen >> (l + 1));
      end
    end
  end

  assign red_op    = widen ? PrmRedsum : op_q;
  assign acc_start = stage_first_q ? identity(red_op, work_sew) : acc_q;
  // The widening sum adds both halves in one carry-save row, to keep one adder in the stage
  assign carry_row = ((acc_start & wide_lo) | (acc_start & wide_hi) | (wide_lo & wide_hi)) << 1;
  assign step_a    = widen ? acc_start ^ wide_lo ^ wide_hi : acc_start;
  assign step_b    = widen ? carry_row & ~element_lsb(work_sew) : stage_source_q;
  assign acc_step  = simd_op(red_op, work_sew, step_a, step_b);

  // The fold and the final combine with vs1[0] share one adder
  assign fold_b   = (level_q == levels) ? Dlen'(scalar_q) : acc_half;
  assign acc_fold = simd_op(red_op, work_sew, acc_q, fold_b);

  // The fold waits for the last source EG to leave the step register
  assign fold_go = fold_i && !stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (step_valid_i) begin
      level_q <= '0;
    end else if (fold_go && (level_q != levels)) begin
      level_q <= level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      acc_q <= acc_step;
    end else if (fold_go && (level_q != levels)) begin
      acc_q <= acc_fold;
    end
    if (step_valid_i && step_first_i) begin
      scalar_q <= vs1_i;
    end
  end

  // Element 0 of the result
  assign next_o = fold_go && (level_q == levels - 1'b1);
  assign done_o = fold_go && (level_q == levels);

  always_comb begin
    data_o = acc_fold;
    be_o   = DlenBytes'((1 << (1 << work_sew)) - 1);
  end

`ifndef SYNTHESIS
  a_next_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_o |=> done_o || !fold_i);
  a_fold_after_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold_i |-> !step_valid_i);
`endif

endmodule
