// Test environment of one configuration: issue and commit, behavioural units, core model
module bv_ctrl_env
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
  import bv_ctrl_ref_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    output bit          finished_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned EgsPerReg = egs_per_reg(Cfg);
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned MaxCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT wiring
  logic                          issue_valid;
  logic                          issue_ready;
  bv_issue_req_t                 issue_req;
  logic                          abort_req;
  logic                          disp_valid;
  bv_uop_t                       disp_uop;
  logic           [NumUnits-1:0] unit_ready;
  bv_iss2cm_t                    iss2cm;
  bv_cm2iss_t                    cm2iss;
  bv_done_t       [NumUnits-1:0] done;
  logic                          lsu_safe_valid;
  logic           [         3:0] lsu_safe_tag;
  logic                          lsu_land_valid;
  logic           [         3:0] lsu_land_tag;
  logic           [NumUnits-1:0] unit_idle;
  bv_buserr_t                    buserr;
  bv_ld_err_t                    ld_err;
  bv_ld_err_ans_t                ld_err_ans;
  logic           [  Window-1:0] kill;
  logic           [  Window-1:0] wr_perm;
  logic           [         3:0] head_tag;
  logic                          abort;
  logic           [         3:0] abort_tag;
  logic                          commit_valid;
  logic                          commit_ready;
  bv_commit_rsp_t                commit_rsp;
  logic                          compl_valid;
  bv_compl_rpt_t                 compl_rpt;
  logic                          compl_pending;
  logic                          quiesced;
  logic                          bus_err_irq;

  bv_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .issue_valid_i(issue_valid),
      .issue_ready_o(issue_ready),
      .issue_req_i  (issue_req),
      .abort_i      (abort_req),
      .disp_valid_o (disp_valid),
      .disp_uop_o   (disp_uop),
      .unit_ready_i (unit_ready),
      .iss2cm_o     (iss2cm),
      .cm2iss_i     (cm2iss)
  );

  bv_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .disp_valid_i    (disp_valid),
      .disp_uop_i      (disp_uop),
      .iss2cm_i        (iss2cm),
      .cm2iss_o        (cm2iss),
      .done_i          (done),
      .lsu_safe_valid_i(lsu_safe_valid),
      .lsu_safe_tag_i  (lsu_safe_tag),
      .lsu_land_valid_i(lsu_land_valid),
      .lsu_land_tag_i  (lsu_land_tag),
      .unit_idle_i     (unit_idle),
      .buserr_i        (buserr),
      .ld_err_i        (ld_err),
      .ld_err_ans_o    (ld_err_ans),
      .kill_o          (kill),
      .wr_perm_o       (wr_perm),
      .head_tag_o      (head_tag),
      .abort_o         (abort),
      .abort_tag_o     (abort_tag),
      .commit_valid_o  (commit_valid),
      .commit_ready_i  (commit_ready),
      .commit_rsp_o    (commit_rsp),
      .compl_valid_o   (compl_valid),
      .compl_rpt_o     (compl_rpt),
      .compl_pending_o (compl_pending),
      .abort_req_i     (abort_req),
      .quiesced_o      (quiesced),
      .bus_err_irq_o   (bus_err_irq)
  );

  // Checking
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit          finished = 1'b0;

  assign finished_o = finished;
  assign passed_o   = passed;
  assign failed_o   = failed;
  int unsigned cycle = 0;

  // An unordered FP reduction is charged 3 cycles per add and per fold level, 1 per source EG and
  // 13 (architecture specification, Commit charges), and one whose own charge exceeds the commit
  // budget is treated as long
  function automatic bit fp_red_long(string name, int sew, int src_egs);
    int wide;
    int adds;
    int levels;
    int charge;
    if (!(name inside {"vfredusum.vs", "vfredmin.vs", "vfredmax.vs", "vfwredusum.vs"})) begin
      return 0;
    end
    wide   = (name == "vfwredusum.vs") ? 1 : 0;
    adds   = src_egs << wide;
    levels = $clog2(dlen(Cfg) / (sew << wide));
    charge = 3 * (adds + levels) + src_egs + 13;
    return charge > int'(Cfg.CommitBudget);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL vlen %0d @%0d: %s", Cfg.Vlen, cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Program: one record per instruction the core sends
  typedef struct {
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [2:0]  frm;
  } prog_t;

  // Unit behaviour chosen per instruction
  typedef struct {
    int          delay;
    bit          hold;         // do not complete until released
    bit          exc;
    logic [5:0]  cause;
    int          exc_vstart;
    bit          vxsat;
    logic [4:0]  fflags;
    bit          trim;
    int          trim_vl;
    int          safe_delay;
    int          intr_vstart;
    logic [63:0] res;
    bit          err_plain;    // after a precise load error, complete without a fault report
  } plan_t;

  prog_t    prog                [int];
  plan_t    plan                [int];
  int       next_seq = 0;
  int       to_send             [     $];
  int       inflight            [     $];
  int       parked              [     $];  // waiting for quiesced before they are sent again
  int       disp_ptr = 0;
  bv_uop_t  disp_log            [int];
  bit       dispatched          [int];
  int       done_cycle          [int];
  int       disp_cycle          [int];
  int       flush_disp_seen = 0;
  int       flush_disp_tag = 0;
  bit       flush_disp = 1'b0;
  int       commit_cycle        [int];
  int       err_cycle = -1;
  int       ans_count = 0;
  int       ans_tag = 0;
  bit       ans_precise = 1'b0;
  state_t   st;
  int       rsp_count = 0;
  int       rsp_committed = 0;
  int       rsp_exc = 0;
  int       rsp_intr = 0;
  int       compl_expect        [     $];
  bit       random_ready = 1'b0;
  bit       hold_all = 1'b0;
  bit       units_off = 1'b0;

  // Stand-in units, per tag
  bit       act                 [Window];
  bv_unit_e act_unit            [Window];
  int       act_seq             [Window];
  int       act_delay           [Window];
  int       act_safe            [Window];
  bit       act_safe_sent       [Window];
  bit       act_mem_safe        [Window];
  int       act_intr_wait       [Window];
  bit       act_vstart_zero     [Window];
  bit       act_scalar          [Window];
  bit       release_hold = 1'b0;

  function automatic plan_t default_plan();
    plan_t p;
    p = '{
        delay: 1 + $urandom_range(0, 6),
        safe_delay: $urandom_range(0, 4),
        res: {$urandom, $urandom},
        default: 0
    };
    return p;
  endfunction

  function automatic int add_insn(logic [31:0] insn, logic [63:0] rs1 = 0, logic [63:0] rs2 = 0,
                                  logic [2:0] frm = 0);
    int s;
    s = next_seq++;
    prog[s] = '{insn: insn, rs1: rs1, rs2: rs2, frm: frm};
    plan[s] = default_plan();
    to_send.push_back(s);
    return s;
  endfunction

  // Encoders
  function automatic logic [31:0] enc_vsetvli(int rd, int rs1, logic [10:0] vtypei);
    return {1'b0, vtypei, 5'(rs1), 3'b111, 5'(rd), 7'h57};
  endfunction

  function automatic logic [31:0] enc_vsetivli(int rd, int uimm, logic [9:0] vtypei);
    return {2'b11, vtypei, 5'(uimm), 3'b111, 5'(rd), 7'h57};
  endfunction

  function automatic logic [31:0] enc_vsetvl(int rd, int rs1, int rs2);
    return {7'b1000000, 5'(rs2), 5'(rs1), 3'b111, 5'(rd), 7'h57};
  endfunction

  function automatic logic [31:0] enc_csr(logic [11:0] addr, logic [2:0] f3, int rs1, int rd);
    return {addr, 5'(rs1), f3, 5'(rd), 7'h73};
  endfunction

  function automatic logic [31:0] enc_opv(logic [5:0] f6, logic vm, int vs2, int vs1,
                                          logic [2:0] f3, int vd);
    return {f6, vm, 5'(vs2), 5'(vs1), f3, 5'(vd), 7'h57};
  endfunction

  function automatic logic [31:0] enc_mem(bit store, int nf, int mop, bit vm, int lumop, int rs1,
                                          logic [2:0] width, int vd);
    return {3'(nf), 1'b0, 2'(mop), vm, 5'(lumop), 5'(rs1), width, 5'(vd), store ? 7'h27 : 7'h07};
  endfunction

  function automatic logic [10:0] vtypei(int sew_log, logic [2:0] vlmul, bit vta = 0, bit vma = 0);
    return {3'b000, vma, vta, 3'(sew_log - 3), vlmul};
  endfunction

  // Core model: present the head of the send list at the falling edge, take it at the rising
  // edge; st_cnt carries the sequence number so the stand-in units can find the plan
  always @(negedge clk) begin
    issue_valid <= (to_send.size() != 0);
    issue_req   <= '0;
    if (to_send.size() != 0) begin
      issue_req.insn <= prog[to_send[0]].insn;
      issue_req.rs1 <= prog[to_send[0]].rs1;
      issue_req.rs2 <= prog[to_send[0]].rs2;
      issue_req.frm <= prog[to_send[0]].frm;
      issue_req.st_cnt <= 16'(to_send[0]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && random_ready) begin
      commit_ready <= ($urandom_range(0, 3) != 0);
    end else begin
      commit_ready <= 1'b1;
    end
  end

  // Expected response of the oldest instruction in flight
  task automatic take_response();
    int s;
    expect_t e;
    plan_t p;
    bv_commit_rsp_t r;
    r = commit_rsp;
    rsp_count++;
    if (inflight.size() == 0) begin
      check(0, "response with nothing in flight");
      return;
    end
    s = inflight.pop_front();
    e = decode(prog[s].insn, st, prog[s].frm);
    p = plan[s];
    if (r.status == RspInterrupted) begin
      rsp_intr++;
      check(!e.illegal && !e.is_cfg && !e.is_csr, $sformatf("seq %0d interrupted", s));
      check(r.vstart == 10'(e.vstart_zero ? 0 : p.intr_vstart), $sformatf(
            "seq %0d interrupt vstart %0d", s, r.vstart));
      check(r.vs_dirty, "interrupted response marks VS dirty");
      st.vstart = r.vstart;
      parked = {s, inflight};
      inflight.delete();
      disp_ptr = 0;
      return;
    end
    if (e.illegal) begin
      rsp_exc++;
      check(
          r.status == RspException && r.cause == CauseIllegal && r.tval == 64'(prog[s].insn) &&
                r.vstart == 10'(st.vstart) && !r.vs_dirty,
          $sformatf(
          "seq %0d %s %h expected illegal, got status %0d cause %0d (sew %0d lmul %0d vill %0d vl %0d)",
          s,
          e.name,
          prog[s].insn,
          r.status,
          r.cause,
          st.vsew,
          st.vlmul,
          st.vill,
          st.vl
          ));
      to_send = {inflight, to_send};
      inflight.delete();
      disp_ptr = 0;
      return;
    end
    check(r.status != RspException || p.exc, $sformatf(
          "seq %0d %s %h unexpected exception cause %0d", s, e.name, prog[s].insn, r.cause));
    if (r.status == RspException && p.exc) begin
      rsp_exc++;
      check(
          r.cause == p.cause && r.vstart == 10'(p.exc_vstart) && r.fflags == p.fflags &&
                r.vxsat == p.vxsat && r.tval == 64'(s),
          $sformatf("seq %0d fault response fields", s));
      st.vstart = p.exc_vstart;
      st.vxsat |= p.vxsat;
      plan[s].exc = 0;
      plan[s].vxsat = 0;
      plan[s].fflags = 0;
      to_send = {s, inflight, to_send};
      inflight.delete();
      disp_ptr = 0;
      return;
    end
    rsp_committed++;
    commit_cycle[s] = cycle;
    disp_ptr--;
    compl_expect.push_back(s);
    check(r.status == RspCommitted, $sformatf("seq %0d status %0d", s, r.status));
    if (e.is_cfg) begin
      vset(prog[s].insn, prog[s].rs1, prog[s].rs2, int'(Cfg.Vlen), st);
      check(r.vs_dirty && r.vstart == '0, $sformatf("seq %0d vset vs_dirty and vstart", s));
      check(r.res_kind == ResVl && r.res == 64'(st.vl), $sformatf(
            "seq %0d vset vl %0d expected %0d", s, r.res, st.vl));
      return;
    end
    if (e.is_csr) begin
      logic [63:0] old;
      old = csr(prog[s].insn, prog[s].rs1, int'(Cfg.Vlen), st);
      check(r.vs_dirty == ((prog[s].insn[13:12] == 2'b01) || (prog[s].insn[19:15] != 0)), $sformatf(
            "seq %0d csr vs_dirty follows the write", s));
      check(r.res_kind == ResX && r.res == old, $sformatf(
            "seq %0d csr %h read %h expected %h", s, prog[s].insn[31:20], r.res, old));
      return;
    end

    // Vector instruction: the dispatched micro-op against the model
    if (!dispatched.exists(s)) begin
      check(0, $sformatf("seq %0d committed without dispatch", s));
    end else begin
      bv_uop_t u;
      u = disp_log[s];
      check(u.unit == e.unit && int'(u.op.raw) == e.op, $sformatf(
            "seq %0d %s %h unit %0d op %0d expected %0d %0d",
            s,
            e.name,
            prog[s].insn,
            u.unit,
            u.op.raw,
            e.unit,
            e.op
            ));
      check(u.vstart == 10'(st.vstart) && u.vxrm == st.vxrm && u.frm == prog[s].frm, $sformatf(
            "seq %0d %s uop vstart %0d vxrm %0d, expected %0d %0d",
            s,
            e.name,
            u.vstart,
            u.vxrm,
            st.vstart,
            st.vxrm
            ));
      begin
        bv_uop_t x;
        x = expect_uop(prog[s].insn, prog[s].rs1, prog[s].rs2, st, int'(Cfg.Vlen));
        check(u.vstart_zero == e.vstart_zero && u.long_op == (e.long_op || fp_red_long(
              e.name, 8 << st.vsew, x.rng_vs2.cnt)) && u.returns_scalar == e.returns_scalar,
              $sformatf("seq %0d %s uop class flags", s, e.name));
        check(u.rng_vd == x.rng_vd && u.rng_vs2 == x.rng_vs2 && u.rng_vs1 == x.rng_vs1, $sformatf(
              "seq %0d %s %h ranges vd %0d+%0d vs2 %0d+%0d vs1 %0d+%0d, expected %0d+%0d %0d+%0d %0d+%0d",
              s,
              e.name,
              prog[s].insn,
              u.rng_vd.lo,
              u.rng_vd.cnt,
              u.rng_vs2.lo,
              u.rng_vs2.cnt,
              u.rng_vs1.lo,
              u.rng_vs1.cnt,
              x.rng_vd.lo,
              x.rng_vd.cnt,
              x.rng_vs2.lo,
              x.rng_vs2.cnt,
              x.rng_vs1.lo,
              x.rng_vs1.cnt
              ));
        check(
            u.use_vs1 == x.use_vs1 && u.use_vs2 == x.use_vs2 && u.use_vd == x.use_vd &&
                  u.use_v0 == x.use_v0 && u.use_scalar == x.use_scalar && u.vm == x.vm,
            $sformatf(
            "seq %0d %s %h operand use %b%b%b%b%b expected %b%b%b%b%b",
            s,
            e.name,
            prog[s].insn,
            u.use_vs1,
            u.use_vs2,
            u.use_vd,
            u.use_v0,
            u.use_scalar,
            x.use_vs1,
            x.use_vs2,
            x.use_vd,
            x.use_v0,
            x.use_scalar
            ));
        check(
            u.vd == x.vd && u.vs1 == x.vs1 && u.vs2 == x.vs2 && u.scalar2 == x.scalar2 &&
                  (!x.use_scalar || u.scalar == x.scalar),
            $sformatf(
            "seq %0d %s %h registers and scalar %h expected %h",
            s,
            e.name,
            prog[s].insn,
            u.scalar,
            x.scalar
            ));
        if (u.unit == UnitLsu) begin
          check(u.mem == x.mem && u.vl == x.vl, $sformatf(
                "seq %0d %s %h memory fields %p vl %0d, expected %p %0d",
                s,
                e.name,
                prog[s].insn,
                u.mem,
                u.vl,
                x.mem,
                x.vl
                ));
        end else begin
          check(
              u.dst_wide == x.dst_wide && u.vs2_wide == x.vs2_wide && u.ext == x.ext &&
                    u.dst_mask == x.dst_mask && u.src_mask == x.src_mask,
              $sformatf("seq %0d %s %h width flags", s, e.name, prog[s].insn));
        end
      end
      if (u.unit != UnitLsu && u.op.raw != 7'(PrmMvNr)) begin
        check(u.vl == 10'(st.vl) && u.sew == st.vsew[1:0] && u.lmul == st.vlmul, $sformatf(
              "seq %0d %s uop vl %0d sew %0d, expected %0d %0d",
              s,
              e.name,
              u.vl,
              u.sew,
              st.vl,
              st.vsew
              ));
      end
    end
    if (e.returns_scalar) begin
      check(
          r.res == p.res && r.res_kind == ((e.op == PrmFmvFS && e.unit == UnitPerm) ? ResF : ResX),
          $sformatf("seq %0d scalar result", s));
    end
    check(r.vs_dirty, $sformatf("seq %0d vs_dirty", s));
    st.vstart = 0;
    st.vxsat |= p.vxsat;
    if (e.fof && p.trim) begin
      st.vl = p.trim_vl;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // issue_ready must stay low in reset
      check(!issue_ready, "issue_ready low in reset");
    end else begin
      if (issue_valid && issue_ready) begin
        check(to_send.size() != 0 && 16'(to_send[0]) == issue_req.st_cnt, "issue port data");
        inflight.push_back(to_send.pop_front());
      end
      if (disp_valid) begin
        if (disp_ptr >= inflight.size()) begin
          check(0, "dispatch with no instruction in flight");
        end else begin
          int s;
          s = inflight[disp_ptr];
          check(16'(s) == disp_uop.st_cnt, $sformatf(
                "dispatch order: seq %0d got %0d", s, disp_uop.st_cnt));
          disp_ptr++;
          disp_log[s]   = disp_uop;
          dispatched[s] = 1;
          disp_cycle[s] = cycle;
        end
      end
      if (commit_valid && commit_ready) begin
        take_response();
      end
      if (ld_err.valid) begin
        err_cycle = cycle;
      end
      if (flush_disp) begin
        check(kill[flush_disp_tag], "a tag dispatched in the cycle of a flush decision is killed");
        flush_disp_seen++;
      end
      flush_disp = disp_valid && (u_commit.do_fault || u_commit.abort_start);
      flush_disp_tag = int'(disp_uop.tag);
      if (ld_err_ans.valid) begin
        ans_count++;
        ans_tag = int'(ld_err_ans.tag);
        ans_precise = ld_err_ans.precise;
        check(err_cycle == cycle - 1, "load error answered in the cycle after its report");
      end
      if (compl_valid) begin
        if (compl_expect.size() == 0) begin
          check(0, "completion report with nothing committed");
        end else begin
          int s;
          expect_t e;
          s = compl_expect.pop_front();
          e = decode(prog[s].insn, st, prog[s].frm);
          if (e.is_cfg || e.is_csr) begin
            check(compl_rpt == '0, $sformatf("seq %0d completion report of a CSR", s));
          end else begin
            check(compl_rpt.fflags == plan[s].fflags && compl_rpt.vxsat == plan[s].vxsat, $sformatf(
                  "seq %0d completion report flags", s));
          end
        end
      end
      check(compl_pending == (compl_expect.size() != 0) || compl_valid || commit_valid,
            "compl_pending follows the committed, unreported instructions");
    end
  end

  // Behavioural units
  function automatic bit is_mem_safe(bv_uop_t u);
    return (u.unit == UnitLsu) && (u.mem.mop == MopUnit) && (u.mem.umop != UmopFof) &&
        ((u.mem.nf == 0) || (u.mem.umop == UmopWhole));
  endfunction

  // Loads keep their round-trip charge here, because the budget checks below count it
  assign lsu_land_valid = 1'b0;
  assign lsu_land_tag   = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < Window; t++) begin
        act[t] = 0;
      end
      done <= '0;
      lsu_safe_valid <= 1'b0;
      lsu_safe_tag <= '0;
      unit_ready <= '1;
    end else begin
      bv_done_t [NumUnits-1:0] d;
      bit safe_sent;
      d = '0;
      safe_sent = 0;
      for (int t = 0; t < Window; t++) begin
        if (kill[t]) act[t] = 0;
      end
      if (disp_valid && disp_uop.unit != UnitNone) begin
        int t;
        t = disp_uop.tag;
        act[t] = 1;
        act_unit[t] = disp_uop.unit;
        act_seq[t] = int'(disp_uop.st_cnt);
        act_vstart_zero[t] = disp_uop.vstart_zero;
        act_scalar[t] = disp_uop.returns_scalar;
        act_delay[t] = plan[act_seq[t]].delay;
        act_safe[t] = plan[act_seq[t]].safe_delay;
        act_safe_sent[t] = 0;
        act_mem_safe[t] = is_mem_safe(disp_uop);
        act_intr_wait[t] = 2;
      end
      for (int t = 0; t < Window; t++) begin
        if (act[t]) begin
          if (act_delay[t] > 0) act_delay[t]--;
          if (act_safe[t] > 0) act_safe[t]--;
        end
      end
      for (int k = 0; k < Window; k++) begin
        int t;
        int s;
        int u;
        t = (int'(head_tag) + k) % Window;
        if (!act[t]) continue;
        s = act_seq[t];
        u = act_unit[t];
        if (u == UnitLsu && act_mem_safe[t] && !act_safe_sent[t] && act_safe[t] == 0 &&
            !safe_sent && !plan[s].exc) begin
          safe_sent = 1;
          act_safe_sent[t] = 1;
          lsu_safe_valid <= 1'b1;
          lsu_safe_tag   <= 4'(t);
        end
        if (d[u].valid) continue;
        if (abort && abort_tag == 4'(t)) begin
          if (act_intr_wait[t] > 0) begin
            act_intr_wait[t]--;
          end else begin
            d[u].valid = 1;
            d[u].tag = 4'(t);
            d[u].intr = 1;
            d[u].vstart = act_vstart_zero[t] ? 0 : 10'(plan[s].intr_vstart);
            act[t] = 0;
          end
          continue;
        end
        if (act_delay[t] != 0 || (plan[s].hold && !release_hold) || hold_all) continue;
        if (plan[s].exc && !plan[s].err_plain) begin
          if (u_commit.cand_valid && u_commit.cand == 4'(t)) begin
            d[u].valid = 1;
            d[u].tag = 4'(t);
            d[u].exc = 1;
            d[u].cause = plan[s].cause;
            d[u].tval = 64'(s);
            d[u].vstart = 10'(plan[s].exc_vstart);
            d[u].fflags = plan[s].fflags;
            d[u].vxsat = plan[s].vxsat;
            act[t] = 0;
          end
          continue;
        end
        if (!wr_perm[t]) continue;
        d[u].valid = 1;
        d[u].tag = 4'(t);
        d[u].fflags = plan[s].fflags;
        d[u].vxsat = plan[s].vxsat;
        d[u].vl_trim = plan[s].trim;
        d[u].vstart = 10'(plan[s].trim_vl);
        d[u].res_valid = act_scalar[t];
        d[u].res = plan[s].res;
        done_cycle[s] = cycle;
        act[t] = 0;
      end
      if (!safe_sent) lsu_safe_valid <= 1'b0;
      done <= d;
      for (int u = 0; u < NumUnits; u++) begin
        unit_ready[u] <= !units_off && (random_ready ? ($urandom_range(0, 7) != 0) : 1'b1);
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      unit_idle[u] = 1'b1;
      for (int t = 0; t < Window; t++) begin
        if (act[t] && act_unit[t] == bv_unit_e'(u)) unit_idle[u] = 1'b0;
      end
    end
  end

  // Sequencing helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(int limit = 20000);
    int n;
    n = 0;
    while ((to_send.size() != 0 || inflight.size() != 0 || compl_pending) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "drain finished");
    wait_cycles(3);
    check(compl_expect.size() == 0 && !compl_pending, "every committed instruction reported");
  endtask

  task automatic do_abort(int hold_cycles = 3);
    int n;
    abort_req = 1'b1;
    n = 0;
    while (!quiesced && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(quiesced, "quiesced after abort");
    check(inflight.size() == 0 || parked.size() == 0, "one resend list");
    check(!issue_ready, "port closed while quiesced");
    check(unit_idle == '1 && !compl_pending, "units idle and no completion pending at quiesced");
    wait_cycles(hold_cycles);
    check(quiesced, "quiesced holds while abort_req is high");
    // Everything without a response is sent again
    to_send = {parked, inflight, to_send};
    parked.delete();
    inflight.delete();
    disp_ptr = 0;
    @(negedge clk);
    abort_req = 1'b0;
    @(posedge clk);
  endtask

  // Reset with a first instruction already waiting on the port
  task automatic reset_dut(logic [31:0] first, logic [63:0] rs1);
    @(negedge clk);
    rst_n = 1'b0;
    to_send.delete();
    inflight.delete();
    parked.delete();
    compl_expect.delete();
    disp_ptr = 0;
    st = '{vill: 1, default: 0};
    first_seq = add_insn(first, rs1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(issue_valid && !issue_ready, "issue refused in the first cycle after reset");
    @(posedge clk);
    check(issue_valid && issue_ready, "issue accepted in the second cycle after reset");
  endtask

  // Random instruction from the table with random fields
  function automatic logic [31:0] random_opv();
    insn_def_t d;
    logic [31:0] r;
    d = defs[$urandom_range(0, defs.size()-1)];
    r = {$urandom};
    // keep register numbers small and aligned half of the time
    if ($urandom_range(0, 1)) begin
      r[11:7]  = 5'($urandom_range(0, 7) * 4);
      r[19:15] = 5'($urandom_range(0, 7) * 4);
      r[24:20] = 5'($urandom_range(0, 7) * 4);
    end
    if ($urandom_range(0, 3) != 0) r[25] = 1'b1;
    return (r & ~d.mask) | d.match;
  endfunction

  function automatic logic [31:0] random_mem();
    int nf;
    int mop;
    int lumop;
    logic [2:0] w;
    logic [2:0] widths[4];
    int lumops[7];
    widths = '{3'b000, 3'b101, 3'b110, 3'b111};
    lumops = '{0, 0, 0, 8, 11, 16, $urandom_range(0, 31)};
    w = widths[$urandom_range(0, 3)];
    nf = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 7) : 0;
    mop = $urandom_range(0, 3);
    lumop = lumops[$urandom_range(0, 6)];
    return enc_mem(
        $urandom_range(
            0, 1
        ),
        nf,
        mop,
        $urandom_range(
            0, 3
        ) != 0,
        lumop,
        $urandom_range(
            1, 31
        ),
        w,
        $urandom_range(
            0, 7) * 4
    );
  endfunction

  function automatic logic [31:0] random_csr();
    logic [11:0] a;
    logic [11:0] addrs[10];
    addrs = '{
        12'h008,
        12'h009,
        12'h00a,
        12'h00f,
        12'hc20,
        12'hc21,
        12'hc22,
        12'h5c0,
        12'h001,
        12'h003
    };
    a = addrs[$urandom_range(0, 9)];
    return enc_csr(
        a,
        3'($urandom_range(
            1, 7
        )),
        (a == 12'h008) ? 0 : $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 31)
    );
  endfunction

  function automatic void random_vset();
    int sew_log;
    logic [2:0] lmul;
    sew_log = $urandom_range(3, 6);
    lmul = 3'($urandom_range(0, 7));
    if ($urandom_range(0, 9) == 0) begin
      void'(add_insn(enc_vsetvli(1, 2, 11'($urandom)), $urandom_range(0, 600)));
    end else begin
      void'(add_insn(
          enc_vsetvli(
              1, 2, vtypei(sew_log, lmul, $urandom_range(0, 1), $urandom_range(0, 1))
          ),
          $urandom_range(
              0, 600)
      ));
    end
  endfunction

  // Tests
  int first_seq;
  logic [31:0] vstart_zero_insns[4];
  int s_a;
  int s_b;
  int s_c;
  int err_precise_n = 0;
  int err_imprecise_n = 0;

  initial begin
    void'($urandom(Cfg.Vlen));
    abort_req = 1'b0;
    buserr = '0;
    ld_err = '0;
    commit_ready = 1'b1;
    st = '{vill: 1, default: 0};

    // An instruction waits on the port through reset and is taken in the second cycle
    reset_dut(enc_vsetvli(1, 2, vtypei(5, 3'b000)), 7);
    drain();

    // vsetvl family corners
    for (int sew_log = 3; sew_log <= 7; sew_log++) begin
      for (int lmul = 0; lmul < 8; lmul++) begin
        int vlmax;
        int avls[7];
        logic [10:0] vt;
        vt = {3'b000, 2'b00, 3'(sew_log - 3), 3'(lmul)};
        vlmax = (sew_log > 6 || lmul == 4) ? 0 :
            int'(real'(Cfg.Vlen >> sew_log) * lmul_of(3'(lmul)));
        avls = '{0, 1, 2, vlmax - 1, vlmax, vlmax + 1, 1000};
        foreach (avls[i]) begin
          void'(add_insn(enc_vsetvli(5, 6, vt), 64'(avls[i] < 0 ? 0 : avls[i])));
        end
        void'(add_insn(enc_vsetvli(5, 6, vt), 64'h8000_0000_0000_0003));
        void'(add_insn(enc_vsetvli(5, 0, vt)));
        void'(add_insn(enc_vsetvli(0, 0, vt)));
        void'(add_insn(enc_vsetivli(5, 17, vt[9:0])));
        void'(add_insn(enc_vsetvl(5, 6, 7), 64'(vlmax / 2), 64'(vt)));
        void'(add_insn(enc_csr(12'hc21, 3'b010, 0, 5)));
        void'(add_insn(enc_csr(12'hc20, 3'b010, 0, 5)));
      end
    end
    void'(add_insn(enc_vsetvli(5, 6, 11'h100 | 11'(vtypei(4, 0))), 20));
    void'(add_insn(enc_vsetivli(5, 3, 10'h200 | 10'(vtypei(4, 0)))));
    void'(add_insn(enc_vsetvl(5, 6, 7), 5, 64'h8000_0000_0000_0010));
    void'(add_insn(enc_vsetvl(5, 6, 7), 5, 64'h0000_0001_0000_0010));
    void'(add_insn(enc_csr(12'hc21, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'hc22, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'hc20, 3'b001, 0, 5)));
    void'(add_insn(enc_csr(12'hc21, 3'b110, 1, 5)));
    drain();

    // Decode of every class under random vtypes, one small block at a time
    for (int i = 0; i < 3000; i++) begin
      random_vset();
      for (int k = 0; k < 6; k++) begin
        int c;
        c = $urandom_range(0, 9);
        if (c < 6) begin
          int s;
          s = add_insn(
              random_opv(),
              {
                ($urandom_range(0, 1) == 0) ? 32'hffff_ffff : 32'($urandom), $urandom
              },
              {
                $urandom, $urandom
              },
              ($urandom_range(
                  0, 7
              ) == 0) ? 3'($urandom_range(
                  5, 7
              )) : 3'($urandom_range(
                  0, 4))
          );
        end else if (c < 8) begin
          void'(add_insn(random_mem(), {$urandom, $urandom}, {$urandom, $urandom}));
        end else if (c == 8) begin
          void'(add_insn(random_csr(), $urandom_range(0, 700)));
        end else begin
          void'(add_insn({$urandom} | 32'h57));
        end
      end
      if (i % 50 == 0) drain();
    end
    drain();
    $display("VLEN %0d: decode sweep done, %0d responses", Cfg.Vlen, rsp_count);

    // Every table entry once in a legal form, at the first SEW that allows it
    foreach (defs[i]) begin
      bit found;
      found = 0;
      for (int k = 0; k < 4 && !found; k++) begin
        int sew_log;
        logic [31:0] insn;
        state_t probe;
        expect_t e;
        sew_log = (k == 0) ? 5 : (k == 1) ? 6 : (k == 2) ? 4 : 3;
        insn = (defs[i].match & defs[i].mask) | ({6'd0, 1'b1, 5'd16, 5'd24, 3'd0, 5'd8, 7'd0} &
                                                   ~defs[i].mask);
        if ((defs[i].props & PNr) != 0) insn[19:15] = 5'd1;
        probe = st;
        probe.vill = 0;
        probe.vsew = 3'(sew_log - 3);
        probe.vlmul = 3'b000;
        probe.vstart = 0;
        e = decode(insn, probe, 3'd0);
        if (!e.illegal) begin
          found = 1;
          void'(add_insn(enc_vsetvli(1, 2, vtypei(sew_log, 3'b000)), 3));
          void'(add_insn(insn, 64'h5, 64'h7, 3'd0));
        end
      end
      check(found, $sformatf("legal form of %s", defs[i].name));
    end
    drain();

    // FP at SEW 8 and 16: without Zvfh only the int16 and binary32 conversions exist
    foreach (defs[i]) begin
      if ((defs[i].props & (PFp | PFpWide | PFpHalf)) != 0) begin
        for (int sew_log = 3; sew_log <= 4; sew_log++) begin
          logic [31:0] insn;
          state_t probe;
          expect_t e;
          bit legal;
          insn = (defs[i].match & defs[i].mask) | ({6'd0, 1'b1, 5'd16, 5'd24, 3'd0, 5'd8, 7'd0} &
                                                     ~defs[i].mask);
          probe = st;
          probe.vill = 0;
          probe.vsew = 3'(sew_log - 3);
          probe.vlmul = 3'b000;
          probe.vstart = 0;
          e = decode(insn, probe, 3'd0);
          legal = (sew_log == 4) && ((defs[i].props & PFpHalf) != 0);
          check(e.illegal == !legal, $sformatf(
                "%s at SEW %0d is %s", defs[i].name, 8 << (sew_log - 3), legal ? "legal" : "illegal"
                ));
          void'(add_insn(enc_vsetvli(1, 2, vtypei(sew_log, 3'b000)), 3));
          void'(add_insn(insn, 64'h5, 64'h7, 3'd0));
        end
      end
    end
    drain();

    // DR-1: a fault behind younger vsetvli and vxrm writes restores the committed state
    void'(add_insn(enc_vsetvli(1, 2, vtypei(5, 3'b010)), 64));
    void'(add_insn(enc_csr(12'h00a, 3'b101, 1, 0)));
    s_a = add_insn(enc_mem(0, 0, 2, 1, 3, 10, 3'b110, 8), 64'h1000, 64'h40);
    plan[s_a].exc = 1;
    plan[s_a].cause = CauseLoadPage;
    plan[s_a].exc_vstart = 3;
    plan[s_a].delay = 30;
    void'(add_insn(enc_vsetvli(1, 2, vtypei(3, 3'b000)), 5));
    void'(add_insn(enc_csr(12'h00a, 3'b101, 3, 0)));
    s_b = add_insn(enc_opv(6'o11, 1, 4, 8, 3'b010, 16));
    drain();
    check(
        disp_log[s_a].sew == 2'd2 && disp_log[s_a].lmul == 3'b010 &&
              disp_log[s_a].vstart == 10'd3 && disp_log[s_a].vxrm == 2'd1,
        "DR-1 resumed load decoded at e32 m4, vstart 3, vxrm 1");
    check(disp_log[s_b].sew == 2'd0 && disp_log[s_b].vxrm == 2'd3, "DR-1 younger replayed");

    // DR-2: a full queue behind a fault, behind an illegal instruction and behind an abort
    rsp_count = 0;
    s_a = add_insn(enc_mem(0, 0, 2, 1, 3, 10, 3'b110, 8), 64'h1000, 64'h40);
    plan[s_a].exc = 1;
    plan[s_a].cause = CauseLoadAccess;
    plan[s_a].exc_vstart = 0;
    plan[s_a].delay = 40;
    for (int k = 0; k < 12; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b111, 20) | 32'h8000_0000));
    for (int k = 0; k < 12; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    drain();
    check(rsp_count == 1 + 1 + 12 + 1 + 12, $sformatf(
          "DR-2 one response per instruction, flushed ones answered once (%0d)", rsp_count));

    // DR-3: the fault response carries the flags accrued below vstart
    s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h1000);
    plan[s_a].exc = 1;
    plan[s_a].cause = CauseLoadPage;
    plan[s_a].exc_vstart = 9;
    plan[s_a].fflags = 5'h15;
    plan[s_a].vxsat = 1;
    void'(add_insn(enc_csr(12'h009, 3'b010, 0, 5)));
    drain();

    // DR-4: vstart-zero instructions with nonzero vstart are illegal
    vstart_zero_insns = '{32'h0200_2057, 32'h4208_2057, 32'h5208_2057, 32'h5e00_2057};
    foreach (vstart_zero_insns[i]) begin
      void'(add_insn(enc_csr(12'h008, 3'b101, 5, 0)));
      s_a = add_insn(vstart_zero_insns[i] | (32'd8 << 20) | (32'd16 << 7));
    end
    void'(add_insn(enc_csr(12'h008, 3'b101, 0, 0)));
    drain();

    // DR-5: vxsat and vcsr accesses wait for older instructions
    s_a = add_insn(enc_opv(6'o41, 1, 8, 16, 3'b000, 8));
    plan[s_a].vxsat = 1;
    plan[s_a].delay = 60;
    s_b = add_insn(enc_csr(12'h009, 3'b101, 0, 0));
    s_c = add_insn(enc_csr(12'h009, 3'b010, 0, 5));
    drain();
    check(disp_cycle[s_b] > done_cycle[s_a], "DR-5 vxsat write dispatched after vsadd done");
    s_a = add_insn(enc_opv(6'o41, 1, 8, 16, 3'b000, 8));
    plan[s_a].vxsat = 1;
    plan[s_a].delay = 40;
    s_b = add_insn(enc_csr(12'h00f, 3'b010, 0, 5));
    void'(add_insn(enc_csr(12'h00f, 3'b101, 4, 0)));
    void'(add_insn(enc_csr(12'h009, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'h00a, 3'b010, 0, 5)));
    drain();
    check(disp_cycle[s_b] > done_cycle[s_a], "DR-5 vcsr read dispatched after vsadd done");

    // Review case 1: flush after a trimmed fault-only-first load, and vstart after traps
    void'(add_insn(enc_vsetvli(1, 2, vtypei(5, 3'b001)), 32));
    s_a = add_insn(enc_mem(0, 0, 0, 1, 16, 10, 3'b110, 8), 64'h2000);
    plan[s_a].trim = 1;
    plan[s_a].trim_vl = 5;
    plan[s_a].delay = 20;
    s_b = add_insn(enc_opv(6'o00, 1, 8, 8, 3'b000, 12));
    s_c = add_insn(enc_mem(0, 0, 0, 1, 0, 11, 3'b110, 16), 64'h3000);
    plan[s_c].exc = 1;
    plan[s_c].cause = CauseLoadPage;
    plan[s_c].exc_vstart = 7;
    void'(add_insn(enc_vsetvli(1, 2, vtypei(3, 3'b000)), 3));
    void'(add_insn(enc_csr(12'hc20, 3'b010, 0, 5)));
    drain();
    check(disp_log[s_b].vl == 10'd5, "vl after trimmed fault-only-first load");
    check(disp_log[s_c].vl == 10'd5 && disp_log[s_c].vstart == 10'd7,
          "resumed load sees trimmed vl and fault vstart");
    void'(add_insn(enc_csr(12'h008, 3'b101, 3, 0)));
    void'(add_insn(enc_csr(12'h008, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'h008, 3'b010, 0, 5)));
    void'(add_insn(enc_opv(6'o00, 1, 8, 8, 3'b000, 12)));
    void'(add_insn(enc_csr(12'h008, 3'b010, 0, 5)));
    drain();

    // Review case 4: vle32 and 15 dependent vfmacc.vf do not all commit
    void'(add_insn(enc_vsetvli(1, 2, vtypei(5, 3'b000)), 8));
    drain();
    rsp_committed = 0;
    s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h4000);
    plan[s_a].hold = 1;
    plan[s_a].safe_delay = 1;
    for (int k = 0; k < 15; k++) begin
      int s;
      s = add_insn(enc_opv(6'o54, 1, 8, 10, 3'b101, 16), 64'hffff_ffff_3f80_0000);
      plan[s].hold = 1;
    end
    wait_cycles(150);
    begin
      int expected;
      expected = 1 + (int'(Cfg.CommitBudget) - (int'(MemCharge) + EgsPerReg)) / (int'(FpuCharge) + EgsPerReg);
      check(rsp_committed == expected, $sformatf(
            "budget: %0d of 16 committed while the load is incomplete, expected %0d",
            rsp_committed,
            expected
            ));
    end
    release_hold = 1'b1;
    drain();
    release_hold = 1'b0;
    check(rsp_committed == 16, "budget: all commit after the load completes");

    // The budget is inclusive: a load and five vmul fill 64 exactly
    rsp_committed = 0;
    s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h4000);
    plan[s_a].hold = 1;
    plan[s_a].safe_delay = 1;
    for (int k = 0; k < 8; k++) begin
      int s;
      s = add_insn(enc_opv(6'o45, 1, 8, 12, 3'b010, 16));
      plan[s].hold = 1;
    end
    wait_cycles(150);
    check(
        rsp_committed == 1 + (int'(Cfg.CommitBudget) - (int'(MemCharge) + EgsPerReg)) /
              (int'(MduCharge) + EgsPerReg),
        $sformatf("budget filled exactly: %0d committed", rsp_committed));
    release_hold = 1'b1;
    drain();
    release_hold = 1'b0;

    // Unit-stride stores: 4 cycles per write burst plus one per beat, and the 36-cycle write round
    // trip once while any committed store is incomplete
    begin
      int beat_bytes;
      int elems;
      int expected;
      beat_bytes = int'(dlen(Cfg)) / 8;
      elems = beat_bytes / 4;
      void'(add_insn(enc_vsetvli(1, 2, vtypei(5, 3'b000)), elems));
      drain();

      // One aligned beat each, so (72 - 36) / 5 = 7 commit
      rsp_committed = 0;
      for (int k = 0; k < 12; k++) begin
        int s;
        s = add_insn(enc_mem(1, 0, 0, 1, 0, 10, 3'b110, 8), 64'h8000 + 64'(k * beat_bytes));
        plan[s].hold = 1;
        plan[s].safe_delay = 0;
      end
      wait_cycles(150);
      expected = (int'(Cfg.CommitBudget) - 36) / (4 + 1);
      check(rsp_committed == expected, $sformatf(
            "store run: %0d of 12 one-beat stores committed, expected %0d", rsp_committed, expected
            ));
      release_hold = 1'b1;
      drain();
      release_hold = 1'b0;
      check(rsp_committed == 12, "store run: all commit once the stores complete");

      // Half a beat before a page end: two bursts and two beats, (72 - 36) / 10 = 3 commit
      rsp_committed = 0;
      for (int k = 0; k < 6; k++) begin
        int s;
        s = add_insn(enc_mem(1, 0, 0, 1, 0, 10, 3'b110, 8),
                     64'h9000 + 64'(k * 4096) - 64'(beat_bytes / 2));
        plan[s].hold = 1;
        plan[s].safe_delay = 0;
      end
      wait_cycles(150);
      expected = (int'(Cfg.CommitBudget) - 36) / (2 * 4 + 2);
      check(rsp_committed == expected, $sformatf(
            "page-crossing stores: %0d of 6 committed, expected %0d", rsp_committed, expected));
      release_hold = 1'b1;
      drain();
      release_hold = 1'b0;

      // A load of one register (32 + its EGs) leaves no room for the round trip and a store
      // (34 + 36 + 5 = 75 by default, 74 in the reduced build)
      rsp_committed = 0;
      s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h4000);
      plan[s_a].hold = 1;
      plan[s_a].safe_delay = 0;
      for (int k = 0; k < 3; k++) begin
        int s;
        s = add_insn(enc_mem(1, 0, 0, 1, 0, 10, 3'b110, 16), 64'ha000 + 64'(k * beat_bytes));
        plan[s].hold = 1;
        plan[s].safe_delay = 0;
      end
      wait_cycles(150);
      check(rsp_committed == 1, $sformatf(
            "load and stores: %0d of 4 committed, expected only the load", rsp_committed));
      release_hold = 1'b1;
      drain();
      release_hold = 1'b0;

      void'(add_insn(enc_vsetvli(1, 2, vtypei(5, 3'b000)), 8));
      drain();
    end

    // A fault decided in the cycle a younger instruction is dispatched: the younger one is killed,
    // gets no response of its own, and gets its tag again when it is sent again
    for (int k = 1; k <= 10; k++) begin
      s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h1000);
      plan[s_a].exc = 1;
      plan[s_a].cause = CauseLoadPage;
      plan[s_a].exc_vstart = 1;
      plan[s_a].delay = k;
      for (int j = 0; j < 6; j++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
      drain();
    end
    check(flush_disp_seen >= 3, $sformatf(
          "DR-18: %0d dispatches in the cycle of a fault decision", flush_disp_seen));

    // Review case 5: abort with an uncommitted tag, younger work in the queue
    s_a = add_insn(enc_opv(6'o41, 1, 8, 16, 3'b010, 24));
    plan[s_a].delay = 200;
    plan[s_a].intr_vstart = 4;
    for (int k = 0; k < 10; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    wait_cycles(30);
    rsp_intr = 0;
    do_abort();
    check(rsp_intr == 1, "abort: the divide was interrupted");
    drain();

    // Abort with no uncommitted tag, and abort with work stuck behind a busy unit
    void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    drain();
    do_abort();
    hold_all = 1'b1;
    for (int k = 0; k < 6; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    wait_cycles(20);
    hold_all = 1'b0;
    do_abort();
    drain();

    // Abort with instructions still in the queue and the dispatch register: no response, resent
    units_off = 1'b1;
    rsp_count = 0;
    for (int k = 0; k < 6; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    wait_cycles(20);
    check(inflight.size() == 6 && rsp_count == 0, "six instructions held before the ALU");
    units_off = 1'b0;
    do_abort();
    check(rsp_count == 0, "abort: queued instructions get no response");
    drain();
    check(rsp_count == 6, "abort: queued instructions answered once after the resend");

    // Abort racing a fault of the oldest uncommitted tag: the fault is answered
    s_a = add_insn(enc_mem(0, 0, 2, 1, 3, 10, 3'b110, 8), 64'h1000, 64'h40);
    plan[s_a].exc = 1;
    plan[s_a].cause = CauseLoadPage;
    plan[s_a].exc_vstart = 2;
    plan[s_a].delay = 20;
    for (int k = 0; k < 4; k++) void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    rsp_exc  = 0;
    rsp_intr = 0;
    while (!(u_commit.cand_valid && u_commit.cand_fault)) @(negedge clk);
    abort_req = 1'b1;
    #1;
    check(u_commit.abort_start && u_commit.do_fault, "abort and fault meet in one cycle");
    do_abort();
    check(rsp_exc == 1 && rsp_intr == 0, "abort and fault in one cycle: exception response");
    drain();

    // Abort in the cycle an incomplete tag would commit: the commit waits, the tag is named
    s_a = add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20));
    plan[s_a].delay = 40;
    plan[s_a].intr_vstart = 2;
    while (!(u_commit.do_commit && !u_commit.done_q[u_commit.cand])) @(negedge clk);
    abort_req = 1'b1;
    #1;
    check(u_commit.abort_start && !u_commit.do_commit, "abort holds a same-cycle commit");
    rsp_intr = 0;
    do_abort();
    check(rsp_intr == 1, "abort against a commit: the tag is interrupted");
    drain();

    // Abort while a committed response is held by the core
    void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
    @(negedge clk);
    commit_ready = 1'b0;
    force commit_ready = 1'b0;
    wait_cycles(15);
    abort_req = 1'b1;
    wait_cycles(10);
    check(commit_valid && commit_rsp.status == RspCommitted && !quiesced,
          "abort: held committed response stays valid, no quiesce before it is taken");
    release commit_ready;
    do_abort();
    drain();

    // Bus error: latched syndrome, interrupt, read and clear through the CSR
    @(negedge clk);
    buserr = '{valid: 1, write: 1, resp: 2'b10, addr: 64'h0000_1234_5678_9ac0};
    @(negedge clk);
    buserr = '{valid: 1, write: 0, resp: 2'b11, addr: 64'h40};
    @(negedge clk);
    buserr = '0;
    check(bus_err_irq, "bus error interrupt raised");
    st.syndrome = {1'b1, 1'b1, 2'b10, 4'b0000, 56'h00_1234_5678_9ac0};
    void'(add_insn(enc_csr(12'h5c0, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'h5c0, 3'b011, 1, 5), 0));
    void'(add_insn(enc_csr(12'h5c0, 3'b010, 0, 5)));
    drain();
    check(!bus_err_irq, "bus error interrupt cleared by the CSR write");

    // A bus error in the cycle the clearing write commits is kept
    @(negedge clk);
    buserr = '{valid: 1, write: 0, resp: 2'b11, addr: 64'h80};
    @(negedge clk);
    buserr = '0;
    st.syndrome = {1'b1, 1'b0, 2'b11, 4'b0000, 56'h80};
    void'(add_insn(enc_csr(12'h5c0, 3'b001, 1, 5), 0));
    while (!(u_commit.do_commit && u_commit.cand_info.clr_buserr)) @(negedge clk);
    buserr = '{valid: 1, write: 1, resp: 2'b10, addr: 64'h1c0};
    @(negedge clk);
    buserr = '0;
    drain();
    check(bus_err_irq, "bus error in the clearing cycle is latched");
    st.syndrome = {1'b1, 1'b1, 2'b10, 4'b0000, 56'h1c0};
    void'(add_insn(enc_csr(12'h5c0, 3'b010, 0, 5)));
    void'(add_insn(enc_csr(12'h5c0, 3'b111, 1, 5)));
    drain();
    check(!bus_err_irq, "bus error cleared again");

    // Read error of a load swept against its commit. The answer is precise while the committed
    // response has not been sent, and the load then traps at the reported element, whether the LSU
    // reports the fault itself or completes without one. Otherwise the error is imprecise.
    for (int k = 0; k < 12; k++) begin
      int t;
      int answers;
      bit precise;
      s_a = add_insn(enc_mem(0, 0, 0, 1, 0, 10, 3'b110, 8), 64'h1000);
      plan[s_a].hold = 1;
      plan[s_a].delay = 1;
      plan[s_a].safe_delay = 3;
      void'(add_insn(enc_opv(6'o00, 1, 20, 4, 3'b000, 20)));
      while (!dispatched.exists(s_a)) @(negedge clk);
      t = int'(disp_log[s_a].tag);
      repeat (k / 2) @(negedge clk);
      answers = ans_count;
      ld_err = '{
          valid: 1'b1,
          tag: UopTagW'(t),
          elem: 10'd3,
          tval: 64'(s_a),
          resp: 2'b10,
          addr: 64'h2000 + 64'(k * 32)
      };
      @(negedge clk);
      ld_err = '0;
      @(negedge clk);
      precise = !(commit_cycle.exists(s_a) && commit_cycle[s_a] <= err_cycle);
      check(ans_count == answers + 1 && ans_tag == t && ans_precise == precise, $sformatf(
            "load error %0d cycles after dispatch: one answer, precise %0d", k / 2, precise));
      err_precise_n += int'(precise);
      err_imprecise_n += int'(!precise);
      if (precise) begin
        plan[s_a].exc = 1;
        plan[s_a].cause = CauseLoadAccess;
        plan[s_a].exc_vstart = 3;
        plan[s_a].err_plain = k[0];
        rsp_exc = 0;
      end
      plan[s_a].hold = 0;
      drain();
      if (precise) begin
        check(rsp_exc == 1 && !bus_err_irq, "precise load error: one access fault, no syndrome");
      end else begin
        check(bus_err_irq, "imprecise load error raises the bus-error interrupt");
        st.syndrome = {1'b1, 1'b0, 2'b10, 4'b0000, 56'h2000 + 56'(k * 32)};
        void'(add_insn(enc_csr(12'h5c0, 3'b011, 1, 5), 0));
        drain();
        check(!bus_err_irq, "imprecise load error cleared");
      end
    end
    check(err_precise_n >= 4 && err_imprecise_n >= 4, $sformatf(
          "load error sweep: %0d precise and %0d imprecise cases", err_precise_n, err_imprecise_n));

    // Random traffic with faults, aborts, backpressure and a reset in the middle
    random_ready = 1'b1;
    for (int i = 0; i < 600; i++) begin
      if (i % 20 == 0) begin
        void'(add_insn(
            enc_vsetvli(
                1, 2, vtypei($urandom_range(3, 5), 3'($urandom_range(0, 2)))
            ),
            $urandom_range(
                1, 200)
        ));
      end
      if ($urandom_range(0, 3) == 0) begin
        s_a = add_insn(enc_mem($urandom_range(0, 1), 0, 0, 1, 0, 10, 3'b110, 8), 64'h1000);
        if ($urandom_range(0, 4) == 0) begin
          plan[s_a].exc = 1;
          plan[s_a].cause = CauseLoadPage;
          plan[s_a].exc_vstart = $urandom_range(0, 3);
        end
      end else begin
        s_a = add_insn(random_opv(), {$urandom, $urandom}, {$urandom, $urandom},
                       3'($urandom_range(0, 4)));
      end
      plan[s_a].delay = $urandom_range(1, 25);
      plan[s_a].intr_vstart = $urandom_range(0, 3);
      plan[s_a].vxsat = ($urandom_range(0, 7) == 0);
      plan[s_a].fflags = ($urandom_range(0, 3) == 0) ? 5'($urandom) : '0;
      if ($urandom_range(0, 9) == 0) void'(add_insn(enc_csr(12'h009, 3'b010, 0, 5)));
      if (i % 37 == 36) begin
        wait_cycles($urandom_range(0, 30));
        do_abort($urandom_range(0, 4));
      end
      if (i % 100 == 99) drain();
      if (i == 300) begin
        wait_cycles(7);
        reset_dut(enc_vsetvli(1, 2, vtypei(5, 3'b001)), 16);
      end
    end
    drain();
    random_ready = 1'b0;

    $display("VLEN %0d: %0d responses: %0d committed, %0d exceptions, %0d interrupted", Cfg.Vlen,
             rsp_count, rsp_committed, rsp_exc, rsp_intr);
    finished = 1'b1;
  end

endmodule
