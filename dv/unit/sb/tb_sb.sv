// Scoreboard testbench: directed store cases, then random producer and consumer streams against
// a per-EG bitmap model, with the registered answer of each question checked in the cycle after it
module tb_sb;
  import bv_pkg::*;

  localparam bv_cfg_t Cfg = BvDefaultCfg;
  localparam int unsigned NumEgs = num_egs(Cfg);
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned DlenBits = dlen(Cfg);
  localparam int unsigned Cycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                          disp_valid;
  bv_uop_t                       disp_uop;
  logic           [        15:0] kill;
  logic           [        15:0] wr_perm;
  logic           [         3:0] head_tag;
  bv_sb_query_t   [NumUnits-1:0] query;
  logic           [NumUnits-1:0] ok;
  bv_sb_ans_t     [NumUnits-1:0] ans;
  bv_sb_query_t   [NumUnits-1:0] wr_query;
  logic           [NumUnits-1:0] wr_ok;
  logic           [NumUnits-1:0] wr_ans;
  bv_sb_rd_prog_t [NumUnits-1:0] rd_prog;
  bv_vrf_wr_ann_t [NumUnits-1:0] wr_early;
  bv_vrf_wr_ann_t [NumUnits-1:0] fix_ann;
  logic           [NumUnits-1:0] fix_full;
  bv_sb_fin_t     [NumUnits-1:0] fin;

  bv_scoreboard #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_uop_i  (disp_uop),
      .kill_i      (kill),
      .wr_perm_i   (wr_perm),
      .head_tag_i  (head_tag),
      .query_i     (query),
      .ok_o        (ok),
      .ans_o       (ans),
      .wr_query_i  (wr_query),
      .wr_ok_o     (wr_ok),
      .wr_ans_o    (wr_ans),
      .rd_prog_i   (rd_prog),
      .wr_early_i  (wr_early),
      .fix_ann_i   (fix_ann),
      .fix_full_i  (fix_full),
      .fin_i       (fin)
  );

  // Model: per tag, the EGs still to be written and, per source, still to be read
  typedef struct {
    bit        live;
    bit        finished;
    bv_unit_e  unit;
    bit        ordered;
    bit [63:0] wr_pend;
    bit [63:0] rd_pend[NumOperands];
    int        rd_lo[NumOperands];
    int        rd_hi[NumOperands];
    int        wr_lo;
    int        wr_hi;
    bit        v0_live;
    bit        perm;
    bit        store;
  } entry_t;

  entry_t model[16];
  int head = 0;
  int next_tag = 0;
  int n_pass = 0;
  int n_fail = 0;
  int n_ok_true = 0;
  int n_wt = 0;
  int n_wr_go = 0;
  int n_store_pass = 0;

  // A read of an EG or of v0 that an older live store still has to read as data
  function automatic bit reads_store_data(bv_sb_query_t q);
    int egs[NumOperands];
    egs[0] = q.eg_vs1;
    egs[1] = q.eg_vs2;
    egs[2] = q.eg_vd_rd;
    for (int t = 0; t < 16; t++) begin
      if (!model[t].live || !model[t].store || t == q.tag || age(t) >= age(q.tag)) continue;
      for (int s = 0; s < NumOperands; s++) begin
        if (q.rd_use[s] && model[t].rd_pend[OpndVd][egs[s]]) return 1'b1;
      end
      if (q.rd_use[3] && (model[t].rd_pend[OpndVd][V0Egs-1:0] != '0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int age(int t);
    return (t - head + 16) % 16;
  endfunction

  function automatic int in_flight();
    return (next_tag - head + 16) % 16;
  endfunction

  // EG of element vstart at 2^eew_log bits per element, found by walking the EGs
  function automatic int start_eg(int lo, int hi, int vstart, int eew_log);
    int eg = lo;
    int first_bit = vstart * (1 << eew_log);
    while ((eg < hi) && ((eg + 1 - lo) * DlenBits <= first_bit)) eg++;
    return eg;
  endfunction

  function automatic bv_eg_range_t rand_range(int max_cnt);
    bv_eg_range_t r;
    int cnt = 1 + ($urandom % max_cnt);
    r.lo  = 7'($urandom % (NumEgs - cnt + 1));
    r.cnt = 6'(cnt);
    return r;
  endfunction

  // A store reads its data group as the old vd operand and writes no register
  function automatic bit is_store(bv_uop_t u);
    return (u.unit == UnitLsu) && u.mem.store;
  endfunction

  task automatic model_dispatch(bv_uop_t u);
    entry_t e;
    int sew_log = int'(u.sew) + 3;
    int eew[NumOperands];
    bv_eg_range_t rngs[NumOperands];
    bit uses[NumOperands];
    bit known;
    e.finished = 0;
    e.wr_pend  = '0;
    for (int s = 0; s < NumOperands; s++) e.rd_pend[s] = '0;
    e.live = (u.unit != UnitNone);
    e.unit = u.unit;
    e.ordered = !((u.unit == UnitLsu) && (u.mem.nf != 0));
    if (u.unit == UnitPerm) begin
      e.ordered = (u.op.perm == PrmCompress) || (u.op.perm == PrmMvSX) || (u.op.perm == PrmFmvSF);
    end
    known   = (u.unit == UnitAlu) || (u.unit == UnitMdu) || (u.unit == UnitFpu);
    rngs[0] = u.rng_vs1;
    rngs[1] = u.rng_vs2;
    rngs[2] = u.rng_vd;
    uses[0] = u.use_vs1;
    uses[1] = u.use_vs2;
    uses[2] = u.use_vd;
    eew[0]  = sew_log;
    eew[1]  = u.vs2_wide ? sew_log + 1 : sew_log - int'(u.ext);
    eew[2]  = u.dst_mask ? 0 : sew_log + int'(u.dst_wide);
    for (int s = 0; s < NumOperands; s++) begin
      e.rd_lo[s] = rngs[s].lo;
      e.rd_hi[s] = uses[s] ? int'(rngs[s].lo) + int'(rngs[s].cnt) : int'(rngs[s].lo);
      begin
        int st = known ? start_eg(e.rd_lo[s], e.rd_hi[s], u.vstart, eew[s]) : e.rd_lo[s];
        for (int p = st; p < e.rd_hi[s]; p++) e.rd_pend[s][p] = 1'b1;
      end
    end
    e.wr_lo = u.rng_vd.lo;
    e.wr_hi = is_store(u) ? e.wr_lo : int'(u.rng_vd.lo) + int'(u.rng_vd.cnt);
    begin
      int st = known ? start_eg(e.wr_lo, e.wr_hi, u.vstart, eew[2]) : e.wr_lo;
      for (int p = st; p < e.wr_hi; p++) e.wr_pend[p] = 1'b1;
    end
    e.v0_live = u.use_v0;
    e.perm = 1'b0;
    e.store = is_store(u);
    model[u.tag] = e;
  endtask

  // v0 still owed by each tag as seen in the previous cycle, for the LSU's masked reads
  bit v0_prev[16];

  // Expected answer, with this cycle's registered announces counted as written except for v0
  function automatic bit expect_ok(int u, bv_sb_query_t q, bit [63:0] byp[16]);
    int qa = age(q.tag);
    bit res = 1'b1;
    int egs[NumOperands];
    egs[0] = q.eg_vs1;
    egs[1] = q.eg_vs2;
    egs[2] = q.eg_vd_rd;
    for (int t = 0; t < 16; t++) begin
      bit [63:0] pend;
      if (!model[t].live || t == q.tag || age(t) >= qa) continue;
      pend = model[t].wr_pend & ~byp[t];
      for (int s = 0; s < NumOperands; s++) begin
        if (q.rd_use[s] && pend[egs[s]]) res = 1'b0;
      end
      if (q.rd_use[3]) begin
        if (u == int'(UnitLsu)) begin
          if (v0_prev[t]) res = 1'b0;
        end else begin
          for (int p = 0; p < V0Egs; p++) if (model[t].wr_pend[p]) res = 1'b0;
        end
      end
      if (q.wr_use) begin
        for (int s = 0; s < NumOperands; s++) if (model[t].rd_pend[s][q.eg_wr]) res = 1'b0;
        if (model[t].v0_live && q.eg_wr < V0Egs) res = 1'b0;
        if (model[t].wr_pend[q.eg_wr]) res = 1'b0;
      end
    end
    if (q.wr_use && !model[q.tag].perm) res = 1'b0;
    return res && q.valid;
  endfunction

  // Sources of a go answer that an older live tag writes whole in the next cycle, announced now
  function automatic bit [NumOperands-1:0] expect_wt(bv_sb_query_t q, bit go);
    bit [NumOperands-1:0] res = '0;
    int egs[NumOperands];
    egs[0] = q.eg_vs1;
    egs[1] = q.eg_vs2;
    egs[2] = q.eg_vd_rd;
    for (int s = 0; s < NumOperands; s++) begin
      for (int v = 0; v < NumUnits; v++) begin
        int at = -1;
        if (fix_ann[v].valid && fix_full[v] && (int'(fix_ann[v].eg) == egs[s])) at = fix_ann[v].tag;
        if (wr_early[v].valid && wr_early[v].full && (int'(wr_early[v].eg) == egs[s])) begin
          at = wr_early[v].tag;
        end
        if ((at >= 0) && model[at].live && (at != q.tag) && (age(at) < age(q.tag))) res[s] = 1'b1;
      end
    end
    return (go && q.valid) ? (res & q.rd_use[NumOperands-1:0]) : '0;
  endfunction

  function automatic int lowest(bit [63:0] v);
    for (int p = 0; p < 64; p++) if (v[p]) return p;
    return -1;
  endfunction

  int just_disp = -1;
  bit just_disp_v0 = 0;

  function automatic int pick_tag(int u);
    int cand[$];
    for (int t = 0; t < 16; t++) begin
      if (t != just_disp && model[t].live && !model[t].finished && model[t].unit == bv_unit_e'(u))
        cand.push_back(t);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  bit [63:0] byp[16];

  // Directed cases. Inputs are set after the falling edge, and each question's answer is checked
  // in its own cycle (ok_o, wr_ok_o) and registered in the next (ans_o, wr_ans_o). Expected
  // values follow from the hazard rules of the architecture document.
  bit [NumUnits-1:0] dir_exp;
  bit [NumUnits-1:0] dir_asked;
  bit [NumUnits-1:0] dir_wr_exp;
  bit [NumUnits-1:0] dir_wr_asked;
  bit [NumUnits-1:0] dir_exp_q;
  bit [NumUnits-1:0] dir_asked_q;
  bit [NumUnits-1:0] dir_wr_exp_q;
  bit [NumUnits-1:0] dir_wr_asked_q;
  string dir_case;
  int dir_cyc;
  int n_dir = 0;

  task automatic dir_idle();
    disp_valid = 0;
    disp_uop = '0;
    kill = '0;
    query = '0;
    wr_query = '0;
    rd_prog = '0;
    wr_early = '0;
    fix_ann = '0;
    fix_full = '0;
    fin = '0;
    dir_exp = '0;
    dir_asked = '0;
    dir_wr_exp = '0;
    dir_wr_asked = '0;
  endtask

  task automatic dir_fail(string what, int u, bit seen, bit exp);
    n_fail++;
    $display("%s cycle %0d unit %0d: %s %b, expected %b", dir_case, dir_cyc, u, what, seen, exp);
  endtask

  task automatic dir_next();
    #1;
    for (int u = 0; u < NumUnits; u++) begin
      if (dir_asked[u]) begin
        n_dir++;
        if (ok[u] !== dir_exp[u]) dir_fail("ok", u, ok[u], dir_exp[u]);
      end
      if (dir_wr_asked[u]) begin
        n_dir++;
        if (wr_ok[u] !== dir_wr_exp[u]) dir_fail("wr_ok", u, wr_ok[u], dir_wr_exp[u]);
      end
    end
    dir_exp_q = dir_exp;
    dir_asked_q = dir_asked;
    dir_wr_exp_q = dir_wr_exp;
    dir_wr_asked_q = dir_wr_asked;
    @(negedge clk);
    for (int u = 0; u < NumUnits; u++) begin
      if (dir_asked_q[u]) begin
        n_dir++;
        if (ans[u].go !== dir_exp_q[u]) dir_fail("registered go", u, ans[u].go, dir_exp_q[u]);
      end
      if (dir_wr_asked_q[u]) begin
        n_dir++;
        if (wr_ans[u] !== dir_wr_exp_q[u])
          dir_fail("registered wr go", u, wr_ans[u], dir_wr_exp_q[u]);
      end
    end
    dir_idle();
    dir_cyc++;
  endtask

  task automatic dir_start(string name);
    dir_idle();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    head_tag = '0;
    wr_perm = '1;
    dir_case = name;
    dir_cyc = 0;
  endtask

  function automatic bv_uop_t dir_uop(int tag, bv_unit_e unit, int vd_lo, int vd_cnt, bit masked);
    bv_uop_t u = '0;
    u.tag = 4'(tag);
    u.unit = unit;
    u.sew = 2'd2;
    u.vm = !masked;
    u.use_v0 = masked;
    u.rng_vd.lo = 7'(vd_lo);
    u.rng_vd.cnt = 6'(vd_cnt);
    return u;
  endfunction

  function automatic bv_uop_t dir_store(int tag, int lo, int cnt, int nf, bit masked);
    bv_uop_t u = dir_uop(tag, UnitLsu, lo, cnt, masked);
    u.mem.store = 1'b1;
    u.mem.nf = 3'(nf);
    u.use_vd = 1'b1;
    return u;
  endfunction

  function automatic bv_uop_t dir_alu(int tag, int vs2_lo, int vd_lo, int cnt, bit masked);
    bv_uop_t u = dir_uop(tag, UnitAlu, vd_lo, cnt, masked);
    u.use_vs2 = 1'b1;
    u.rng_vs2.lo = 7'(vs2_lo);
    u.rng_vs2.cnt = 6'(cnt);
    return u;
  endfunction

  task automatic dir_disp(bv_uop_t u);
    disp_valid = 1'b1;
    disp_uop   = u;
  endtask

  // Question of unit u: read EG rd in operand slot s (none if s < 0), v0 if v0, write EG wr
  // (none if wr < 0)
  task automatic dir_ask(int u, int tag, int s, int rd, bit v0, int wr, bit exp);
    bv_sb_query_t q = '0;
    q.valid = 1'b1;
    q.tag   = 4'(tag);
    if (s >= 0) q.rd_use[s] = 1'b1;
    q.rd_use[3] = v0;
    q.eg_vs1 = 7'(rd);
    q.eg_vs2 = 7'(rd);
    q.eg_vd_rd = 7'(rd);
    q.wr_use = (wr >= 0);
    q.eg_wr = 7'((wr >= 0) ? wr : 0);
    query[u] = q;
    dir_exp[u] = exp;
    dir_asked[u] = 1'b1;
  endtask

  task automatic dir_ask_wr(int u, int tag, int wr, bit exp);
    wr_query[u].valid = 1'b1;
    wr_query[u].tag = 4'(tag);
    wr_query[u].wr_use = 1'b1;
    wr_query[u].eg_wr = 7'(wr);
    dir_wr_exp[u] = exp;
    dir_wr_asked[u] = 1'b1;
  endtask

  task automatic dir_prog(int u, int tag, int s, int next_eg);
    rd_prog[u].valid = 1'b1;
    rd_prog[u].tag = 4'(tag);
    rd_prog[u].opnd = 2'(s);
    rd_prog[u].next_eg = 7'(next_eg);
  endtask

  task automatic dir_fin(int u, int tag);
    fin[u].valid = 1'b1;
    fin[u].tag   = 4'(tag);
  endtask

  // The register v8 is EGs 16 and 17, v9 18 and 19, v12 24 and 25
  task automatic dir_cases();
    // Stores of one register back to back: readers pass, a younger writer waits for every read
    dir_start("stores of one register");
    dir_disp(dir_store(0, 16, 2, 0, 0));
    dir_next();
    dir_disp(dir_store(1, 16, 2, 0, 0));
    dir_ask(UnitLsu, 1, OpndVd, 16, 0, -1, 1);
    dir_next();
    dir_disp(dir_store(2, 16, 2, 0, 0));
    dir_ask(UnitLsu, 1, OpndVd, 17, 0, -1, 1);
    dir_ask(UnitMdu, 2, OpndVd, 16, 0, -1, 1);
    dir_next();
    dir_disp(dir_alu(3, 16, 8, 2, 0));
    dir_ask(UnitLsu, 2, OpndVd, 17, 0, -1, 1);
    dir_next();
    dir_disp(dir_alu(4, 24, 16, 2, 0));
    dir_ask(UnitAlu, 3, OpndVs2, 16, 0, 8, 1);
    dir_ask(UnitFpu, 3, OpndVs2, 17, 0, 9, 1);
    dir_next();
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 16, 0);
    dir_next();
    dir_prog(UnitLsu, 0, OpndVd, 17);
    dir_prog(UnitAlu, 3, OpndVs2, 17);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 16, 0);
    dir_next();
    dir_prog(UnitLsu, 1, OpndVd, 17);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 16, 0);
    dir_next();
    dir_prog(UnitLsu, 2, OpndVd, 17);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 16, 0);
    dir_next();
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 16, 1);
    dir_ask(UnitMdu, 4, OpndVs2, 25, 0, 17, 0);
    dir_next();
    dir_fin(UnitLsu, 0);
    dir_prog(UnitAlu, 3, OpndVs2, 18);
    dir_ask(UnitMdu, 4, OpndVs2, 25, 0, 17, 0);
    dir_next();
    dir_fin(UnitLsu, 1);
    dir_ask(UnitMdu, 4, OpndVs2, 25, 0, 17, 0);
    dir_next();
    dir_fin(UnitLsu, 2);
    dir_ask(UnitMdu, 4, OpndVs2, 25, 0, 17, 0);
    dir_next();
    dir_ask(UnitMdu, 4, OpndVs2, 25, 0, 17, 1);
    dir_next();

    // A store of v0 holds back no masked instruction, while a writer of v0 waits for its read
    // and then holds back the masked instructions after it
    dir_start("store of v0");
    dir_disp(dir_store(0, 0, 2, 0, 0));
    dir_next();
    dir_disp(dir_alu(1, 16, 8, 2, 1));
    dir_ask(UnitLsu, 1, -1, 0, 1, -1, 1);
    dir_ask(UnitAlu, 1, OpndVs2, 16, 1, 8, 1);
    dir_next();
    dir_next();
    dir_disp(dir_uop(2, UnitLsu, 32, 2, 1));
    dir_ask(UnitLsu, 2, -1, 0, 1, -1, 1);
    dir_ask(UnitMdu, 2, -1, 0, 1, 32, 1);
    dir_next();
    dir_next();
    dir_disp(dir_store(3, 16, 2, 0, 1));
    dir_ask(UnitLsu, 3, -1, 0, 1, -1, 1);
    dir_next();
    dir_disp(dir_alu(4, 24, 0, 2, 0));
    dir_ask(UnitLsu, 3, OpndVd, 16, 1, -1, 1);
    dir_next();
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 0, 0);
    dir_next();
    dir_prog(UnitLsu, 0, OpndVd, 2);
    dir_fin(UnitAlu, 1);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 0, 0);
    dir_next();
    dir_fin(UnitLsu, 2);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 0, 0);
    dir_next();
    dir_fin(UnitLsu, 3);
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 0, 0);
    dir_next();
    dir_disp(dir_alu(5, 24, 8, 2, 1));
    dir_ask(UnitAlu, 4, OpndVs2, 24, 0, 0, 1);
    dir_next();
    dir_ask(UnitMdu, 5, OpndVs2, 24, 1, 8, 0);
    dir_ask(UnitLsu, 5, -1, 0, 1, -1, 0);
    dir_next();

    // A segment store reads its fields out of EG order and reports no read progress, so a
    // younger writer of its data group waits until it finishes while readers pass
    dir_start("segment store");
    dir_disp(dir_store(0, 16, 4, 1, 0));
    dir_next();
    dir_disp(dir_alu(1, 24, 18, 2, 0));
    dir_next();
    dir_disp(dir_alu(2, 16, 8, 2, 0));
    dir_ask(UnitAlu, 1, OpndVs2, 24, 0, 18, 0);
    dir_next();
    dir_disp(dir_uop(3, UnitLsu, 16, 2, 0));
    dir_ask(UnitMdu, 2, OpndVs2, 16, 0, 8, 1);
    dir_ask(UnitAlu, 1, OpndVs2, 24, 0, 18, 0);
    dir_next();
    for (int i = 0; i < 4; i++) begin
      dir_ask(UnitAlu, 1, OpndVs2, 24, 0, 18, 0);
      dir_ask(UnitFpu, 1, OpndVs2, 25, 0, 19, 0);
      dir_ask(UnitLsu, 3, -1, 0, 0, 16, 0);
      dir_ask_wr(UnitPerm, 3, 17, 0);
      dir_next();
    end
    dir_fin(UnitLsu, 0);
    dir_prog(UnitAlu, 2, OpndVs2, 18);
    dir_ask(UnitAlu, 1, OpndVs2, 24, 0, 18, 0);
    dir_ask(UnitLsu, 3, -1, 0, 0, 16, 0);
    dir_next();
    dir_ask(UnitAlu, 1, OpndVs2, 24, 0, 18, 1);
    dir_ask(UnitFpu, 1, OpndVs2, 25, 0, 19, 1);
    dir_ask(UnitLsu, 3, -1, 0, 0, 16, 1);
    dir_ask_wr(UnitPerm, 3, 17, 1);
    dir_next();

    // A load of the group a store reads (LMUL 2) writes each EG once the store has read it
    dir_start("store then load");
    dir_disp(dir_store(0, 16, 4, 0, 0));
    dir_next();
    dir_disp(dir_uop(1, UnitLsu, 16, 4, 0));
    dir_next();
    dir_ask(UnitLsu, 1, -1, 0, 0, 16, 0);
    dir_next();
    dir_prog(UnitLsu, 0, OpndVd, 17);
    dir_ask(UnitLsu, 1, -1, 0, 0, 16, 0);
    dir_next();
    dir_ask(UnitLsu, 1, -1, 0, 0, 16, 1);
    dir_ask(UnitMask, 1, -1, 0, 0, 17, 0);
    dir_next();
    dir_prog(UnitLsu, 0, OpndVd, 19);
    dir_ask(UnitLsu, 1, -1, 0, 0, 18, 0);
    dir_next();
    dir_ask(UnitLsu, 1, -1, 0, 0, 18, 1);
    dir_ask(UnitMask, 1, -1, 0, 0, 19, 0);
    dir_ask_wr(UnitPerm, 1, 19, 0);
    dir_next();
    dir_fin(UnitLsu, 0);
    dir_ask(UnitMask, 1, -1, 0, 0, 19, 0);
    dir_next();
    dir_ask(UnitMask, 1, -1, 0, 0, 19, 1);
    dir_ask_wr(UnitPerm, 1, 19, 1);
    dir_next();

    // A resumed instruction whose vstart lies past its register group owes no EG, and its
    // pointers start at the end of each range (vstart 511 at SEW 64 is 127 EGs in)
    dir_start("vstart past the group");
    begin
      bv_uop_t u = dir_alu(0, 24, 62, 2, 0);
      u.sew = 2'd3;
      u.vstart = 10'd511;
      dir_disp(u);
    end
    dir_next();
    dir_disp(dir_alu(1, 60, 8, 2, 1));
    dir_ask(UnitAlu, 1, OpndVs2, 61, 1, 8, 1);
    dir_ask(UnitMdu, 1, -1, 0, 0, 23, 1);
    dir_next();
    dir_ask(UnitLsu, 1, -1, 0, 1, 61, 1);
    dir_ask(UnitFpu, 1, OpndVs2, 61, 0, 62, 1);
    dir_next();

    $display("directed cases: %0d checks, %0d failed", n_dir, n_fail);
    dir_start("random");
    wr_perm = '0;
  endtask

  // Expected registered answers, checked in the cycle after their question
  bit [NumUnits-1:0] exp_go_q;
  bit [NumUnits-1:0][NumOperands-1:0] exp_wt_q;
  bit [NumUnits-1:0] exp_wr_q;
  int ann_egs[$];

  function automatic int pick_eg();
    if ((ann_egs.size() > 0) && ($urandom % 3 == 0)) return ann_egs[$urandom%ann_egs.size()];
    return $urandom % NumEgs;
  endfunction

  // Permute writers in order (compress, moves from a scalar) and published at finish
  bv_perm_op_e perm_ops[8] = '{
      PrmCompress,
      PrmMvSX,
      PrmFmvSF,
      PrmSlideup,
      PrmSlidedown,
      PrmRgather,
      PrmMvNr,
      PrmRedsum
  };

  initial begin
    int seed = 7;
    void'($urandom(seed));
    disp_valid = 0;
    disp_uop = '0;
    kill = '0;
    wr_perm = '0;
    query = '0;
    wr_query = '0;
    rd_prog = '0;
    wr_early = '0;
    fix_ann = '0;
    fix_full = '0;
    fin = '0;
    head_tag = '0;
    exp_go_q = '0;
    exp_wt_q = '0;
    exp_wr_q = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    dir_cases();

    for (int cyc = 0; cyc < Cycles; cyc++) begin
      @(negedge clk);
      disp_valid = 0;
      disp_uop = '0;
      kill = '0;
      query = '0;
      wr_query = '0;
      rd_prog = '0;
      wr_early = '0;
      fix_ann = '0;
      fix_full = '0;
      fin = '0;
      ann_egs.delete();
      for (int t = 0; t < 16; t++) begin
        byp[t] = '0;
      end
      just_disp = -1;
      just_disp_v0 = 0;

      // Retire finished tags at the head
      while (in_flight() > 0 && (model[head].finished || !model[head].live)) begin
        model[head].live = 0;
        head = (head + 1) % 16;
      end
      head_tag = 4'(head);

      // Write permission: the oldest live tag and, at random, tags whose older ones have it
      for (int i = 0; i < in_flight(); i++) begin
        automatic int t = (head + i) % 16;
        if (i == 0 || (model[(t+15)%16].perm && ($urandom % 4 == 0))) model[t].perm = 1;
      end
      for (int t = 0; t < 16; t++) wr_perm[t] = model[t].perm;

      // Dispatch
      if (in_flight() < 14 && ($urandom % 3 == 0)) begin
        automatic bv_uop_t u = '0;
        u.tag = 4'(next_tag);
        u.unit = bv_unit_e'($urandom % NumUnits);
        u.sew = 2'($urandom % 4);
        u.use_vs1 = ($urandom % 2);
        u.use_vs2 = ($urandom % 4 != 0);
        u.use_vd = ($urandom % 4 == 0);
        u.use_v0 = ($urandom % 4 == 0);
        u.dst_wide = ($urandom % 6 == 0);
        u.dst_mask = !u.dst_wide && ($urandom % 6 == 0);
        u.mem.nf = (u.unit == UnitLsu && $urandom % 4 == 0) ? 3'd1 : 3'd0;
        u.mem.store = (u.unit == UnitLsu) && ($urandom % 2 == 0);
        if (u.mem.store) begin
          u.use_vd = 1'b1;
        end
        if (u.unit == UnitPerm) begin
          u.op.perm = perm_ops[$urandom%$size(perm_ops)];
        end
        u.rng_vs1 = rand_range(8);
        u.rng_vs2 = rand_range(8);
        u.rng_vd = rand_range(8);
        u.vstart = ($urandom % 3 == 0) ? 10'($urandom % (($urandom % 4 == 0) ? 512 : 128)) : 10'd0;
        disp_valid = 1;
        disp_uop = u;
        model_dispatch(u);
        model[u.tag].perm = 0;
        just_disp = next_tag;
        just_disp_v0 = !is_store(u);
        next_tag = (next_tag + 1) % 16;
      end

      // Producers, consumers and finishes, one per unit
      for (int u = 0; u < NumUnits; u++) begin
        automatic int t = pick_tag(u);
        automatic int action = $urandom % 8;
        if (t < 0) continue;
        if (action < 3 && model[t].wr_pend != '0) begin
          automatic int eg = lowest(model[t].wr_pend) + (($urandom % 4 == 0) ? 1 : 0);
          automatic bit fixed = (u <= int'(UnitFpu)) && ($urandom % 2 == 0);
          if (eg >= model[t].wr_hi) eg = model[t].wr_hi - 1;
          // Fixed-latency announces and variable writes granted a cycle ahead, whole or partial
          if (fixed) begin
            fix_ann[u].valid = 1;
            fix_ann[u].tag = 4'(t);
            fix_ann[u].eg = 7'(eg);
            fix_full[u] = ($urandom % 3 != 0);
          end else begin
            wr_early[u].valid = 1;
            wr_early[u].tag = 4'(t);
            wr_early[u].eg = 7'(eg);
            wr_early[u].full = ($urandom % 3 != 0);
          end
          ann_egs.push_back(eg);
          if (model[t].ordered) begin
            for (int p = 0; p <= eg; p++) begin
              if (model[t].wr_pend[p]) byp[t][p] = 1;
            end
          end
        end else if (action < 6) begin
          automatic int s = $urandom % NumOperands;
          if (model[t].rd_pend[s] != '0) begin
            automatic int nxt = lowest(model[t].rd_pend[s]) + 1 + ($urandom % 2);
            if (nxt > model[t].rd_hi[s]) nxt = model[t].rd_hi[s];
            rd_prog[u].valid = 1;
            rd_prog[u].tag = 4'(t);
            rd_prog[u].opnd = 2'(s);
            rd_prog[u].next_eg = 7'(nxt);
          end else if (model[t].v0_live) begin
            rd_prog[u].valid = 1;
            rd_prog[u].tag = 4'(t);
            rd_prog[u].opnd = 2'd3;
            rd_prog[u].release_v0 = 1;
          end
        end else if (action == 6 && ($urandom % 4 == 0)) begin
          fin[u].valid = 1;
          fin[u].tag   = 4'(t);
        end
      end

      // Queries from every unit
      for (int u = 0; u < NumUnits; u++) begin
        automatic int t = pick_tag(u);
        if (t < 0 || $urandom % 4 == 0) continue;
        query[u].valid = 1;
        query[u].tag = 4'(t);
        query[u].rd_use = 4'($urandom % 16);
        query[u].eg_vs1 = 7'(pick_eg());
        query[u].eg_vs2 = 7'(pick_eg());
        query[u].eg_vd_rd = 7'(pick_eg());
        query[u].wr_use = ($urandom % 2);
        query[u].eg_wr = 7'($urandom % NumEgs);
      end

      // Write-only questions of the cross-lane units
      for (int u = int'(UnitMask); u <= int'(UnitPerm); u++) begin
        automatic int t = pick_tag(u);
        if (t < 0 || $urandom % 2 == 0) continue;
        wr_query[u].valid = 1;
        wr_query[u].tag = 4'(t);
        wr_query[u].wr_use = 1;
        wr_query[u].eg_wr = 7'($urandom % NumEgs);
      end

      // Flush of the youngest tags now and then
      if (in_flight() > 3 && ($urandom % 200 == 0)) begin
        automatic int n = 1 + ($urandom % 3);
        for (int i = 0; i < n; i++) begin
          automatic int t = (next_tag + 15) % 16;
          kill[t]  = 1;
          next_tag = t;
        end
        disp_valid = 0;
        for (int u = 0; u < NumUnits; u++) begin
          if (kill[fin[u].tag]) fin[u] = '0;
          if (kill[rd_prog[u].tag]) rd_prog[u] = '0;
          if (kill[wr_early[u].tag]) wr_early[u] = '0;
          if (kill[fix_ann[u].tag]) fix_ann[u] = '0;
          if (kill[query[u].tag]) query[u] = '0;
          if (kill[wr_query[u].tag]) wr_query[u] = '0;
        end
      end

      // Registered answers to the questions of the last cycle
      #1;
      for (int u = 0; u < NumUnits; u++) begin
        if ((ans[u].go !== exp_go_q[u]) || (ans[u].wt !== exp_wt_q[u]) ||
            (wr_ans[u] !== exp_wr_q[u])) begin
          n_fail++;
          if (n_fail < 20) begin
            $display("cycle %0d unit %0d: registered answer go %b wt %b wr %b, model %b %b %b", cyc,
                     u, ans[u].go, ans[u].wt, wr_ans[u], exp_go_q[u], exp_wt_q[u], exp_wr_q[u]);
          end
        end
      end

      // Answers of this cycle
      for (int u = 0; u < NumUnits; u++) begin
        automatic bit exp = expect_ok(u, query[u], byp);
        automatic bv_sb_query_t wq = wr_query[u];
        automatic bit exp_wr;
        wq.rd_use = '0;
        exp_wr = wr_query[u].valid && wr_query[u].wr_use && expect_ok(u, wq, byp);
        exp_go_q[u] = exp;
        exp_wt_q[u] = expect_wt(query[u], exp);
        exp_wr_q[u] = exp_wr;
        if (exp_wt_q[u] != '0) n_wt++;
        if (exp_wr) n_wr_go++;
        if (wr_ok[u] !== exp_wr) begin
          n_fail++;
          if (n_fail < 20) begin
            $display("cycle %0d unit %0d tag %0d: wr_ok %b, model %b", cyc, u, wr_query[u].tag,
                     wr_ok[u], exp_wr);
          end
        end
        if (ok[u] !== exp) begin
          n_fail++;
          if (n_fail < 20) begin
            $display("cycle %0d unit %0d tag %0d: ok %b, model %b head %0d q %p perm %b", cyc, u,
                     query[u].tag, ok[u], exp, head, query[u], wr_perm);
            for (int t = 0; t < 16; t++)
            if (model[t].live)
              $display(
                  "  t%0d age %0d unit %0d wr %h rd %h %h %h v0 %b fin %b",
                  t,
                  age(
                      t
                  ),
                  model[t].unit,
                  model[t].wr_pend,
                  model[t].rd_pend[0],
                  model[t].rd_pend[1],
                  model[t].rd_pend[2],
                  model[t].v0_live,
                  model[t].finished
              );
          end
        end else if (query[u].valid) begin
          n_pass++;
          if (exp) n_ok_true++;
          if (exp && reads_store_data(query[u])) n_store_pass++;
        end
      end

      // A tag dispatched this cycle, unless a store, counts as owing v0 in the next one
      for (int t = 0; t < 16; t++) begin
        v0_prev[t] = (t == just_disp) && just_disp_v0;
        for (int p = 0; p < V0Egs; p++) if (model[t].wr_pend[p]) v0_prev[t] = 1'b1;
      end

      // Apply the cycle's events to the model
      for (int t = 0; t < 16; t++) begin
        if (kill[t]) model[t].live = 0;
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (rd_prog[u].valid) begin
          automatic int t = rd_prog[u].tag;
          if (rd_prog[u].opnd != 2'd3) begin
            for (int p = 0; p < int'(rd_prog[u].next_eg); p++)
            model[t].rd_pend[rd_prog[u].opnd][p] = 0;
          end
          if (rd_prog[u].release_v0) model[t].v0_live = 0;
        end
        if (fix_ann[u].valid && model[fix_ann[u].tag].ordered) begin
          for (int p = 0; p <= int'(fix_ann[u].eg); p++) model[fix_ann[u].tag].wr_pend[p] = 0;
        end
        if (wr_early[u].valid && model[wr_early[u].tag].ordered) begin
          for (int p = 0; p <= int'(wr_early[u].eg); p++) model[wr_early[u].tag].wr_pend[p] = 0;
        end
        if (fin[u].valid) begin
          model[fin[u].tag].wr_pend = '0;
          for (int s = 0; s < NumOperands; s++) model[fin[u].tag].rd_pend[s] = '0;
          model[fin[u].tag].v0_live  = 0;
          model[fin[u].tag].finished = 1;
        end
      end
    end

    $display("queries answered ok: %0d of %0d, with write-through sources %0d, write-only go %0d",
             n_ok_true, n_pass + n_fail, n_wt, n_wr_go);
    $display("ok answers to reads of data that an older store still reads: %0d", n_store_pass);
    if ((n_pass < Cycles) || (n_ok_true < (n_pass + n_fail) / 20) || (n_wt < 100) ||
        (n_wr_go < 100) || (n_store_pass < 100) || (n_dir < 100)) begin
      $display("too few granted queries to exercise the scoreboard");
      n_fail++;
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "scoreboard mismatches");
    $finish;
  end

  // Watchdog
  initial begin
    #(Cycles * 10 + 100000);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

endmodule
