// Encodings shared by the permute unit and its submodules
package bv_perm_pkg;

  localparam int unsigned StepW = 5;  // EG index inside a register group of up to 16 EGs
  localparam int unsigned LogW = 4;  // log2 of elements per EG
  localparam int unsigned ElemW = 11;  // element counts up to VLMAX at SEW 8, LMUL 8
  localparam int unsigned RegEgW = 7;  // physical EG index of the shared structs
  localparam int unsigned UopVlW = bv_pkg::vl_w(bv_pkg::BvDefaultCfg);  // uop vl and vstart
  localparam int unsigned NumCtx = 8;  // instructions in the unit
  localparam int unsigned CtxW = $clog2(NumCtx);

  // Sequencing class of a permute instruction
  typedef enum logic [3:0] {
    KindToScalar,
    KindFromScalar,
    KindSlide,
    KindCopy,
    KindReduce,
    KindFred,
    KindGather,
    KindGatherScalar,
    KindCompress,
    KindIllegal
  } bv_perm_kind_e;

  // One step handed to the register-file port, returned with its operands
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic             first;       // first step of the instruction
    logic             last;        // last step of the instruction
    logic             prev_valid;  // slide: the lower source EG came in the old-vd slot
    logic             src_valid;   // the source EG lies inside the register group
    logic [StepW-1:0] step;
    logic             index;       // gather: loads indices
    logic             flush;       // compress: writes the partial EG
    logic             mask_read;   // compress: the mask EG comes in the vs1 slot, else it is held
    logic             dest_last;   // gather: last source EG of the destination
    logic [StepW-1:0] sub;         // gather: source or index EG
  } step_t;

  // Elements k of EG step, at 2^elem_log elements per EG, whose index (step << elem_log) + k is
  // below limit. One compare of the EG index and a thermometer decode, never a compare per element.
  localparam int unsigned MaxEgElems = 64;  // elements per EG at SEW 8 and DLEN up to 512

  function automatic logic [MaxEgElems-1:0] elems_below(
      logic [ElemW-1:0] limit, logic [StepW-1:0] step, logic [LogW-1:0] elem_log);
    logic [ElemW-1:0] limit_eg;
    logic [ElemW-1:0] limit_elem;
    logic [MaxEgElems-1:0] below;
    limit_eg   = limit >> elem_log;
    limit_elem = limit & ((ElemW'(1) << elem_log) - 1);
    for (int unsigned k = 0; k < MaxEgElems; k++) begin
      below[k] = (limit_eg > ElemW'(step)) || ((limit_eg == ElemW'(step)) && (ElemW'(k) < limit_elem));
    end
    return below;
  endfunction

  // Physical EG of EG index of register vreg, with 2^epr_log2 EGs per register
  function automatic logic [RegEgW-1:0] reg_eg(logic [4:0] vreg, logic [StepW-1:0] index,
                                               int unsigned epr_log2);
    return RegEgW'((32'(vreg) << epr_log2) + 32'(index));
  endfunction

endpackage
