// Read EGs and step record of the next permute step, decoded from the issuing context and the
// sequencer counters
module bv_perm_step
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input bv_perm_kind_e              kind_i,
    input bv_perm_op_e                op_i,
    input logic          [       1:0] sew_i,
    input logic          [       4:0] vs1_i,
    input logic          [       4:0] vs2_i,
    input logic          [       4:0] vd_i,
    input logic          [      63:0] scalar_i,
    input logic          [UopVlW-1:0] vl_i,
    input logic          [ ElemW-1:0] vlmax_i,
    input logic          [ ElemW-1:0] offset_i,
    input logic          [  LogW-1:0] elem_log_i,
    input logic          [   StepW:0] group_egs_i,
    input logic          [ StepW-1:0] step_last_i,
    input logic          [ StepW-1:0] sub_last_i,
    input logic          [       1:0] index_steps_i,

    // Sequencer
    input logic [ CtxW-1:0] ctx_i,
    input logic             first_i,
    input logic             last_i,
    input logic [StepW-1:0] step_i,
    input logic [StepW-1:0] sub_i,

    output logic  [NumOperands-1:0]             rd_use_o,
    output logic  [NumOperands-1:0][RegEgW-1:0] rd_eg_o,
    output step_t                               info_o,
    output logic                                src_in_group_o
);

  localparam int unsigned DlenLog2 = $clog2(bv_pkg::dlen(Cfg));
  localparam int unsigned EprLog2 = $clog2(bv_pkg::egs_per_reg(Cfg));

  logic signed [StepW+1:0] src_index;
  logic signed [StepW+1:0] prev_index;
  logic        [StepW-1:0] gather_index_eg;
  logic        [StepW-1:0] gather_src;
  logic                    src_in_group;
  logic                    prev_in_group;
  logic                    src_read;
  logic                    prev_read;
  logic                    mask_read;

  // Source EGs of a slide step: the upper one (src) is new to the window, the lower one (prev)
  // is kept from the step before, or read with it in the first step.
  always_comb begin
    logic signed [StepW+1:0] shift_egs;
    logic                    is_down;
    logic                    split;
    logic        [     31:0] src_base;
    logic        [     31:0] needed_end;
    shift_egs = (StepW + 2)'(32'(offset_i) >> elem_log_i);
    is_down = (op_i == PrmSlidedown) || (op_i == PrmSlide1down);
    split = (32'(offset_i) & ((32'd1 << elem_log_i) - 1)) != '0;
    src_index = (StepW + 2)'(step_i);
    if (kind_i == KindSlide) begin
      src_index = is_down ? src_index + shift_egs + 1 : src_index - shift_egs;
    end
    prev_index = src_index - 1;
    src_in_group = (src_index >= 0) && (src_index < $signed({1'b0, group_egs_i}));
    prev_in_group = (prev_index >= 0) && (prev_index < $signed({1'b0, group_egs_i}));

    // A slide down reads its upper EG in the last step only if an element below vl takes from
    // it. One-EG slides often need a single read that way.
    src_base = 32'(src_index) << elem_log_i;
    needed_end = 32'(vl_i) + 32'(offset_i) - 32'(op_i == PrmSlide1down);
    src_read = src_in_group;
    if (is_down && last_i) begin
      src_read = src_in_group && split && (src_base < needed_end);
    end
    prev_read = (kind_i == KindSlide) && first_i && prev_in_group && (is_down || split);
  end

  assign src_in_group_o = src_in_group;

  // One mask EG serves 8 << sew source EGs of a compress, so only the first of them reads it
  assign mask_read = (step_i != step_last_i)
      && (first_i || ((32'(step_i) & ((32'd8 << sew_i) - 1)) == '0));

  // Gather sub-steps: index EGs of vs1 first, then every source EG of vs2
  assign gather_index_eg = (op_i == PrmRgatherei16)
      ? StepW'(((32'(step_i) << elem_log_i) >> (DlenLog2 - 4)) + 32'(sub_i)) : step_i;
  assign gather_src = sub_i - StepW'(index_steps_i);

  always_comb begin
    rd_use_o = '0;
    rd_eg_o = '0;
    rd_eg_o[OpndVs1] = reg_eg(vs1_i, '0, EprLog2);
    rd_eg_o[OpndVs2] = reg_eg(vs2_i, step_i, EprLog2);
    rd_eg_o[OpndVd] = reg_eg(vd_i, '0, EprLog2);
    case (kind_i)
      KindToScalar, KindCopy: rd_use_o[OpndVs2] = 1'b1;
      KindSlide: begin
        rd_use_o[OpndVs2] = src_read;
        rd_eg_o[OpndVs2]  = reg_eg(vs2_i, StepW'(src_index), EprLog2);
        rd_use_o[OpndVd]  = prev_read;
        rd_eg_o[OpndVd]   = reg_eg(vs2_i, StepW'(prev_index), EprLog2);
      end
      KindReduce, KindFred: begin
        rd_use_o[OpndVs2] = 1'b1;
        rd_use_o[OpndVs1] = (step_i == '0);
      end
      KindGather: begin
        if (sub_i < StepW'(index_steps_i)) begin
          rd_use_o[OpndVs1] = 1'b1;
          rd_eg_o[OpndVs1]  = reg_eg(vs1_i, gather_index_eg, EprLog2);
        end else begin
          rd_use_o[OpndVs2] = 1'b1;
          rd_eg_o[OpndVs2]  = reg_eg(vs2_i, gather_src, EprLog2);
        end
      end
      KindGatherScalar: begin
        rd_use_o[OpndVs2] = (scalar_i < 64'(vlmax_i));
        rd_eg_o[OpndVs2]  = reg_eg(vs2_i, StepW'(scalar_i >> elem_log_i), EprLog2);
      end
      KindCompress: begin
        rd_use_o[OpndVs2] = (step_i != step_last_i);
        rd_use_o[OpndVs1] = mask_read;
        rd_eg_o[OpndVs1]  = reg_eg(vs1_i, step_i >> (32'(sew_i) + 32'd3), EprLog2);
      end
      default: rd_use_o = '0;
    endcase
  end

  always_comb begin
    info_o            = '0;
    info_o.ctx        = ctx_i;
    info_o.first      = first_i;
    info_o.last       = last_i;
    info_o.prev_valid = prev_read;
    info_o.src_valid  = src_read || (kind_i != KindSlide);
    info_o.step       = step_i;
    info_o.index      = (kind_i == KindGather) && (sub_i < StepW'(index_steps_i));
    info_o.flush      = (kind_i == KindCompress) && (step_i == step_last_i);
    info_o.mask_read  = (kind_i == KindCompress) && mask_read;
    info_o.dest_last  = (sub_i == sub_last_i);
    case (kind_i)
      KindGather: info_o.sub = info_o.index ? gather_index_eg : gather_src;
      KindGatherScalar: info_o.sub = StepW'(scalar_i >> elem_log_i);
      default: info_o.sub = step_i;
    endcase
  end

endmodule
