// Rounding modes and the operation fields that travel down the FMA core stages
package bv_fma_pkg;

  localparam logic [2:0] RmRne = 3'd0;
  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  // A special result is the canonical NaN or an infinity, so two bits carry it
  typedef struct packed {
    logic       prod_sign;
    logic       addend_sign;
    logic       mul_only;
    logic [2:0] rm;
    logic       special;
    logic       invalid;
    logic       special_nan;
    logic       special_sign;
  } bv_fma_side_t;

endpackage
