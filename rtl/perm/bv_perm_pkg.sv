// Encodings shared by the permute unit and its submodules
package bv_perm_pkg;

  localparam int unsigned StepW = 5;  // EG index inside a register group of up to 16 EGs
  localparam int unsigned LogW = 4;  // log2 of elements per EG
  localparam int unsigned ElemW = 11;  // element counts up to VLMAX at SEW 8, LMUL 8

  // Sequencing class of a permute instruction
  typedef enum logic [3:0] {
    KindToScalar,
    KindFromScalar,
    KindSlide,
    KindCopy,
    KindReduce,
    KindGather,
    KindGatherScalar,
    KindCompress,
    KindIllegal
  } bv_perm_kind_e;

endpackage
