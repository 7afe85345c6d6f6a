// Unit testbench of bv_perm against an element-level model of the permute instructions
// The reference model computes in 32-bit integers and takes whole uops and reports; FP
// reductions use the top-level testbench's FP reduction model
`include "bv_tb_fred.svh"

// verilator lint_off WIDTHEXPAND
// verilator lint_off UNUSEDSIGNAL
// The monitor and the assertions both sample the reset
// verilator lint_off SYNCASYNCNET
module tb_perm;
  import bv_pkg::*;

`ifdef TB_REDUCED
  localparam bv_cfg_t Cfg = BvReducedCfg;
`else
  localparam bv_cfg_t Cfg = BvDefaultCfg;
`endif
  localparam int unsigned Vlen = Cfg.Vlen;
  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned VlenBytes = Vlen / 8;
  localparam int unsigned Epr = bv_pkg::egs_per_reg(Cfg);
  localparam int unsigned NumEgs = bv_pkg::num_egs(Cfg);
  localparam int unsigned NumIters = 1500;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned RateOverhead = 12;  // dispatch, setup, port pipeline, report

  typedef logic [31:0][Vlen-1:0] vrf_t;

  logic                                       clk;
  logic                                       rst_n;

  // Unit ports
  logic                                       uop_valid;
  logic                                       uop_ready;
  bv_uop_t                                    uop;
  logic           [ Cfg.Window-1:0]           kill;
  logic                                       abort;
  logic           [            3:0]           abort_tag;
  bv_sb_query_t                               sb_query;
  logic                                       sb_ok;
  bv_sb_query_t                               sb_wr_query;
  logic                                       sb_wr_ok;
  bv_sb_rd_prog_t                             sb_rd_prog;
  bv_sb_fin_t                                 sb_fin;
  bv_vrf_rd_req_t [NumOperands-1:0]           rd_req;
  logic           [NumOperands-1:0]           rd_gnt;
  logic           [NumOperands-1:0][Dlen-1:0] rd_data;
  bv_vrf_wr_ann_t                             wr_req;
  logic                                       wr_req_gnt;
  bv_vrf_wr_ann_t                             wr_ann;
  logic                                       wr_gnt;
  logic           [       Dlen-1:0]           wr_data;
  logic           [     Dlen/8-1:0]           wr_be;
  logic           [       Vlen-1:0]           v0;
  bv_done_t                                   done;
  logic                                       idle;

  // Register file stand-in
  int unsigned                                gnt_percent;
  int unsigned                                ok_percent;
  logic                                       wr_hold;
  logic                                       load;
  vrf_t                                       load_regs;
  int unsigned                                vrf_errors;
  logic           [     NumEgs-1:0]           track_rd;
  logic           [     NumEgs-1:0]           track_wr;

  tb_xlane_vrf #(
      .Cfg(Cfg)
  ) u_vrf (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .gnt_percent_i(gnt_percent),
      .ok_percent_i (ok_percent),
      .wr_hold_i    (wr_hold),
      .sb_query_i   (sb_query),
      .sb_rd_prog_i (sb_rd_prog),
      .sb_ok_o      (sb_ok),
      .sb_wr_query_i(sb_wr_query),
      .sb_wr_ok_o   (sb_wr_ok),
      .rd_req_i     (rd_req),
      .rd_gnt_o     (rd_gnt),
      .rd_data_o    (rd_data),
      .wr_req_i     (wr_req),
      .wr_req_gnt_o (wr_req_gnt),
      .wr_ann_i     (wr_ann),
      .wr_gnt_o     (wr_gnt),
      .wr_data_i    (wr_data),
      .wr_be_i      (wr_be),
      .v0_o         (v0),
      .track_i      (uop_valid && uop_ready),
      .track_tag_i  (uop.tag),
      .track_rd_i   (track_rd),
      .track_wr_i   (track_wr),
      .kill_i       (kill),
      .fin_i        (sb_fin),
      .load_i       (load),
      .load_regs_i  (load_regs),
      .errors_o     (vrf_errors)
  );

  bv_perm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .uop_valid_i     (uop_valid),
      .uop_ready_o     (uop_ready),
      .uop_i           (uop),
      .kill_i          (kill),
      .head_tag_i      (4'd0),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query),
      .sb_ok_i         (sb_ok),
      .sb_wr_query_o   (sb_wr_query),
      .sb_wr_ok_i      (sb_wr_ok),
      .sb_rd_prog_o    (sb_rd_prog),
      .sb_fin_o        (sb_fin),
      .vrf_rd_req_o    (rd_req),
      .vrf_rd_gnt_i    (rd_gnt),
      .vrf_rd_data_i   (rd_data),
      .vrf_wr_req_o    (wr_req),
      .vrf_wr_req_gnt_i(wr_req_gnt),
      .vrf_wr_ann_o    (wr_ann),
      .vrf_wr_gnt_i    (wr_gnt),
      .vrf_wr_data_o   (wr_data),
      .vrf_wr_be_o     (wr_be),
      .v0_i            (v0),
      .done_o          (done),
      .idle_o          (idle)
  );

  // The clock stops at the end so that the run ends on its summary line
  bit running = 1'b1;

  initial begin
    clk = 1'b0;
    while (running) begin
      #5 clk = ~clk;
    end
  end

  // Reports seen on done_o
  bv_done_t    reports[$];
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  // The monitor shares the error count with the test thread
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && done.valid) begin
      reports.push_back(done);
      if (!sb_fin.valid || (sb_fin.tag != done.tag)) begin
        $display("ERROR: done of tag %0d without fin", done.tag);
        failed++;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Cycles of each tag's read questions and bank writes, for the latency print of run_rate
  int unsigned first_ask  [16];
  int unsigned last_ask   [16];
  int unsigned first_write[16];
  int unsigned last_write [16];

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n && sb_query.valid) begin
      if (first_ask[sb_query.tag] == 0) begin
        first_ask[sb_query.tag] = cycle;
      end
      last_ask[sb_query.tag] = cycle;
    end
    // the bank takes the data in the cycle after the grant
    if (rst_n && wr_ann.valid && wr_gnt) begin
      if (first_write[wr_ann.tag] == 0) begin
        first_write[wr_ann.tag] = cycle + 1;
      end
      last_write[wr_ann.tag] = cycle + 1;
    end
  end
  // verilator lint_on BLKSEQ

  // Model helpers
  function automatic int unsigned vlmax_of(logic [1:0] sew, logic [2:0] lmul);
    int unsigned elems;
    elems = VlenBytes >> sew;
    return lmul[2] ? (elems >> (4 - lmul[1:0])) : (elems << lmul[1:0]);
  endfunction

  function automatic logic [63:0] get_elem(vrf_t m, int unsigned vreg, int unsigned i,
                                           logic [1:0] sew);
    int unsigned bytes;
    int unsigned off;
    logic [63:0] v;
    bytes = 1 << sew;
    v = '0;
    for (int unsigned b = 0; b < bytes; b++) begin
      off = i * bytes + b;
      v[b*8+:8] = m[vreg+off/VlenBytes][(off%VlenBytes)*8+:8];
    end
    return v;
  endfunction

  function automatic void set_elem(ref vrf_t m, input int unsigned vreg, input int unsigned i,
                                   input logic [1:0] sew, input logic [63:0] v);
    int unsigned bytes;
    int unsigned off;
    bytes = 1 << sew;
    for (int unsigned b = 0; b < bytes; b++) begin
      off = i * bytes + b;
      m[vreg+off/VlenBytes][(off%VlenBytes)*8+:8] = v[b*8+:8];
    end
  endfunction

  // Reference behaviour of one permute instruction; returns the scalar result
  function automatic logic is_fp_reduction(bv_perm_op_e op);
    return op inside {PrmFredusum, PrmFredosum, PrmFredmin, PrmFredmax, PrmFwredusum, PrmFwredosum};
  endfunction

  function automatic logic is_reduction(bv_perm_op_e op);
    return is_fp_reduction(op) ||
        op inside {PrmRedsum, PrmRedand, PrmRedor, PrmRedxor, PrmRedminu, PrmRedmin, PrmRedmaxu,
                   PrmRedmax, PrmWredsumu, PrmWredsum};
  endfunction

  // FP reductions: binary32 and binary64, the widening forms from binary32 only
  function automatic logic fp_sew_ok(bv_perm_op_e op, logic [1:0] sew);
    if (op inside {PrmFwredusum, PrmFwredosum}) return sew == 2'd2;
    return !is_fp_reduction(op) || (sew >= 2'd2);
  endfunction

  // Element 0 of vd and the flags of an FP reduction, tree order for the unordered sums
  function automatic void fp_reduce(ref vrf_t m, input vrf_t src, input bv_uop_t u,
                                    output logic [4:0] flags);
    logic wide;
    logic [1:0] wide_sew;
    int width;
    logic [63:0] elems[$], scalar, value, result;
    bit active[$];
    wide = u.op.perm inside {PrmFwredusum, PrmFwredosum};
    wide_sew = wide ? u.sew + 2'd1 : u.sew;
    width = 8 << wide_sew;
    flags = '0;
    if (u.vl == 0) return;
    scalar = get_elem(src, u.vs1, 0, wide_sew);
    for (int unsigned i = 0; i < u.vl; i++) begin
      value = get_elem(src, u.vs2, i, u.sew);
      active.push_back(u.vm || src[0][i]);
      if (wide && active[i]) value = bv_fred_ref::widen(value, flags);
      elems.push_back(value);
    end
    case (u.op.perm)
      PrmFredusum, PrmFwredusum:
      result = bv_fred_ref::tree_sum(elems, active, scalar, width, Dlen / width, u.frm, flags);
      PrmFredmin: result = bv_fred_ref::min_max_all(elems, active, scalar, width, 0, flags);
      PrmFredmax: result = bv_fred_ref::min_max_all(elems, active, scalar, width, 1, flags);
      default: result = bv_fred_ref::ordered_sum(elems, active, scalar, width, u.frm, flags);
    endcase
    set_elem(m, u.vd, 0, wide_sew, result);
  endfunction

  function automatic logic [63:0] sext(logic [63:0] v, logic [1:0] sew);
    case (sew)
      2'd0: return 64'($signed(v[7:0]));
      2'd1: return 64'($signed(v[15:0]));
      2'd2: return 64'($signed(v[31:0]));
      default: return v;
    endcase
  endfunction

  function automatic logic [63:0] trunc(logic [63:0] v, logic [1:0] sew);
    return (sew == 2'd3) ? v : (v & ((64'd1 << (8 << sew)) - 1));
  endfunction

  // Elements of a whole-register move
  function automatic int unsigned copy_elems(bv_uop_t u);
    return (32'(u.scalar[2:0]) + 1) * (VlenBytes >> u.sew);
  endfunction

  function automatic logic [63:0] reduce_op(bv_perm_op_e op, logic [63:0] a, logic [63:0] b,
                                            logic [1:0] ew);
    logic [63:0] sa;
    logic [63:0] sb;
    sa = sext(a, ew);
    sb = sext(b, ew);
    case (op)
      PrmRedand:  return a & b;
      PrmRedor:   return a | b;
      PrmRedxor:  return a ^ b;
      PrmRedminu: return (trunc(a, ew) < trunc(b, ew)) ? a : b;
      PrmRedmaxu: return (trunc(a, ew) > trunc(b, ew)) ? a : b;
      PrmRedmin:  return ($signed(sa) < $signed(sb)) ? a : b;
      PrmRedmax:  return ($signed(sa) > $signed(sb)) ? a : b;
      default:    return a + b;
    endcase
  endfunction

  function automatic logic [63:0] model(ref vrf_t m, input bv_uop_t u, output logic [4:0] flags);
    vrf_t               src;
    logic        [63:0] res;
    logic        [63:0] value;
    logic        [63:0] offset;
    logic        [ 1:0] wide_sew;
    int unsigned        vlmax;
    logic               active;
    src = m;
    res = '0;
    flags = '0;
    vlmax = vlmax_of(u.sew, u.lmul);
    offset = (u.op.perm inside {PrmSlide1up, PrmSlide1down}) ? 64'd1 : u.scalar;
    case (u.op.perm)
      PrmMvXS: res = sext(get_elem(src, u.vs2, 0, u.sew), u.sew);
      PrmFmvFS: begin
        value = get_elem(src, u.vs2, 0, u.sew);
        res   = (u.sew == 2'd3) ? value : (value | ~((64'd1 << (8 << u.sew)) - 1));
      end
      PrmMvSX, PrmFmvSF: begin
        if ((u.vl != 0) && (u.vstart == 0)) begin
          set_elem(m, u.vd, 0, u.sew, u.scalar);
        end
      end
      PrmSlideup, PrmSlide1up, PrmSlidedown, PrmSlide1down: begin
        for (int unsigned i = u.vstart; i < u.vl; i++) begin
          active = u.vm || src[0][i];
          if (!active) begin
            continue;
          end
          case (u.op.perm)
            PrmSlideup: begin
              if (64'(i) >= offset) begin
                set_elem(m, u.vd, i, u.sew, get_elem(src, u.vs2, i - 32'(offset), u.sew));
              end
            end
            PrmSlide1up: begin
              set_elem(m, u.vd, i, u.sew, (i == 0) ? u.scalar : get_elem(src, u.vs2, i - 1, u.sew));
            end
            PrmSlidedown: begin
              if ((offset < 64'(vlmax)) && ((64'(i) + offset) < 64'(vlmax))) begin
                value = get_elem(src, u.vs2, i + 32'(offset), u.sew);
              end else begin
                value = '0;
              end
              set_elem(m, u.vd, i, u.sew, value);
            end
            default: begin
              set_elem(m, u.vd, i, u.sew, (i == 32'(u.vl) - 1) ? u.scalar : get_elem(
                       src, u.vs2, i + 1, u.sew));
            end
          endcase
        end
      end
      PrmRgather, PrmRgatherVx, PrmRgatherei16: begin
        for (int unsigned i = u.vstart; i < u.vl; i++) begin
          if (u.vm || src[0][i]) begin
            case (u.op.perm)
              PrmRgather:     offset = get_elem(src, u.vs1, i, u.sew);
              PrmRgatherei16: offset = get_elem(src, u.vs1, i, 2'd1);
              default:        offset = u.scalar;
            endcase
            set_elem(m, u.vd, i, u.sew, (offset < 64'(vlmax)) ? get_elem(
                     src, u.vs2, 32'(offset), u.sew) : '0);
          end
        end
      end
      PrmCompress: begin
        int unsigned kept;
        kept = 0;
        for (int unsigned i = 0; i < u.vl; i++) begin
          if (src[u.vs1][i]) begin
            set_elem(m, u.vd, kept, u.sew, get_elem(src, u.vs2, i, u.sew));
            kept++;
          end
        end
      end
      PrmMvNr: begin
        for (int unsigned i = u.vstart; i < copy_elems(u); i++) begin
          set_elem(m, u.vd, i, u.sew, get_elem(src, u.vs2, i, u.sew));
        end
      end
      PrmFredusum, PrmFredosum, PrmFredmin, PrmFredmax, PrmFwredusum, PrmFwredosum: begin
        fp_reduce(m, src, u, flags);
      end
      default: begin
        if (is_reduction(u.op.perm) && (u.vl != 0)) begin
          wide_sew = (u.op.perm inside {PrmWredsumu, PrmWredsum}) ? u.sew + 2'd1 : u.sew;
          value = get_elem(src, u.vs1, 0, wide_sew);
          for (int unsigned i = 0; i < u.vl; i++) begin
            if (u.vm || src[0][i]) begin
              if (u.op.perm == PrmWredsum) begin
                value = value + sext(get_elem(src, u.vs2, i, u.sew), u.sew);
              end else begin
                value = reduce_op(u.op.perm, value, get_elem(src, u.vs2, i, u.sew), u.sew);
              end
            end
          end
          set_elem(m, u.vd, 0, wide_sew, value);
        end
      end
    endcase
    return res;
  endfunction

  // Registers of the 16-bit index group of vrgatherei16
  function automatic int unsigned index_emul(bv_uop_t u);
    int unsigned eighths;
    eighths = (u.lmul[2] ? (8 >> (4 - u.lmul[1:0])) : (8 << u.lmul[1:0])) * 2 >> u.sew;
    return (eighths <= 8) ? 1 : eighths / 8;
  endfunction

  function automatic logic overlaps(int unsigned a, int unsigned a_regs, int unsigned b,
                                    int unsigned b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  // Index operands mostly in range, so that gathers pick real elements
  function automatic void prepare(ref vrf_t m, input bv_uop_t u);
    int unsigned vlmax;
    logic [1:0] index_sew;
    vlmax = vlmax_of(u.sew, u.lmul);
    if (!(u.op.perm inside {PrmRgather, PrmRgatherei16}) || ($urandom_range(4) == 0)) begin
      return;
    end
    index_sew = (u.op.perm == PrmRgatherei16) ? 2'd1 : u.sew;
    for (int unsigned i = 0; i < vlmax; i++) begin
      set_elem(m, u.vs1, i, index_sew, trunc(64'($urandom_range(vlmax + 2)), index_sew));
    end
  endfunction

  // Random legal uop; the sweep pins op, SEW, LMUL and mask through the force values
  logic [3:0] next_tag;
  int         force_op = -1;
  int         force_sew = -1;
  int         force_lmul = -1;
  int         force_vm = -1;

  function automatic bv_uop_t random_uop();
    bv_uop_t u;
    int unsigned vlmax;
    int unsigned emul;
    int unsigned nreg;
    int unsigned roll;
    int unsigned bound;
    logic [2:0] lmuls[7] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd5, 3'd6, 3'd7};
    u = '0;
    u.unit = UnitPerm;
    roll = $urandom_range(99);
    if (roll < 8) begin
      u.op.perm = bv_perm_op_e'($urandom_range(32'(PrmFwredosum)));
    end else if (roll < 20) begin
      u.op.perm = bv_perm_op_e'($urandom_range(32'(PrmFmvSF)));
    end else if (roll < 60) begin
      u.op.perm = bv_perm_op_e'($urandom_range(32'(PrmSlide1down), 32'(PrmSlideup)));
    end else if (roll < 68) begin
      u.op.perm = PrmMvNr;
    end else if (roll < 84) begin
      u.op.perm = bv_perm_op_e'($urandom_range(32'(PrmCompress), 32'(PrmRgather)));
    end else begin
      u.op.perm = bv_perm_op_e'($urandom_range(32'(PrmWredsum), 32'(PrmRedsum)));
    end
    if (force_op >= 0) begin
      u.op.perm = bv_perm_op_e'(force_op);
    end
    do begin
      u.sew  = 2'($urandom_range(3));
      u.lmul = lmuls[$urandom_range(6)];
    end while ((u.lmul[2] && ((32'(4 - u.lmul[1:0]) + 32'(u.sew)) > 3)) ||
               (u.op.perm inside {PrmFmvFS, PrmFmvSF} && (u.sew < 2)) ||
               (u.op.perm inside {PrmWredsumu, PrmWredsum} && (u.sew == 3)) || !fp_sew_ok(
        u.op.perm, u.sew
    ) || ((u.op.perm == PrmRgatherei16) && (index_emul(
        u
    ) > 8)));
    if (force_sew >= 0) begin
      u.sew  = 2'(force_sew);
      u.lmul = 3'(force_lmul);
    end
    vlmax = vlmax_of(u.sew, u.lmul);
    roll  = $urandom_range(99);
    if (roll < 6) begin
      u.vl = '0;
    end else if (roll < 25) begin
      u.vl = 10'(vlmax);
    end else begin
      u.vl = 10'($urandom_range(vlmax, 1));
    end
    u.vm = ($urandom_range(1) == 1);
    if (u.op.perm inside {PrmMvXS, PrmFmvFS, PrmMvSX, PrmFmvSF, PrmMvNr, PrmCompress}) begin
      u.vm = 1'b1;
    end
    if (force_vm >= 0) begin
      u.vm = 1'(force_vm);
    end
    u.vstart_zero = is_reduction(u.op.perm) || (u.op.perm == PrmCompress);
    u.long_op = u.op.perm inside {PrmRgather, PrmRgatherVx, PrmRgatherei16, PrmFredosum,
                                  PrmFwredosum};
    u.frm = 3'($urandom_range(4));
    u.scalar = {$urandom(), $urandom()};
    if (u.op.perm inside {PrmSlideup, PrmSlidedown, PrmRgatherVx} && ($urandom_range(3) != 0)) begin
      u.scalar = 64'($urandom_range(vlmax + 3));
    end
    if (u.op.perm == PrmMvNr) begin
      nreg = 1 << $urandom_range(3);
      u.scalar = 64'(nreg - 1);
    end
    bound = (u.op.perm == PrmMvNr) ? copy_elems(u) : 32'(u.vl);
    if (u.op.perm inside {PrmSlideup, PrmSlidedown, PrmSlide1up, PrmSlide1down, PrmMvNr, PrmMvSX,
                          PrmFmvSF, PrmRgather, PrmRgatherVx, PrmRgatherei16}
        && (bound != 0) && ($urandom_range(
            2
        ) == 0)) begin
      u.vstart = 10'($urandom_range(bound - 1));
    end
    u.returns_scalar = u.op.perm inside {PrmMvXS, PrmFmvFS};
    emul = u.lmul[2] ? 1 : (1 << u.lmul[1:0]);
    if (u.op.perm == PrmMvNr) begin
      emul = nreg;
    end
    do begin
      if (is_reduction(u.op.perm) || (u.op.perm inside {PrmMvSX, PrmFmvSF})) begin
        u.vd = 5'($urandom_range(31));
      end else begin
        u.vd = 5'($urandom_range(31 / emul) * emul);
      end
      u.vs1 = 5'($urandom_range(31));
      if (u.op.perm == PrmRgather) begin
        u.vs1 = 5'($urandom_range(31 / emul) * emul);
      end else if (u.op.perm == PrmRgatherei16) begin
        u.vs1 = 5'($urandom_range(31 / index_emul(u)) * index_emul(u));
      end
      u.vs2 = 5'($urandom_range(31 / emul) * emul);
      if ((u.op.perm inside {PrmSlidedown, PrmMvNr}) && ($urandom_range(3) == 0)) begin
        u.vd = u.vs2;
      end
    end while ((u.op.perm inside {PrmSlideup, PrmSlide1up, PrmRgather, PrmRgatherVx, PrmRgatherei16,
                                  PrmCompress} && overlaps(
        u.vd, emul, u.vs2, emul
    )) || ((u.op.perm == PrmRgather) && overlaps(
        u.vd, emul, u.vs1, emul
    )) || ((u.op.perm == PrmRgatherei16) && overlaps(
        u.vd, emul, u.vs1, index_emul(u)
    )) || ((u.op.perm == PrmCompress) && overlaps(
        u.vd, emul, u.vs1, 1
    )) || (!u.vm && overlaps(
        u.vd, emul, 0, 1
    )));
    u.use_vs2 = 1'b1;
    u.use_v0  = !u.vm;
    return u;
  endfunction

  // EGs of a register group
  function automatic logic [NumEgs-1:0] group_egs(int unsigned vreg, int unsigned regs);
    logic [NumEgs-1:0] set;
    set = '0;
    for (int unsigned r = vreg; (r < vreg + regs) && (r < 32); r++) begin
      for (int unsigned h = 0; h < Epr; h++) begin
        set[r*Epr+h] = 1'b1;
      end
    end
    return set;
  endfunction

  function automatic vrf_t random_vrf();
    vrf_t m;
    for (int r = 0; r < 32; r++) begin
      for (int w = 0; w < Vlen / 32; w++) begin
        m[r][w*32+:32] = $urandom();
      end
    end
    return m;
  endfunction

  // Registers the instruction reads and writes, for the scoreboard stand-in
  function automatic void footprint(bv_uop_t u, output logic [NumEgs-1:0] rd,
                                    output logic [NumEgs-1:0] wr);
    int unsigned emul;
    emul = u.lmul[2] ? 1 : (1 << u.lmul[1:0]);
    if (u.op.perm == PrmMvNr) begin
      emul = 32'(u.scalar[2:0]) + 1;
    end
    rd = '0;
    wr = '0;
    if (!(u.op.perm inside {PrmMvSX, PrmFmvSF})) begin
      rd |= group_egs(u.vs2, emul);
    end
    if (u.op.perm == PrmRgather) begin
      rd |= group_egs(u.vs1, emul);
    end else if (u.op.perm == PrmRgatherei16) begin
      rd |= group_egs(u.vs1, index_emul(u));
    end else if (is_reduction(u.op.perm) || (u.op.perm == PrmCompress)) begin
      rd |= group_egs(u.vs1, 1);
    end
    if (!u.vm) begin
      rd |= group_egs(0, 1);
    end
    if (is_reduction(u.op.perm) || (u.op.perm inside {PrmMvSX, PrmFmvSF})) begin
      wr = group_egs(u.vd, 1);
    end else if (!(u.op.perm inside {PrmMvXS, PrmFmvFS})) begin
      wr = group_egs(u.vd, emul);
    end
  endfunction

  // Driving and checking
  task automatic load_vrf(vrf_t m);
    @(negedge clk);
    load_regs = m;
    load      = 1'b1;
    @(negedge clk);
    load = 1'b0;
  endtask

  task automatic dispatch(bv_uop_t u);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!uop_ready) begin
      @(negedge clk);
      waited++;
      if (waited > WatchdogCycles) begin
        $display("ERROR: uop_ready stuck low");
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
    end
    uop       = u;
    uop_valid = 1'b1;
    footprint(u, track_rd, track_wr);
    @(negedge clk);
    uop_valid = 1'b0;
  endtask

  // Dispatch a list with one uop per cycle while the unit is ready
  task automatic dispatch_all(bv_uop_t list[$]);
    int unsigned n;
    int unsigned waited;
    n = 0;
    waited = 0;
    while (n < list.size()) begin
      @(negedge clk);
      if (uop_ready) begin
        uop       = list[n];
        uop_valid = 1'b1;
        footprint(list[n], track_rd, track_wr);
        n++;
      end else begin
        uop_valid = 1'b0;
        waited++;
        if (waited > WatchdogCycles) begin
          $display("ERROR: uop_ready stuck low");
          $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
        end
      end
    end
    @(negedge clk);
    uop_valid = 1'b0;
  endtask

  task automatic wait_reports(int unsigned count);
    int unsigned start;
    start = cycle;
    while (reports.size() < count) begin
      @(negedge clk);
      if (cycle - start > WatchdogCycles) begin
        $display("ERROR: watchdog, %0d reports of %0d after %0d cycles", reports.size(), count,
                 WatchdogCycles);
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
    end
  endtask

  function automatic string describe(bv_uop_t u);
    return $sformatf(
        "tag %0d op %s sew %0d lmul %0d vl %0d vstart %0d vm %0d vd %0d vs1 %0d vs2 %0d scalar %0h",
        u.tag,
        u.op.perm.name(),
        8 << u.sew,
        u.lmul,
        u.vl,
        u.vstart,
        u.vm,
        u.vd,
        u.vs1,
        u.vs2,
        u.scalar
    );
  endfunction

  // Coverage of op, SEW, LMUL and mask among the checked instructions
  int unsigned hits[string];

  function automatic string combo(int unsigned op, logic [1:0] sew, logic [2:0] lmul, logic vm);
    return $sformatf("%0d/%0d/%0d/%0d", op, sew, lmul, vm);
  endfunction

  // Legal combinations, as random_uop draws them
  function automatic logic combo_legal(int op, int sew, int lmul, int vm);
    bv_uop_t u;
    if ((op > 32'(PrmFwredosum)) || (lmul == 4)) return 1'b0;
    u = '0;
    u.op.perm = bv_perm_op_e'(op);
    u.sew = 2'(sew);
    u.lmul = 3'(lmul);
    if ((lmul >= 5) && ((8 - lmul + sew) > 3)) return 1'b0;
    if ((u.op.perm inside {PrmFmvFS, PrmFmvSF}) && (sew < 2)) return 1'b0;
    if ((u.op.perm inside {PrmWredsumu, PrmWredsum}) && (sew == 3)) return 1'b0;
    if (!fp_sew_ok(u.op.perm, 2'(sew))) return 1'b0;
    if ((u.op.perm == PrmRgatherei16) && (index_emul(u) > 8)) return 1'b0;
    if ((u.op.perm inside {PrmMvXS, PrmFmvFS, PrmMvSX, PrmFmvSF, PrmMvNr, PrmCompress}) && (vm == 0))
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic report_coverage();
    int unsigned legal;
    int unsigned seen;
    int unsigned shown;
    legal = 0;
    seen  = 0;
    shown = 0;
    for (int op = 0; op < 64; op++) begin
      for (int sew = 0; sew < 4; sew++) begin
        for (int lmul = 0; lmul < 8; lmul++) begin
          for (int vm = 0; vm < 2; vm++) begin
            if (!combo_legal(op, sew, lmul, vm)) continue;
            legal++;
            if (hits.exists(combo(op, 2'(sew), 3'(lmul), 1'(vm)))) begin
              seen++;
            end else if (shown < 8) begin
              $display("not covered: %s sew %0d lmul %0d vm %0d", bv_perm_op_e'(op), 8 << sew,
                       lmul, vm);
              shown++;
            end
          end
        end
      end
    end
    $display("coverage: %0d of %0d op/SEW/LMUL/mask combinations", seen, legal);
    if (seen != legal) begin
      failed++;
    end
  endtask

  task automatic check_report(bv_uop_t u, bv_done_t d, logic [63:0] expect_res,
                              logic [4:0] expect_fflags, output logic ok);
    ok = 1'b1;
    hits[combo(32'(u.op.perm), u.sew, u.lmul, u.vm)] = 1;
    if ((d.tag != u.tag) || d.exc || d.intr) begin
      $display("ERROR: report tag %0d exc %0d intr %0d for %s", d.tag, d.exc, d.intr, describe(u));
      ok = 1'b0;
    end
    if (d.fflags != expect_fflags) begin
      $display("ERROR: fflags %0h, expected %0h for %s", d.fflags, expect_fflags, describe(u));
      ok = 1'b0;
    end
    if (u.returns_scalar && (!d.res_valid || (d.res != expect_res))) begin
      $display("ERROR: scalar %0h (valid %0d), expected %0h for %s", d.res, d.res_valid,
               expect_res, describe(u));
      ok = 1'b0;
    end
  endtask

  task automatic check_regs(vrf_t expect_regs, string what, output logic ok);
    ok = 1'b1;
    for (int r = 0; r < 32; r++) begin
      if (u_vrf.get_reg(r) !== expect_regs[r]) begin
        $display("ERROR: v%0d after %s\n  got    %h\n  expect %h", r, what, u_vrf.get_reg(r),
                 expect_regs[r]);
        ok = 1'b0;
      end
    end
  endtask

  // One batch of back-to-back instructions
  task automatic run_batch(int unsigned count);
    vrf_t           m;
    bv_uop_t        batch  [$];
    logic    [63:0] results[$];
    logic    [ 4:0] flags  [$];
    logic    [ 4:0] fflags;
    logic           ok;
    logic           all_ok;
    m = random_vrf();
    for (int unsigned n = 0; n < count; n++) begin
      bv_uop_t u;
      u = random_uop();
      u.tag = next_tag;
      next_tag++;
      batch.push_back(u);
      prepare(m, u);
    end
    load_vrf(m);
    foreach (batch[n]) begin
      results.push_back(model(m, batch[n], fflags));
      flags.push_back(fflags);
    end
    reports.delete();
    dispatch_all(batch);
    wait_reports(count);
    all_ok = 1'b1;
    foreach (batch[n]) begin
      int found[$];
      found = reports.find_index(r) with (r.tag == batch[n].tag);
      if (found.size() != 1) begin
        $display("ERROR: %0d reports for %s", found.size(), describe(batch[n]));
        all_ok = 1'b0;
      end else begin
        check_report(batch[n], reports[found[0]], results[n], flags[n], ok);
        all_ok &= ok;
      end
    end
    check_regs(m, describe(batch[count-1]), ok);
    if (!ok) begin
      foreach (batch[n]) begin
        $display("  batch uop %0d: %s", n, describe(batch[n]));
      end
    end
    all_ok &= ok;
    if (all_ok) begin
      passed += count;
    end else begin
      failed++;
    end
  endtask

  // An interrupted instruction reports 0 for the vstart-zero group and otherwise an element
  // between its own vstart and its end; the scalar reads ignore vl and stop only before starting
  function automatic logic interrupt_ok(bv_uop_t u, logic [9:0] vstart);
    if (u.vstart_zero) begin
      return vstart == 0;
    end
    if (u.op.perm inside {PrmMvXS, PrmFmvFS}) begin
      return vstart == u.vstart;
    end
    return (vstart >= u.vstart) && (32'(vstart) < ((u.op.perm == PrmMvNr) ? copy_elems(
        u
    ) : 32'(u.vl)));
  endfunction

  // Abort held from before dispatch: nothing may issue, vstart comes back unchanged
  task automatic run_abort_early();
    vrf_t            m;
    vrf_t            start_regs;
    bv_uop_t         u;
    logic     [63:0] expect_res;
    logic     [ 4:0] expect_fflags;
    logic            ok;
    logic            all_ok;
    bv_done_t        d;
    m = random_vrf();
    u = random_uop();
    u.tag = next_tag;
    next_tag++;
    prepare(m, u);
    load_vrf(m);
    start_regs = m;
    expect_res = model(m, u, expect_fflags);
    reports.delete();
    abort_tag = u.tag;
    abort     = 1'b1;
    dispatch(u);
    wait_reports(1);
    abort = 1'b0;
    d = reports.pop_front();
    all_ok = 1'b1;
    if (d.intr && (d.vstart != (u.vstart_zero ? 10'd0 : u.vstart))) begin
      $display("ERROR: abort before the first step reported vstart %0d for %s", d.vstart, describe(
               u));
      all_ok = 1'b0;
    end
    if (d.intr) begin
      check_regs(start_regs, {"abort before the first step of ", describe(u)}, ok);
      all_ok &= ok;
      u.tag = next_tag;
      next_tag++;
      dispatch(u);
      wait_reports(1);
      d = reports.pop_front();
    end
    check_report(u, d, expect_res, expect_fflags, ok);
    all_ok &= ok;
    check_regs(m, {"resume after an early abort of ", describe(u)}, ok);
    all_ok &= ok;
    if (all_ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Abort at a random cycle, then resume from the reported vstart
  task automatic run_abort();
    vrf_t            m;
    bv_uop_t         u;
    logic     [63:0] expect_res;
    logic     [ 4:0] expect_fflags;
    logic            ok;
    logic            all_ok;
    bv_done_t        d;
    m = random_vrf();
    u = random_uop();
    u.tag = next_tag;
    next_tag++;
    prepare(m, u);
    load_vrf(m);
    expect_res = model(m, u, expect_fflags);
    reports.delete();
    dispatch(u);
    repeat ($urandom_range(12)) @(negedge clk);
    abort_tag = u.tag;
    abort     = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    wait_reports(1);
    d = reports.pop_front();
    all_ok = 1'b1;
    if (d.intr) begin
      if (!interrupt_ok(u, d.vstart)) begin
        $display("ERROR: interrupted at vstart %0d for %s", d.vstart, describe(u));
        all_ok = 1'b0;
      end
      if (u.vstart_zero && (d.fflags != '0)) begin
        $display("ERROR: interrupted at vstart 0 with fflags %0h for %s", d.fflags, describe(u));
        all_ok = 1'b0;
      end
      u.vstart = d.vstart;
      u.tag    = next_tag;
      next_tag++;
      dispatch(u);
      wait_reports(1);
      d = reports.pop_front();
    end
    check_report(u, d, expect_res, expect_fflags, ok);
    all_ok &= ok;
    check_regs(m, {"abort and resume of ", describe(u)}, ok);
    all_ok &= ok;
    if (all_ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Kill at a random cycle: no report may follow, and the unit must be usable afterwards
  task automatic run_kill();
    vrf_t    m;
    bv_uop_t u;
    logic    reported;
    m = random_vrf();
    load_vrf(m);
    u = random_uop();
    u.tag = next_tag;
    next_tag++;
    reports.delete();
    dispatch(u);
    repeat ($urandom_range(8)) @(negedge clk);
    reported = (reports.size() != 0);
    kill[u.tag] = 1'b1;
    @(negedge clk);
    kill = '0;
    repeat (40) @(negedge clk);
    if (!idle || (!reported && (reports.size() != 0))) begin
      $display("ERROR: kill of %s left idle %0d reports %0d", describe(u), idle, reports.size());
      failed++;
    end else begin
      passed++;
    end
  endtask

  // Reset in the middle of traffic: no ready or report while it is low, idle right after
  task automatic run_reset();
    vrf_t    m;
    bv_uop_t batch[$];
    logic    bad;
    m = random_vrf();
    load_vrf(m);
    for (int unsigned n = 0; n < 3; n++) begin
      bv_uop_t u;
      u = random_uop();
      u.tag = next_tag;
      next_tag++;
      batch.push_back(u);
    end
    dispatch_all(batch);
    repeat ($urandom_range(12)) @(negedge clk);
    rst_n = 1'b0;
    bad   = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (uop_ready || done.valid || sb_query.valid || sb_wr_query.valid || wr_req.valid || wr_ann.valid
          || (wr_be != '0)) begin
        bad = 1'b1;
      end
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle || !uop_ready || bad) begin
      $display("ERROR: reset in traffic left idle %0d ready %0d, outputs active in reset %0d",
               idle, uop_ready, bad);
      failed++;
    end else begin
      passed++;
    end
    reports.delete();
  endtask

  // Kill the unreported instructions of a batch at a random cycle and send them again at once
  // with the same tags, as commit does after an abort. No destination is a source of the batch,
  // so instructions that wrote before the kill give the same result when they run again in
  // order.
  task automatic run_kill_resend();
    vrf_t                     m;
    bv_uop_t                  batch   [$];
    bv_uop_t                  again   [$];
    logic        [      63:0] results [$];
    logic        [       4:0] flags   [$];
    logic        [       4:0] fflags;
    logic        [NumEgs-1:0] dests;
    logic        [NumEgs-1:0] sources;
    logic                     ok;
    logic                     all_ok;
    int unsigned              count;
    count = $urandom_range(3, 1);
    m = random_vrf();
    do begin
      batch.delete();
      dests   = '0;
      sources = '0;
      for (int unsigned n = 0; n < count; n++) begin
        bv_uop_t              u;
        logic    [NumEgs-1:0] rd;
        logic    [NumEgs-1:0] wr;
        u = random_uop();
        footprint(u, rd, wr);
        dests |= wr;
        sources |= rd;
        batch.push_back(u);
      end
    end while ((dests & sources) != '0);
    foreach (batch[n]) begin
      batch[n].tag = next_tag;
      next_tag++;
      prepare(m, batch[n]);
    end
    load_vrf(m);
    foreach (batch[n]) begin
      results.push_back(model(m, batch[n], fflags));
      flags.push_back(fflags);
    end
    reports.delete();
    dispatch_all(batch);
    repeat ($urandom_range(12)) @(negedge clk);
    foreach (batch[n]) begin
      int found[$];
      found = reports.find_index(r) with (r.tag == batch[n].tag);
      if (found.size() == 0) begin
        kill[batch[n].tag] = 1'b1;
        again.push_back(batch[n]);
      end
    end
    @(negedge clk);
    kill = '0;
    dispatch_all(again);
    wait_reports(count);
    all_ok = 1'b1;
    foreach (batch[n]) begin
      int found[$];
      found = reports.find_index(r) with (r.tag == batch[n].tag);
      if (found.size() != 1) begin
        $display("ERROR: %0d reports for %s after a kill and resend", found.size(), describe(
                 batch[n]));
        all_ok = 1'b0;
      end else begin
        check_report(batch[n], reports[found[0]], results[n], flags[n], ok);
        all_ok &= ok;
      end
    end
    check_regs(m, "kill and resend", ok);
    all_ok &= ok;
    if (!all_ok) begin
      foreach (batch[n]) begin
        $display("  batch uop %0d: %s", n, describe(batch[n]));
      end
      failed++;
    end else begin
      passed++;
    end
  endtask

  // Two instructions in flight, the younger killed: the older one must finish unharmed
  task automatic run_kill_younger();
    vrf_t                 m;
    bv_uop_t              older;
    bv_uop_t              younger;
    bv_uop_t              pair          [$];
    logic    [      63:0] expect_res;
    logic    [       4:0] expect_fflags;
    logic    [NumEgs-1:0] young_rd;
    logic    [NumEgs-1:0] young_wr;
    logic                 ok;
    logic                 all_ok;
    int                   found         [$];
    m = random_vrf();
    older = random_uop();
    older.tag = next_tag;
    next_tag++;
    younger = random_uop();
    younger.tag = next_tag;
    next_tag++;
    prepare(m, older);
    load_vrf(m);
    expect_res = model(m, older, expect_fflags);
    footprint(younger, young_rd, young_wr);
    pair.push_back(older);
    pair.push_back(younger);
    reports.delete();
    dispatch_all(pair);
    repeat ($urandom_range(10)) @(negedge clk);
    kill[younger.tag] = 1'b1;
    @(negedge clk);
    kill = '0;
    wait_reports(1);
    repeat (60) @(negedge clk);
    all_ok = idle;
    found  = reports.find_index(r) with (r.tag == older.tag);
    if (found.size() != 1) begin
      all_ok = 1'b0;
    end else begin
      check_report(older, reports[found[0]], expect_res, expect_fflags, ok);
      all_ok &= ok;
    end
    found = reports.find_index(r) with (r.tag == younger.tag);
    if (reports.size() != (1 + found.size())) begin
      all_ok = 1'b0;
    end
    for (int r = 0; r < 32; r++) begin
      if (!(|(young_wr & group_egs(r, 1))) && (u_vrf.get_reg(r) !== m[r])) begin
        $display("ERROR: v%0d after %s with a killed younger uop", r, describe(older));
        all_ok = 1'b0;
      end
    end
    if (all_ok) begin
      passed++;
    end else begin
      $display("ERROR: kill of the younger %s beside %s (idle %0d, %0d reports)", describe(younger
               ), describe(older), idle, reports.size());
      failed++;
    end
  endtask

  // Throughput: a long instruction with no stalls must move one EG per cycle
  task automatic run_rate(bv_uop_t u, int unsigned egs);
    vrf_t               m;
    logic        [63:0] expect_res;
    logic        [ 4:0] expect_fflags;
    logic               ok;
    int unsigned        start;
    int unsigned        spent;
    gnt_percent = 100;
    ok_percent = 100;
    m = random_vrf();
    load_vrf(m);
    u.tag = next_tag;
    next_tag++;
    expect_res = model(m, u, expect_fflags);
    reports.delete();
    first_ask[u.tag]   = 0;
    last_ask[u.tag]    = 0;
    first_write[u.tag] = 0;
    last_write[u.tag]  = 0;
    start = cycle;
    dispatch(u);
    wait_reports(1);
    spent = cycle - start;
    if ((first_ask[u.tag] != 0) && (first_write[u.tag] != 0)) begin
      $display("latency: first read question to first bank write %0d cycles, last to last %0d",
               first_write[u.tag] - first_ask[u.tag], last_write[u.tag] - last_ask[u.tag]);
    end
    check_report(u, reports[0], expect_res, expect_fflags, ok);
    if (ok) begin
      check_regs(m, describe(u), ok);
    end
    if (!ok || (spent > egs + RateOverhead)) begin
      $display("ERROR: %0d cycles for %0d EGs of %s", spent, egs, describe(u));
      failed++;
    end else begin
      $display("rate: %0d cycles for %0d EGs of %s", spent, egs, describe(u));
      passed++;
    end
  endtask

  initial begin
    uop_valid   = 1'b0;
    uop         = '0;
    kill        = '0;
    abort       = 1'b0;
    abort_tag   = '0;
    load        = 1'b0;
    // verilator lint_off WIDTHCONCAT
    load_regs   = '0;
    // verilator lint_on WIDTHCONCAT
    gnt_percent = 100;
    ok_percent  = 100;
    wr_hold     = 1'b0;
    next_tag    = '0;
    passed      = 0;
    failed      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    begin
      bv_uop_t u;
      u = '0;
      u.unit = UnitPerm;
      u.op.perm = PrmSlidedown;
      u.sew = 2'd2;
      u.lmul = 3'd3;
      u.vm = 1'b0;
      u.vl = 10'(vlmax_of(u.sew, u.lmul));
      u.scalar = 64'd5;
      u.vd = 5'd8;
      u.vs2 = 5'd16;
      run_rate(u, 8 * Vlen / Dlen + 1);
      u.op.perm = PrmSlideup;
      run_rate(u, 8 * Vlen / Dlen + 1);
      u.op.perm = PrmMvNr;
      u.scalar  = 64'd7;
      run_rate(u, 8 * Vlen / Dlen);
      u.op.perm = PrmRedsum;
      u.sew = 2'd0;
      u.vl = 10'(vlmax_of(u.sew, u.lmul));
      u.vstart_zero = 1'b1;
      run_rate(u, 8 * Vlen / Dlen + 6);

      // One-EG instructions, for the read-to-write latency
      u.sew = 2'd2;
      u.lmul = 3'd7;
      u.vl = 10'(vlmax_of(u.sew, u.lmul));
      u.vs1 = 5'd3;
      u.vstart_zero = 1'b0;
      u.op.perm = PrmSlidedown;
      u.scalar = 64'd1;
      run_rate(u, 1);
      u.op.perm = PrmRgather;
      run_rate(u, 2);
      u.op.perm = PrmRedsum;
      u.vstart_zero = 1'b1;
      run_rate(u, 1 + 6);
    end

    // One instruction of every legal op, SEW, LMUL and mask combination
    for (int op = 0; op < 64; op++) begin
      for (int sew = 0; sew < 4; sew++) begin
        for (int lmul = 0; lmul < 8; lmul++) begin
          for (int vm = 0; vm < 2; vm++) begin
            if (combo_legal(op, sew, lmul, vm)) begin
              force_op = op;
              force_sew = sew;
              force_lmul = lmul;
              force_vm = vm;
              gnt_percent = $urandom_range(100, 50);
              ok_percent = $urandom_range(100, 50);
              run_batch(1);
            end
          end
        end
      end
    end
    force_op   = -1;
    force_sew  = -1;
    force_lmul = -1;
    force_vm   = -1;

`ifdef BV_TB_EARLY_ABORT
    for (int unsigned iter = 0; iter < 200; iter++) begin
      run_abort_early();
    end
`else
    for (int unsigned iter = 0; iter < NumIters; iter++) begin
      int unsigned kind;
      gnt_percent = (iter < 100) ? 100 : $urandom_range(100, 30);
      ok_percent = (iter < 100) ? 100 : $urandom_range(100, 30);
      kind = $urandom_range(99);
      if (kind < 70) begin
        run_batch($urandom_range(3, 1));
      end else if (kind < 88) begin
        run_abort();
      end else if (kind < 94) begin
        run_kill();
      end else if (kind < 96) begin
        run_kill_younger();
      end else if (kind < 98) begin
        run_kill_resend();
      end else begin
        run_reset();
      end
    end

    if (vrf_errors != 0) begin
      failed += vrf_errors;
    end
    report_coverage();
`endif
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_perm failed");
    end
    running = 1'b0;
  end

endmodule
