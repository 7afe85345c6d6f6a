// Types and commit charges shared by issue/decode and commit
package bv_ctrl_pkg;

  import bv_pkg::*;

  // Commit charges. Every committed, incomplete tag is charged its unit's read-to-write latency
  // plus its EG count, because it moves one EG per cycle once older work is out of its way, so
  // committed work drains within the sum of the charges. Commit keeps that sum within
  // CommitBudget (72). On an interrupt the oldest uncommitted tag stops at its next EG boundary
  // within one memory round trip alongside the committed work, and the trap path adds about 6
  // cycles (done, commit, kill, idle, flush, quiesced), which leaves 18 of the 96 cycles for
  // bank and write-slot conflicts.
  //
  // A load is charged the AXI round trip until the last beat of every one of its bursts has
  // landed in the LROB, and from then on only realignment and write. Kernel B (8 EGs) then
  // keeps the running vfmacc, the load being written, the next vfmacc and the load after it
  // committed together (14 + 10 + 14 + 10 = 48).
  //
  // A unit-stride store is charged per write burst and per beat, and the write round trip once
  // for all committed stores, because stores share the in-order write slots and only the first
  // of them can find the slots held by finished stores.

  // Read-to-write latency charged per unit, in cycles, before the EG count is added
  localparam int unsigned AluCharge = 2;
  localparam int unsigned MduCharge = 4;
  localparam int unsigned FpuCharge = 6;
  // The cross-lane port's request register adds a cycle to the mask and permute hops
  localparam int unsigned MaskCharge = 4;
  localparam int unsigned PermCharge = 4;
  // A vcompress result is known only a cycle after its step comes back, because the step is cut
  // after its mask select, so its write question is asked two cycles later and its write port
  // requested a cycle after that
  localparam int unsigned CompressCharge = 7;
  localparam int unsigned MemCharge = 32;  // AXI round trip of 30 plus realignment and write
  localparam int unsigned MemLandedCharge = 2;  // load with all its data in the LROB
  // Eight write slots turn over once per 32-cycle round trip, which is 4 cycles a burst
  localparam int unsigned StoreBurstCharge = 4;
  // The first committed burst can wait 40 cycles for a slot (9 beats of finished stores still in
  // the write-data buffer ahead of the one it needs, 30 cycles to B and a cycle to free the slot),
  // of which its own burst charge covers 4
  localparam int unsigned StoreRunCharge = 36;
  // Integer reduction: the step register, the butterfly tree and the write
  localparam int unsigned IntRedCharge = 15;
  // An unordered FP reduction is latency-bound, because every accumulator add and every fold
  // level waits for the one before it, and a source EG is asked for only once the one before has
  // gone into the adder, which takes a cycle longer than an add. Decode charges it one adder
  // latency per add and per level, FpRedEgCharge per source EG, and FpRedPortCharge for the add
  // of vs1[0], the port pipeline, the first read and the write.
  localparam int unsigned FpRedEgCharge = 1;
  localparam int unsigned FpRedPortCharge = 13;
  localparam int unsigned ChargeW = 8;

  // Decode to commit, valid with disp_valid
  typedef struct packed {
    bv_done_t           dec_done;     // vset*, CSR and illegal instructions complete at dispatch
    bv_res_kind_e       res_kind;     // kind of the scalar the commit response returns
    logic               vs_dirty;     // the instruction changes vector state if it commits
    logic [ChargeW-1:0] charge;       // commit budget charge, 0 for long instructions
    logic               store_run;    // unit-stride store, which adds StoreRunCharge once
    logic               mem_safe;     // commits once the LSU names it safe
    logic               fof;          // fault-only-first load: vl may be trimmed at completion
    logic               keep_vstart;  // CSR instruction that leaves vstart as it is
    logic               set_vtype;    // committed copies to update when the tag commits
    bv_vtype_t          vtype;
    logic               set_vl;
    logic [9:0]         vl;
    logic               set_vxrm;
    logic [1:0]         vxrm;
    logic               set_vstart;
    logic [9:0]         vstart;
    logic               set_vxsat;
    logic               vxsat;
    logic               clr_buserr;
  } bv_iss2cm_t;

  // Commit to decode
  typedef struct packed {
    logic               tag_free;      // a tag is available for the next dispatch
    logic [UopTagW-1:0] tag_next;
    logic               flush;         // drop the queue and decode, reload the state below
    logic               busy;          // decode holds during the abort sequence
    logic               trap_pending;  // the port holds while a trap response waits
    bv_vtype_t          vtype;
    logic [9:0]         vl;
    logic [1:0]         vxrm;
    logic [9:0]         vstart;
    logic               older_done;    // every tag in the window has completed and retired
    logic               vxsat;         // accrued vxsat of completed instructions
    logic [63:0]        buserr_syn;    // bus-error syndrome CSR value
    logic               ff_done;       // the fault-only-first load in flight resolved its vl
    logic [9:0]         ff_vl;
  } bv_cm2iss_t;

  // The candidate's done report as commit sees it
  typedef struct packed {
    logic        exc;
    logic        intr;
    logic        trim;
    logic [5:0]  cause;
    logic [9:0]  vstart;
    logic [4:0]  fflags;
    logic        vxsat;
    logic [63:0] value;   // scalar result, or tval of an exception
  } bv_cm_result_t;

  // Commit window entry, written at dispatch
  typedef struct packed {
    logic               long_op;
    logic               mem_safe;
    logic               fof;
    logic               returns_scalar;
    bv_res_kind_e       res_kind;
    logic               vs_dirty;
    logic [ChargeW-1:0] charge;
    logic               store_run;
    logic [9:0]         vl;
    logic [9:0]         vstart;
    logic               keep_vstart;
    logic               set_vtype;
    bv_vtype_t          new_vtype;
    logic               set_vl;
    logic [9:0]         new_vl;
    logic               set_vxrm;
    logic [1:0]         new_vxrm;
    logic               set_vstart;
    logic [9:0]         new_vstart;
    logic               set_vxsat;
    logic               new_vxsat;
    logic               clr_buserr;
  } bv_cm_info_t;

  // Operand shape of an OP-V instruction, from the funct3/funct6 table
  typedef enum logic [1:0] {
    OpdNone = 2'd0,
    OpdVec  = 2'd1,  // register group, EEW = SEW scaled by the shape's eew offset
    OpdMask = 2'd2,  // one register of mask bits
    OpdElem = 2'd3   // element 0 of one register (reduction scalar, scalar move)
  } bv_opd_kind_e;

  // Source of the uop scalar
  typedef enum logic [2:0] {
    ScNone = 3'd0,
    ScX    = 3'd1,
    ScF    = 3'd2,
    ScSimm = 3'd3,
    ScUimm = 3'd4
  } bv_scalar_src_e;

  // SEW rule of an FP instruction
  typedef enum logic [1:0] {
    FpNo      = 2'd0,
    FpAny     = 2'd1,  // SEW 32 or 64
    FpWide    = 2'd2,  // SEW 32: one side is binary64
    FpIntHalf = 2'd3   // SEW 16 or 32: integer at SEW, binary at 2*SEW
  } bv_fp_rule_e;

  typedef struct packed {
    logic              reserved;
    bv_unit_e          unit;
    logic [6:0]        op;
    bv_opd_kind_e      vd_kind;
    logic signed [2:0] vd_eew;          // log2 of EEW/SEW
    bv_opd_kind_e      vs2_kind;
    logic signed [2:0] vs2_eew;
    bv_opd_kind_e      vs1_kind;
    logic signed [2:0] vs1_eew;
    logic              ei16;            // vs1 EEW is 16 whatever SEW is
    logic              dst_wide;
    logic              vs2_wide;
    logic [1:0]        ext;
    logic              use_vd;
    bv_scalar_src_e    scalar_src;
    bv_fp_rule_e       fp_rule;
    logic              vm_zero;         // only the masked encoding exists
    logic              vm_one;          // only the unmasked encoding exists
    logic              no_ovl_vs1;      // vd may not overlap vs1 at all
    logic              no_ovl_vs2;
    logic              vstart_zero;
    logic              long_op;
    logic              returns_scalar;
    logic              reduction;
    logic              fp_reduction;
    logic              nr_move;         // vmv<nr>r.v: no vtype dependence
  } bv_opv_dec_t;

  // Register groups of decode: 2^emul_log registers, fractional counts as one
  function automatic logic [4:0] group_regs(int emul_log);
    return (emul_log <= 0) ? 5'd1 : 5'(1 << emul_log);
  endfunction

  function automatic logic [2:0] regs_log(logic [3:1] regs);
    return regs[3] ? 3'd3 : regs[2] ? 3'd2 : regs[1] ? 3'd1 : 3'd0;
  endfunction

  function automatic logic misaligned(logic [4:0] reg_num, logic [4:0] regs);
    return (reg_num & (regs - 5'd1)) != '0;
  endfunction

  function automatic logic overlaps(logic [4:0] a, logic [4:0] na, logic [4:0] b, logic [4:0] nb);
    return ({1'b0, a} < ({1'b0, b} + {1'b0, nb})) && ({1'b0, b} < ({1'b0, a} + {1'b0, na}));
  endfunction

  // Source/destination overlap rule; mask operands count as EEW 1 (log 0) and fractional
  function automatic logic overlap_bad(logic [4:0] vd, logic [4:0] nd, int dst_eew, logic [4:0] vs,
                                       logic [4:0] ns, int src_eew, int src_emul);
    logic bad;
    if (!overlaps(vd, nd, vs, ns)) begin
      bad = 1'b0;
    end else if (dst_eew == src_eew) begin
      bad = 1'b0;
    end else if (dst_eew < src_eew) begin
      bad = (vd != vs);
    end else begin
      bad = !((src_emul >= 0) && (({1'b0, vs} +{1'b0, ns}) == ({1'b0, vd} +{1'b0, nd})));
    end
    return bad;
  endfunction

  // Bus-error syndrome CSR layout
  localparam int unsigned SynValidBit = 63;
  localparam int unsigned SynWriteBit = 62;
  localparam int unsigned SynRespLsb = 60;
  localparam int unsigned SynAddrW = 56;

endpackage
