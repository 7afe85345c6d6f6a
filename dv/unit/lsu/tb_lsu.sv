// Unit testbench of the memory path, bv_lsu with bv_mem_if, against a sequential reference
// The models keep their state in blocking updates inside clocked processes, sample the reset
// synchronously, mix field widths freely and carry record fields that not every check reads,
// so these lint rules are waived for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module tb_lsu #(
    // Strided, indexed and segment accesses are checked against the reference below; cleared,
    // the testbench expects them to be answered as illegal, as before the element path existed
    parameter bit ElemPath = 1'b1
);

  import bv_pkg::*;
  import bv_mem_pkg::*;

  // BV_TB_REDUCED selects the proof-size configuration with 128-bit AXI data
`ifdef BV_TB_REDUCED
  localparam bv_cfg_t Cfg = BvReducedCfg;
  typedef bv_axi_r_req_t axi_req_t;
  typedef bv_axi_r_rsp_t axi_rsp_t;
`else
  localparam bv_cfg_t Cfg = BvDefaultCfg;
  typedef bv_axi_req_t axi_req_t;
  typedef bv_axi_rsp_t axi_rsp_t;
`endif
  localparam int unsigned DataW = dlen(Cfg);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned Egs = num_egs(Cfg);
  localparam int unsigned EgsPerReg = egs_per_reg(Cfg);
  localparam int unsigned VlenBytes = Cfg.Vlen / 8;
  localparam longint unsigned Region = 64'h0001_0000;
  localparam int unsigned RegionPages = 3;
  localparam int unsigned Watchdog = 2000000;

  typedef logic [DataW-1:0] eg_t;

  // One vector memory instruction of the program
  typedef struct {
    bit              store;
    int              umop;
    int              eew;
    int              nf;
    int              vl;
    int              vstart;
    bit              vm;
    int              vd;
    longint unsigned base;
    int              st_cnt;
    int              mop;     // strided, indexed and segment accesses take the element path
    int              sew;     // log2 bytes; the data width of indexed accesses
    int              lmul;    // log2 of LMUL
    int              vs2;     // index register group
    longint unsigned stride;
  } insn_t;

  // An instruction in the window
  typedef struct {
    int         insn;
    logic [3:0] tag;
    int         vstart;
    bit         committed;
    bit         safe;
    bit         landed;
    bit         done;
    bit         err_precise;  // a read error was answered precise
  } win_t;

  logic clk;
  logic rst_n;

  // Stimulus phases
  typedef enum int {
    PhasePlain,
    PhaseStores,
    PhaseFaults,
    PhaseAborts,
    PhaseReset,
    PhasePerf
  } phase_e;

  // DUT ports
  logic                                        uop_valid;
  logic                                        uop_ready;
  bv_uop_t                                     uop;
  logic           [           15:0]            kill;
  logic           [           15:0]            wr_perm;
  logic           [            3:0]            head_tag;
  logic                                        abort;
  logic           [            3:0]            abort_tag;
  bv_sb_query_t                                sb_query;
  logic                                        sb_ok;
  bv_sb_rd_prog_t                              sb_rd_prog;
  bv_sb_fin_t                                  sb_fin;
  bv_vrf_rd_req_t [NumOperands-1:0]            vrf_rd_req;
  logic           [NumOperands-1:0]            vrf_rd_gnt;
  logic           [NumOperands-1:0][DataW-1:0] vrf_rd_data;
  bv_vrf_wr_ann_t                              vrf_wr_req;
  logic                                        vrf_wr_req_gnt;
  bv_vrf_wr_ann_t                              vrf_wr_ann;
  logic           [      DataW-1:0]            vrf_wr_data;
  logic           [    DataW/8-1:0]            vrf_wr_be;
  logic           [   Cfg.Vlen-1:0]            v0;
  bv_done_t                                    done;
  logic                                        idle;
  logic                                        safe_valid;
  logic           [            3:0]            safe_tag;
  logic                                        land_valid;
  logic           [            3:0]            land_tag;
  logic           [           15:0]            st_drained;
  logic           [           15:0]            vld_done_cnt;
  logic           [           15:0]            vst_done_cnt;
  logic                                        xlat_req_valid;
  logic                                        xlat_req_ready;
  bv_xlat_req_t                                xlat_req;
  logic                                        xlat_rsp_valid;
  logic                                        xlat_rsp_ready;
  bv_xlat_rsp_t                                xlat_rsp;
  bv_lsu2mem_t                                 lsu2mem;
  bv_mem2lsu_t                                 mem2lsu;
  axi_req_t                                    axi_req;
  axi_rsp_t                                    axi_rsp;
  bv_buserr_t                                  buserr;
  bv_ld_err_t                                  ld_err;
  bv_ld_err_ans_t                              ld_err_ans;

  bv_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .uop_valid_i     (uop_valid),
      .uop_ready_o     (uop_ready),
      .uop_i           (uop),
      .kill_i          (kill),
      .wr_perm_i       (wr_perm),
      .head_tag_i      (head_tag),
      .abort_i         (abort),
      .abort_tag_i     (abort_tag),
      .sb_query_o      (sb_query),
      .sb_ok_i         (sb_ok),
      .sb_rd_prog_o    (sb_rd_prog),
      .sb_fin_o        (sb_fin),
      .vrf_rd_req_o    (vrf_rd_req),
      .vrf_rd_gnt_i    (vrf_rd_gnt),
      .vrf_rd_data_i   (vrf_rd_data),
      .vrf_wr_req_o    (vrf_wr_req),
      .vrf_wr_req_gnt_i(vrf_wr_req_gnt),
      .vrf_wr_ann_o    (vrf_wr_ann),
      .vrf_wr_data_o   (vrf_wr_data),
      .vrf_wr_be_o     (vrf_wr_be),
      .v0_i            (v0),
      .done_o          (done),
      .idle_o          (idle),
      .safe_valid_o    (safe_valid),
      .safe_tag_o      (safe_tag),
      .land_valid_o    (land_valid),
      .land_tag_o      (land_tag),
      .ld_err_o        (ld_err),
      .ld_err_ans_i    (ld_err_ans),
      .st_drained_cnt_i(st_drained),
      .vld_done_cnt_o  (vld_done_cnt),
      .vst_done_cnt_o  (vst_done_cnt),
      .xlat_req_valid_o(xlat_req_valid),
      .xlat_req_ready_i(xlat_req_ready),
      .xlat_req_o      (xlat_req),
      .xlat_rsp_valid_i(xlat_rsp_valid),
      .xlat_rsp_ready_o(xlat_rsp_ready),
      .xlat_rsp_i      (xlat_rsp),
      .lsu2mem_o       (lsu2mem),
      .mem2lsu_i       (mem2lsu)
  );

  bv_mem_if #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem_if (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .lsu2mem_i(lsu2mem),
      .mem2lsu_o(mem2lsu),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .buserr_o (buserr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Checks
  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  // Knobs
  phase_e phase;
  int unsigned p_sb_ok;  // percent
  int unsigned p_gnt;
  int unsigned p_axi_ready;
  int unsigned mem_lat_min;
  int unsigned mem_lat_span;
  int unsigned tlb_lat_min;
  int unsigned tlb_lat_span;
  int unsigned p_abort;  // per mille per cycle
  int unsigned p_commit;
  bit fixed_latency;
  bit page_walk;  // indexed accesses with 16-bit offsets over every page of the region

  // Program and reference state
  insn_t prog[$];
  int next_disp;
  int next_vstart;  // vstart of the next dispatch when it resumes
  win_t win[$];
  win_t win_seen[$];  // win as the DUT's inputs see it
  logic [3:0] next_tag;
  int scalar_stores;
  int drained;
  eg_t vrf[Egs];  // register file model, written by the DUT
  eg_t ref_vrf[Egs];
  byte unsigned ref_mem[longint unsigned];  // by virtual address
  byte unsigned dut_mem[longint unsigned];  // by physical address
  int fault_map[longint unsigned];  // vpn: 1 page fault, 2 access fault
  int loads_done;
  int stores_done;
  int traps;
  int intrs;
  int trims;
  int elems;
  bit aborted_once[int];
  bit abort_active;
  logic [3:0] abort_tag_q;
  int kill_pending;
  longint unsigned last_kill_cycle;
  longint unsigned cycle;
  longint unsigned abort_cycle;
  int explained;
  eg_t old_vrf[Egs];
  longint unsigned watch;
  time t_last_r;
  time t_last_vrf_write;
  time t_last_rd_gnt;
  time t_last_wlast;
  time t_first_r;
  time t_first_w;
  time t_last_w;
  int unsigned w_beats;
  int unsigned ar_beats;
  int unsigned xlat_reqs;
  bit gap_on;  // measure the AR gaps between element-path loads
  bit gap_seen;
  logic [3:0] gap_tag;
  int unsigned gap_run;
  int unsigned gap_max;
  time t_first_ar;
  time t_last_ar;
  bit aw_gap_on;  // measure the AW gaps between element-path stores
  bit aw_gap_seen;
  int unsigned aw_gap_run;
  int unsigned aw_gap_max;
  int unsigned ahead_loads;  // element-path loads taken over from the look-ahead generator
  int unsigned ahead_stores;  // element-path stores started with a look-ahead probe
  bit aw_after_seal;  // the next AW is the first of the store after a sealed one
  int unsigned store_gaps[$];  // idle AW cycles before the first AW of each such store
  int unsigned early_ends;  // element-path stores that reported before their last W beat
  int unsigned chained_stores;  // stores that took the write path as the one before ended
  int unsigned dropped_ahead;  // stores taken ahead and then ended without the engine
  int unsigned beat_at_start;  // first W beat in the cycle the store is started
  bit perm_late;  // write permission rises a cycle later, as from bv_commit's registers
  bit w_hold;  // WREADY held low
  bit aw_hold;  // AWREADY held low
  bit room_on;  // measure store data requests while the memory interface has no room
  int unsigned room_run;
  int unsigned room_max;
  logic [15:0] perm_last;

  // Address map and memory contents
  function automatic longint unsigned to_pa(longint unsigned va);
    return va ^ 64'h0000_0000_0030_0000 ^ ((va >> 12 & 64'h3) << 13);
  endfunction

  function automatic logic [43:0] to_ppn(logic [51:0] vpn);
    longint unsigned pa;
    pa = to_pa({vpn, 12'h000});
    return pa[55:12];
  endfunction

  function automatic byte unsigned init_byte(longint unsigned pa);
    longint unsigned h;
    h = pa * 64'h9e37_79b9_7f4a_7c15;
    return h[47:40];
  endfunction

  function automatic byte unsigned ref_read(longint unsigned va);
    if (ref_mem.exists(va)) return ref_mem[va];
    return init_byte(to_pa(va));
  endfunction

  function automatic byte unsigned dut_read(longint unsigned pa);
    if (dut_mem.exists(pa)) return dut_mem[pa];
    return init_byte(pa);
  endfunction

  // Geometry of an instruction
  function automatic int insn_eew(insn_t in);
    return (in.umop == UmopMask) ? 0 : in.eew;
  endfunction

  function automatic int insn_evl(insn_t in);
    if (in.mop != 0) return in.vl;
    case (in.umop)
      UmopMask:  return (in.vl + 7) / 8;
      UmopWhole: return ((in.nf + 1) * VlenBytes) >> in.eew;
      default:   return in.vl;
    endcase
  endfunction

  function automatic bit insn_elem(insn_t in);
    return (in.mop != 0) || ((in.umop == UmopNormal || in.umop == UmopFof) && in.nf != 0);
  endfunction

  function automatic bit insn_indexed(insn_t in);
    return in.mop == MopIdxUnord || in.mop == MopIdxOrd;
  endfunction

  function automatic bit insn_masked(insn_t in);
    return !in.vm && (in.mop != 0 || in.umop == UmopNormal || in.umop == UmopFof);
  endfunction

  // Fields of a segment; whole-register accesses are one field of nf + 1 registers
  function automatic int insn_fields(insn_t in);
    return (in.mop == 0 && in.umop == UmopWhole) ? 1 : in.nf + 1;
  endfunction

  // Bytes of one data element, and registers of one field
  function automatic int insn_deb(insn_t in);
    return 1 << (insn_indexed(in) ? in.sew : insn_eew(in));
  endfunction

  function automatic int insn_fregs(insn_t in);
    int l2;
    if (in.mop == 0 && in.nf == 0) return 8;
    l2 = insn_indexed(in) ? in.lmul : in.lmul + in.eew - in.sew;
    return l2 <= 0 ? 1 : 1 << l2;
  endfunction

  function automatic longint unsigned ref_index(insn_t in, int i);
    longint unsigned v;
    int eb;
    eb = 1 << in.eew;
    v  = 0;
    for (int b = 0; b < eb; b++) begin
      int r;
      r = in.vs2 * VlenBytes + i * eb + b;
      v[b*8+:8] = ref_vrf[r/BeatBytes][(r%BeatBytes)*8+:8];
    end
    return v;
  endfunction

  function automatic longint unsigned elem_va(insn_t in, int i, int f);
    int deb;
    deb = insn_deb(in);
    if (in.mop == MopStrided) return in.base + 64'(i) * in.stride + 64'(f * deb);
    if (insn_indexed(in)) return in.base + ref_index(in, i) + 64'(f * deb);
    return in.base + 64'((i * insn_fields(in) + f) * deb);
  endfunction

  // Register byte of element i, field f, byte b: its EG and its byte in the EG
  function automatic int elem_reg_byte(insn_t in, int i, int f, int b);
    return (in.vd + f * insn_fregs(in)) * VlenBytes + i * insn_deb(in) + b;
  endfunction

  function automatic bit ref_v0(int i);
    int eg;
    eg = (i / 8) / BeatBytes;
    return ref_vrf[eg][i%(8*BeatBytes)];
  endfunction

  // Read errors answered for every read of these beats, by physical address
  bit err_beats[longint unsigned];

  // First active element at or after vstart whose bytes touch a faulting page, or for an
  // element-path load a beat with a read error
  function automatic int find_fault(insn_t in, int vstart, bit precise, output int cause,
                                    output longint unsigned tval);
    int evl;
    int deb;
    bit precise_err;
    evl = insn_evl(in);
    deb = insn_deb(in);
    precise_err = (insn_elem(in) && !in.store) || precise;
    for (int i = vstart; i < evl; i++) begin
      if (insn_masked(in) && !ref_v0(i)) continue;
      for (int f = 0; f < insn_fields(in); f++) begin
        for (int b = 0; b < deb; b++) begin
          longint unsigned va;
          longint unsigned vpn;
          va  = elem_va(in, i, f) + 64'(b);
          vpn = va >> 12;
          if (fault_map.exists(vpn)) begin
            if (fault_map[vpn] == 1) cause = in.store ? 15 : 13;
            else cause = in.store ? 7 : 5;
            tval = (b == 0) ? va : (vpn << 12);
            return i;
          end
          if (precise_err && err_beats.exists(to_pa(va) & ~64'(BeatBytes - 1))) begin
            cause = 5;
            tval  = (b == 0) ? va : (va & ~64'(BeatBytes - 1));
            return i;
          end
        end
      end
    end
    return -1;
  endfunction

  // Apply elements vstart .. vend - 1 of an instruction to the reference
  function automatic void ref_apply(insn_t in, int vstart, int vend);
    int deb;
    deb = insn_deb(in);
    for (int i = vstart; i < vend; i++) begin
      if (insn_masked(in) && !ref_v0(i)) continue;
      for (int f = 0; f < insn_fields(in); f++) begin
        for (int b = 0; b < deb; b++) begin
          int r;
          int eg;
          int byte_idx;
          longint unsigned va;
          r        = elem_reg_byte(in, i, f, b);
          eg       = r / BeatBytes;
          byte_idx = r % BeatBytes;
          va       = elem_va(in, i, f) + 64'(b);
          if (in.store) ref_mem[va] = ref_vrf[eg][byte_idx*8+:8];
          if (in.store && va == watch)
            $display("%0d: ref store %h <= %h (eg %0d)", cycle, va, ref_vrf[eg][byte_idx*8+:8], eg);
          else if (!in.store) ref_vrf[eg][byte_idx*8+:8] = ref_read(va);
        end
      end
    end
  endfunction

  // Strided, indexed or segment access of a random shape
  function automatic void make_elem(ref insn_t in);
    int l2;
    int regs;
    int fb;
    longint unsigned mag;
    longint unsigned extent;
    in.store = ($urandom_range(99) < 40);
    in.sew = $urandom_range(3);
    in.lmul = $urandom_range(2) - 1;
    if (in.lmul < 0 && in.sew == 3) in.lmul = 0;
    in.nf = 0;
    in.umop = UmopNormal;
    case ($urandom_range(3))
      0: in.mop = MopStrided;
      1: in.mop = MopIdxUnord;
      2: in.mop = MopIdxOrd;
      default: in.mop = 0;
    endcase
    in.eew = insn_indexed(in) ? $urandom_range(3) : in.sew;
    if (in.mop == 0 || $urandom_range(2) == 0) in.nf = 1 + $urandom_range(3);
    if (in.mop == 0 && !in.store && $urandom_range(3) == 0) in.umop = UmopFof;
    l2 = insn_indexed(in) ? in.lmul + in.eew - in.sew : in.lmul;
    if (l2 > 3 || l2 < -3) begin
      in.eew = in.sew;
      l2 = in.lmul;
    end
    regs = insn_fregs(in);
    if ((in.nf + 1) * regs > 8) in.nf = 8 / regs - 1;
    in.vl = 1 + $urandom_range(((in.lmul >= 0 ? VlenBytes << in.lmul : VlenBytes >> -in.lmul)
                                >> in.sew) - 1);
    in.vd = 8 * (1 + $urandom_range(1));
    in.vs2 = 24;
    in.vm = ($urandom_range(99) < 60);
    // strides of 0, of one element, across lines and pages, and negative
    case ($urandom_range(4))
      0: in.stride = 0;
      1: in.stride = 64'((in.nf + 1) << in.sew);
      2: in.stride = 64'(40 + $urandom_range(100));
      3: in.stride = 64'(4096 + 8 * $urandom_range(8));
      default: in.stride = -64'(24 + $urandom_range(200));
    endcase
    // place every byte of the access inside the region
    fb = (in.nf + 1) << in.sew;
    if (in.mop == MopStrided) begin
      mag = in.stride[63] ? -in.stride : in.stride;
      if (mag != 0 && (in.vl - 1) * mag + fb > RegionPages * 4096)
        in.vl = (RegionPages * 4096 - fb) / mag + 1;
      extent = (in.vl - 1) * mag + fb;
      in.base = Region + 64'($urandom_range(RegionPages * 4096 - extent));
      if (in.stride[63]) in.base = in.base + (in.vl - 1) * mag;
    end else if (insn_indexed(in)) begin
      in.base = Region + 64'($urandom_range(RegionPages * 4096 - 2048 - fb));
    end else begin
      in.base = Region + 64'(4096 - $urandom_range(64));
    end
    in.vstart = ($urandom_range(99) < 10) ? $urandom_range(in.vl) : 0;
    if (page_walk) begin
      in.mop = $urandom_range(1) ? MopIdxUnord : MopIdxOrd;
      in.umop = UmopNormal;
      in.sew = 1 + $urandom_range(2);
      in.lmul = 0;
      in.eew = 1;
      in.nf = $urandom_range(3);
      in.vl = 1 + $urandom_range((VlenBytes >> in.sew) - 1);
      in.base = Region;
      in.vstart = ($urandom_range(99) < 30) ? $urandom_range(in.vl) : 0;
    end
  endfunction

  // Random program
  function automatic insn_t random_insn(bit perf, int idx);
    insn_t in;
    int    regs;
    int    bytes;
    int    k;
    in.store  = perf ? 1'b0 : ($urandom_range(99) < 40);
    in.vm     = 1'b1;
    in.nf     = 0;
    in.vstart = 0;
    in.mop    = 0;
    in.sew    = 0;
    in.lmul   = 0;
    in.vs2    = 0;
    in.stride = 0;
    k         = $urandom_range(99);
    if (perf) begin
      in.umop = UmopNormal;
      in.eew  = 2;
      in.vl   = VlenBytes;
      in.vd   = 8 + 8 * (idx % 2);
      in.base = Region + 64'((idx * 4 * VlenBytes) % 8192);
    end else begin
      if (k < 60) in.umop = UmopNormal;
      else if (k < 72) in.umop = UmopMask;
      else if (k < 84) in.umop = UmopWhole;
      else in.umop = in.store ? UmopNormal : UmopFof;
      in.eew = $urandom_range(3);
      if (in.umop == UmopWhole) begin
        in.nf = (1 << $urandom_range(3)) - 1;
        regs  = in.nf + 1;
        in.vl = 0;
        in.vd = $urandom_range(31 / regs) * regs;
      end else if (in.umop == UmopMask) begin
        in.vl = $urandom_range(Cfg.Vlen);
        in.vd = $urandom_range(31);
      end else begin
        regs  = 1 << $urandom_range(3);
        in.vl = $urandom_range(regs * VlenBytes >> in.eew);
        in.vd = $urandom_range(31 / regs) * regs;
        in.vm = ($urandom_range(99) < 60);
        // A masked access keeps its group clear of v0
        if (!in.vm && in.vd == 0) in.vd = regs;
        if (!in.vm && in.vd + regs > 32) in.vm = 1'b1;
      end
      if ($urandom_range(99) < 10) begin
        in.vstart = $urandom_range(insn_evl(in));
      end
      // Narrowing knobs for debugging
      if (!perf) begin
        if ($test$plusargs("no_store")) in.store = 1'b0;
        if ($test$plusargs("no_mask")) in.vm = 1'b1;
        if ($test$plusargs("no_vstart")) in.vstart = 0;
        if ($test$plusargs("plain") && in.umop != UmopNormal) begin
          in.umop = UmopNormal;
          in.nf   = 0;
          if (in.vl > 64) in.vl = 64;
          in.vd = in.vd & ~7;
          if (in.vd == 0) in.vd = 8;
        end
      end
      bytes   = insn_evl(in) << insn_eew(in);
      in.base = Region + 64'($urandom_range(RegionPages * 4096 - bytes - 1));
      if ($urandom_range(99) < 80) begin
        in.base = in.base & ~64'((1 << insn_eew(in)) - 1);
      end
      // Aim at page boundaries often
      if ($urandom_range(99) < 30) begin
        in.base = Region + 64'(4096 * (1 + $urandom_range(RegionPages - 2))) -
            64'($urandom_range(bytes));
        if ($urandom_range(99) < 80) in.base = in.base & ~64'((1 << insn_eew(in)) - 1);
      end
      if ($test$plusargs("aligned")) in.base = in.base & ~64'(BeatBytes - 1);
      // v24 to v31 hold the offsets of indexed accesses
      if (ElemPath && !in.store && in.vd + 8 > 24 && in.vd >= 16) begin
        in.vd = 8;
        if (!in.vm && in.vd + 8 > 32) in.vm = 1'b1;
      end
    end
    // Element-path accesses: answered as illegal until the element path is built
    if (!perf && !$test$plusargs("no_elem")
        && $urandom_range(99) < (page_walk ? 70 : (ElemPath ? 30 : 4))) begin
      if (ElemPath) begin
        make_elem(in);
      end else if ($urandom_range(1) == 0) begin
        in.mop = 1 + $urandom_range(2);
      end else begin
        in.umop = UmopNormal;
        in.nf   = 1 + $urandom_range(6);
      end
    end
    if (!perf && $urandom_range(99) < 30) scalar_stores += $urandom_range(3);
    in.st_cnt = scalar_stores;
    return in;
  endfunction

  // A plain unit-stride access of one register at a spread-out address
  function automatic insn_t plain_insn(bit store, int idx);
    insn_t in;
    int    bytes;
    in        = random_insn(1'b0, idx);
    in.store  = store;
    in.mop    = 0;
    in.nf     = 0;
    in.umop   = UmopNormal;
    in.vm     = 1'b1;
    in.vstart = 0;
    in.eew    = $urandom_range(3);
    in.vd     = 8 + $urandom_range(23);
    in.vl     = 1 + $urandom_range((VlenBytes >> in.eew) - 1);
    bytes     = in.vl << in.eew;
    in.base   = Region + 64'(((idx * 613) % (RegionPages * 4096 - bytes)) & ~((1 << in.eew) - 1));
    return in;
  endfunction

  // Stores that send no beat, back to back, each followed by a plain store and a load of the
  // same bytes, so the store pointer must step past every one of them
  function automatic void empty_stores(int n);
    prog.delete();
    aborted_once.delete();
    for (int i = 0; i < n; i++) begin
      insn_t e;
      insn_t s;
      insn_t l;
      e = plain_insn(1'b1, 3 * i);
      case (i % 5)
        0: e.vl = 0;
        1: e.vstart = e.vl;
        2: begin
          // v0 is zero in this phase
          e.vm = 1'b0;
          if (e.vd + 1 > 31) e.vd = 8;
        end
        3: begin
          e.umop = UmopMask;
          e.vl   = 0;
        end
        default: begin
          e.umop = UmopMask;
          e.vl   = 1 + $urandom_range(Cfg.Vlen - 1);
          e.vstart = insn_evl(e);
        end
      endcase
      s = plain_insn(1'b1, 3 * i + 1);
      l = s;
      l.store = 1'b0;
      l.vd = (s.vd + 8) % 32;
      if (l.vd == 0) l.vd = 8;
      prog.push_back(e);
      prog.push_back(s);
      prog.push_back(l);
    end
    next_disp   = 0;
    next_vstart = -1;
  endfunction

  function automatic bv_uop_t make_uop(insn_t in, logic [3:0] tag, int vstart);
    bv_uop_t u;
    u           = '0;
    u.tag       = tag;
    u.unit      = UnitLsu;
    u.mem.store = in.store;
    u.mem.mop   = bv_mop_e'(in.mop);
    u.mem.umop  = bv_umop_e'(in.umop);
    u.mem.nf    = 3'(in.nf);
    u.mem.eew   = 2'(in.eew);
    u.vm        = in.vm;
    // Decode passes the effective element count of mask and whole-register accesses
    u.vl        = (in.umop == UmopMask || in.umop == UmopWhole) ? 10'(insn_evl(in)) : 10'(in.vl);
    u.vstart    = 10'(vstart);
    u.vd        = 5'(in.vd);
    u.vs2       = 5'(in.vs2);
    u.sew       = 2'(in.sew);
    u.lmul      = 3'(in.lmul);
    u.use_v0    = !in.vm;
    u.use_vs2   = insn_indexed(in);
    u.scalar    = in.base;
    u.scalar2   = in.stride;
    u.rng_vd    = '{lo: 7'(in.vd * EgsPerReg), cnt: 6'(insn_fields(in) * insn_fregs(in) * EgsPerReg)};
    if (insn_indexed(in))
      u.rng_vs2 = '{lo: 7'(in.vs2 * EgsPerReg), cnt: 6'(EgsPerReg * ((in.lmul + in.eew - in.sew) <= 0 ?
                    1 : 1 << (in.lmul + in.eew - in.sew)))};
    u.st_cnt    = 16'(in.st_cnt);
    return u;
  endfunction

  // Scoreboard model: older unfinished loads block reads and writes of their group,
  // older unfinished stores block writes to their data, and v0 readers block v0 writes
  function automatic bit group_has(insn_t in, int eg);
    int lo;
    int cnt;
    int bytes;
    lo    = in.vd * EgsPerReg;
    bytes = (in.umop == UmopWhole) ? (in.nf + 1) * VlenBytes : 8 * VlenBytes;
    cnt   = (bytes + BeatBytes - 1) / BeatBytes;
    return (eg >= lo) && (eg < lo + cnt);
  endfunction

  function automatic bit sb_model_ok(bv_sb_query_t q);
    int pos;
    pos = -1;
    foreach (win_seen[w]) if (win_seen[w].tag == q.tag && !win_seen[w].done) pos = w;
    if (pos < 0) return 1'b0;
    if (q.wr_use && !wr_perm[q.tag]) return 1'b0;
    for (int w = 0; w < pos; w++) begin
      insn_t o;
      if (win_seen[w].done) continue;
      o = prog[win_seen[w].insn];
      if (!o.store) begin
        if (q.wr_use && group_has(o, q.eg_wr)) return 1'b0;
        if (q.rd_use[2] && group_has(o, q.eg_vd_rd)) return 1'b0;
        if (q.rd_use[1] && group_has(o, q.eg_vs2)) return 1'b0;
        if (q.rd_use[3] && o.vd == 0) return 1'b0;
      end else begin
        if (q.wr_use && group_has(o, q.eg_wr)) return 1'b0;
      end
      if (insn_masked(o) && q.wr_use && q.eg_wr < EgsPerReg) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random bits for the combinational answers, drawn once a cycle
  logic rnd_ok;
  logic rnd_wr_gnt;
  logic rnd_rd_gnt;

  assign sb_ok                = sb_query.valid && rnd_ok && sb_model_ok(sb_query);
  assign vrf_wr_req_gnt       = vrf_wr_req.valid && rnd_wr_gnt;
  assign vrf_rd_gnt[OpndVs1]  = 1'b0;
  assign vrf_rd_gnt[OpndVs2]  = vrf_rd_req[OpndVs2].valid && rnd_rd_gnt;
  assign vrf_rd_gnt[OpndVd]   = vrf_rd_req[OpndVd].valid && rnd_rd_gnt;
  assign vrf_rd_data[OpndVs1] = '0;
  assign vrf_rd_data[OpndVs2] = rd_data2_q;
  assign vrf_rd_data[OpndVd]  = rd_data_q;

  // The checker blocks change win and vrf with blocking assignments at the rising edge, so the
  // DUT's combinational inputs read copies taken at the falling edge. Read directly, they would
  // race with the DUT's registers, and the order would depend on the build's options.
  always @(negedge clk) begin
    win_seen = win;
    for (int e = 0; e < EgsPerReg; e++) v0[e*DataW+:DataW] = vrf[e];
  end

  // Register file model
  eg_t        rd_data_q;
  eg_t        rd_data2_q;
  logic       wr_pend;
  bv_vrf_wr_ann_t wr_granted;
  logic [15:0]    fin_seen;
  logic [6:0] wr_eg;
  logic [3:0] wr_tag;
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pend    <= 1'b0;
      wr_granted <= '0;
      fin_seen   <= '0;
    end else begin
      if (wr_pend) begin
        t_last_vrf_write = $time;
        for (int b = 0; b < BeatBytes; b++) begin
          if (vrf_wr_be[b]) vrf[wr_eg][b*8+:8] = vrf_wr_data[b*8+:8];
        end
        if (watch != 0 && $test$plusargs("trace"))
          $display("%0d: VRF write eg %0d be %h tag %0d", cycle, wr_eg, vrf_wr_be, wr_tag);
      end
      if (vrf_rd_req[OpndVd].valid && vrf_rd_gnt[OpndVd]) t_last_rd_gnt = $time;
      if (watch != 0 && $test$plusargs("trace") && vrf_rd_req[OpndVd].valid && vrf_rd_gnt[OpndVd])
        $display(
            "%0d: VRF read eg %0d tag %0d", cycle, vrf_rd_req[OpndVd].eg, vrf_rd_req[OpndVd].tag
        );
      // A granted request is announced in the next cycle, and only granted writes are
      check(vrf_wr_ann == wr_granted, $sformatf("announce %p after grant of %p", vrf_wr_ann,
                                                wr_granted));
      wr_granted       <= vrf_wr_req;
      wr_granted.valid <= vrf_wr_req.valid && vrf_wr_req_gnt;
      // The scoreboard counts every EG of a tag written from the cycle after its finish, so no
      // write of the tag may be requested after the finish cycle
      if (vrf_wr_req.valid)
        check(!fin_seen[vrf_wr_req.tag], $sformatf(
              "write of tag %0d eg %0d requested after the tag finished", vrf_wr_req.tag,
              vrf_wr_req.eg));
      if (uop_valid && uop_ready) fin_seen[uop.tag] <= 1'b0;
      if (sb_fin.valid) fin_seen[sb_fin.tag] <= 1'b1;
      wr_pend    <= vrf_wr_ann.valid;
      wr_eg      <= vrf_wr_ann.eg;
      wr_tag     <= vrf_wr_ann.tag;
      rd_data_q  <= vrf[vrf_rd_req[OpndVd].eg];
      rd_data2_q <= vrf[vrf_rd_req[OpndVs2].eg];
      rnd_ok     <= ($urandom_range(99) < p_sb_ok);
      rnd_wr_gnt <= ($urandom_range(99) < p_gnt);
      rnd_rd_gnt <= ($urandom_range(99) < p_gnt);
    end
  end

  // TLB model: in-order responses after a latency
  typedef struct {
    logic [51:0]     vpn;
    logic            store;
    logic [1:0]      id;
    longint unsigned due;
    bit              stale;
  } tlb_req_t;

  tlb_req_t    tlb_q       [$];
  bit          tlb_abort_q;
  int unsigned stale_rsps;

  always @(posedge clk) begin
    if (!rst_n) begin
      tlb_q.delete();
      xlat_req_ready <= 1'b0;
      xlat_rsp_valid <= 1'b0;
    end else begin
      if (xlat_req_valid && xlat_req_ready) begin
        tlb_req_t t;
        t.vpn   = xlat_req.vpn;
        t.store = xlat_req.store;
        t.id    = xlat_req.id;
        t.due   = cycle + tlb_lat_min + $urandom_range(tlb_lat_span);
        t.stale = 1'b0;
        check(t.vpn >= (Region >> 12) && t.vpn < (Region >> 12) + RegionPages, $sformatf(
              "translation of page %h outside the region", t.vpn));
        tlb_q.push_back(t);
        xlat_reqs++;
        if ($test$plusargs("trace_axi"))
          $display("%0d: translation request id %0d vpn %h", cycle, t.id, t.vpn);
      end
      if (xlat_rsp_valid && xlat_rsp_ready) begin
        if ($test$plusargs("trace_axi"))
          $display("%0d: translation response id %0d ppn %h%s", cycle, xlat_rsp.id, xlat_rsp.ppn,
                   tlb_q[0].stale ? " (stale)" : "");
        void'(tlb_q.pop_front());
      end
      // The unit must drop every response to a request outstanding when an abort starts, so
      // those answers are poisoned with a wrong page and a random fault
      if (abort && !tlb_abort_q) begin
        if ($test$plusargs("trace_axi"))
          $display("%0d: abort seen with %0d translations outstanding", cycle, tlb_q.size());
        foreach (tlb_q[i]) tlb_q[i].stale = 1'b1;
      end
      tlb_abort_q = abort;
      if (!(xlat_rsp_valid && !xlat_rsp_ready)) begin
        xlat_rsp_valid <= 1'b0;
        if (tlb_q.size() > 0 && tlb_q[0].due <= cycle) begin
          xlat_rsp_valid        <= 1'b1;
          xlat_rsp.id           <= tlb_q[0].id;
          xlat_rsp.ppn          <= to_ppn(tlb_q[0].vpn);
          xlat_rsp.page_fault   <= fault_map.exists(tlb_q[0].vpn) && fault_map[tlb_q[0].vpn] == 1;
          xlat_rsp.access_fault <= fault_map.exists(tlb_q[0].vpn) && fault_map[tlb_q[0].vpn] == 2;
          if (tlb_q[0].stale) begin
            xlat_rsp.ppn        <= to_ppn(tlb_q[0].vpn) ^ 44'h5;
            xlat_rsp.page_fault <= $urandom_range(1);
            stale_rsps++;
          end
        end
      end
      xlat_req_ready <= fixed_latency ? 1'b1 : ($urandom_range(99) < 70);
    end
  end

  // AXI memory model: reads reordered across IDs, writes in order on one ID
  // Commit takes the LSU's idle report as the end of its memory traffic, so from the cycle after
  // it no new AR may start on the bus
  bit idle_seen_q;
  bit ar_waiting_q;
  int unsigned idle_ar_offered;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_seen_q  = 1'b0;
      ar_waiting_q = 1'b0;
    end else begin
      check(!idle_seen_q || !axi_req.ar_valid || ar_waiting_q, $sformatf(
            "cycle %0d: new AR offered at %h after the LSU reported idle", cycle, axi_req.ar.addr));
      if (idle_seen_q && axi_req.ar_valid) idle_ar_offered++;
      idle_seen_q  = idle;
      ar_waiting_q = axi_req.ar_valid && !axi_rsp.ar_ready;
    end
  end

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int              len;
    int              sent;
    longint unsigned due;
  } rd_t;

  typedef struct {
    longint unsigned addr;
    int              len;
  } aw_t;

  rd_t             rd_q            [$];
  longint unsigned b_addr_q        [$];
  bit              err_addrs       [longint unsigned];
  int unsigned     injected_errors;
  int unsigned     reported_errors;
  int unsigned     precise_errors;
  int unsigned     imprecise_errors;
  aw_t             aw_q            [$];
  longint unsigned b_due           [$];
  int              w_beat;
  bit              r_busy;
  int              r_pick;
  int              rd_outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_addr_q.delete();
      b_due.delete();
      w_beat = 0;
      r_busy = 1'b0;
      rd_outstanding = 0;
      axi_rsp <= '0;
    end else begin
      axi_rsp_t n;
      n = axi_rsp;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        rd_t r;
        r.id   = axi_req.ar.id;
        r.addr = axi_req.ar.addr;
        r.len  = axi_req.ar.len;
        r.sent = 0;
        r.due  = cycle + mem_lat_min + $urandom_range(mem_lat_span);
        check((r.addr & 64'hfff) + 64'((r.len + 1) * BeatBytes) <= 64'h1000,
              "read burst crosses 4 KiB");
        rd_q.push_back(r);
        rd_outstanding++;
        ar_beats++;
        if (t_first_ar == 0) t_first_ar = $time;
        t_last_ar = $time;
        if ($test$plusargs("trace_axi"))
          $display("%0d: AR id %0d addr %h len %0d", cycle, r.id, r.addr, r.len);
        check(rd_outstanding <= int'(Cfg.MaxReads), "read limit");
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        t_last_r = $time;
        if (t_first_r == 0) t_first_r = $time;
        rd_q[r_pick].sent++;
        if (axi_rsp.r.last) begin
          rd_q.delete(r_pick);
          rd_outstanding--;
        end
        r_busy = 1'b0;
        n.r_valid = 1'b0;
      end
      if (!r_busy && rd_q.size() > 0 && (fixed_latency || $urandom_range(99) < 85)) begin
        int cand[ $];
        bit seen[16];
        cand.delete();
        foreach (seen[i]) seen[i] = 1'b0;
        foreach (rd_q[i]) begin
          if (!seen[rd_q[i].id] && rd_q[i].due <= cycle) cand.push_back(i);
          seen[rd_q[i].id] = 1'b1;
        end
        if (cand.size() > 0) begin
          int k;
          longint unsigned a;
          k = fixed_latency ? cand[0] : cand[$urandom_range(cand.size() - 1)];
          r_pick = k;
          r_busy = 1'b1;
          a = rd_q[k].addr + 64'(rd_q[k].sent * BeatBytes);
          n.r_valid = 1'b1;
          n.r.id    = rd_q[k].id;
          n.r.resp  = 2'b00;
          if (ElemPath ? err_beats.exists(a) : (!fixed_latency && $urandom_range(999) < 3)) begin
            n.r.resp = $urandom_range(1) ? 2'b10 : 2'b11;
            err_addrs[a] = 1'b1;
            injected_errors++;
          end
          n.r.last = (rd_q[k].sent == rd_q[k].len);
          if ($test$plusargs("trace_axi"))
            $display("%0d: R id %0d addr %h resp %0d last %0d", cycle, n.r.id, a, n.r.resp, n.r.last);
          for (int b = 0; b < BeatBytes; b++) n.r.data[b*8+:8] = dut_read(a + 64'(b));
          if (watch != 0 && (to_pa(watch) >> 5) == (a >> 5))
            $display("%0d: AXI read beat of %h = %h", cycle, watch, dut_read(to_pa(watch)));
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_t w;
        w.addr = axi_req.aw.addr;
        w.len  = axi_req.aw.len;
        check((w.addr & 64'hfff) + 64'((w.len + 1) * BeatBytes) <= 64'h1000,
              "write burst crosses 4 KiB");
        aw_q.push_back(w);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        longint unsigned a;
        if (axi_req.w.last) t_last_wlast = $time;
        if (t_first_w == 0) t_first_w = $time;
        t_last_w = $time;
        w_beats++;
        a = aw_q[0].addr + 64'(w_beat * BeatBytes);
        for (int b = 0; b < BeatBytes; b++) begin
          if (axi_req.w.strb[b]) dut_mem[a+64'(b)] = axi_req.w.data[b*8+:8];
          if (axi_req.w.strb[b] && watch != 0 && to_pa(watch) == a + 64'(b))
            $display("%0d: AXI write %h <= %h", cycle, watch, axi_req.w.data[b*8+:8]);
        end
        if (axi_req.w.last) begin
          b_addr_q.push_back(aw_q[0].addr);
          void'(aw_q.pop_front());
          w_beat = 0;
          b_due.push_back(cycle + mem_lat_min + $urandom_range(mem_lat_span));
        end else begin
          w_beat++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_due.pop_front());
        void'(b_addr_q.pop_front());
        n.b_valid = 1'b0;
      end
      if (!n.b_valid && b_due.size() > 0 && b_due[0] <= cycle) begin
        n.b_valid = 1'b1;
        n.b.id    = '0;
        n.b.resp  = 2'b00;
        if (!fixed_latency && $urandom_range(999) < 10) begin
          n.b.resp = 2'b10;
          err_addrs[b_addr_q[0]] = 1'b1;
          injected_errors++;
        end
      end
      n.ar_ready = fixed_latency || ($urandom_range(99) < p_axi_ready);
      n.aw_ready = !aw_hold && (fixed_latency || ($urandom_range(99) < p_axi_ready));
      n.w_ready  = !w_hold && (fixed_latency || ($urandom_range(99) < p_axi_ready));
      axi_rsp <= n;
    end
  end

  // Core, commit and trap model
  function automatic int win_pos(logic [3:0] tag);
    foreach (win[w]) if (win[w].tag == tag) return w;
    return -1;
  endfunction

  function automatic void update_perm();
    logic [15:0] p;
    bit          first_uncommitted;
    p = '0;
    first_uncommitted = 1'b1;
    foreach (win[w]) begin
      if (win[w].committed) begin
        p[win[w].tag] = 1'b1;
      end else if (first_uncommitted) begin
        p[win[w].tag] = 1'b1;
        first_uncommitted = 1'b0;
      end
    end
    wr_perm   <= perm_late ? (p & perm_last) : p;
    perm_last = p;
    head_tag <= (win.size() > 0) ? win[0].tag : next_tag;
  endfunction

  // Flush every entry after position pos and restart dispatch at instruction insn
  function automatic void flush_after(int pos, int insn, int vstart);
    logic [15:0] k;
    k = '0;
    for (int w = pos + 1; w < win.size(); w++) k[win[w].tag] = 1'b1;
    kill <= k;
    last_kill_cycle = cycle;
    while (win.size() > pos + 1) void'(win.pop_back());
    next_disp   = insn;
    next_vstart = vstart;
    next_tag    = win[pos].tag + 1'b1;
  endfunction

  bit kill_now;
  bit first_after_reset;
  bit second_after_reset;

  // At a trap or interrupt every register matches the reference: older work is done and
  // younger work has no write permission, so nothing at or past vstart was written
  function automatic void check_vrf_now(string what);
    int bad;
    bad = 0;
    for (int e = 0; e < Egs; e++) begin
      if (vrf[e] !== ref_vrf[e]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d register groups differ from the reference", what, bad));
  endfunction

  // Name every register byte of an instruction that differs from the reference, by element,
  // field and byte, and count the differing bytes that belong to no element of it
  function automatic void explain_diff(insn_t in, int idx, int vstart, int vend, string what);
    bit mine[int];
    int other;
    $display("%0d: %s of load %0d: mop %0d umop %0d nf %0d eew %0d sew %0d lmul %0d vl %0d vm %0d vd %0d vs2 %0d stride %0h base %h, vstart %0d to %0d, abort raised at cycle %0d",
             cycle, what, idx, in.mop, in.umop, in.nf, insn_eew(in), in.sew, in.lmul, in.vl, in.vm,
             in.vd, in.vs2, in.stride, in.base, vstart, vend, abort_cycle);
    for (int i = 0; i < insn_evl(in); i++) begin
      for (int f = 0; f < insn_fields(in); f++) begin
        for (int b = 0; b < insn_deb(in); b++) begin
          int r;
          r = elem_reg_byte(in, i, f, b);
          mine[r] = 1'b1;
          if (vrf[r/BeatBytes][(r%BeatBytes)*8+:8] !== ref_vrf[r/BeatBytes][(r%BeatBytes)*8+:8])
            $display("  element %0d field %0d byte %0d (EG %0d byte %0d, va %h, %s vstart%s): dut %h ref %h old %h",
                     i, f, b, r / BeatBytes, r % BeatBytes, elem_va(in, i, f) + 64'(b),
                     i < vend ? "below" : "at or past",
                     (insn_masked(in) && !ref_v0(i)) ? ", masked off" : "",
                     vrf[r/BeatBytes][(r%BeatBytes)*8+:8], ref_vrf[r/BeatBytes][(r%BeatBytes)*8+:8],
                     old_vrf[r/BeatBytes][(r%BeatBytes)*8+:8]);
        end
      end
    end
    other = 0;
    for (int r = 0; r < Egs * BeatBytes; r++) begin
      if (!mine.exists(r) && vrf[r/BeatBytes][(r%BeatBytes)*8+:8] !== ref_vrf[r/BeatBytes][(r%BeatBytes)*8+:8])
        other++;
    end
    $display("  %0d differing bytes outside the instruction's elements", other);
  endfunction

  // A finished load's group must match the reference: younger writers wait for it
  function automatic void check_group(insn_t in, int idx);
    int n;
    n = ((insn_evl(in) << insn_eew(in)) + BeatBytes - 1) / BeatBytes;
    for (int e = in.vd * EgsPerReg; e < in.vd * EgsPerReg + n; e++) begin
      check(vrf[e] === ref_vrf[e], $sformatf(
            "load %0d (base %h) group EG %0d: dut %h ref %h", idx, in.base, e, vrf[e], ref_vrf[e]));
    end
  endfunction
  longint unsigned first_disp_cycle;
  longint unsigned last_done_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      uop_valid  <= 1'b0;
      kill       <= '0;
      abort      <= 1'b0;
      abort_tag  <= '0;
      wr_perm    <= '0;
      head_tag   <= '0;
      st_drained <= '0;
      ld_err_ans <= '0;
      win.delete();
      abort_active = 1'b0;
      kill_pending = 0;
      next_tag = '0;
      // The first instruction waits at the port, to be taken in the second cycle after reset
      first_after_reset  = 1'b1;
      second_after_reset = 1'b0;
      if (next_disp == 0 && prog.size() > 0) begin
        uop_valid <= 1'b1;
        uop       <= make_uop(prog[0], '0, prog[0].vstart);
      end
    end else begin
      cycle++;
      kill <= '0;
      kill_now = 1'b0;
      if (first_after_reset && uop_valid) begin
        check(!uop_ready, "instruction taken in the first cycle after reset");
      end
      if (second_after_reset && uop_valid) begin
        check(uop_ready, "instruction not taken in the second cycle after reset");
        $display("second cycle after reset: instruction %0s", uop_ready ? "taken" : "refused");
      end
      second_after_reset = first_after_reset;
      first_after_reset  = 1'b0;

      // Dispatch handshake
      if (uop_valid && uop_ready) begin
        win_t w;
        w.insn      = next_disp;
        w.tag       = uop.tag;
        w.vstart    = uop.vstart;
        w.committed = 1'b0;
        w.safe      = 1'b0;
        w.landed    = 1'b0;
        w.done      = 1'b0;
        w.err_precise = 1'b0;
        win.push_back(w);
        if (first_disp_cycle == 0) first_disp_cycle = cycle;
        if ($test$plusargs("trace"))
          $display("%0d: disp tag %0d insn %0d", cycle, uop.tag, next_disp);
        next_disp++;
        next_vstart = -1;
        next_tag    = next_tag + 1'b1;
      end

      // Landed loads
      if (land_valid) begin
        int p;
        p = win_pos(land_tag);
        check(p >= 0, "landed for a tag not in flight");
        if (p >= 0) begin
          check(!prog[win[p].insn].store, "landed for a store");
          check(!win[p].landed && !win[p].done, "landed twice or after done");
          win[p].landed = 1'b1;
        end
      end

      // Safe pulses
      if (safe_valid) begin
        int p;
        p = win_pos(safe_tag);
        check(p >= 0, "safe for a tag not in flight");
        if (p >= 0) begin
          check(!win[p].safe && !win[p].done, "safe twice or after done");
          win[p].safe = 1'b1;
          check(int'(16'(drained - prog[win[p].insn].st_cnt)) < 32768,
                "safe before older scalar stores drained");
        end
      end

      // Done reports
      if (done.valid) begin
        int p;
        last_done_cycle = cycle;
        if ($test$plusargs("trace")) $display("%0d: done tag %0d", cycle, done.tag);
        p = win_pos(done.tag);
        check(p == 0, $sformatf("done for tag %0d out of order (position %0d)", done.tag, p));
        if (p >= 0) begin
          insn_t in;
          int    f;
          int    cause;
          longint unsigned tval;
          in = prog[win[p].insn];
          f  = (insn_elem(in) && !ElemPath) ? -1 : find_fault(
              in, win[p].vstart, win[p].err_precise, cause, tval
          );
          if (insn_elem(in) && !ElemPath) begin
            check(
                done.exc && done.cause == CauseIllegal && done.tval == '0 && int'(done.vstart) == win[p].vstart,
                "element-path access not reported as illegal");
            elems++;
            if (abort_active && abort_tag_q == done.tag) begin
              abort_active = 1'b0;
              abort <= 1'b0;
            end
            // The handler skips the instruction
            flush_after(p, win[p].insn + 1, -1);
            kill_now = 1'b1;
            void'(win.pop_back());
          end else if (done.intr) begin
            check(abort_active && abort_tag_q == done.tag, "interrupted without abort");
            check(int'(done.vstart) >= win[p].vstart && int'(done.vstart) <= insn_evl(in
                  ) && (f < 0 || int'(done.vstart) <= f), "interrupted vstart out of range");
            intrs++;
            abort_active = 1'b0;
            abort <= 1'b0;
            old_vrf = ref_vrf;
            ref_apply(in, win[p].vstart, done.vstart);
            if (!in.store && vrf != ref_vrf && explained < 5) begin
              explained++;
              explain_diff(in, win[p].insn, win[p].vstart, done.vstart, "interrupt");
            end
            check_vrf_now("interrupt");
            flush_after(p, win[p].insn, done.vstart);
            kill_now = 1'b1;
            void'(win.pop_back());
          end else if (f >= 0 && !(in.umop == UmopFof && f > 0)) begin
            check(
                done.exc && int'(done.cause) == cause && done.tval == tval && int'(done.vstart) == f,
                $sformatf(
                "fault report: exc %0d cause %0d/%0d tval %h/%h vstart %0d/%0d",
                done.exc,
                done.cause,
                cause,
                done.tval,
                tval,
                done.vstart,
                f
                ));
            traps++;
            // The handler maps the page and the access resumes at the faulting element
            ref_apply(in, win[p].vstart, f);
            check_vrf_now("trap");
            fault_map.delete(tval >> 12);
            err_beats.delete(to_pa(tval) & ~64'(BeatBytes - 1));
            kill_now = 1'b1;
            if (abort_active && abort_tag_q == done.tag) begin
              abort_active = 1'b0;
              abort <= 1'b0;
            end
            flush_after(p, win[p].insn, f);
            void'(win.pop_back());
          end else if (f > 0 && in.umop == UmopFof) begin
            check(done.vl_trim && !done.exc && int'(done.vstart) == f, "fault-only-first trim");
            trims++;
            ref_apply(in, win[p].vstart, f);
            if (in.store) stores_done++;
            else loads_done++;
            win[p].done = 1'b1;
            if (abort_active && abort_tag_q == done.tag) begin
              abort_active = 1'b0;
              abort <= 1'b0;
              flush_after(p, win[p].insn + 1, -1);
              kill_now = 1'b1;
            end
          end else begin
            check(!done.exc && !done.intr && !done.vl_trim, $sformatf(
                  "unexpected report for tag %0d", done.tag));
            ref_apply(in, win[p].vstart, insn_evl(in));
            if (!in.store) check_group(in, win[p].insn);
            if (in.store) stores_done++;
            else loads_done++;
            win[p].done = 1'b1;
            // The abort's own instruction finished first and commits, and the younger ones are
            // flushed as at an interrupted response
            if (abort_active && abort_tag_q == done.tag) begin
              abort_active = 1'b0;
              abort <= 1'b0;
              flush_after(p, win[p].insn + 1, -1);
              kill_now = 1'b1;
            end
          end
          if (win.size() > 0 && win[0].done) void'(win.pop_front());
        end
      end

      // Read error of a unit-stride load: precise while the load has not committed, and then
      // it never commits
      ld_err_ans <= '0;
      if (ld_err.valid) begin
        int p;
        p = win_pos(ld_err.tag);
        // A report may still come for a tag killed in the last two cycles
        if (p >= 0) begin
          check(!win[p].done && !prog[win[p].insn].store,
                $sformatf("read error report for tag %0d after its end", ld_err.tag));
        end else begin
          check(cycle - last_kill_cycle <= 2,
                $sformatf("read error report for tag %0d not in flight", ld_err.tag));
        end
        check(err_addrs.exists(ld_err.addr) && ld_err.resp[1],
              $sformatf("read error report at %h not injected", ld_err.addr));
        reported_errors++;
        ld_err_ans.valid   <= 1'b1;
        ld_err_ans.tag     <= ld_err.tag;
        ld_err_ans.precise <= (p >= 0) && !win[p].committed;
        if (p >= 0 && !win[p].committed) win[p].err_precise = 1'b1;
        if (p >= 0 && !win[p].committed) precise_errors++;
        else imprecise_errors++;
      end

      // In-order commit of safe entries, some delayed as by a full budget
      foreach (win[w]) begin
        if (win[w].committed) continue;
        if (win[w].err_precise) break;
        if (win[w].safe && !(abort_active && abort_tag_q == win[w].tag) && ($urandom_range(
                99
            ) < p_commit)) begin
          win[w].committed = 1'b1;
        end else begin
          break;
        end
      end

      // Abort of the oldest uncommitted entry
      if (!abort_active && p_abort > 0 && $urandom_range(999) < p_abort) begin
        // An instruction is interrupted at most once, so a slow TLB cannot starve it
        foreach (win[w]) begin
          if (!win[w].committed) begin
            if (!aborted_once.exists(win[w].insn)) begin
              aborted_once[win[w].insn] = 1'b1;
              abort_active = 1'b1;
              abort_cycle = cycle;
              abort_tag_q = win[w].tag;
              abort     <= 1'b1;
              abort_tag <= win[w].tag;
            end
            break;
          end
        end
      end

      // Scalar stores drain
      if (drained < scalar_stores && $urandom_range(99) < 20) drained++;
      st_drained <= 16'(drained);

      // Next dispatch, withdrawn by a flush
      if (kill_now) begin
        uop_valid <= 1'b0;
      end else if (!(uop_valid && !uop_ready)) begin
        uop_valid <= 1'b0;
        if (!abort_active && next_disp < prog.size() && win.size() < 15 && ($urandom_range(
                99
            ) < 80 || fixed_latency)) begin
          uop_valid <= 1'b1;
          uop <= make_uop(
              prog[next_disp], next_tag, (next_vstart >= 0) ? next_vstart : prog[next_disp].vstart
          );
        end
      end
      update_perm();
    end
  end

  always @(posedge clk) begin
    if (rst_n && $test$plusargs("trace") && u_lsu.u_ptq.sf_ready) begin
      $display("%0d: ready tag %0d store %0d order_ok %0d lo %h hi %h sf %0d head %0d", cycle,
               u_lsu.sf_e.tag, u_lsu.sf_e.store, u_lsu.u_ptq.sf_order_ok, u_lsu.sf_e.lo, u_lsu.sf_e.hi,
               u_lsu.u_ptq.sf_q, u_lsu.u_ptq.head_q);
      for (int i = 0; i < 8; i++)
      $display(
          "    entry %0d vld %0d tag %0d store %0d fin %0d lo %h hi %h",
          i,
          u_lsu.u_ptq.vld_q[i],
          u_lsu.u_ptq.ptq_q[i].tag,
          u_lsu.u_ptq.ptq_q[i].store,
          u_lsu.u_ptq.ptq_q[i].finished,
          u_lsu.u_ptq.ptq_q[i].lo,
          u_lsu.u_ptq.ptq_q[i].hi
      );
    end
  end

  // Bus errors go to commit with the address of the failing beat or burst
  always @(posedge clk) begin
    if (rst_n && buserr.valid) begin
      reported_errors++;
      check(err_addrs.exists(buserr.addr) && buserr.resp[1], $sformatf(
            "bus error report at %h not injected", buserr.addr));
    end
  end

  // Coverage of the rarer paths
  int unsigned cov_pad;
  int unsigned cov_pass;
  int unsigned cov_split_fault;
  int unsigned cov_sq_abort;
  int unsigned cov_sq_kill;
  always @(posedge clk) begin
    if (rst_n && u_lsu.u_st_ctrl.sq_skip) cov_sq_abort++;
    if (rst_n && ((u_lsu.u_st_ctrl.sq_killed & u_lsu.u_st_ctrl.sq_live) != '0)) cov_sq_kill++;
    if (rst_n && u_lsu.u_st_ctrl.u_store.pad_now && u_lsu.u_st_ctrl.u_store.go) cov_pad++;
    if (rst_n && u_lsu.u_access.ar_start && u_lsu.st_live && (u_lsu.u_ptq.st_pos < u_lsu.u_ptq.ld_pos)) cov_pass++;
    if (rst_n && done.valid && done.exc && (done.cause != CauseIllegal)
        && (done.tval[11:0] == 12'h000)) begin
      cov_split_fault++;
    end
  end

  // Ordering checks on the memory interface
  always @(posedge clk) begin
    if (rst_n && lsu2mem.ar_valid && mem2lsu.ar_ready) begin
      int p;
      p = win_pos(lsu2mem.ar_tag);
      if ($test$plusargs("trace_axi")) $display("%0d: read request of tag %0d", cycle, lsu2mem.ar_tag);
      if (p >= 0) begin
        check(int'(16'(drained - prog[win[p].insn].st_cnt)) < 32768,
              "read before older scalar stores drained");
      end
    end
  end

  // Idle cycles of the LSU's AR request between the last read of one load and the first of the
  // next, without the cycles where every read ID is in use
  always @(posedge clk) begin
    if (rst_n && gap_on) begin
      if (lsu2mem.ar_valid && mem2lsu.ar_ready) begin
        if (gap_seen && lsu2mem.ar_tag != gap_tag && gap_run > gap_max) gap_max = gap_run;
        gap_seen = 1'b1;
        gap_tag  = lsu2mem.ar_tag;
        gap_run  = 0;
      end else if (gap_seen && rd_outstanding < int'(Cfg.MaxReads)) begin
        gap_run++;
      end
    end
  end

  // Idle cycles of the AW request between element-path stores, and accesses begun ahead
  always @(posedge clk) begin
    if (rst_n && aw_gap_on) begin
      if (lsu2mem.aw_valid && mem2lsu.aw_ready) begin
        if (aw_gap_seen && aw_gap_run > aw_gap_max) aw_gap_max = aw_gap_run;
        if (aw_gap_seen && aw_after_seal) store_gaps.push_back(aw_gap_run);
        aw_after_seal = 1'b0;
        aw_gap_seen = 1'b1;
        aw_gap_run  = 0;
      end else if (aw_gap_seen) begin
        aw_gap_run++;
      end
    end
    if (rst_n && u_lsu.u_elem.promote) ahead_loads++;
    if (rst_n && u_lsu.u_elem.adopt) ahead_stores++;
    if (rst_n && aw_gap_on && u_lsu.el_seal) aw_after_seal = 1'b1;
    if (rst_n && u_lsu.u_elem.early) early_ends++;
    if (rst_n && u_lsu.u_elem.chain) chained_stores++;
    if (rst_n && u_lsu.u_elem.drop) dropped_ahead++;
    if (rst_n && u_lsu.el_st_start && u_lsu.el_aw_fire) beat_at_start++;
  end

  // Longest run of cycles with a store data read request while the memory interface has no AW
  // or no W room
  always @(posedge clk) begin
    if (rst_n && room_on) begin
      if (vrf_rd_req[OpndVd].valid && !(mem2lsu.w_ready && mem2lsu.aw_ready)) begin
        room_run++;
        if (room_run > room_max) room_max = room_run;
      end else begin
        room_run = 0;
      end
    end
  end

  // Run one program
  task automatic run_program(int n, bit perf);
    if (ElemPath && page_walk) begin
      init_page_index();
    end else if (ElemPath) begin
      init_index();
    end
    prog.delete();
    aborted_once.delete();
    for (int i = 0; i < n; i++) prog.push_back(random_insn(perf, i));
    next_disp   = 0;
    next_vstart = -1;
    wait_program();
  endtask

  task automatic wait_program();
    int unsigned guard;
    guard = 0;
    while ((next_disp < prog.size() || win.size() > 0 || !idle) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, $sformatf("program hung at instruction %0d of %0d", next_disp, prog.size()
          ));
    if (guard >= 200000) dump_state();
    // Let stores reach memory
    guard = 0;
    while ((aw_q.size() > 0 || b_due.size() > 0 || u_mem_if.u_wbuf.pop_valid_o
            || u_mem_if.awq_pop_valid) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic dump_state();
    $display("window:");
    foreach (win[w]) begin
      insn_t in;
      in = prog[win[w].insn];
      $display(
          "  tag %0d insn %0d store %0d umop %0d eew %0d vl %0d vstart %0d vm %0d vd %0d base %h committed %0d safe %0d done %0d",
          win[w].tag, win[w].insn, in.store, in.umop, in.eew, in.vl, win[w].vstart, in.vm, in.vd,
          in.base, win[w].committed, win[w].safe, win[w].done);
    end
    $display(
        "lsu: head %0d tail %0d xl %0d sf %0d is %0d wb %0d ar_busy %0d st_busy %0d store queue %0d wb_busy %0d",
        u_lsu.u_ptq.head_q, u_lsu.u_ptq.tail_q, u_lsu.u_ptq.xl_q, u_lsu.u_ptq.sf_q, u_lsu.u_ptq.ld_q, u_lsu.u_ptq.wb_q, u_lsu.u_access.ar_busy,
        u_lsu.u_st_ctrl.st_busy, u_lsu.u_st_ctrl.sq_count, u_lsu.wb_busy);
    for (int i = 0; i < 8; i++) begin
      $display(
          "  entry %0d vld %0d tag %0d prepped %0d act %0d%0d sent %b got %b ready %0d issued %0d any_req %0d last %0d fin %0d",
          i, u_lsu.u_ptq.vld_q[i], u_lsu.u_ptq.ptq_q[i].tag, u_lsu.u_ptq.ptq_q[i].prepped, u_lsu.u_ptq.ptq_q[i].act_a,
          u_lsu.u_ptq.ptq_q[i].act_b, u_lsu.u_ptq.ptq_q[i].sent, u_lsu.u_ptq.ptq_q[i].got, u_lsu.u_ptq.ptq_q[i].ready,
          u_lsu.u_ptq.ptq_q[i].issued, u_lsu.u_ptq.ptq_q[i].any_req, u_lsu.u_ptq.ptq_q[i].last_req,
          u_lsu.u_ptq.ptq_q[i].finished);
    end
    $display("st_drained %0d scalar %0d bq head %0d tail %0d abort %0d tag %0d active %0d", drained,
             scalar_stores, u_lsu.u_st_ctrl.u_bq.head_q, u_lsu.u_st_ctrl.u_bq.tail_q, abort, abort_tag, abort_active);
    $display("mem_if: aw %0d w %0d b %0d", u_mem_if.wt_aw_q, u_mem_if.wt_w_q, u_mem_if.wt_b_q);
    $display(
        "wb: idx %0d beat %0d k0 %0d k1 %0d j1 %0d off %0d flush_done %0d have %0d flush %0d fin %0d r_valid %0d r_tag %0d q_req %0d gnt %b sb_ok %0d query %p",
        u_lsu.wb_eng_idx, u_lsu.u_wb_ctrl.u_ldwb.beat_q, u_lsu.u_wb_ctrl.u_ldwb.k0_q, u_lsu.u_wb_ctrl.u_ldwb.k1_q,
        u_lsu.u_wb_ctrl.u_ldwb.j1_q, u_lsu.u_wb_ctrl.u_ldwb.offset_q, u_lsu.u_wb_ctrl.u_ldwb.flush_done_q,
        u_lsu.u_wb_ctrl.u_ldwb.have_beat, u_lsu.u_wb_ctrl.u_ldwb.flush, u_lsu.u_wb_ctrl.u_ldwb.finish, mem2lsu.r_valid,
        mem2lsu.r_tag, u_lsu.wb_q_req, u_lsu.wb_q_gnt, sb_ok, sb_query);
    $display(
        "lrob: runs %0d slot_used %0d launch %0d vld %h stage %b inf %0d oq %0d cnt0 %0d len0 %0d killed %b axi rd_q %0d arq %0d",
        u_mem_if.u_lrob.run_count, u_mem_if.u_lrob.slot_used, u_mem_if.u_lrob.slot_launch_q,
        u_mem_if.u_lrob.slot_vld_q, u_mem_if.u_lrob.stage_vld_q, u_mem_if.u_lrob.inf_vld_q,
        u_mem_if.u_lrob.oq_cnt_q, u_mem_if.u_lrob.run_cnt_q[u_mem_if.u_lrob.run_rd_q[3:0]],
        u_mem_if.u_lrob.run_len_q[u_mem_if.u_lrob.run_rd_q[3:0]], u_mem_if.u_lrob.run_killed_q,
        rd_q.size(), u_mem_if.arq_count);
  endtask

  task automatic compare_state(string what);
    int bad;
    bad = 0;
    for (int e = 0; e < Egs; e++) begin
      if (vrf[e] !== ref_vrf[e]) begin
        bad++;
        if (bad < 4) $display("  EG %0d: dut %h ref %h", e, vrf[e], ref_vrf[e]);
      end
    end
    check(bad == 0, $sformatf("%s: %0d register groups differ", what, bad));
    bad = 0;
    for (longint unsigned va = Region; va < Region + RegionPages * 4096; va++) begin
      if (dut_read(to_pa(va)) != ref_read(va)) begin
        bad++;
        if (bad < 6) $display("  va %h: dut %h ref %h", va, dut_read(to_pa(va)), ref_read(va));
      end
    end
    if (bad > 0 && $test$plusargs("trace")) begin
      foreach (prog[i]) begin
        $display("  insn %0d store %0d umop %0d eew %0d vl %0d vstart %0d vm %0d vd %0d base %h",
                 i, prog[i].store, prog[i].umop, prog[i].eew, prog[i].vl, prog[i].vstart,
                 prog[i].vm, prog[i].vd, prog[i].base);
      end
    end
    check(bad == 0, $sformatf("%s: %0d memory bytes differ", what, bad));
    check(int'(vld_done_cnt) == loads_done % 65536, $sformatf(
          "%s: load count %0d, expected %0d", what, vld_done_cnt, loads_done));
    check(int'(vst_done_cnt) == stores_done % 65536, $sformatf(
          "%s: store count %0d, expected %0d", what, vst_done_cnt, stores_done));
  endtask

  task automatic init_state();
    for (int e = 0; e < Egs; e++) begin
      for (int w = 0; w < DataW / 32; w++) vrf[e][w*32+:32] = $urandom;
      ref_vrf[e] = vrf[e];
    end
    ref_mem.delete();
    dut_mem.delete();
    fault_map.delete();
    err_beats.delete();
    loads_done = 0;
    stores_done = 0;
    scalar_stores = 0;
    drained = 0;
  endtask

  task automatic set_faults(int n);
    for (int i = 0; i < n; i++) begin
      longint unsigned vpn;
      vpn = (Region >> 12) + $urandom_range(RegionPages - 1);
      fault_map[vpn] = 1 + $urandom_range(1);
      if (ElemPath)
        err_beats[to_pa(Region + 64'($urandom_range(RegionPages * 4096 - 1))) &
                  ~64'(BeatBytes - 1)] = 1'b1;
    end
  endtask

  // Offsets of indexed accesses in v24 to v31, below 2 KiB at every index width
  task automatic init_index();
    for (int e = 24 * EgsPerReg; e < 32 * EgsPerReg; e++) begin
      for (int w = 0; w < DataW / 64; w++) vrf[e][w*64+:64] = {48'd0, 5'd0, 3'($urandom), 8'($urandom)};
      ref_vrf[e] = vrf[e];
    end
  endtask

  // Offsets in v24 to v31 as 16-bit indices that spread the elements over the pages of the
  // region, one in five of them across the end of a page
  task automatic init_page_index();
    for (int e = 24 * EgsPerReg; e < 32 * EgsPerReg; e++) begin
      for (int h = 0; h < DataW / 16; h++) begin
        int unsigned page;
        int unsigned offset;
        page   = $urandom_range(RegionPages - 1);
        offset = $urandom_range(4096 - 128);
        if ($urandom_range(4) == 0 && page < RegionPages - 1) offset = 4096 - 1 - $urandom_range(6);
        vrf[e][h*16+:16] = 16'(page * 4096 + offset);
      end
      ref_vrf[e] = vrf[e];
    end
  endtask

  initial begin
    int unsigned t0;
    int unsigned egs;
    int store_egs[3];
    store_egs = '{1, 2, 4};
    passed = 0;
    failed = 0;
    cycle  = 0;
    if (!$value$plusargs("watch=%h", watch)) watch = 0;
    rst_n = 1'b0;
    p_sb_ok = 80;
    p_gnt = 80;
    p_axi_ready = 70;
    mem_lat_min = 2;
    mem_lat_span = 20;
    tlb_lat_min = 1;
    tlb_lat_span = 6;
    p_abort = 0;
    p_commit = 100;
    fixed_latency = 1'b0;
    page_walk = 1'b0;
    gap_on = 1'b0;
    traps = 0;
    intrs = 0;
    trims = 0;
    elems = 0;
    init_state();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

`ifndef BV_TB_STREAM_ONLY
    // Random unit-stride traffic with backpressure everywhere
    phase = PhasePlain;
    for (int r = 0; r < 6; r++) begin
      run_program(150, 1'b0);
      compare_state("random accesses");
    end

    // Stores with nothing to send between plain stores and loads
    phase = PhaseStores;
    vrf[0] = '0;
    ref_vrf[0] = '0;
    for (int r = 0; r < 2; r++) begin
      empty_stores(40);
      wait_program();
      compare_state("stores with nothing to send");
    end

    // A store passes an older load of other bytes: its W beats leave before the load's data
    // returns from a slow memory
    for (int r = 0; r < 4; r++) begin
      insn_t l;
      insn_t st;
      mem_lat_min = 200;
      mem_lat_span = 0;
      l = plain_insn(1'b0, r);
      l.vd = 8;
      l.base = Region + 64'h40 * r;
      st = plain_insn(1'b1, r);
      st.vd = 24 + r;
      st.base = Region + 64'h1800 + 64'h40 * r;
      st.st_cnt = l.st_cnt;
      prog.delete();
      prog.push_back(l);
      prog.push_back(st);
      next_disp = 0;
      next_vstart = -1;
      t_first_r = 0;
      t_first_w = 0;
      wait_program();
      compare_state("store behind a slow load");
      check(t_first_w != 0 && t_first_r != 0 && t_first_w < t_first_r, $sformatf(
            "stimulus load then a store of other bytes at a 200-cycle read latency, expected the store's W before the load's R, seen W at %0t and R at %0t",
            t_first_w, t_first_r));
    end
    mem_lat_min = 2;
    mem_lat_span = 20;

    // Page and access faults, fault-only-first
    phase = PhaseFaults;
    for (int r = 0; r < 6; r++) begin
      set_faults(2);
      run_program(100, 1'b0);
      compare_state("with faults");
    end

    // Aborts of the oldest uncommitted instruction
    phase    = PhaseAborts;
    p_abort  = 20;
    p_commit = 10;
    for (int r = 0; r < 6; r++) begin
      if (r % 2 == 1) set_faults(1);
      run_program(100, 1'b0);
      compare_state("with aborts");
    end
    p_abort = 0;
    p_commit = 100;

    // Reset in mid-traffic, then a fresh program from the first cycle
    phase = PhaseReset;
    prog.delete();
    for (int i = 0; i < 40; i++) prog.push_back(random_insn(1'b0, i));
    next_disp   = 0;
    next_vstart = -1;
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    init_state();
    prog.delete();
    aborted_once.delete();
    if (ElemPath) init_index();
    for (int i = 0; i < 100; i++) prog.push_back(random_insn(1'b0, i));
    next_disp   = 0;
    next_vstart = -1;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_program();
    compare_state("after reset");

    // Translation responses far slower than an abort: requests are not waited for
    phase = PhaseAborts;
    p_abort = 30;
    tlb_lat_min = 100;
    tlb_lat_span = 100;
    for (int r = 0; r < 4; r++) begin
      set_faults(1);
      run_program(40, 1'b0);
      compare_state("aborts with a slow TLB");
    end
    p_abort = 0;
    tlb_lat_min = 1;
    tlb_lat_span = 6;

    // Indexed accesses that change page at almost every element, elements across two pages,
    // faults and aborts
    phase = PhaseAborts;
    page_walk = 1'b1;
    p_abort = 20;
    p_commit = 10;
    for (int r = 0; r < 8; r++) begin
      set_faults(1 + r % 2);
      run_program(60, 1'b0);
      compare_state("a page per element");
    end
    page_walk = 1'b0;
    p_abort = 0;
    p_commit = 100;
`endif

    // Latency of one aligned load and of a store of the same group, without backpressure
    phase = PhasePerf;
    fault_map.delete();
    err_beats.delete();
    p_sb_ok = 100;
    p_gnt = 100;
    fixed_latency = 1'b1;
    mem_lat_min = 30;
    mem_lat_span = 0;
    tlb_lat_min = 2;
    tlb_lat_span = 0;
    prog.delete();
    prog.push_back(random_insn(1'b1, 0));
    prog.push_back(random_insn(1'b1, 0));
    prog[1].store = 1'b1;
    prog[1].base = Region + 64'h800;
    next_disp = 0;
    next_vstart = -1;
    wait_program();
    compare_state("load and store latency");
    $display("last R to its register write: %0d cycles; store read to WLAST: %0d cycles",
             (t_last_vrf_write - t_last_r) / 10, (t_last_wlast - t_last_rd_gnt) / 10);
    // The slot request leaves the LROB's registers a cycle after the R handshake and the
    // announce a cycle later, so the write lands in the third cycle
    check((t_last_vrf_write - t_last_r) / 10 == 3,
          "load writes the register 3 cycles after its R beat");
    check((t_last_wlast - t_last_rd_gnt) / 10 == 2,
          "store sends WLAST 2 cycles after its last register read");

    // Streaming loads at a fixed 30-cycle latency
    p_sb_ok = 100;
    p_gnt = 100;
    fixed_latency = 1'b1;
    mem_lat_min = 30;
    mem_lat_span = 0;
    tlb_lat_min = 2;
    tlb_lat_span = 0;
    first_disp_cycle = 0;
    run_program(64, 1'b1);
    compare_state("streaming loads");
    egs = 64 * 4 * VlenBytes / BeatBytes;
    t0  = last_done_cycle - first_disp_cycle;
    $display("streaming loads: %0d EGs in %0d cycles, %0.2f EG per cycle", egs, t0,
             real'(egs) / real'(t0));
    if (Cfg.Vlen == 512) begin
      check(real'(egs) / real'(t0) >= 0.9, "streaming loads below 0.9 EG per cycle");
    end

    // Streaming stores of 1, 2 and 4 EGs with B responses after 2 cycles, so the write limit
    // does not bound them. Every store counts the scalar stores before the stream only, so no
    // store waits for the scalar store model, and the W port must take a beat every cycle.
    mem_lat_min = 2;
    foreach (store_egs[k]) begin
      int stream_cnt;
      stream_cnt = scalar_stores;
      prog.delete();
      aborted_once.delete();
      for (int i = 0; i < 48; i++) begin
        insn_t in;
        in        = plain_insn(1'b1, i);
        in.eew    = 2;
        in.vl     = store_egs[k] * BeatBytes / 4;
        in.vd     = 8 + 4 * (i % 4);
        in.base   = Region + 64'((i * store_egs[k] * BeatBytes) % (RegionPages * 4096));
        in.st_cnt = stream_cnt;
        prog.push_back(in);
      end
      scalar_stores = stream_cnt;
      next_disp   = 0;
      next_vstart = -1;
      t_first_w   = 0;
      w_beats     = 0;
      wait_program();
      compare_state("streaming stores");
      t0 = (t_last_w - t_first_w) / 10 + 1;
      $display("streaming stores of %0d EGs: %0d W beats in %0d cycles, %0.2f EG per cycle",
               store_egs[k], w_beats, t0, real'(w_beats) / real'(t0));
      check(w_beats == 48 * store_egs[k] && t0 == w_beats,
            $sformatf("streaming stores of %0d EGs below one W beat per cycle", store_egs[k]));
    end

`ifndef BV_TB_STREAM_ONLY
    // Element-path load streams: eight strided loads with a 40-byte stride, then eight indexed
    // loads with 64-bit offsets 40 bytes apart, all on one page, SEW 32 and LMUL 4, and eight
    // vlseg3e16.v of 64 segments. The rate is single-beat reads per cycle from the first AR to
    // the last, at a read latency of 8 cycles and then of 30, where 16 reads outstanding allow
    // about half a read per cycle. Every load must follow the one before it with at most two AR
    // cycles idle while a read ID is free.
    if (ElemPath) begin
      p_axi_ready = 100;
      fault_map.delete();
      err_beats.delete();
      for (int k = 0; k < 5; k++) begin
        mem_lat_min = (k < 2 || k == 4) ? 8 : 30;
        prog.delete();
        aborted_once.delete();
        for (int e = 24 * EgsPerReg; e < 32 * EgsPerReg; e++) begin
          for (int w = 0; w < DataW / 64; w++) begin
            vrf[e][w*64+:64] = 64'(40 * ((e - 24 * EgsPerReg) * (DataW / 64) + w));
          end
          ref_vrf[e] = vrf[e];
        end
        for (int i = 0; i < 8; i++) begin
          insn_t in;
          in        = plain_insn(1'b0, i);
          in.mop    = (k % 2 == 0) ? MopStrided : MopIdxUnord;
          in.sew    = 2;
          in.lmul   = 2;
          in.eew    = (k % 2 == 0) ? 2 : 3;
          in.vl     = 4 * VlenBytes / 4;
          in.vd     = 8 + 8 * (i % 2);
          in.vs2    = 24;
          in.stride = 40;
          in.base   = Region + 64'h1000;
          in.st_cnt = scalar_stores;
          if (k == 4) begin
            in.mop  = MopUnit;
            in.nf   = 2;
            in.sew  = 1;
            in.lmul = 1;
            in.eew  = 1;
            in.vl   = 64;
          end
          prog.push_back(in);
        end
        next_disp   = 0;
        next_vstart = -1;
        ar_beats    = 0;
        t_first_ar  = 0;
        gap_seen    = 1'b0;
        gap_max     = 0;
        gap_on      = 1'b1;
        wait_program();
        gap_on = 1'b0;
        compare_state("element-path streams");
        t0 = (t_last_ar - t_first_ar) / 10 + 1;
        $display("streaming %s loads at a %0d-cycle latency: %0d reads in %0d cycles, %0.2f reads per cycle, largest AR gap between loads %0d cycles",
                 (k == 4) ? "segment" : ((k % 2 == 0) ? "strided" : "indexed"), mem_lat_min,
                 ar_beats, t0, real'(ar_beats) / real'(t0), gap_max);
        check(gap_max <= 2, $sformatf(
              "stimulus eight element-path loads in a row (stream %0d) at a %0d-cycle latency, expected at most 2 idle AR cycles with a read ID free between loads, seen %0d",
              k, mem_lat_min, gap_max));
      end
    end

    // Element-path store streams: four vsse32.v, four vsoxei32.v of 64 elements on one page and
    // four vsseg3e16.v of 64 segments, with B answering in 2 cycles so that the 8 writes
    // outstanding do not set the rate. The probe pass of each store runs while the store before it
    // writes, so the AW port idles far less than a probe pass between two stores.
    if (ElemPath) begin
      p_axi_ready  = 100;
      mem_lat_min  = 2;
      mem_lat_span = 0;
      perm_late    = 1'b1;
      beat_at_start = 0;
      for (int k = 0; k < 3; k++) begin
        prog.delete();
        aborted_once.delete();
        for (int i = 0; i < 4; i++) begin
          insn_t in;
          in        = plain_insn(1'b1, i);
          in.mop    = (k == 0) ? MopStrided : MopIdxOrd;
          in.sew    = 2;
          in.lmul   = 2;
          in.eew    = (k == 0) ? 2 : 3;
          in.vl     = 4 * VlenBytes / 4;
          in.vd     = 8 + 8 * (i % 2);
          in.vs2    = 24;
          in.stride = 40;
          in.base   = Region + 64'h1000 * (i % 2);
          in.st_cnt = scalar_stores;
          if (k == 2) begin
            in.mop  = MopUnit;
            in.nf   = 2;
            in.sew  = 1;
            in.lmul = 1;
            in.eew  = 1;
          end
          prog.push_back(in);
        end
        next_disp   = 0;
        next_vstart = -1;
        aw_gap_seen = 1'b0;
        aw_gap_max  = 0;
        aw_after_seal = 1'b0;
        store_gaps.delete();
        aw_gap_on   = 1'b1;
        w_beats     = 0;
        t_first_w   = 0;
        wait_program();
        aw_gap_on = 1'b0;
        compare_state("element-path store streams");
        t0 = (t_last_w - t_first_w) / 10 + 1;
        $display("streaming %s stores: %0d W beats in %0d cycles, %0.2f per cycle, largest AW gap between stores %0d cycles",
                 (k == 0) ? "strided" : ((k == 1) ? "indexed" : "segment"), w_beats, t0,
                 real'(w_beats) / real'(t0), aw_gap_max);
        begin
          string gaps;
          gaps = "";
          foreach (store_gaps[g]) gaps = {gaps, (g == 0) ? "" : ", ", $sformatf("%0d", store_gaps[g])};
          $display("  idle AW cycles before the first beat of stores 2 to 4: %s", gaps);
        end
        check(aw_gap_max < ((k == 2) ? 3 : 1) * int'(VlenBytes), $sformatf(
              "stimulus four element-path stores in a row (stream %0d), expected the AW port to idle less than a probe pass between them, seen %0d cycles",
              k, aw_gap_max));
        // The second store probes during the first one's probe and access passes
        check(store_gaps.size() == 3 && store_gaps[0] <= 2, $sformatf(
              "stimulus four element-path stores in a row (stream %0d), expected at most 2 idle AW cycles before the second store's first beat, seen %0d",
              k, (store_gaps.size() != 0) ? store_gaps[0] : -1));
      end
      perm_late = 1'b0;
      check(beat_at_start > 0,
            "element-path store streams: a store's first W beat in the cycle it is started");
    end

    // A strided store on one page and one across two pages translate each page once, because
    // the access pass takes the probe pass's answers
    if (ElemPath) begin
      for (int k = 0; k < 2; k++) begin
        insn_t in;
        prog.delete();
        aborted_once.delete();
        in        = plain_insn(1'b1, 0);
        in.mop    = MopStrided;
        in.sew    = 2;
        in.lmul   = 0;
        in.eew    = 2;
        in.vl     = 16;
        in.vd     = 8;
        in.stride = 40;
        in.base   = Region + ((k == 0) ? 64'h1000 : 64'h1f00);
        in.st_cnt = scalar_stores;
        prog.push_back(in);
        next_disp   = 0;
        next_vstart = -1;
        xlat_reqs   = 0;
        wait_program();
        compare_state("strided store");
        check(xlat_reqs == k + 1, $sformatf(
              "stimulus vsse32.v of 16 elements with a 40-byte stride on %0d page(s), expected %0d translation request(s), seen %0d",
              k + 1, k + 1, xlat_reqs));
      end
    end

    // Stores behind a full write buffer or AW queue: two vse32.v of 16 EGs with WREADY held low,
    // eight vse32.v of one EG with AWREADY held low, and two vsseg3e16.v of 64 segments with
    // WREADY held low, each hold lasting 500 cycles. A store that waits for W or AW room must
    // not request its data, since the grant would go unused and keep a younger reader off the
    // bank. A request that can be taken is granted at once here, so it never lasts two cycles.
    for (int k = 0; k < 3; k++) begin
      string held;
      string stores;
      if (k == 2 && !ElemPath) break;
      held = (k == 1) ? "AWREADY" : "WREADY";
      stores = (k == 0) ? "two vse32.v of 16 EGs"
               : ((k == 1) ? "eight vse32.v of one EG" : "two vsseg3e16.v of 64 segments");
      p_sb_ok = 100;
      p_gnt = 100;
      p_axi_ready = 100;
      mem_lat_min = 2;
      mem_lat_span = 0;
      prog.delete();
      aborted_once.delete();
      for (int i = 0; i < ((k == 1) ? 8 : 2); i++) begin
        insn_t in;
        in        = plain_insn(1'b1, i);
        in.eew    = 2;
        in.vl     = (k == 1) ? BeatBytes / 4 : 16 * BeatBytes / 4;
        in.vd     = (k == 1) ? 8 + 4 * (i % 4) : 8 + 8 * (i % 2);
        in.base   = Region + 64'(i * ((k == 1) ? 1 : 16) * BeatBytes);
        in.st_cnt = scalar_stores;
        if (k == 2) begin
          in.nf   = 2;
          in.sew  = 1;
          in.lmul = 1;
          in.eew  = 1;
          in.vl   = 64;
          in.base = Region + 64'h1000 * i;
        end
        prog.push_back(in);
      end
      w_hold = (k != 1);
      aw_hold = (k == 1);
      room_run = 0;
      room_max = 0;
      room_on = 1'b1;
      next_disp = 0;
      next_vstart = -1;
      fork
        begin
          repeat (500) @(posedge clk);
          w_hold  = 1'b0;
          aw_hold = 1'b0;
        end
      join_none
      wait_program();
      room_on = 1'b0;
      compare_state("stores behind a full write buffer or AW queue");
      $display("%s with %s held low for 500 cycles: longest store data request without room %0d cycles",
               stores, held, room_max);
      check(room_max <= 1, $sformatf(
            "stimulus %s with %s held low for 500 cycles, expected no store data request that lasts two cycles while the memory interface has no AW or W room, seen %0d cycles",
            stores, held, room_max));
    end

    $display("loads %0d, stores %0d, traps %0d, interrupts %0d, trims %0d, element-path %0d",
             loads_done, stores_done, traps, intrs, trims, elems);
    $display("stores padded after an abort %0d, faults at a page start %0d", cov_pad,
             cov_split_fault);
    $display("bus errors injected %0d, reported %0d, loads issued past an older store %0d",
             injected_errors, reported_errors, cov_pass);
    $display("stale translation responses %0d", stale_rsps);
    $display("element-path loads taken over from the look-ahead %0d, stores probed ahead %0d",
             ahead_loads, ahead_stores);
    check(!ElemPath || (ahead_loads > 0 && ahead_stores > 0),
          "element-path accesses begun in the look-ahead generator");
    $display("element-path stores ended early %0d, chained %0d, dropped while ahead %0d, first beat at start %0d",
             early_ends, chained_stores, dropped_ahead, beat_at_start);
    check(!ElemPath || (early_ends > 0 && chained_stores > 0),
          "element-path stores ended early and chained to the next");
    $display("stores aborted in the store queue %0d, cycles with stores killed there %0d",
             cov_sq_abort, cov_sq_kill);
    check(cov_sq_abort > 0 && cov_sq_kill > 0, "stores aborted and killed in the store queue");
    $display("load read errors answered precise %0d, imprecise %0d", precise_errors,
             imprecise_errors);
    check(reported_errors > 0 && reported_errors <= injected_errors, "bus error reports");
    check(precise_errors > 0 && imprecise_errors > 0, "load read errors of both kinds");
`endif
    $display("cycles with an AR still offered after the LSU reported idle %0d", idle_ar_offered);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lsu failed");
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_lsu hung");
  end

endmodule
