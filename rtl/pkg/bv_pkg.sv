// Brayton-VPU shared configuration, encodings and fixed-width types
`include "bv_axi_typedef.svh"

package bv_pkg;

  // Configuration
  typedef struct packed {
    int unsigned Vlen;          // register length in bits
    int unsigned Lanes;         // 64-bit lanes, DLEN = 64 * Lanes
    int unsigned Window;        // tags in the commit window
    int unsigned IqDepth;       // instruction queue entries
    int unsigned PtqDepth;      // pre-translation queue entries
    int unsigned LrobDepth;     // load reorder buffer beats
    int unsigned MaxReads;      // outstanding AXI reads
    int unsigned MaxWrites;     // outstanding AXI writes
    int unsigned MaxXlate;      // outstanding translation requests
    int unsigned CommitBudget;  // cycles of committed work allowed in flight
    int unsigned AxiDataW;      // AXI data width, equal to DLEN
    int unsigned AxiAddrW;
    int unsigned AxiIdW;
    int unsigned PaddrW;        // physical address bits returned by translation
    int unsigned CntW;          // ordering counter width
  } bv_cfg_t;

  localparam bv_cfg_t BvDefaultCfg = '{
    Vlen: 512,
    Lanes: 4,
    Window: 16,
    IqDepth: 8,
    PtqDepth: 8,
    LrobDepth: 64,
    MaxReads: 16,
    MaxWrites: 8,
    MaxXlate: 4,
    CommitBudget: 72,
    AxiDataW: 256,
    AxiAddrW: 64,
    AxiIdW: 4,
    PaddrW: 56,
    CntW: 16
  };

  // Proof and smoke-test size
  localparam bv_cfg_t BvReducedCfg = '{
    Vlen: 128,
    Lanes: 2,
    Window: 16,
    IqDepth: 8,
    PtqDepth: 8,
    LrobDepth: 64,
    MaxReads: 16,
    MaxWrites: 8,
    MaxXlate: 4,
    CommitBudget: 72,
    AxiDataW: 128,
    AxiAddrW: 64,
    AxiIdW: 4,
    PaddrW: 56,
    CntW: 16
  };

  // Derived sizes
  function automatic int unsigned dlen(bv_cfg_t cfg);
    return 64 * cfg.Lanes;
  endfunction

  function automatic int unsigned egs_per_reg(bv_cfg_t cfg);
    return cfg.Vlen / dlen(cfg);
  endfunction

  function automatic int unsigned num_egs(bv_cfg_t cfg);
    return 32 * egs_per_reg(cfg);
  endfunction

  function automatic int unsigned eg_w(bv_cfg_t cfg);
    return $clog2(num_egs(cfg));
  endfunction

  function automatic int unsigned tag_w(bv_cfg_t cfg);
    return $clog2(cfg.Window);
  endfunction

  // vl and vstart hold 0 to VLMAX at SEW 8, LMUL 8
  function automatic int unsigned vl_w(bv_cfg_t cfg);
    return $clog2(cfg.Vlen) + 1;
  endfunction

  // Field widths of the shared structs below, sized for the default (largest) configuration.
  // A module derives its own widths from its Cfg, and bv_vpu checks that they fit.
  localparam int unsigned UopTagW = tag_w(BvDefaultCfg);
  localparam int unsigned UopCntW = BvDefaultCfg.CntW;

  localparam int unsigned NumBanks = 4;
  localparam int unsigned PageBits = 12;
  localparam int unsigned NumUnits = 6;
  localparam int unsigned NumOperands = 3;

  // Execution units, also the index of each unit's port arrays
  typedef enum logic [2:0] {
    UnitAlu  = 3'd0,
    UnitMdu  = 3'd1,
    UnitFpu  = 3'd2,
    UnitMask = 3'd3,
    UnitPerm = 3'd4,
    UnitLsu  = 3'd5,
    UnitNone = 3'd7
  } bv_unit_e;

  // Operand slots of a read request
  typedef enum logic [1:0] {
    OpndVs1 = 2'd0,
    OpndVs2 = 2'd1,
    OpndVd  = 2'd2
  } bv_opnd_e;

  // Integer ALU operations
  typedef enum logic [6:0] {
    AluAdd, AluSub, AluRsub,
    AluAnd, AluOr, AluXor,
    AluSll, AluSrl, AluSra,
    AluMinu, AluMin, AluMaxu, AluMax,
    AluMerge, AluMv,
    AluAdc, AluSbc, AluMadc, AluMsbc,
    AluMseq, AluMsne, AluMsltu, AluMslt, AluMsleu, AluMsle, AluMsgtu, AluMsgt,
    AluZext, AluSext,
    AluWaddu, AluWadd, AluWsubu, AluWsub,
    AluNsrl, AluNsra,
    AluAaddu, AluAadd, AluAsubu, AluAsub,
    AluSaddu, AluSadd, AluSsubu, AluSsub,
    AluSsrl, AluSsra,
    AluNclipu, AluNclip
  } bv_alu_op_e;

  // Multiply and divide operations
  typedef enum logic [6:0] {
    MduMul, MduMulh, MduMulhu, MduMulhsu,
    MduWmul, MduWmulu, MduWmulsu,
    MduMacc, MduNmsac, MduMadd, MduNmsub,
    MduWmaccu, MduWmacc, MduWmaccsu, MduWmaccus,
    MduSmul,
    MduDivu, MduDiv, MduRemu, MduRem
  } bv_mdu_op_e;

  // Floating-point operations; widening and narrowing forms set the uop flags
  typedef enum logic [6:0] {
    FpuAdd, FpuSub, FpuRsub, FpuMul,
    FpuMacc, FpuNmacc, FpuMsac, FpuNmsac,
    FpuMadd, FpuNmadd, FpuMsub, FpuNmsub,
    FpuDiv, FpuRdiv, FpuSqrt, FpuRec7, FpuRsqrt7,
    FpuMin, FpuMax, FpuSgnj, FpuSgnjn, FpuSgnjx,
    FpuMfeq, FpuMfne, FpuMflt, FpuMfle, FpuMfgt, FpuMfge,
    FpuClass, FpuMerge, FpuMv,
    FpuCvtXuF, FpuCvtXF, FpuCvtRtzXuF, FpuCvtRtzXF,
    FpuCvtFXu, FpuCvtFX, FpuCvtFF, FpuCvtRodFF
  } bv_fpu_op_e;

  // Mask unit operations
  typedef enum logic [6:0] {
    MskAnd, MskNand, MskAndn, MskXor, MskOr, MskNor, MskOrn, MskXnor,
    MskCpop, MskFirst, MskSbf, MskSif, MskSof, MskIota, MskId
  } bv_mask_op_e;

  // Permute and reduction operations
  typedef enum logic [6:0] {
    PrmMvXS, PrmMvSX, PrmFmvFS, PrmFmvSF,
    PrmSlideup, PrmSlidedown, PrmSlide1up, PrmSlide1down,
    PrmRgather, PrmRgatherVx, PrmRgatherei16, PrmCompress, PrmMvNr,
    PrmRedsum, PrmRedand, PrmRedor, PrmRedxor,
    PrmRedminu, PrmRedmin, PrmRedmaxu, PrmRedmax,
    PrmWredsumu, PrmWredsum,
    PrmFredusum, PrmFredosum, PrmFredmin, PrmFredmax,
    PrmFwredusum, PrmFwredosum
  } bv_perm_op_e;

  // Memory addressing modes, the mop field
  typedef enum logic [1:0] {
    MopUnit    = 2'b00,
    MopIdxUnord = 2'b01,
    MopStrided = 2'b10,
    MopIdxOrd  = 2'b11
  } bv_mop_e;

  // Unit-stride variants
  typedef enum logic [1:0] {
    UmopNormal = 2'd0,
    UmopWhole  = 2'd1,
    UmopMask   = 2'd2,
    UmopFof    = 2'd3
  } bv_umop_e;

  // Commit response status
  typedef enum logic [1:0] {
    RspCommitted   = 2'd0,
    RspException   = 2'd1,
    RspInterrupted = 2'd2
  } bv_rsp_status_e;

  // Kind of scalar carried by a commit response
  typedef enum logic [1:0] {
    ResNone = 2'd0,
    ResX    = 2'd1,
    ResF    = 2'd2,
    ResVl   = 2'd3
  } bv_res_kind_e;

  // Exception causes used by the unit
  localparam logic [5:0] CauseIllegal = 6'd2;
  localparam logic [5:0] CauseLoadAccess = 6'd5;
  localparam logic [5:0] CauseStoreAccess = 6'd7;
  localparam logic [5:0] CauseLoadPage = 6'd13;
  localparam logic [5:0] CauseStorePage = 6'd15;

  // CSR numbers
  localparam logic [11:0] CsrVstart = 12'h008;
  localparam logic [11:0] CsrVxsat = 12'h009;
  localparam logic [11:0] CsrVxrm = 12'h00a;
  localparam logic [11:0] CsrVcsr = 12'h00f;
  localparam logic [11:0] CsrVl = 12'hc20;
  localparam logic [11:0] CsrVtype = 12'hc21;
  localparam logic [11:0] CsrVlenb = 12'hc22;
  localparam logic [11:0] CsrVbuserr = 12'h5c0;  // custom, read-write: bus-error syndrome

  // vtype as held in the CSR, the reserved bits folded into vill
  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;
    logic [2:0] vlmul;
  } bv_vtype_t;

  // Physical EG range of one register operand: lo .. lo + cnt - 1, cnt 0 when unused
  typedef struct packed {
    logic [6:0] lo;
    logic [5:0] cnt;
  } bv_eg_range_t;

  // Instruction-specific operation, interpreted by the unit named in the uop
  typedef union packed {
    bv_alu_op_e  alu;
    bv_mdu_op_e  mdu;
    bv_fpu_op_e  fpu;
    bv_mask_op_e mask;
    bv_perm_op_e perm;
    logic [6:0]  raw;
  } bv_op_u;

  // Memory fields of a load or store
  typedef struct packed {
    logic       store;
    bv_mop_e    mop;
    bv_umop_e   umop;
    logic [2:0] nf;       // fields minus one, or registers minus one for whole-register
    logic [1:0] eew;      // data EEW for unit and strided, index EEW for indexed, log2 bytes
  } bv_mem_t;

  // Micro-op sent from dispatch to one unit, the scoreboard and commit
  typedef struct packed {
    logic [UopTagW-1:0] tag;
    bv_unit_e     unit;
    bv_op_u       op;
    bv_mem_t      mem;
    logic [1:0]   sew;        // vsew: 8 << sew bits
    logic [2:0]   lmul;       // vlmul encoding
    logic         vta;
    logic         vma;
    logic         vm;         // 1: unmasked
    logic [9:0]   vl;
    logic [9:0]   vstart;
    logic [4:0]   vd;
    logic [4:0]   vs1;
    logic [4:0]   vs2;
    logic         dst_wide;   // destination EEW is 2 * SEW
    logic         vs2_wide;   // vs2 EEW is 2 * SEW (.w forms and narrowing)
    logic [1:0]   ext;        // vzext/vsext and vf conversion factor, log2 (1..3)
    logic         dst_mask;   // destination holds mask bits
    logic         src_mask;   // vs1/vs2 hold mask bits
    logic         use_vs1;
    logic         use_vs2;
    logic         use_vd;     // old destination is an operand (multiply-add, merge of mask results)
    logic         use_v0;     // reads v0: masked, carry, merge
    logic         use_scalar; // .vx, .vi, .vf or scalar-move source
    logic [63:0]  scalar;     // x[rs1], f[rs1] NaN-boxed, or the sign-extended immediate
    logic [63:0]  scalar2;    // x[rs2]: stride for strided accesses
    logic [2:0]   frm;
    logic [1:0]   vxrm;
    logic         vstart_zero; // restart from element 0 after an abort
    logic         long_op;     // commits only at completion
    logic         returns_scalar;
    logic [UopCntW-1:0] st_cnt;  // scalar stores older in program order
    bv_eg_range_t rng_vs1;
    bv_eg_range_t rng_vs2;
    bv_eg_range_t rng_vd;      // written range, also read when use_vd
  } bv_uop_t;

  // Read request from a unit to the register file, one per operand slot. wt asks for the
  // write-through serve that the registered scoreboard answer promised for this cycle.
  typedef struct packed {
    logic       valid;
    logic [UopTagW-1:0] tag;
    logic [6:0] eg;
    logic       wt;
  } bv_vrf_rd_req_t;

  // Write slot request or announce from a unit, the cycle before its data. full: every byte of
  // the EG is written.
  typedef struct packed {
    logic       valid;
    logic [UopTagW-1:0] tag;
    logic [6:0] eg;
    logic       full;
  } bv_vrf_wr_ann_t;

  // Scoreboard query of one unit for the EG it wants to issue next.
  // ok comes back in the same cycle and already includes write permission.
  typedef struct packed {
    logic       valid;
    logic [UopTagW-1:0] tag;
    logic [3:0] rd_use;   // vs1, vs2, vd, v0 (bit order of bv_opnd_e, then v0)
    logic [6:0] eg_vs1;
    logic [6:0] eg_vs2;
    logic [6:0] eg_vd_rd;
    logic       wr_use;
    logic [6:0] eg_wr;
  } bv_sb_query_t;

  // Registered scoreboard answer, in the cycle after the question. wt: that source EG is
  // written whole in this cycle, so a request sent now is served from the write-through.
  typedef struct packed {
    logic                   go;
    logic [NumOperands-1:0] wt;
  } bv_sb_ans_t;

  // Read progress: every EG of that operand below next_eg has been read;
  // release drops the whole operand, used for v0 and at finish
  typedef struct packed {
    logic       valid;
    logic [UopTagW-1:0] tag;
    logic [1:0] opnd;
    logic [6:0] next_eg;
    logic       release_v0;
  } bv_sb_rd_prog_t;

  // Unit finished every read and write of the tag
  typedef struct packed {
    logic       valid;
    logic [UopTagW-1:0] tag;
  } bv_sb_fin_t;

  // Report from a unit to commit: completion, fault, interrupt stop, scalar result
  typedef struct packed {
    logic        valid;
    logic [UopTagW-1:0] tag;
    logic        exc;        // precise exception at vstart
    logic [5:0]  cause;
    logic [63:0] tval;
    logic        intr;       // stopped by abort at vstart
    logic [9:0]  vstart;
    logic        vl_trim;    // fault-only-first: vl becomes vstart
    logic [4:0]  fflags;
    logic        vxsat;
    logic        res_valid;
    logic [63:0] res;
  } bv_done_t;

  // AXI read error on a load, reported by the LSU for the errored element. The LSU holds that EG
  // until commit answers.
  typedef struct packed {
    logic               valid;
    logic [UopTagW-1:0] tag;
    logic [9:0]         elem;  // element, or segment, of the failing beat
    logic [63:0]        tval;  // virtual address of the element's first byte in that beat
    logic [1:0]         resp;
    logic [63:0]        addr;  // physical address of the beat
  } bv_ld_err_t;

  // Answer of commit, the cycle after the report. Precise: the tag had not committed, it stops at
  // that element and traps with a load access fault. Otherwise the data is written as returned.
  typedef struct packed {
    logic               valid;
    logic [UopTagW-1:0] tag;
    logic               precise;
  } bv_ld_err_ans_t;

  // Per-lane control of the lane datapaths (ALU, multiplier, FMA), same for all lanes
  typedef struct packed {
    logic        valid;
    logic [UopTagW-1:0] tag;
    bv_op_u      op;
    logic [1:0]  sew;
    logic        dst_wide;
    logic        vs2_wide;
    logic        narrow_hi;  // narrowing result goes to the upper half of the lane word
    logic [1:0]  ext;
    logic        use_scalar;
    logic [63:0] scalar;
    logic [2:0]  frm;
    logic [1:0]  vxrm;
  } bv_lane_ctl_t;

  // Per-lane operands: vs1, vs2, old vd, element active bits and v0 bits for this lane word
  typedef struct packed {
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [63:0] vd;
    logic [7:0]  active;
    logic [7:0]  v0;
  } bv_lane_opnd_t;

  // Per-lane result: data, one mask bit per element (compares, carries), flags
  typedef struct packed {
    logic        valid;
    logic [63:0] data;
    logic [7:0]  mask;
    logic        vxsat;
    logic [4:0]  fflags;
  } bv_lane_res_t;

  // Top-level port types

  // Issue request: one vector or vector-CSR instruction with its scalar operands
  typedef struct packed {
    logic [31:0] insn;
    logic [63:0] rs1;        // x[rs1], or f[rs1] for .vf forms
    logic [63:0] rs2;        // x[rs2]
    logic [2:0]  frm;
    logic [UopCntW-1:0] st_cnt;  // scalar stores older in program order, modulo 2^CntW
  } bv_issue_req_t;

  // Commit response, one per instruction that reaches commit, in order
  typedef struct packed {
    bv_rsp_status_e status;
    bv_res_kind_e   res_kind;
    logic [63:0]    res;
    logic [5:0]     cause;
    logic [63:0]    tval;
    logic [9:0]     vstart;
    logic           vs_dirty;
    logic [4:0]     fflags;  // accrued below vstart, exception and interrupted only
    logic           vxsat;
  } bv_commit_rsp_t;

  // Completion report, one per committed instruction once all its writes are done
  typedef struct packed {
    logic [4:0] fflags;
    logic       vxsat;
  } bv_compl_rpt_t;

  // Translation request and in-order response
  typedef struct packed {
    logic [51:0] vpn;
    logic        store;
    logic [1:0]  id;
  } bv_xlat_req_t;

  typedef struct packed {
    logic [43:0] ppn;
    logic        page_fault;
    logic        access_fault;
    logic [1:0]  id;
  } bv_xlat_rsp_t;

  // AXI bundles of the default (256-bit) and reduced (128-bit) configurations
  `BV_AXI_TYPEDEF(bv_axi, 64, 256, 4)
  `BV_AXI_TYPEDEF(bv_axi_r, 64, 128, 4)

endpackage
