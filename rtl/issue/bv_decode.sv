// Decode of one instruction against the current vector state.
// The OP-V table gives each arithmetic instruction its unit, op and operand shapes; this
// module adds memory, vset* and CSR instructions, applies the SEW/LMUL, register-group and
// overlap rules, and builds the micro-op, the commit payload and the state after the
// instruction. It is purely combinational and sits in the decode stage of bv_issue.
module bv_decode
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_fred_pkg::FredLatency;
#(
    parameter bv_cfg_t Cfg         = BvDefaultCfg,
    parameter type     issue_req_t = bv_issue_req_t,
    parameter type     uop_t       = bv_uop_t,
    parameter type     iss2cm_t    = bv_iss2cm_t
) (
    input  issue_req_t        req_i,
    input  bv_vtype_t         vtype_i,
    input  logic       [ 9:0] vl_i,
    input  logic       [ 9:0] vstart_i,
    input  logic       [ 1:0] vxrm_i,
    input  logic              vxsat_i,
    input  logic       [63:0] buserr_syn_i,
    output uop_t              uop_o,
    output iss2cm_t           iss_o,
    output logic              illegal_o,
    output logic              needs_older_o,
    output logic              fof_o,
    output bv_vtype_t         vtype_o,
    output logic       [ 9:0] vl_o,
    output logic       [ 9:0] vstart_o,
    output logic       [ 1:0] vxrm_o
);

  localparam int unsigned EgsPerReg = egs_per_reg(Cfg);
  localparam int unsigned EgShift = $clog2(EgsPerReg);
  localparam logic [9:0] VstartMask = 10'(Cfg.Vlen - 1);
  localparam int unsigned DlenLog = $clog2(dlen(Cfg));

  // Major opcodes and funct3 values
  localparam logic [6:0] OpcOpV = 7'b1010111;
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [2:0] F3Cfg = 3'b111;

  function automatic bv_eg_range_t make_range(logic [4:0] reg_num, logic [4:0] regs);
    bv_eg_range_t r;
    r.lo  = 7'(reg_num) << EgShift;
    r.cnt = 6'(regs) << EgShift;
    return r;
  endfunction

  // Fields
  logic [31:0] insn;
  logic [ 6:0] opcode;
  logic [ 4:0] rd_field;
  logic [ 2:0] funct3;
  logic [ 4:0] rs1_field;
  logic [ 4:0] vs2_field;
  logic        vm;
  logic [ 2:0] nf;
  logic [ 1:0] mop;
  logic [11:0] csr_addr;

  assign insn = req_i.insn;
  assign opcode = insn[6:0];
  assign rd_field = insn[11:7];
  assign funct3 = insn[14:12];
  assign rs1_field = insn[19:15];
  assign vs2_field = insn[24:20];
  assign vm = insn[25];
  assign mop = insn[27:26];
  assign nf = insn[31:29];
  assign csr_addr = insn[31:20];

  // Instruction class
  logic is_opv;
  logic is_cfg;
  logic is_load;
  logic is_store;
  logic is_mem;
  logic is_csr;
  logic width_vec;

  assign width_vec = (funct3 == 3'b000) || (funct3[2] && (funct3[1:0] != 2'b00));
  assign is_opv = (opcode == OpcOpV) && (funct3 != F3Cfg);
  assign is_cfg = (opcode == OpcOpV) && (funct3 == F3Cfg);
  assign is_load = (opcode == OpcLoadFp) && width_vec;
  assign is_store = (opcode == OpcStoreFp) && width_vec;
  assign is_mem = is_load || is_store;
  assign is_csr = (opcode == OpcSystem) && (funct3[1:0] != 2'b00);

  // Current vtype
  int sew_log;
  int lmul_log;

  assign sew_log  = 32'(vtype_i.vsew[1:0]) + 3;
  assign lmul_log = vtype_i.vlmul[2] ? 32'(vtype_i.vlmul) - 8 : 32'(vtype_i.vlmul);

  // OP-V table
  bv_opv_dec_t opv;

  bv_decode_opv u_opv (
      .insn_i(insn[31:12]),
      .dec_o (opv)
  );

  // OP-V operand groups and legality
  logic       opv_bad;
  logic [4:0] opv_vd_regs;
  logic [4:0] opv_vs2_regs;
  logic [4:0] opv_vs1_regs;
  logic [4:0] nr_regs;

  always_comb begin
    int   vd_eew;
    int   vs2_eew;
    int   vs1_eew;
    int   vd_emul;
    int   vs2_emul;
    int   vs1_emul;
    int   dst_eew;
    logic bad;

    bad = opv.reserved;
    vd_eew = sew_log + 32'($signed(opv.vd_eew));
    vs2_eew = sew_log + 32'($signed(opv.vs2_eew));
    vs1_eew = opv.ei16 ? 4 : sew_log + 32'($signed(opv.vs1_eew));
    vd_emul = lmul_log + vd_eew - sew_log;
    vs2_emul = lmul_log + vs2_eew - sew_log;
    vs1_emul = lmul_log + vs1_eew - sew_log;
    nr_regs = 5'(rs1_field) + 5'd1;

    // Register counts
    opv_vd_regs = (opv.vd_kind == OpdVec) ? group_regs(vd_emul) : 5'd1;
    opv_vs2_regs = (opv.vs2_kind == OpdVec) ? group_regs(vs2_emul) : 5'd1;
    opv_vs1_regs = (opv.vs1_kind == OpdVec) ? group_regs(vs1_emul) : 5'd1;
    if (opv.nr_move) begin
      opv_vd_regs  = nr_regs;
      opv_vs2_regs = nr_regs;
    end

    // Element widths and group sizes
    if (opv.nr_move) begin
      bad = bad || !((rs1_field == 5'd0) || (rs1_field == 5'd1) || (rs1_field == 5'd3) ||
                     (rs1_field == 5'd7));
    end else begin
      if ((opv.vd_kind == OpdVec) || (opv.vd_kind == OpdElem)) begin
        bad = bad || (vd_eew < 3) || (vd_eew > 6);
      end
      if ((opv.vs2_kind == OpdVec) || (opv.vs2_kind == OpdElem)) begin
        bad = bad || (vs2_eew < 3) || (vs2_eew > 6);
      end
      if ((opv.vs1_kind == OpdVec) || (opv.vs1_kind == OpdElem)) begin
        bad = bad || (vs1_eew < 3) || (vs1_eew > 6);
      end
      if (opv.vd_kind == OpdVec) begin
        bad = bad || (vd_emul < -3) || (vd_emul > 3);
      end
      if (opv.vs2_kind == OpdVec) begin
        bad = bad || (vs2_emul < -3) || (vs2_emul > 3);
      end
      if (opv.vs1_kind == OpdVec) begin
        bad = bad || (vs1_emul < -3) || (vs1_emul > 3);
      end
    end

    // Alignment
    bad = bad || misaligned(rd_field, opv_vd_regs) || misaligned(vs2_field, opv_vs2_regs) ||
        misaligned(rs1_field, opv_vs1_regs);

    // Mask encoding
    bad = bad || (opv.vm_zero && vm) || (opv.vm_one && !vm);

    // SEW rules
    unique case (opv.fp_rule)
      FpAny: bad = bad || (sew_log < 5);
      FpWide: bad = bad || (sew_log != 5);
      FpIntHalf: bad = bad || (sew_log < 4) || (sew_log > 5);
      default: ;
    endcase
    if ((opv.fp_rule != FpNo) && (req_i.frm > 3'd4)) begin
      bad = 1'b1;
    end

    // Masked destination may not hold v0
    if (!vm && (opv.vd_kind == OpdVec) && (rd_field == 5'd0)) begin
      bad = 1'b1;
    end

    // Masked vmsbf, vmsif and vmsof may not write v0 either
    if (!vm && opv.no_ovl_vs2 && (opv.vd_kind == OpdMask) && (rd_field == 5'd0)) begin
      bad = 1'b1;
    end

    // Explicit no-overlap rules
    if (opv.no_ovl_vs2 && (opv.vs2_kind != OpdNone) && overlaps(
            rd_field, opv_vd_regs, vs2_field, opv_vs2_regs
        )) begin
      bad = 1'b1;
    end
    if (opv.no_ovl_vs1 && (opv.vs1_kind != OpdNone) && overlaps(
            rd_field, opv_vd_regs, rs1_field, opv_vs1_regs
        )) begin
      bad = 1'b1;
    end

    // Widening and narrowing overlap
    dst_eew = (opv.vd_kind == OpdMask) ? 0 : vd_eew;
    if ((opv.vd_kind == OpdVec) || (opv.vd_kind == OpdMask)) begin
      if ((opv.vs2_kind == OpdVec) || (opv.vs2_kind == OpdMask)) begin
        bad = bad || overlap_bad(
          rd_field,
          opv_vd_regs,
          dst_eew,
          vs2_field,
          opv_vs2_regs,
          (opv.vs2_kind == OpdMask) ? 0 : vs2_eew,
          (opv.vs2_kind == OpdMask) ? -1 : vs2_emul
        );
      end
      if ((opv.vs1_kind == OpdVec) || (opv.vs1_kind == OpdMask)) begin
        bad = bad || overlap_bad(
          rd_field,
          opv_vd_regs,
          dst_eew,
          rs1_field,
          opv_vs1_regs,
          (opv.vs1_kind == OpdMask) ? 0 : vs1_eew,
          (opv.vs1_kind == OpdMask) ? -1 : vs1_emul
        );
      end
    end
    opv_bad = bad;
  end

  // Memory decode
  logic           mem_bad;
  logic           mem_whole;
  logic           mem_mask;
  logic           mem_fof;
  logic           mem_indexed;
  logic           mem_segment;
  bv_umop_e       mem_umop;
  logic     [1:0] mem_eew;
  logic     [4:0] mem_vd_regs;
  logic     [4:0] mem_idx_regs;
  logic     [9:0] mem_vl;

  bv_decode_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .insn_i    (insn[31:7]),
      .load_i    (is_load),
      .store_i   (is_store),
      .vsew_i    (vtype_i.vsew[1:0]),
      .vlmul_i   (vtype_i.vlmul),
      .vl_i      (vl_i),
      .bad_o     (mem_bad),
      .whole_o   (mem_whole),
      .mask_o    (mem_mask),
      .fof_o     (mem_fof),
      .indexed_o (mem_indexed),
      .segment_o (mem_segment),
      .umop_o    (mem_umop),
      .eew_o     (mem_eew),
      .vd_regs_o (mem_vd_regs),
      .idx_regs_o(mem_idx_regs),
      .vl_o      (mem_vl)
  );

  // Store charge, per write burst and per beat. A burst never crosses a page or passes the burst
  // cap, so a register group of at most 512 bytes takes at most two. The span is taken from
  // element 0, which can only overcount, and covers the extra read step of a resumed store.
  localparam int unsigned BeatShift = $clog2(dlen(Cfg) / 8);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BurstCapBytes = (1 << bv_mem_pkg::MemBurstW) << BeatShift;
  localparam int unsigned SpanW = 14;

  logic [SpanW-1:0] store_bytes;
  logic [SpanW-1:0] store_page_end;
  logic [SpanW-1:0] store_beat_end;
  logic [ChargeW-1:0] store_beats;
  logic store_two_bursts;
  logic [ChargeW-1:0] store_charge;

  assign store_bytes = SpanW'(mem_vl) << mem_eew;
  assign store_page_end = SpanW'(req_i.rs1[11:0]) + store_bytes;
  assign store_beat_end = SpanW'(req_i.rs1[BeatShift-1:0]) + store_bytes;
  assign store_beats = ChargeW'((store_beat_end + SpanW'((1 << BeatShift) - 1)) >> BeatShift);
  assign store_two_bursts = (store_page_end > SpanW'(PageBytes)) ||
      (store_beat_end > SpanW'(BurstCapBytes));
  assign store_charge = (store_two_bursts ? ChargeW'(2 * StoreBurstCharge) :
      ChargeW'(StoreBurstCharge)) + store_beats;

  // vset* and CSR instructions
  logic             cfg_bad;
  bv_vtype_t        cfg_vtype;
  logic      [ 9:0] cfg_vl;
  logic             csr_bad;
  logic             csr_write;
  logic      [63:0] csr_old;
  logic      [ 9:0] csr_new;
  logic             csr_waits;

  bv_decode_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .insn_i      (insn[31:7]),
      .rs1_i       (req_i.rs1),
      .rs2_i       (req_i.rs2),
      .vtype_i     (vtype_i),
      .vl_i        (vl_i),
      .vstart_i    (vstart_i),
      .vxrm_i      (vxrm_i),
      .vxsat_i     (vxsat_i),
      .buserr_syn_i(buserr_syn_i),
      .cfg_bad_o   (cfg_bad),
      .cfg_vtype_o (cfg_vtype),
      .cfg_vl_o    (cfg_vl),
      .csr_bad_o   (csr_bad),
      .csr_write_o (csr_write),
      .csr_old_o   (csr_old),
      .csr_new_o   (csr_new),
      .csr_waits_o (csr_waits)
  );

  // Legality
  logic depends_vtype;
  logic illegal;

  assign depends_vtype = is_opv && !opv.nr_move || is_mem && !mem_whole;

  always_comb begin
    illegal = !(is_opv || is_cfg || is_mem || is_csr);
    if (is_opv) begin
      illegal = illegal || opv_bad || (opv.vstart_zero && (vstart_i != '0));
    end
    if (is_mem) begin
      illegal = illegal || mem_bad;
    end
    if (is_cfg) begin
      illegal = illegal || cfg_bad;
    end
    if (is_csr) begin
      illegal = illegal || csr_bad;
    end
    if (depends_vtype && vtype_i.vill) begin
      illegal = 1'b1;
    end
  end

  assign illegal_o = illegal;
  assign needs_older_o = is_csr && csr_waits;
  assign fof_o = is_load && mem_fof && !illegal;

  // FP scalar. A binary32 scalar that is not NaN-boxed becomes the canonical NaN here, once for
  // every unit, so the units read the low 32 bits as they are.
  localparam logic [63:0] CanonNanBoxed = 64'hffff_ffff_7fc0_0000;

  logic [63:0] fp_scalar;

  assign fp_scalar = ((vtype_i.vsew[1:0] == 2'd2) && (req_i.rs1[63:32] != '1)) ? CanonNanBoxed :
      req_i.rs1;

  // Micro-op
  logic [ChargeW-1:0] charge;
  logic               long_op;
  logic               store_run;
  logic               returns_scalar;

  always_comb begin
    uop_t u;
    logic [5:0] egs;
    logic [5:0] unit_charge;
    u = '0;
    u.unit = UnitNone;
    u.sew = vtype_i.vsew[1:0];
    u.lmul = vtype_i.vlmul;
    u.vta = vtype_i.vta;
    u.vma = vtype_i.vma;
    u.vm = vm;
    u.vl = vl_i;
    u.vstart = vstart_i;
    u.vd = rd_field;
    u.vs1 = rs1_field;
    u.vs2 = vs2_field;
    u.scalar = req_i.rs1;
    u.scalar2 = req_i.rs2;
    u.frm = req_i.frm;
    u.vxrm = vxrm_i;
    u.st_cnt = req_i.st_cnt;
    long_op = 1'b0;
    store_run = 1'b0;
    returns_scalar = 1'b0;
    unit_charge = '0;

    if (is_opv) begin
      u.unit = opv.unit;
      u.op.raw = opv.op;
      u.dst_wide = opv.dst_wide;
      u.vs2_wide = opv.vs2_wide;
      u.ext = opv.ext;
      u.dst_mask = (opv.vd_kind == OpdMask);
      u.src_mask = (opv.vs1_kind == OpdMask) || (opv.vs2_kind == OpdMask);
      u.use_vs1 = (opv.vs1_kind != OpdNone);
      u.use_vs2 = (opv.vs2_kind != OpdNone);
      u.use_vd = opv.use_vd;
      u.use_v0 = !vm;
      u.use_scalar = (opv.scalar_src != ScNone);
      unique case (opv.scalar_src)
        ScSimm:  u.scalar = {{59{rs1_field[4]}}, rs1_field};
        ScUimm:  u.scalar = 64'(rs1_field);
        ScF:     u.scalar = fp_scalar;
        default: u.scalar = req_i.rs1;
      endcase
      u.vstart_zero  = opv.vstart_zero;
      returns_scalar = opv.returns_scalar;
      if (opv.nr_move) begin
        // The permute unit takes the register count minus one from the simm5 field
        u.scalar = 64'(rs1_field);
        u.sew = vtype_i.vill ? 2'd0 : vtype_i.vsew[1:0];
        u.lmul = regs_log(nr_regs[3:1]);
        u.vl = 10'((int'(nr_regs) * Cfg.Vlen) >> (3 + int'(u.sew)));
      end
      if (opv.vd_kind != OpdNone) begin
        u.rng_vd = make_range(rd_field, opv_vd_regs);
      end
      if (opv.vs2_kind != OpdNone) begin
        u.rng_vs2 = make_range(vs2_field, opv_vs2_regs);
      end
      if (opv.vs1_kind != OpdNone) begin
        u.rng_vs1 = make_range(rs1_field, opv_vs1_regs);
      end
      if (opv.reduction) begin
        unit_charge = opv.fp_reduction ? '0 : 6'(IntRedCharge);
      end else begin
        unique case (opv.unit)
          UnitAlu:  unit_charge = 6'(AluCharge);
          UnitMdu:  unit_charge = 6'(MduCharge);
          UnitFpu:  unit_charge = 6'(FpuCharge);
          UnitMask: unit_charge = 6'(MaskCharge);
          default:  unit_charge = (opv.op == 7'(PrmCompress)) ? 6'(CompressCharge) : 6'(PermCharge);
        endcase
      end
      long_op = opv.long_op;
    end

    if (is_mem) begin
      u.unit = UnitLsu;
      u.mem.store = is_store;
      u.mem.mop = bv_mop_e'(mop);
      u.mem.umop = mem_umop;
      u.mem.nf = nf;
      u.mem.eew = mem_eew;
      u.vl = mem_vl;
      u.use_scalar = 1'b1;
      u.use_v0 = !vm;
      u.use_vs2 = mem_indexed;
      u.use_vd = is_store;
      u.dst_mask = mem_mask && is_load;
      u.rng_vd = make_range(rd_field, mem_vd_regs);
      if (mem_indexed) begin
        u.rng_vs2 = make_range(vs2_field, mem_idx_regs);
      end
      if (mem_whole) begin
        u.sew  = mem_eew;
        u.lmul = regs_log(mem_vd_regs[3:1]);
      end
      unit_charge = 6'(MemCharge);
      long_op = (mop != 2'b00) || mem_segment;
      store_run = is_store && !long_op;
    end

    egs = u.rng_vd.cnt;
    if (u.rng_vs2.cnt > egs) begin
      egs = u.rng_vs2.cnt;
    end
    if (u.rng_vs1.cnt > egs) begin
      egs = u.rng_vs1.cnt;
    end
    charge = ChargeW'(unit_charge) + ChargeW'(egs);
    if (store_run) begin
      charge = store_charge;
    end
    if (is_opv && opv.fp_reduction) begin
      charge = ChargeW'(FredLatency * ((int'(u.rng_vs2.cnt) << opv.dst_wide) + DlenLog - sew_log -
                                       int'(opv.dst_wide)) + FpRedEgCharge * int'(u.rng_vs2.cnt) +
                        FpRedPortCharge);
    end
    if (int'(charge) + (store_run ? int'(StoreRunCharge) : 0) > int'(Cfg.CommitBudget)) begin
      long_op   = 1'b1;
      store_run = 1'b0;
    end
    u.long_op = long_op;
    u.returns_scalar = returns_scalar;

    // Illegal, vset* and CSR instructions go to commit only
    if (illegal || is_cfg || is_csr) begin
      u.unit = UnitNone;
      u.op = '0;
      u.mem = '0;
      u.use_vs1 = 1'b0;
      u.use_vs2 = 1'b0;
      u.use_vd = 1'b0;
      u.use_v0 = 1'b0;
      u.use_scalar = 1'b0;
      u.rng_vs1 = '0;
      u.rng_vs2 = '0;
      u.rng_vd = '0;
      u.long_op = 1'b0;
      u.returns_scalar = 1'b0;
      u.vstart_zero = 1'b0;
    end
    uop_o = u;
  end

  // Commit payload and the state after this instruction
  always_comb begin
    iss2cm_t c;
    c = '0;
    c.dec_done.valid = illegal || is_cfg || is_csr;
    c.dec_done.exc = illegal;
    c.dec_done.cause = illegal ? CauseIllegal : '0;
    c.dec_done.tval = illegal ? 64'(insn) : '0;
    c.dec_done.vstart = vstart_i;
    c.dec_done.res_valid = !illegal && (is_cfg || is_csr);
    c.dec_done.res = is_cfg ? 64'(cfg_vl) : csr_old;
    c.res_kind = ResNone;
    if (!illegal) begin
      if (is_cfg) begin
        c.res_kind = ResVl;
      end else if (is_csr) begin
        c.res_kind = ResX;
      end else if (returns_scalar) begin
        c.res_kind = (is_opv && (opv.op == 7'(PrmFmvFS))) ? ResF : ResX;
      end
    end
    c.vs_dirty = !illegal && (!is_csr || csr_write);
    c.charge = (illegal || is_cfg || is_csr || long_op) ? '0 : charge;
    c.store_run = !illegal && store_run;
    c.mem_safe = !illegal && is_mem && !long_op && !mem_fof;
    c.fof = fof_o;
    c.keep_vstart = is_csr || illegal;

    vtype_o = vtype_i;
    vl_o = vl_i;
    vxrm_o = vxrm_i;
    vstart_o = (illegal || is_csr) ? vstart_i : '0;

    if (!illegal && is_cfg) begin
      c.set_vtype = 1'b1;
      c.vtype = cfg_vtype;
      c.set_vl = 1'b1;
      c.vl = cfg_vl;
      vtype_o = cfg_vtype;
      vl_o = cfg_vl;
    end

    if (!illegal && is_csr && csr_write) begin
      unique case (csr_addr)
        CsrVstart: begin
          c.set_vstart = 1'b1;
          c.vstart = csr_new[9:0] & VstartMask;
          c.keep_vstart = 1'b0;
          vstart_o = c.vstart;
        end
        CsrVxsat: begin
          c.set_vxsat = 1'b1;
          c.vxsat = csr_new[0];
        end
        CsrVxrm: begin
          c.set_vxrm = 1'b1;
          c.vxrm = csr_new[1:0];
          vxrm_o = c.vxrm;
        end
        CsrVcsr: begin
          c.set_vxsat = 1'b1;
          c.vxsat = csr_new[0];
          c.set_vxrm = 1'b1;
          c.vxrm = csr_new[2:1];
          vxrm_o = c.vxrm;
        end
        CsrVbuserr: c.clr_buserr = 1'b1;
        default: ;
      endcase
    end
    iss_o = c;
  end

endmodule
