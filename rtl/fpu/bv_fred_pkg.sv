// Reduction adder operations, shared by the FPU and the permute unit
package bv_fred_pkg;

  typedef enum logic [1:0] {
    FredAdd = 2'd0,
    FredMin = 2'd1,
    FredMax = 2'd2
  } bv_fred_op_e;

  // Cycles from an operand pair in to its result out, one pair accepted every cycle
  localparam int unsigned FredLatency = 3;

endpackage
