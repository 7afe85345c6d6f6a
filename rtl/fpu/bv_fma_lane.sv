// One lane of the FPU pipeline, five stages for every operation it accepts.
// Multiply-add class operations run in one binary64 core (SEW 64 and the widening forms) or in
// two binary32 cores (SEW 32). Conversions run in two three-stage converters, on one 64-bit
// element or on two narrower ones (binary32, and the int16 of SEW 16), and the single-cycle
// operations take one stage. Both are padded so that every result leaves exactly five cycles
// after ctl_i.valid.
module bv_fma_lane #(
    parameter bv_pkg::bv_cfg_t Cfg    = bv_pkg::BvDefaultCfg,
    parameter type             ctl_t  = bv_pkg::bv_lane_ctl_t,
    parameter type             opnd_t = bv_pkg::bv_lane_opnd_t,
    parameter type             res_t  = bv_pkg::bv_lane_res_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  ctl_t  ctl_i,
    input  opnd_t opnd_i,
    output res_t  res_o
);

  import bv_pkg::*;

  localparam int unsigned LaneW = bv_pkg::dlen(Cfg) / Cfg.Lanes;
  localparam int unsigned Latency = 5;
  localparam int unsigned CvtLatency = 3;
  localparam logic [63:0] OneDouble = 64'h3ff0_0000_0000_0000;
  localparam logic [31:0] OneSingle = 32'h3f80_0000;
  localparam logic [2:0] RmRtz = 3'd1;

  typedef enum logic [1:0] {
    SrcFma  = 2'd0,
    SrcSide = 2'd1,
    SrcCvt  = 2'd2
  } src_e;

  typedef enum logic [1:0] {
    SelVs1 = 2'd0,
    SelVs2 = 2'd1,
    SelVd  = 2'd2,
    SelOne = 2'd3
  } sel_e;

  typedef struct packed {
    logic valid;
    src_e src;
    logic word;   // one 64-bit element rather than two binary32
    logic half;   // two int16 results in the low 32 bits
  } stage_t;

  if (LaneW != 64) begin : g_lane_width_check
    $error("FP lanes are 64 bits wide");
  end

  // Fields that only other lane units use
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.tag, ctl_i.narrow_hi, ctl_i.ext, ctl_i.vxrm};

  // ---------------------------------------------------------------------------
  // Decode

  bv_fpu_op_e op;
  logic       is_fma;
  logic       is_cvt;
  logic       is_est;
  logic       is_side;
  logic       word_elem;
  logic       sew64;
  logic       sew16;

  // Only the int16 conversions reach the lane at SEW 16, and they pair up like binary32
  assign op = ctl_i.op.fpu;
  assign sew64 = (ctl_i.sew == 2'd3);
  assign sew16 = (ctl_i.sew == 2'd1);
  assign word_elem = sew64 | ((ctl_i.dst_wide | ctl_i.vs2_wide) & ~sew16);

  always_comb begin
    is_fma = 1'b0;
    is_cvt = 1'b0;
    is_est = 1'b0;
    case (op)
      FpuAdd, FpuSub, FpuRsub, FpuMul, FpuMacc, FpuNmacc, FpuMsac, FpuNmsac, FpuMadd, FpuNmadd,
      FpuMsub, FpuNmsub:
      is_fma = 1'b1;
      FpuCvtXuF, FpuCvtXF, FpuCvtRtzXuF, FpuCvtRtzXF, FpuCvtFXu, FpuCvtFX, FpuCvtFF, FpuCvtRodFF:
      is_cvt = 1'b1;
      FpuRec7, FpuRsqrt7: is_est = 1'b1;
      default: ;
    endcase
  end
  assign is_side = !is_fma && !is_cvt;

  // Multiply-add operand routing: a * b + c with optional negations
  sel_e sel_a;
  sel_e sel_b;
  sel_e sel_c;
  logic neg_prod;
  logic neg_addend;
  logic mul_only;

  always_comb begin
    sel_a      = SelVs1;
    sel_b      = SelVs2;
    sel_c      = SelVd;
    neg_prod   = 1'b0;
    neg_addend = 1'b0;
    mul_only   = 1'b0;
    case (op)
      FpuAdd, FpuSub, FpuRsub: begin
        sel_a      = SelVs2;
        sel_b      = SelOne;
        sel_c      = SelVs1;
        neg_addend = (op == FpuSub);
        neg_prod   = (op == FpuRsub);
      end
      FpuMul: begin
        sel_a    = SelVs2;
        sel_b    = SelVs1;
        mul_only = 1'b1;
      end
      FpuNmacc: begin
        neg_prod   = 1'b1;
        neg_addend = 1'b1;
      end
      FpuMsac:  neg_addend = 1'b1;
      FpuNmsac: neg_prod = 1'b1;
      FpuMadd, FpuNmadd, FpuMsub, FpuNmsub: begin
        sel_b      = SelVd;
        sel_c      = SelVs2;
        neg_prod   = (op == FpuNmadd) || (op == FpuNmsub);
        neg_addend = (op == FpuNmadd) || (op == FpuMsub);
      end
      default:  ;
    endcase
  end

  // Scalar operand, NaN-boxed by decode
  logic [63:0] vs1_word;

  assign vs1_word = !ctl_i.use_scalar ? opnd_i.vs1 :
                    (sew64 ? ctl_i.scalar : {2{ctl_i.scalar[31:0]}});

  // ---------------------------------------------------------------------------
  // Multiply-add cores

  function automatic logic [63:0] pick_word(sel_e sel, logic [63:0] vs1, logic [63:0] vs2,
                                            logic [63:0] vd);
    case (sel)
      SelVs1:  return vs1;
      SelVs2:  return vs2;
      SelVd:   return vd;
      default: return OneDouble;
    endcase
  endfunction

  function automatic logic [31:0] pick_single(sel_e sel, logic [31:0] vs1, logic [31:0] vs2,
                                              logic [31:0] vd);
    case (sel)
      SelVs1:  return vs1;
      SelVs2:  return vs2;
      SelVd:   return vd;
      default: return OneSingle;
    endcase
  endfunction

  // Widening forms read vs1 and a narrow vs2 as binary32 from the low half
  function automatic logic pick_narrow(sel_e sel, logic dst_wide, logic vs2_wide);
    case (sel)
      SelVs1:  return dst_wide;
      SelVs2:  return dst_wide & ~vs2_wide;
      default: return 1'b0;
    endcase
  endfunction

  logic        word_fma_load;
  logic        word_fma_valid;
  logic        word_fma_done;
  logic [63:0] word_res;
  logic [ 4:0] word_flags;
  logic [ 1:0] single_fma_load;
  logic [ 1:0] single_fma_valid;
  logic [ 1:0] single_fma_done;
  logic [31:0] single_res       [2];
  logic [ 4:0] single_flags     [2];

  // Data registers load on the operation decode alone, because the issue decision in
  // ctl_i.valid arrives late in the cycle
  assign word_fma_load  = is_fma & word_elem & opnd_i.active[0];
  assign word_fma_valid = ctl_i.valid & word_fma_load;

  bv_fma_core #(
      .ExpW (11),
      .ManW (52),
      .Widen(1'b1)
  ) u_word_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (word_fma_valid),
      .load_i      (word_fma_load),
      .a_i         (pick_word(sel_a, vs1_word, opnd_i.vs2, opnd_i.vd)),
      .b_i         (pick_word(sel_b, vs1_word, opnd_i.vs2, opnd_i.vd)),
      .c_i         (pick_word(sel_c, vs1_word, opnd_i.vs2, opnd_i.vd)),
      .a_narrow_i  (pick_narrow(sel_a, ctl_i.dst_wide, ctl_i.vs2_wide)),
      .b_narrow_i  (pick_narrow(sel_b, ctl_i.dst_wide, ctl_i.vs2_wide)),
      .c_narrow_i  (pick_narrow(sel_c, ctl_i.dst_wide, ctl_i.vs2_wide)),
      .neg_prod_i  (neg_prod),
      .neg_addend_i(neg_addend),
      .mul_only_i  (mul_only),
      .rm_i        (ctl_i.frm),
      .valid_o     (word_fma_done),
      .res_o       (word_res),
      .fflags_o    (word_flags)
  );

  for (genvar e = 0; e < 2; e++) begin : g_single
    logic [31:0] vs1_elem;
    logic [31:0] vs2_elem;
    logic [31:0] vd_elem;

    assign vs1_elem = vs1_word[32*e+:32];
    assign vs2_elem = opnd_i.vs2[32*e+:32];
    assign vd_elem = opnd_i.vd[32*e+:32];
    assign single_fma_load[e] = is_fma & ~word_elem & opnd_i.active[e];
    assign single_fma_valid[e] = ctl_i.valid & single_fma_load[e];

    bv_fma_core #(
        .ExpW (8),
        .ManW (23),
        .Widen(1'b0)
    ) u_core (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (single_fma_valid[e]),
        .load_i      (single_fma_load[e]),
        .a_i         (pick_single(sel_a, vs1_elem, vs2_elem, vd_elem)),
        .b_i         (pick_single(sel_b, vs1_elem, vs2_elem, vd_elem)),
        .c_i         (pick_single(sel_c, vs1_elem, vs2_elem, vd_elem)),
        .a_narrow_i  (1'b0),
        .b_narrow_i  (1'b0),
        .c_narrow_i  (1'b0),
        .neg_prod_i  (neg_prod),
        .neg_addend_i(neg_addend),
        .mul_only_i  (mul_only),
        .rm_i        (ctl_i.frm),
        .valid_o     (single_fma_done[e]),
        .res_o       (single_res[e]),
        .fflags_o    (single_flags[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Single-cycle operations and estimates

  logic [63:0] misc_word_res;
  logic        misc_word_mask;
  logic        misc_word_invalid;
  logic [63:0] est_word_res;
  logic [ 4:0] est_word_flags;
  logic [31:0] misc_single_res     [2];
  logic [ 1:0] misc_single_mask;
  logic [ 1:0] misc_single_invalid;
  logic [31:0] est_single_res      [2];
  logic [ 4:0] est_single_flags    [2];

  bv_fp_misc #(
      .ExpW(11),
      .ManW(52)
  ) u_word_misc (
      .op_i     (op),
      .vs2_i    (opnd_i.vs2),
      .vs1_i    (vs1_word),
      .v0_i     (opnd_i.v0[0]),
      .res_o    (misc_word_res),
      .mask_o   (misc_word_mask),
      .invalid_o(misc_word_invalid)
  );

  bv_fp_est #(
      .ExpW(11),
      .ManW(52)
  ) u_word_est (
      .rsqrt_i (op == FpuRsqrt7),
      .value_i (opnd_i.vs2),
      .rm_i    (ctl_i.frm),
      .res_o   (est_word_res),
      .fflags_o(est_word_flags)
  );

  for (genvar e = 0; e < 2; e++) begin : g_single_side
    bv_fp_misc #(
        .ExpW(8),
        .ManW(23)
    ) u_misc (
        .op_i     (op),
        .vs2_i    (opnd_i.vs2[32*e+:32]),
        .vs1_i    (vs1_word[32*e+:32]),
        .v0_i     (opnd_i.v0[e]),
        .res_o    (misc_single_res[e]),
        .mask_o   (misc_single_mask[e]),
        .invalid_o(misc_single_invalid[e])
    );

    bv_fp_est #(
        .ExpW(8),
        .ManW(23)
    ) u_est (
        .rsqrt_i (op == FpuRsqrt7),
        .value_i (opnd_i.vs2[32*e+:32]),
        .rm_i    (ctl_i.frm),
        .res_o   (est_single_res[e]),
        .fflags_o(est_single_flags[e])
    );
  end

  logic [63:0] side_data;
  logic [ 1:0] side_mask;
  logic [ 4:0] side_flags;

  always_comb begin
    side_mask = '0;
    if (word_elem) begin
      side_data    = is_est ? est_word_res : misc_word_res;
      side_mask[0] = misc_word_mask;
      side_flags   = is_est ? est_word_flags : {misc_word_invalid, 4'd0};
      side_flags   = opnd_i.active[0] ? side_flags : '0;
    end else begin
      side_data  = is_est ? {est_single_res[1], est_single_res[0]} :
                            {misc_single_res[1], misc_single_res[0]};
      side_mask = misc_single_mask;
      side_flags = '0;
      for (int e = 0; e < 2; e++) begin
        if (opnd_i.active[e]) begin
          side_flags |= is_est ? est_single_flags[e] : {misc_single_invalid[e], 4'd0};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Conversions

  logic        cvt_src_float;
  logic        cvt_src_signed;
  logic        cvt_dst_float;
  logic        cvt_dst_signed;
  logic        cvt_round_odd;
  logic [ 2:0] cvt_rm;
  logic        cvt_src_wide;
  logic        cvt_dst_wide;
  logic        cvt_src_half;
  logic        cvt_dst_half;
  logic [ 1:0] cvt_load;
  logic [ 1:0] cvt_valid;
  logic [ 1:0] cvt_done;
  logic [63:0] cvt_res        [2];
  logic [ 4:0] cvt_flags      [2];

  always_comb begin
    cvt_src_float  = 1'b1;
    cvt_src_signed = 1'b0;
    cvt_dst_float  = 1'b0;
    cvt_dst_signed = 1'b0;
    cvt_round_odd  = 1'b0;
    cvt_rm         = ctl_i.frm;
    case (op)
      FpuCvtXF:     cvt_dst_signed = 1'b1;
      FpuCvtRtzXuF: cvt_rm = RmRtz;
      FpuCvtRtzXF: begin
        cvt_rm         = RmRtz;
        cvt_dst_signed = 1'b1;
      end
      FpuCvtFXu: begin
        cvt_src_float = 1'b0;
        cvt_dst_float = 1'b1;
      end
      FpuCvtFX: begin
        cvt_src_float  = 1'b0;
        cvt_src_signed = 1'b1;
        cvt_dst_float  = 1'b1;
      end
      FpuCvtFF:     cvt_dst_float = 1'b1;
      FpuCvtRodFF: begin
        cvt_dst_float = 1'b1;
        cvt_round_odd = 1'b1;
      end
      default:      ;
    endcase
  end

  // At SEW 16 the widening forms read int16 pairs from the low 32 bits
  assign cvt_src_wide = sew64 | (ctl_i.vs2_wide & ~sew16);
  assign cvt_dst_wide = sew64 | (ctl_i.dst_wide & ~sew16);
  assign cvt_src_half = sew16 & ctl_i.dst_wide;
  assign cvt_dst_half = sew16 & ctl_i.vs2_wide;

  for (genvar e = 0; e < 2; e++) begin : g_cvt
    logic [63:0] cvt_src;

    if (e == 0) begin : g_low
      assign cvt_src = opnd_i.vs2;
    end else begin : g_high
      assign cvt_src = cvt_src_half ? {48'd0, opnd_i.vs2[31:16]} : {32'd0, opnd_i.vs2[63:32]};
    end

    assign cvt_load[e]  = is_cvt & opnd_i.active[e] & ((e == 0) | ~word_elem);
    assign cvt_valid[e] = ctl_i.valid & is_cvt & opnd_i.active[e] & ((e == 0) | ~word_elem);

    bv_fp_cvt u_cvt (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (cvt_valid[e]),
        .load_i      (cvt_load[e]),
        .src_i       (cvt_src),
        .src_float_i (cvt_src_float),
        .src_wide_i  ((e == 0) ? cvt_src_wide : 1'b0),
        .src_half_i  (cvt_src_half),
        .src_signed_i(cvt_src_signed),
        .dst_float_i (cvt_dst_float),
        .dst_wide_i  ((e == 0) ? cvt_dst_wide : 1'b0),
        .dst_half_i  (cvt_dst_half),
        .dst_signed_i(cvt_dst_signed),
        .rm_i        (cvt_rm),
        .round_odd_i (cvt_round_odd),
        .valid_o     (cvt_done[e]),
        .res_o       (cvt_res[e]),
        .fflags_o    (cvt_flags[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage control and the padding pipe of the short operations

  stage_t        stage_q     [Latency];
  logic   [63:0] side_data_q [Latency];
  logic   [ 1:0] side_mask_q [Latency];
  logic   [ 4:0] side_flags_q[Latency];
  stage_t        stage_in;

  assign stage_in = '{
          valid: ctl_i.valid,
          src: is_fma ? SrcFma : (is_cvt ? SrcCvt : SrcSide),
          word: word_elem,
          half: cvt_dst_half
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      stage_q[0] <= stage_in;
      for (int s = 1; s < Latency; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  // Conversion results join the pipe after their third stage
  always_ff @(posedge clk_i) begin
    if (is_side) begin
      side_data_q[0]  <= side_data;
      side_mask_q[0]  <= side_mask;
      side_flags_q[0] <= side_flags;
    end
    for (int s = 1; s < Latency; s++) begin
      if (stage_q[s-1].valid) begin
        if ((s == CvtLatency) && (stage_q[s-1].src == SrcCvt)) begin
          if (stage_q[s-1].word) begin
            side_data_q[s] <= cvt_res[0];
          end else if (stage_q[s-1].half) begin
            side_data_q[s] <= {32'd0, cvt_res[1][15:0], cvt_res[0][15:0]};
          end else begin
            side_data_q[s] <= {cvt_res[1][31:0], cvt_res[0][31:0]};
          end
          side_mask_q[s]  <= '0;
          side_flags_q[s] <= cvt_flags[0] | cvt_flags[1];
        end else begin
          side_data_q[s]  <= side_data_q[s-1];
          side_mask_q[s]  <= side_mask_q[s-1];
          side_flags_q[s] <= side_flags_q[s-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result

  stage_t out_stage;
  logic   unused_out_half;  // the int16 packing is done where the converters leave

  assign out_stage = stage_q[Latency-1];
  assign unused_out_half = out_stage.half;

  always_comb begin
    res_o = '0;
    res_o.valid = out_stage.valid;
    if (out_stage.valid) begin
      if (out_stage.src == SrcFma) begin
        res_o.data   = out_stage.word ? word_res : {single_res[1], single_res[0]};
        res_o.fflags = word_flags | single_flags[0] | single_flags[1];
      end else begin
        res_o.data      = side_data_q[Latency-1];
        res_o.mask[1:0] = side_mask_q[Latency-1];
        res_o.fflags    = side_flags_q[Latency-1];
      end
    end
  end

`ifndef SYNTHESIS
  // Every accepted operation returns exactly Latency cycles later
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.valid |-> ##Latency res_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_o.valid |-> $past(
      ctl_i.valid, Latency
  ));

  // SEW 16 carries only the int16 conversions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_i.valid && sew16 |-> is_cvt && (ctl_i.dst_wide ^ ctl_i.vs2_wide));

  // Divide and square root belong to the iterative lane
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_i.valid |-> !(op inside {FpuDiv, FpuRdiv, FpuSqrt}));

  // Cores and converters report only for their own operation class and element width
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_fma_done |-> out_stage.valid && (out_stage.src == SrcFma) && out_stage.word);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (single_fma_done != '0) |->
                   out_stage.valid && (out_stage.src == SrcFma) && !out_stage.word);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cvt_done != '0) |-> stage_q[CvtLatency-1].valid &&
                                        (stage_q[CvtLatency-1].src == SrcCvt));

  // Flags only travel with a result
  assert property (@(posedge clk_i) disable iff (!rst_ni) !res_o.valid |-> (res_o.fflags == '0));
`endif

endmodule
