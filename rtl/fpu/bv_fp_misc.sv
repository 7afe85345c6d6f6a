// Single-cycle FP element ops: min/max, sign injection, compares, classify, merge and move
module bv_fp_misc #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    parameter int unsigned FmtW = 1 + ExpW + ManW
) (
    input  bv_pkg::bv_fpu_op_e            op_i,
    input  logic               [FmtW-1:0] vs2_i,
    input  logic               [FmtW-1:0] vs1_i,
    input  logic                          v0_i,
    output logic               [FmtW-1:0] res_o,
    output logic                          mask_o,
    output logic                          invalid_o
);

  import bv_pkg::*;

  localparam logic [FmtW-1:0] CanonNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  typedef struct packed {
    logic sign;
    logic zero;
    logic subnormal;
    logic normal;
    logic infinite;
    logic nan;
    logic snan;
  } class_t;

  function automatic class_t classify(logic [FmtW-1:0] value);
    class_t            cls;
    logic   [ExpW-1:0] exp_field;
    logic   [ManW-1:0] man_field;
    exp_field     = value[FmtW-2-:ExpW];
    man_field     = value[ManW-1:0];
    cls.sign      = value[FmtW-1];
    cls.zero      = (exp_field == '0) && (man_field == '0);
    cls.subnormal = (exp_field == '0) && (man_field != '0);
    cls.normal    = (exp_field != '0) && (exp_field != '1);
    cls.infinite  = (exp_field == '1) && (man_field == '0);
    cls.nan       = (exp_field == '1) && (man_field != '0);
    cls.snan      = cls.nan && !man_field[ManW-1];
    return cls;
  endfunction

  class_t cls_a;
  class_t cls_b;

  assign cls_a = classify(vs2_i);
  assign cls_b = classify(vs1_i);

  logic unused_class;
  assign unused_class = cls_b.subnormal ^ cls_b.normal ^ cls_b.infinite;

  // Ordering on sign-magnitude values, -0 below +0
  logic a_lt_b;
  logic a_eq_b;
  logic mag_lt;

  // Magnitude order from the borrow of vs2 - vs1, equality handled apart
  logic [FmtW-1:0] mag_difference;
  logic [FmtW-1:0] unused_mag_sum;

  bv_fp_add #(
      .Width(FmtW)
  ) u_compare (
      .a_i      ({1'b0, vs2_i[FmtW-2:0]}),
      .b_i      ({1'b1, ~vs1_i[FmtW-2:0]}),
      .sum_o    (unused_mag_sum),
      .sum_inc_o(mag_difference)
  );

  assign mag_lt = mag_difference[FmtW-1];

  always_comb begin
    if (cls_a.sign != cls_b.sign) begin
      a_lt_b = cls_a.sign;
    end else if (cls_a.sign) begin
      a_lt_b = ~mag_lt & (vs2_i != vs1_i);
    end else begin
      a_lt_b = mag_lt;
    end
  end
  assign a_eq_b = (vs2_i == vs1_i) || (cls_a.zero && cls_b.zero);

  logic any_nan;
  logic any_snan;

  assign any_nan  = cls_a.nan | cls_b.nan;
  assign any_snan = cls_a.snan | cls_b.snan;

  // Min and max; one NaN operand gives the other one
  logic [FmtW-1:0] min_max;
  always_comb begin
    if (cls_a.nan && cls_b.nan) begin
      min_max = CanonNan;
    end else if (cls_a.nan) begin
      min_max = vs1_i;
    end else if (cls_b.nan) begin
      min_max = vs2_i;
    end else if (op_i == FpuMin) begin
      min_max = a_lt_b ? vs2_i : vs1_i;
    end else begin
      min_max = a_lt_b ? vs1_i : vs2_i;
    end
  end

  logic [9:0] class_bits;
  assign class_bits = {
    cls_a.nan & ~cls_a.snan,
    cls_a.snan,
    ~cls_a.sign & cls_a.infinite,
    ~cls_a.sign & cls_a.normal,
    ~cls_a.sign & cls_a.subnormal,
    ~cls_a.sign & cls_a.zero,
    cls_a.sign & cls_a.zero,
    cls_a.sign & cls_a.subnormal,
    cls_a.sign & cls_a.normal,
    cls_a.sign & cls_a.infinite
  };

  always_comb begin
    res_o     = vs2_i;
    mask_o    = 1'b0;
    invalid_o = 1'b0;
    case (op_i)
      FpuMin, FpuMax: begin
        res_o     = min_max;
        invalid_o = any_snan;
      end
      FpuSgnj:  res_o = {vs1_i[FmtW-1], vs2_i[FmtW-2:0]};
      FpuSgnjn: res_o = {~vs1_i[FmtW-1], vs2_i[FmtW-2:0]};
      FpuSgnjx: res_o = {vs1_i[FmtW-1] ^ vs2_i[FmtW-1], vs2_i[FmtW-2:0]};
      FpuMfeq: begin
        mask_o    = ~any_nan & a_eq_b;
        invalid_o = any_snan;
      end
      FpuMfne: begin
        mask_o    = any_nan | ~a_eq_b;
        invalid_o = any_snan;
      end
      FpuMflt: begin
        mask_o    = ~any_nan & a_lt_b & ~a_eq_b;
        invalid_o = any_nan;
      end
      FpuMfle: begin
        mask_o    = ~any_nan & (a_lt_b | a_eq_b);
        invalid_o = any_nan;
      end
      FpuMfgt: begin
        mask_o    = ~any_nan & ~a_lt_b & ~a_eq_b;
        invalid_o = any_nan;
      end
      FpuMfge: begin
        mask_o    = ~any_nan & (~a_lt_b | a_eq_b);
        invalid_o = any_nan;
      end
      FpuClass: res_o = FmtW'(class_bits);
      FpuMerge: res_o = v0_i ? vs1_i : vs2_i;
      FpuMv:    res_o = vs1_i;
      default:  res_o = vs2_i;
    endcase
  end

endmodule
