// Unit testbench of bv_mask against an element-level model of the mask instructions
// The reference model computes in 32-bit integers and takes whole uops and reports
// verilator lint_off WIDTHEXPAND
// verilator lint_off UNUSEDSIGNAL
// The monitor and the assertions both sample the reset
// verilator lint_off SYNCASYNCNET
module tb_mask;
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

  bv_mask #(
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

  // Reference behaviour of one mask instruction; returns the scalar result
  function automatic logic [63:0] model(ref vrf_t m, input bv_uop_t u);
    logic [63:0] res;
    logic found;
    logic act;
    logic bit_v;
    int unsigned count;
    logic [Vlen-1:0] vs1;
    logic [Vlen-1:0] vs2;
    logic [Vlen-1:0] v0m;
    vs1   = m[u.vs1];
    vs2   = m[u.vs2];
    v0m   = m[0];
    res   = '0;
    found = 1'b0;
    count = 0;
    case (u.op.mask)
      MskCpop, MskFirst: begin
        res = (u.op.mask == MskFirst) ? '1 : '0;
        for (int unsigned i = 0; i < u.vl; i++) begin
          if ((u.vm || v0m[i]) && vs2[i]) begin
            if (u.op.mask == MskCpop) begin
              res++;
            end else if (!found) begin
              found = 1'b1;
              res   = 64'(i);
            end
          end
        end
      end
      MskSbf, MskSif, MskSof: begin
        for (int unsigned i = 0; i < u.vl; i++) begin
          act = u.vm || v0m[i];
          if (act) begin
            case (u.op.mask)
              MskSbf:  bit_v = !found && !vs2[i];
              MskSif:  bit_v = !found;
              default: bit_v = !found && vs2[i];
            endcase
            m[u.vd][i] = bit_v;
            if (vs2[i]) begin
              found = 1'b1;
            end
          end
        end
      end
      MskIota: begin
        for (int unsigned i = 0; i < u.vl; i++) begin
          if (u.vm || v0m[i]) begin
            set_elem(m, u.vd, i, u.sew, 64'(count));
            if (vs2[i]) begin
              count++;
            end
          end
        end
      end
      MskId: begin
        for (int unsigned i = u.vstart; i < u.vl; i++) begin
          if (u.vm || v0m[i]) begin
            set_elem(m, u.vd, i, u.sew, 64'(i));
          end
        end
      end
      default: begin
        for (int unsigned i = u.vstart; i < u.vl; i++) begin
          case (u.op.mask)
            MskAnd:  bit_v = vs2[i] & vs1[i];
            MskNand: bit_v = ~(vs2[i] & vs1[i]);
            MskAndn: bit_v = vs2[i] & ~vs1[i];
            MskXor:  bit_v = vs2[i] ^ vs1[i];
            MskOr:   bit_v = vs2[i] | vs1[i];
            MskNor:  bit_v = ~(vs2[i] | vs1[i]);
            MskOrn:  bit_v = vs2[i] | ~vs1[i];
            default: bit_v = ~(vs2[i] ^ vs1[i]);
          endcase
          m[u.vd][i] = bit_v;
        end
      end
    endcase
    return res;
  endfunction

  function automatic logic overlaps(int unsigned a, int unsigned a_regs, int unsigned b,
                                    int unsigned b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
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
    int unsigned roll;
    logic [2:0] lmuls[7] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd5, 3'd6, 3'd7};
    u = '0;
    u.unit = UnitMask;
    u.op.mask = bv_mask_op_e'($urandom_range(14));
    if (force_op >= 0) begin
      u.op.mask = bv_mask_op_e'(force_op);
    end
    do begin
      u.sew  = 2'($urandom_range(3));
      u.lmul = lmuls[$urandom_range(6)];
    end while (u.lmul[2] && ((32'(4 - u.lmul[1:0]) + 32'(u.sew)) > 3));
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
    u.vm = 1'b1;
    if (!(u.op.mask inside {MskAnd, MskNand, MskAndn, MskXor, MskOr, MskNor, MskOrn, MskXnor})) begin
      u.vm = ($urandom_range(1) == 1);
    end
    if (force_vm >= 0) begin
      u.vm = 1'(force_vm);
    end
    u.vstart_zero = u.op.mask inside {MskCpop, MskFirst, MskSbf, MskSif, MskSof, MskIota};
    if (!u.vstart_zero && (u.vl != 0) && ($urandom_range(2) == 0)) begin
      u.vstart = 10'($urandom_range(32'(u.vl) - 1));
    end
    u.returns_scalar = u.op.mask inside {MskCpop, MskFirst};
    emul = (u.op.mask inside {MskIota, MskId} && !u.lmul[2]) ? (1 << u.lmul[1:0]) : 1;
    do begin
      u.vd  = 5'($urandom_range(31 / emul) * emul);
      u.vs1 = 5'($urandom_range(31));
      u.vs2 = 5'($urandom_range(31));
    end while ((u.op.mask inside {MskSbf, MskSif, MskSof, MskIota} && overlaps(
        u.vd, emul, u.vs2, 1
    )) || (!u.vm && u.op.mask inside {MskSbf, MskSif, MskSof, MskIota, MskId} && overlaps(
        u.vd, emul, 0, 1
    )));
    u.use_vs1 = u.op.mask inside {MskAnd, MskNand, MskAndn, MskXor, MskOr, MskNor, MskOrn, MskXnor};
    u.use_vs2 = (u.op.mask != MskId);
    u.use_v0 = !u.vm;
    u.dst_mask = !(u.op.mask inside {MskIota, MskId, MskCpop, MskFirst});
    u.src_mask = 1'b1;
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
    emul = (u.op.mask inside {MskIota, MskId} && !u.lmul[2]) ? (1 << u.lmul[1:0]) : 1;
    rd   = '0;
    wr   = '0;
    if (u.op.mask inside {MskAnd, MskNand, MskAndn, MskXor, MskOr, MskNor, MskOrn, MskXnor}) begin
      rd |= group_egs(u.vs1, 1) | group_egs(u.vd, 1);
    end
    if (u.op.mask inside {MskSbf, MskSif, MskSof}) begin
      rd |= group_egs(u.vd, 1);
    end
    if (u.op.mask != MskId) begin
      rd |= group_egs(u.vs2, 1);
    end
    if (!u.vm) begin
      rd |= group_egs(0, 1);
    end
    if (!(u.op.mask inside {MskCpop, MskFirst})) begin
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
        "tag %0d op %s sew %0d lmul %0d vl %0d vstart %0d vm %0d vd %0d vs1 %0d vs2 %0d",
        u.tag,
        u.op.mask.name(),
        8 << u.sew,
        u.lmul,
        u.vl,
        u.vstart,
        u.vm,
        u.vd,
        u.vs1,
        u.vs2
    );
  endfunction

  // Coverage of op, SEW, LMUL and mask among the checked instructions
  int unsigned hits[string];

  function automatic string combo(int unsigned op, logic [1:0] sew, logic [2:0] lmul, logic vm);
    return $sformatf("%0d/%0d/%0d/%0d", op, sew, lmul, vm);
  endfunction

  // Legal combinations, as random_uop draws them
  function automatic logic combo_legal(int op, int sew, int lmul, int vm);
    if ((op > 32'(MskId)) || (lmul == 4)) return 1'b0;
    if ((lmul >= 5) && ((8 - lmul + sew) > 3)) return 1'b0;
    if ((op <= 32'(MskXnor)) && (vm == 0)) return 1'b0;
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
              $display("not covered: %s sew %0d lmul %0d vm %0d", bv_mask_op_e'(op), 8 << sew,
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

  task automatic check_report(bv_uop_t u, bv_done_t d, logic [63:0] expect_res, output logic ok);
    ok = 1'b1;
    hits[combo(32'(u.op.mask), u.sew, u.lmul, u.vm)] = 1;
    if ((d.tag != u.tag) || d.exc || d.intr) begin
      $display("ERROR: report tag %0d exc %0d intr %0d for %s", d.tag, d.exc, d.intr, describe(u));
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
    logic           ok;
    logic           all_ok;
    m = random_vrf();
    load_vrf(m);
    for (int unsigned n = 0; n < count; n++) begin
      bv_uop_t u;
      u = random_uop();
      u.tag = next_tag;
      next_tag++;
      batch.push_back(u);
      results.push_back(model(m, u));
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
        check_report(batch[n], reports[found[0]], results[n], ok);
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

  // Abort at a random cycle, then resume from the reported vstart
  task automatic run_abort();
    vrf_t            m;
    bv_uop_t         u;
    logic     [63:0] expect_res;
    logic            ok;
    logic            all_ok;
    bv_done_t        d;
    m = random_vrf();
    load_vrf(m);
    u = random_uop();
    u.tag = next_tag;
    next_tag++;
    expect_res = model(m, u);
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
      if (u.vstart_zero ? (d.vstart != 0) : ((d.vstart < u.vstart) || (d.vstart >= u.vl))) begin
        $display("ERROR: interrupted at vstart %0d for %s", d.vstart, describe(u));
        all_ok = 1'b0;
      end
      u.vstart = d.vstart;
      u.tag    = next_tag;
      next_tag++;
      dispatch(u);
      wait_reports(1);
      d = reports.pop_front();
    end
    check_report(u, d, expect_res, ok);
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
    logic        [NumEgs-1:0] dests;
    logic        [NumEgs-1:0] sources;
    logic                     ok;
    logic                     all_ok;
    int unsigned              count;
    count = $urandom_range(3, 1);
    m = random_vrf();
    load_vrf(m);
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
        // the old destination of mask logic is merged, so it is no source here
        if (u.op.mask inside {MskAnd, MskNand, MskAndn, MskXor, MskOr, MskNor, MskOrn, MskXnor})
          rd = group_egs(u.vs1, 1) | group_egs(u.vs2, 1);
        dests |= wr;
        sources |= rd;
        batch.push_back(u);
      end
    end while ((dests & sources) != '0);
    foreach (batch[n]) begin
      batch[n].tag = next_tag;
      next_tag++;
      results.push_back(model(m, batch[n]));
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
        check_report(batch[n], reports[found[0]], results[n], ok);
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
    bv_uop_t              pair       [$];
    logic    [      63:0] expect_res;
    logic    [NumEgs-1:0] young_rd;
    logic    [NumEgs-1:0] young_wr;
    logic                 ok;
    logic                 all_ok;
    int                   found      [$];
    m = random_vrf();
    older = random_uop();
    older.tag = next_tag;
    next_tag++;
    younger = random_uop();
    younger.tag = next_tag;
    next_tag++;
    load_vrf(m);
    expect_res = model(m, older);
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
      check_report(older, reports[found[0]], expect_res, ok);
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

  // Kill of a one-EG instruction whose write port is granted: in the request cycle (offset 0),
  // in the announce cycle (1) or in the data cycle (2). The register file must be left as it was.
  // A granted request is announced all the same, and one killed in its own cycle is not granted.
  task automatic run_kill_write(int unsigned offset);
    vrf_t        m;
    bv_uop_t     u;
    logic        ok;
    logic        announced;
    int unsigned waited;
    gnt_percent = 100;
    ok_percent = 100;
    m = random_vrf();
    load_vrf(m);
    u = '0;
    u.unit = UnitMask;
    u.op.mask = MskXor;
    u.sew = 2'd0;
    u.lmul = 3'd0;
    u.vm = 1'b1;
    u.vl = 10'(vlmax_of(u.sew, u.lmul));
    u.vd = 5'($urandom_range(31));
    u.vs1 = 5'($urandom_range(31));
    u.vs2 = 5'($urandom_range(31));
    u.tag = next_tag;
    next_tag++;
    reports.delete();
    first_write[u.tag] = 0;
    dispatch(u);
    waited = 0;
    while (!(wr_req.valid && wr_req_gnt)) begin
      @(negedge clk);
      waited++;
      if (waited > WatchdogCycles) begin
        $display("ERROR: no write request for %s", describe(u));
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
    end
    repeat (offset) @(negedge clk);
    kill[u.tag] = 1'b1;
    @(negedge clk);
    kill = '0;
    repeat (20) @(negedge clk);
    announced = (first_write[u.tag] != 0);
    check_regs(m, {"kill of a granted write of ", describe(u)}, ok);
    if (!ok || !idle || (reports.size() != 0) || (announced != (offset != 0))) begin
      $display("ERROR: kill %0d cycles after the write request of %s: idle %0d, %0d reports, %s",
               offset, describe(u), idle, reports.size(), announced ? "announced" : "no announce");
      failed++;
    end else begin
      passed++;
    end
  endtask

  // Abort of a 16-EG vid.v in the cycle its first write port is granted (offset 0) or in the
  // announce cycle (1). The granted write must happen, so the report gives a vstart at an EG
  // boundary past the first EG, every EG below it holds its result and every EG from it on its
  // old value. The resumed instruction must then finish the register group.
  task automatic run_abort_write(int unsigned offset);
    vrf_t               old_regs;
    vrf_t               m;
    vrf_t               part;
    bv_uop_t            u;
    bv_done_t           d;
    logic               ok;
    logic               all_ok;
    logic        [63:0] expect_res;
    int unsigned        waited;
    int unsigned        per_eg;
    gnt_percent = 100;
    ok_percent = 100;
    old_regs = random_vrf();
    m = old_regs;
    load_vrf(m);
    u = '0;
    u.unit = UnitMask;
    u.op.mask = MskId;
    u.sew = 2'd3;
    u.lmul = 3'd3;
    u.vm = 1'b1;
    u.vl = 10'(vlmax_of(u.sew, u.lmul));
    u.vd = 5'(8 * $urandom_range(3));
    u.tag = next_tag;
    next_tag++;
    expect_res = model(m, u);
    per_eg = Dlen / 64;
    reports.delete();
    dispatch(u);
    waited = 0;
    while (!(wr_req.valid && wr_req_gnt && (wr_req.tag == u.tag))) begin
      @(negedge clk);
      waited++;
      if (waited > WatchdogCycles) begin
        $display("ERROR: no write request for %s", describe(u));
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
    end
    repeat (offset) @(negedge clk);
    abort_tag = u.tag;
    abort     = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    wait_reports(1);
    d = reports.pop_front();
    all_ok = 1'b1;
    if (!d.intr || (d.vstart < per_eg) || ((d.vstart % per_eg) != 0) || (d.vstart >= u.vl)) begin
      $display("ERROR: abort %0d cycles after the first write request of %s: intr %0d vstart %0d",
               offset, describe(u), d.intr, d.vstart);
      all_ok = 1'b0;
    end else begin
      part = old_regs;
      for (int unsigned e = 0; e < 32'(d.vstart) / per_eg; e++) begin
        part[u.vd+e/Epr][(e%Epr)*Dlen+:Dlen] = m[u.vd+e/Epr][(e%Epr)*Dlen+:Dlen];
      end
      check_regs(part, {"abort at the first write of ", describe(u)}, ok);
      all_ok &= ok;
      u.vstart = d.vstart;
      u.tag    = next_tag;
      next_tag++;
      dispatch(u);
      wait_reports(1);
      d = reports.pop_front();
      check_report(u, d, expect_res, ok);
      all_ok &= ok;
      check_regs(m, {"resume after an abort at the first write of ", describe(u)}, ok);
      all_ok &= ok;
    end
    if (all_ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Back-to-back independent mask-logic instructions, with the write port held off for hold
  // cycles from the first announce
  task automatic run_stream(int unsigned count, int unsigned hold, output int unsigned spent);
    vrf_t        m;
    bv_uop_t     batch [$];
    logic        ok;
    int unsigned start;
    gnt_percent = 100;
    ok_percent = 100;
    m = random_vrf();
    load_vrf(m);
    for (int unsigned n = 0; n < count; n++) begin
      bv_uop_t u;
      u = '0;
      u.unit = UnitMask;
      u.op.mask = MskXor;
      u.sew = 2'd0;
      u.lmul = 3'd3;
      u.vm = 1'b1;
      u.vl = 10'(Vlen);
      u.vd = 5'(n);
      u.vs1 = 5'(16 + n);
      u.vs2 = 5'(24 + n);
      u.tag = next_tag;
      next_tag++;
      void'(model(m, u));
      batch.push_back(u);
    end
    reports.delete();
    start = cycle;
    fork
      dispatch_all(batch);
      if (hold != 0) begin
        while (!wr_ann.valid) @(negedge clk);
        wr_hold = 1'b1;
        repeat (hold) @(negedge clk);
        wr_hold = 1'b0;
      end
    join
    wait_reports(count);
    spent = cycle - start;
    check_regs(m, "mask-logic stream", ok);
    $display("stream: %0d cycles for %0d mask-logic instructions of %0d EGs, write port held %0d",
             spent, count, Epr, hold);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Throughput: a long instruction with no stalls must move one EG per cycle
  task automatic run_rate(bv_uop_t u, int unsigned egs);
    vrf_t               m;
    logic        [63:0] expect_res;
    logic               ok;
    int unsigned        start;
    int unsigned        spent;
    gnt_percent = 100;
    ok_percent = 100;
    m = random_vrf();
    load_vrf(m);
    u.tag = next_tag;
    next_tag++;
    expect_res = model(m, u);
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
    check_report(u, reports[0], expect_res, ok);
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
      int unsigned stream_free;
      int unsigned stream_held;
      u = '0;
      u.unit = UnitMask;
      u.op.mask = MskId;
      u.sew = 2'd3;
      u.lmul = 3'd3;
      u.vm = 1'b1;
      u.vl = 10'(vlmax_of(u.sew, u.lmul));
      u.vd = 5'd8;
      run_rate(u, 8 * Vlen / Dlen);
      u.op.mask = MskIota;
      u.vs2 = 5'd1;
      u.vstart_zero = 1'b1;
      u.vm = 1'b0;
      run_rate(u, 8 * Vlen / Dlen);
      u.op.mask = MskAnd;
      u.sew = 2'd0;
      u.lmul = 3'd0;
      u.vl = 10'(vlmax_of(u.sew, u.lmul));
      u.vm = 1'b1;
      u.vstart_zero = 1'b0;
      u.vd = 5'd4;
      u.vs1 = 5'd5;
      u.vs2 = 5'd6;
      run_rate(u, 1);
      // A write stall must cost the stream no more than its own length, so the write queue
      // drains one EG per cycle after it
      for (int unsigned offset = 0; offset < 3; offset++) begin
        run_kill_write(offset);
      end
      run_abort_write(0);
      run_abort_write(1);
      run_stream(8, 0, stream_free);
      run_stream(8, 4, stream_held);
      if (stream_held > stream_free + 4) begin
        $display("ERROR: stream took %0d cycles after a 4-cycle write stall, %0d without",
                 stream_held, stream_free);
        failed++;
      end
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
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mask failed");
    end
    running = 1'b0;
  end

endmodule
