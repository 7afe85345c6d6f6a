// Top-level tests: each builds a program and the model settings, runs it and reports

localparam longint unsigned DataBase = 64'h1000_0000;
localparam longint unsigned ResBase = 64'h2000_0000;
localparam longint unsigned IdxBase = 64'h3000_0000;

// Leaving reset: every valid and ready output is low up to this rising edge of clk_i after
// rst_ni rises, issue_ready_o is high in the cycle after it, and an instruction offered then
// is taken on the next edge
localparam int ReleaseEdges = 3;
localparam int ReleaseWatchEdges = 8;

class bv_tb_test;
  string           name;
  virtual bv_tb_if vif;
  bv_tb_env        env;
  bv_prog          p;
  int unsigned     vlen;
  int unsigned     vlenb;
  int              res_slot;
  string           measured       [$];

  // Releases of rst_ni watched up to the first issue handshake. The core first offers in the
  // cycle before rising edge offer_edge of the next release (1 is the release cycle itself).
  bit              watch_releases;
  int              offer_edge          = 2;
  int              releases;
  int              releases_done;

  function new(string test_name, virtual bv_tb_if tif, int unsigned vlen_bits, int unsigned dbytes);
    name = test_name;
    vif = tif;
    vlen = vlen_bits;
    vlenb = vlen / 8;
    env = new(tif, vlen, dbytes);
    env.test_name = test_name;
    p = new();
  endfunction

  virtual function void build();
  endfunction

  virtual function void check_end();
  endfunction

  virtual task body();
    env.load(p);
    env.run();
  endtask

  task run();
    longint limit;
    $display("test %s: building", name);
    build();
    // a lower cycle limit makes the watchdog fire in mid-run, to check its dump
    if ($value$plusargs("MAX_CYCLES=%d", limit)) env.max_cycles = limit;
    reset_dut(8);
    body();
    if (watch_releases)
      env.log.check(releases_done == releases, $sformatf(
                    "%s: %0d releases of rst_ni, %0d of them watched to the first issue handshake",
                    name,
                    releases,
                    releases_done
                    ));
    env.end_checks();
    check_end();
  endtask

  // Reset of the unit together with the core, TLB and AXI models
  task reset_dut(int cycles);
    // Reset falls together with the withdrawn request, so no offer is dropped before it
    vif.rst_n = 0;
    env.idle_drive();
    // The outputs must fall before the next edge. The power-on reset is left out, because
    // tb_top lowers rst_ni itself just after time 0.
    if (env.cycle != 0) begin
      #1;
      env.check_reset_outputs();
    end
    for (int c = 0; c < cycles; c++) begin
      @(negedge vif.clk);
      env.cycle++;
      env.check_reset_outputs();
    end
    env.tlb.reset();
    env.axi.reset();
    env.core_reset();
    env.ref_model.reset();
    env.shadow.reset();
    @(negedge vif.clk);
    release_reset();
  endtask

  // Rise of rst_ni at a falling edge of clk_i
  task release_reset();
    int index;
    int offer;
    if (offer_edge == 1) env.offer_now();
    env.issue_from = env.cycle + offer_edge - 1;
    vif.rst_n = 1;
    if (!watch_releases) return;
    index = ++releases;
    offer = offer_edge;
    fork
      watch_release(index, offer);
    join_none
  endtask

  // The cycles after a release, sampled after the stimulus of each falling edge and after each
  // rising edge up to the first issue handshake
  task watch_release(int index, int offer);
    int offered = 0;
    int ready = 0;
    int taken = 0;
    bit again = 0;
    string what = $sformatf("%s: release %0d of rst_ni (cycle %0d)", name, index, env.cycle);
    for (int e = 1; e <= ReleaseWatchEdges && taken == 0 && !again; e++) begin
      // first half of the cycle before rising edge e
      if (e > 1) begin
        @(posedge vif.clk);
        #1;
        again = !vif.rst_n;
        if (e <= ReleaseEdges && !again)
          env.log.check(env.outputs_low(), $sformatf(
                        "%s: expected every valid and ready output low up to rising edge %0d, seen after edge %0d: %s",
                        what,
                        ReleaseEdges,
                        e - 1,
                        env.outputs_text()
                        ));
        @(negedge vif.clk);
      end

      // second half, with the core's stimulus
      #2;
      again = again || !vif.rst_n;
      if (again) break;
      if (e <= ReleaseEdges)
        env.log.check(env.outputs_low(), $sformatf(
                      "%s: expected every valid and ready output low up to rising edge %0d, seen before edge %0d: %s",
                      what,
                      ReleaseEdges,
                      e,
                      env.outputs_text()
                      ));
      if (vif.issue_valid && offered == 0) offered = e;
      if (vif.issue_ready && ready == 0) ready = e;
      if (vif.issue_valid && vif.issue_ready) taken = e;
    end

    env.log.check(!again, $sformatf("%s: rst_ni fell again before the first issue handshake", what
                  ));
    env.log.check(offered == offer, $sformatf(
                  "%s: stimulus must offer the first instruction from the cycle before rising edge %0d, seen from the cycle before edge %0d (0: none by edge %0d)",
                  what,
                  offer,
                  offered,
                  ReleaseWatchEdges
                  ));
    env.log.check(ready == ReleaseEdges + 1, $sformatf(
                  "%s: expected issue_ready_o first high in the cycle before rising edge %0d, seen before edge %0d (0: not by edge %0d)",
                  what,
                  ReleaseEdges + 1,
                  ready,
                  ReleaseWatchEdges
                  ));
    env.log.check(taken == ReleaseEdges + 1, $sformatf(
                  "%s: stimulus issue_valid_i high from the cycle before rising edge %0d, expected the issue handshake on edge %0d, seen on edge %0d (0: none by edge %0d)",
                  what,
                  offer,
                  ReleaseEdges + 1,
                  taken,
                  ReleaseWatchEdges
                  ));
    measured.push_back($sformatf(
                       "release %0d of rst_ni: first offer before rising edge %0d, issue_ready_o first high before edge %0d, issue handshake on edge %0d",
                       index,
                       offered,
                       ready,
                       taken
                       ));
    releases_done++;
  endtask

  // Reset of the unit alone: the core forgets what it sent, while the TLB and AXI models keep
  // their state and checks. Defined only with no AXI or translation transaction outstanding or
  // being offered.
  task reset_unit_alone(int cycles);
    env.log.check(env.axi.reads_out == 0 && env.axi.writes_out == 0 && env.tlb.pending.size() == 0,
                  $sformatf(
                  "%s: stimulus must reset the unit alone with nothing outstanding, seen %0d reads, %0d writes and %0d translations (cycle %0d)",
                  name,
                  env.axi.reads_out,
                  env.axi.writes_out,
                  env.tlb.pending.size(),
                  env.cycle
                  ));
    // A response being offered belongs to an outstanding transaction, while the unit's own
    // offers are checked here
    env.log.check(!vif.axi_req.ar_valid && !vif.axi_req.aw_valid && !vif.axi_req.w_valid &&
                  !vif.xlat_req_valid && env.axi.wbeats.size() == 0, $sformatf(
                  "%s: stimulus must reset the unit alone with nothing offered, seen ARVALID %0d AWVALID %0d WVALID %0d xlat_req_valid_o %0d and %0d W beats without an AW (cycle %0d)",
                  name,
                  vif.axi_req.ar_valid,
                  vif.axi_req.aw_valid,
                  vif.axi_req.w_valid,
                  vif.xlat_req_valid,
                  env.axi.wbeats.size(),
                  env.cycle
                  ));
    // the reset is asserted between clock edges, and the outputs must fall without one
    vif.rst_n = 0;
    env.idle_drive();
    #1;
    env.check_reset_outputs();
    for (int c = 0; c < cycles; c++) begin
      @(negedge vif.clk);
      env.cycle++;
      env.check_reset_outputs();
    end
    env.core_reset();
    env.ref_model.reset();
    env.shadow.reset();
    env.tlb.any_id = 1;
    // handshakes sampled before the reset were applied already
    {env.axi.ar_fire, env.axi.r_fire, env.axi.aw_fire, env.axi.w_fire, env.axi.b_fire} = '0;
    {env.tlb.req_fire, env.tlb.rsp_fire} = '0;
    @(negedge vif.clk);
    release_reset();
  endtask

  function void finish();
    env.log.summary();
    env.report_stats();
    foreach (measured[i]) $display("measured: %s", measured[i]);
    $display("test %s: %s", name, env.log.failed == 0 ? "PASS" : "FAIL");
    $display("%0d passed, %0d failed", env.log.passed, env.log.failed);
    if (env.log.failed != 0) $fatal(1);
    $finish;
  endfunction

  // Helpers

  function int vlmax(int sew, int l2);
    return l2 >= 0 ? (vlen << l2) / sew : (vlen >> (-l2)) / sew;
  endfunction

  // Whole-register store of a group into its own result slot
  function void save(bit [4:0] vreg, int nregs);
    int n = nregs < 1 ? 1 : nregs;
    bv_item prev = p.items.size() != 0 ? p.items[$] : null;
    env.region_base.push_back(ResBase + res_slot * 8 * vlenb);
    env.region_size.push_back(n * vlenb);
    env.region_desc.push_back($sformatf(
                              "v%0d after insn 0x%08h (program item %0d) at vtype %s",
                              vreg,
                              prev == null ? 0 : prev.insn,
                              p.items.size() - 1,
                              p.cur_vtype
                              ));
    void'(p.v(bv_asm::vsr(n, vreg), ResBase + res_slot * 8 * vlenb));
    res_slot++;
  endfunction

  function longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function longint unsigned edge64(int sew);
    longint unsigned m = sew == 64 ? '1 : (64'd1 << sew) - 1;
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return m;
      2: return m >> 1;
      3: return (m >> 1) + 1;
      4: return 1;
      5: return (m >> 1) - 1;
      default: return rand64() & m;
    endcase
  endfunction

  // Memory filled with edge values at one element width
  function void init_edge(longint unsigned va, int sew, int n);
    longint unsigned vals[];
    vals = new[n];
    foreach (vals[i]) vals[i] = edge64(sew);
    env.init_words(va, sew / 8, vals);
  endfunction
endclass

// A handful of instructions end to end
class bv_test_smoke extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    env.init_random(DataBase, 256);
    env.init_random(DataBase + 256, 256);
    p.vset(vlmax(32, 0), 32, 0);
    p.ld(32, 1, DataBase);
    p.ld(32, 2, DataBase + 256);
    p.vv(F6Add, 3, 2, 1);
    p.vi(F6Add, 4, 3, -3);
    p.st(32, 3, ResBase);
    p.st(32, 4, ResBase + 256);
    env.add_final(p);
  endfunction
endclass

// Operation lists for the per-class tests
typedef struct {
  bit [5:0] f6;
  bit opm;
  bit vv;
  bit vx;
  bit vi;
  int kind;  // 0 single width, 1 mask result, 2 widening, 3 .w widening, 4 narrowing, 5 carry in
} bv_op_t;

class bv_test_ops extends bv_tb_test;
  bv_op_t ops   [$];
  bit     fixpt;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void add(bit [5:0] f6, bit opm, bit vv, bit vx, bit vi, int kind = 0);
    bv_op_t o;
    o.f6   = f6;
    o.opm  = opm;
    o.vv   = vv;
    o.vx   = vx;
    o.vi   = vi;
    o.kind = kind;
    ops.push_back(o);
  endfunction

  function void one(bv_op_t o, int sew, int l2, int form, bit vm);
    bit [4:0] vd = o.kind == 1 ? 4 : 16;
    bit [2:0] f3;
    bit [4:0] src1;
    longint unsigned x = 0;
    if (o.kind inside {2, 3, 4} && (sew == 64 || l2 >= 3)) return;
    if (o.kind == 5) vm = 0;
    case (form)
      0: begin
        f3   = o.opm ? F3Mvv : F3Ivv;
        src1 = 24;
      end
      1: begin
        f3 = o.opm ? F3Mvx : F3Ivx;
        src1 = 12;
        x = edge64(sew);
      end
      default: begin
        f3   = F3Ivi;
        src1 = 5'($urandom_range(31));
      end
    endcase
    void'(p.v(bv_asm::opv(o.f6, vm, 5'd8, src1, f3, vd), x));
    if (fixpt) begin
      p.csrr(CsrVxsat);
      p.csrw(CsrVxsat, 0);
    end
    save(vd, o.kind == 1 ? 1 : (o.kind == 2 || o.kind == 3 ? 2 : 1) * (1 << (l2 > 0 ? l2 : 0)));
  endfunction

  function void sweep(int sews[$], int l2s[$]);
    env.add_reg_init(p);
    foreach (sews[s]) begin
      int sew = sews[s];
      int l2 = l2s[$urandom_range(l2s.size()-1)];
      if (l2 < 0 && sew > (64 >> (-l2))) l2 = 0;
      p.vset($urandom_range(vlmax(sew, l2)), sew, l2, $urandom_range(1), $urandom_range(1));
      // fresh operands at this width
      init_edge(DataBase + s * 4096, sew, 8 * vlenb / (sew / 8));
      void'(p.v(bv_asm::vlr(8, 5'd8, sew), DataBase + s * 4096));
      foreach (ops[i]) begin
        bit vm = $urandom_range(1);
        if (ops[i].vv) one(ops[i], sew, l2, 0, vm);
        if (ops[i].vx) one(ops[i], sew, l2, 1, !vm);
        if (ops[i].vi) one(ops[i], sew, l2, 2, vm);
      end
    end
    env.add_final(p);
  endfunction
endclass

class bv_test_alu extends bv_test_ops;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    add(F6Add, 0, 1, 1, 1);
    add(F6Sub, 0, 1, 1, 0);
    add(F6Rsub, 0, 0, 1, 1);
    add(F6Minu, 0, 1, 1, 0);
    add(F6Min, 0, 1, 1, 0);
    add(F6Maxu, 0, 1, 1, 0);
    add(F6Max, 0, 1, 1, 0);
    add(F6And, 0, 1, 1, 1);
    add(F6Or, 0, 1, 1, 1);
    add(F6Xor, 0, 1, 1, 1);
    add(F6Sll, 0, 1, 1, 1);
    add(F6Srl, 0, 1, 1, 1);
    add(F6Sra, 0, 1, 1, 1);
    add(F6Adc, 0, 1, 1, 1, 5);
    add(F6Sbc, 0, 1, 1, 0, 5);
    add(F6Madc, 0, 1, 1, 1, 1);
    add(F6Msbc, 0, 1, 1, 0, 1);
    add(F6Merge, 0, 1, 1, 1, 5);
    add(F6Mseq, 0, 1, 1, 1, 1);
    add(F6Msne, 0, 1, 1, 1, 1);
    add(F6Msltu, 0, 1, 1, 0, 1);
    add(F6Mslt, 0, 1, 1, 0, 1);
    add(F6Msleu, 0, 1, 1, 1, 1);
    add(F6Msle, 0, 1, 1, 1, 1);
    add(F6Msgtu, 0, 0, 1, 1, 1);
    add(F6Msgt, 0, 0, 1, 1, 1);
    add(F6Waddu, 1, 1, 1, 0, 2);
    add(F6Wadd, 1, 1, 1, 0, 2);
    add(F6Wsubu, 1, 1, 1, 0, 2);
    add(F6Wsub, 1, 1, 1, 0, 2);
    add(F6WadduW, 1, 1, 1, 0, 3);
    add(F6WaddW, 1, 1, 1, 0, 3);
    add(F6WsubuW, 1, 1, 1, 0, 3);
    add(F6WsubW, 1, 1, 1, 0, 3);
    add(F6Nsrl, 0, 1, 1, 1, 4);
    add(F6Nsra, 0, 1, 1, 1, 4);
    sweep('{8, 16, 32, 64}, '{-1, 0, 1, 2});
    // unmasked vmv.v forms and extensions
    p.vset(vlmax(32, 1), 32, 1);
    void'(p.v(bv_asm::opv(F6Merge, 1, 5'd0, 5'd8, F3Ivv, 5'd16)));
    save(16, 2);
    void'(p.v(bv_asm::opv(F6Merge, 1, 5'd0, 5'd12, F3Ivx, 5'd16), 64'h1234_5678));
    save(16, 2);
    void'(p.v(bv_asm::opv(F6Merge, 1, 5'd0, 5'd21, F3Ivi, 5'd16)));
    save(16, 2);
    for (int u = UnZext8; u <= UnSext2; u++) begin
      p.vset(vlmax(64, 1), 64, 1);
      void'(p.v(bv_asm::opv(F6Xunary0, u[0], 5'd8, 5'(u), F3Mvv, 5'd16)));
      save(16, 2);
    end
    p.items.pop_back();
    env.add_final(p);
  endfunction
endclass

class bv_test_mul extends bv_test_ops;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    add(F6Mul, 1, 1, 1, 0);
    add(F6Mulh, 1, 1, 1, 0);
    add(F6Mulhu, 1, 1, 1, 0);
    add(F6Mulhsu, 1, 1, 1, 0);
    add(F6Macc, 1, 1, 1, 0);
    add(F6Nmsac, 1, 1, 1, 0);
    add(F6Madd, 1, 1, 1, 0);
    add(F6Nmsub, 1, 1, 1, 0);
    add(F6Wmul, 1, 1, 1, 0, 2);
    add(F6Wmulu, 1, 1, 1, 0, 2);
    add(F6Wmulsu, 1, 1, 1, 0, 2);
    add(F6Wmacc, 1, 1, 1, 0, 2);
    add(F6Wmaccu, 1, 1, 1, 0, 2);
    add(F6Wmaccsu, 1, 1, 1, 0, 2);
    add(F6Wmaccus, 1, 0, 1, 0, 2);
    sweep('{8, 16, 32, 64}, '{-1, 0, 1, 2});
  endfunction
endclass

class bv_test_div extends bv_test_ops;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    add(F6Divu, 1, 1, 1, 0);
    add(F6Div, 1, 1, 1, 0);
    add(F6Remu, 1, 1, 1, 0);
    add(F6Rem, 1, 1, 1, 0);
    sweep('{8, 16, 32, 64}, '{0, 1});
  endfunction
endclass

class bv_test_fixpt extends bv_test_ops;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    fixpt = 1;
    add(F6Smul, 0, 1, 1, 0);
    add(F6Ssrl, 0, 1, 1, 1);
    add(F6Ssra, 0, 1, 1, 1);
    add(F6Nclipu, 0, 1, 1, 1, 4);
    add(F6Nclip, 0, 1, 1, 1, 4);
    add(F6Saddu, 0, 1, 1, 1);
    add(F6Sadd, 0, 1, 1, 1);
    add(F6Ssubu, 0, 1, 1, 0);
    add(F6Ssub, 0, 1, 1, 0);
    add(F6Aaddu, 1, 1, 1, 0);
    add(F6Aadd, 1, 1, 1, 0);
    add(F6Asubu, 1, 1, 1, 0);
    add(F6Asub, 1, 1, 1, 0);
    env.add_reg_init(p);
    for (int xrm = 0; xrm < 4; xrm++) begin
      void'(p.v(bv_asm::csrwi(CsrVxrm, 5'(xrm))));
      foreach (ops[i]) begin
        int sews[4] = '{8, 16, 32, 64};
        int sew = sews[$urandom_range(3)];
        int l2 = $urandom_range(2);
        p.vset(vlmax(sew, l2) - $urandom_range(3), sew, l2);
        init_edge(DataBase + (xrm * 16 + i) * 1024, sew, 8 * vlenb / (sew / 8));
        void'(p.v(bv_asm::vlr(8, 5'd8, sew), DataBase + (xrm * 16 + i) * 1024));
        one(ops[i], sew, l2, 0, 1);
        one(ops[i], sew, l2, 1, 0);
        if (ops[i].vi) one(ops[i], sew, l2, 2, 1);
      end
    end
    // vcsr forms
    void'(p.v(bv_asm::csr(3'd5, CsrVcsr, 5'd10, 5'd7)));
    p.csrr(CsrVxrm);
    p.csrr(CsrVxsat);
    env.add_final(p);
  endfunction
endclass

// Divide by 9 through vmulh, checked against integer division
class bv_test_div9 extends bv_tb_test;
  int values[];

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned w[];
    int n = vlmax(32, 2);
    values = new[n];
    foreach (values[i]) begin
      case (i)
        0: values[i] = 32'h8000_0000;
        1: values[i] = 32'h7fff_ffff;
        2: values[i] = -1;
        3: values[i] = -9;
        4: values[i] = 9;
        5: values[i] = 8;
        6: values[i] = -8;
        7: values[i] = 0;
        default: values[i] = $urandom;
      endcase
    end
    w = new[n];
    foreach (w[i]) w[i] = 64'(unsigned'(values[i]));
    env.init_words(DataBase, 4, w);
    p.vset(n, 32, 2);
    p.ld(32, 8, DataBase);
    p.mvx(F6Mulh, 16, 8, 64'h38e3_8e39);
    p.vi(F6Sra, 16, 16, 1);
    p.vi(F6Srl, 24, 16, 31);
    p.vv(F6Add, 16, 16, 24);
    p.st(32, 16, ResBase);
    env.add_final(p);
  endfunction

  virtual function void check_end();
    int bad = 0;
    foreach (values[i]) begin
      int q = values[i] / 9;
      int got = int'(env.phys.rd_n(ResBase + 4 * i, 4));
      if (got != q) begin
        bad++;
        if (bad < 10)
          env.log.error($sformatf(
                        "divide by 9: stimulus %0d, expected %0d, seen %0d", values[i], q, got));
      end
    end
    env.log.check(bad == 0, "divide by 9 sequence");
    measured.push_back($sformatf(
                       "divide by 9: %0d of %0d elements equal integer division",
                       values.size() - bad,
                       values.size()
                       ));
  endfunction
endclass

class bv_test_mask extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    env.add_reg_init(p);
    for (int r = 0; r < 4; r++) begin
      int sew = 8 << $urandom_range(3);
      int l2 = $urandom_range(3);
      p.vset($urandom_range(vlmax(sew, l2)), sew, l2);
      for (bit [5:0] f6 = F6Mandn; f6 <= F6Mxnor; f6++) begin
        p.mvv(f6, 5, 8, 24);
        save(5, 1);
      end
      for (int m = 0; m < 2; m++) begin
        void'(p.v(bv_asm::opv(F6Wxunary0, m[0], 5'd8, UnCpop, F3Mvv, 5'd10)));
        void'(p.v(bv_asm::opv(F6Wxunary0, m[0], 5'd8, UnFirst, F3Mvv, 5'd10)));
        for (int k = 0; k < 3; k++) begin
          bit [4:0] subs[3] = '{UnMsbf, UnMsif, UnMsof};
          void'(p.v(bv_asm::opv(F6Munary0, m[0], 5'd8, subs[k], F3Mvv, 5'd5)));
          save(5, 1);
        end
        void'(p.v(bv_asm::opv(F6Munary0, m[0], 5'd2, UnIota, F3Mvv, 5'd16)));
        save(16, 1 << l2);
        void'(p.v(bv_asm::opv(F6Munary0, m[0], 5'd0, UnId, F3Mvv, 5'd16)));
        save(16, 1 << l2);
      end
      // sparse masks for vfirst and the set-before-first forms
      p.vset(vlmax(8, 0), 8, 0);
      p.vx(F6Mseq, 9, 24, 64'h7);
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd9, UnFirst, F3Mvv, 5'd10)));
      void'(p.v(bv_asm::opv(F6Munary0, 1, 5'd9, UnMsbf, F3Mvv, 5'd5)));
      save(5, 1);
      p.vx(F6Mseq, 9, 24, 64'h1ff);
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd9, UnFirst, F3Mvv, 5'd10)));
    end
    env.add_final(p);
  endfunction
endclass

class bv_test_perm extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned idx[];
    env.add_reg_init(p);
    for (int r = 0; r < 8; r++) begin
      int sew = 8 << (r % 4);
      int l2 = $urandom_range(2);
      int vm = vlmax(sew, l2);
      longint unsigned offs[6] = '{0, 1, 3, vm - 1, vm + 5, 64'hffff_ffff_ffff_fff0};
      p.vset(vm - $urandom_range(vm / 2), sew, l2);
      foreach (offs[k]) begin
        p.vx(F6Slideup, 16, 8, offs[k], $urandom_range(1));
        save(16, 1 << l2);
        p.vx(F6Slidedown, 16, 8, offs[k], $urandom_range(1));
        save(16, 1 << l2);
      end
      // slides resumed at vstart in the middle of a register
      p.csrw(CsrVstart, vm / 4 + 1);
      p.vx(F6Slideup, 16, 8, 3);
      save(16, 1 << l2);
      p.csrw(CsrVstart, vm / 2 - 1);
      p.vx(F6Slidedown, 16, 8, 5, 0);
      save(16, 1 << l2);
      p.csrw(CsrVstart, 1);
      p.mvx(F6Slide1up, 16, 8, rand64());
      save(16, 1 << l2);
      p.vi(F6Slideup, 16, 8, 2);
      p.vi(F6Slidedown, 16, 8, 5, 0);
      save(16, 1 << l2);
      p.mvx(F6Slide1up, 16, 8, rand64());
      save(16, 1 << l2);
      p.mvx(F6Slide1down, 16, 8, rand64(), 0);
      save(16, 1 << l2);
      // gathers: indices in and out of range
      idx = new[vm];
      foreach (idx[i])
      idx[i] = $urandom_range(3) == 0 ? vm + $urandom_range(300) : $urandom_range(vm - 1);
      env.init_words(IdxBase + r * 4096, sew / 8, idx);
      void'(p.v(bv_asm::vlr(8, 5'd24, sew), IdxBase + r * 4096));
      p.vv(F6Rgather, 16, 8, 24, $urandom_range(1));
      save(16, 1 << l2);
      p.vx(F6Rgather, 16, 8, $urandom_range(vm + 3));
      save(16, 1 << l2);
      p.vi(F6Rgather, 16, 8, 3);
      save(16, 1 << l2);
      if (sew <= 32 && l2 <= 1) begin
        void'(p.v(bv_asm::opv(F6Slideup, $urandom_range(1), 5'd8, 5'd24, F3Ivv, 5'd16)));
        save(16, 1 << l2);
      end
      p.mvv(F6Compress, 16, 8, 3);
      save(16, 1 << l2);
      // scalar moves
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd8, UnMvXS, F3Mvv, 5'd10)));
      p.mvx(F6Wxunary0, 16, 0, rand64());
      save(16, 1);
      // reductions
      for (bit [5:0] f6 = F6Redsum; f6 <= F6Redmax; f6++) begin
        p.mvv(f6, 5, 8, 24, $urandom_range(1));
        save(5, 1);
      end
      if (sew < 64) begin
        p.vv(F6Wredsumu, 5, 8, 24);
        p.vv(F6Wredsum, 6, 8, 24, 0);
        save(5, 2);
      end
    end
    // whole-register moves
    p.vset(vlmax(32, 0), 32, 0);
    for (int k = 0; k < 4; k++) begin
      int nr = 1 << k;
      void'(p.v(bv_asm::opv(F6Smul, 1, 5'd8, 5'(nr - 1), F3Ivi, 5'd16)));
      save(16, nr);
    end
    env.add_final(p);
  endfunction
endclass

// Unit-stride, whole-register and mask accesses at every EEW, misaligned and page-crossing
class bv_test_mem_unit extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    int offs[6] = '{0, 1, 3, 17, 31, 4096 - 40};
    env.add_reg_init(p);
    env.init_random(DataBase, 8 * 4096);
    for (int e = 0; e < 4; e++) begin
      int eew = 8 << e;
      for (int r = 0; r < 6; r++) begin
        int sew = 8 << $urandom_range(3);
        int l2 = int'($clog2(sew)) - int'($clog2(eew)) + $urandom_range(2);
        longint unsigned src = DataBase + r * 4096 + offs[r] - (offs[r] % eew) * (r == 5 ? 1 : 0);
        longint unsigned dst = ResBase + 64'h10_0000 + (e * 6 + r) * 4096 + offs[5-r];
        bit vm = r % 2 == 0;
        if (l2 > 3) l2 = 3;
        if (l2 + int'($clog2(eew)) - int'($clog2(sew)) > 3) continue;
        if (l2 < -3 || (l2 < 0 && sew > (64 >> (-l2)))) continue;
        p.vset($urandom_range(vlmax(sew, l2)), sew, l2);
        p.ld(eew, 16, src, vm);
        save(16, 8);
        p.st(eew, 16, dst, !vm);
      end
    end
    // whole-register and mask accesses
    for (int k = 0; k < 4; k++) begin
      int nr = 1 << k;
      void'(p.v(bv_asm::vlr(nr, 5'd16, 8 << k), DataBase + 5 + k * 700));
      void'(p.v(bv_asm::vsr(nr, 5'd16), ResBase + 64'h20_0000 + 4096 - 100 + k * 4096));
    end
    p.vset(vlmax(8, 3) - 11, 8, 3);
    void'(p.v(bv_asm::vlm(5'd3), DataBase + 4090));
    void'(p.v(bv_asm::vsm(5'd3), ResBase + 64'h30_0000 + 7));
    save(3, 1);
    env.add_final(p);
  endfunction
endclass

// Strided, indexed and segment accesses
class bv_test_mem_elem extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned strides[5] = '{0, 4, 24, -16, 4100};
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 4096);
    for (int r = 0; r < 5; r++) begin
      int sew = 8 << (r % 4);
      int l2 = r % 3 - 1;
      if (l2 < 0 && sew > (64 >> (-l2))) l2 = 0;
      p.vset(vlmax(sew, l2) - r, sew, l2);
      void'(p.v(bv_asm::vlse(sew, 5'd16, r[0]), DataBase + 8 * 4096 + 8 * r, strides[r]));
      save(16, 1 << (l2 > 0 ? l2 : 0));
      void'(p.v(bv_asm::vsse(sew, 5'd16, !r[0]), ResBase + 8 * 4096 + 8 * r, strides[r]));
    end
    // indexed, ordered and unordered, byte offsets from v2 and v24
    for (int r = 0; r < 8; r++) begin
      int sew = 8 << (r % 4);
      int ieew = 8 << ((r / 2) % 4);
      int l2 = 0;
      int il2 = l2 + $clog2(ieew) - $clog2(sew);
      longint unsigned offs[];
      if (il2 < -3 || il2 > 3) continue;
      p.vset(vlmax(sew, l2), sew, l2);
      offs = new[vlmax(sew, l2)];
      foreach (offs[i]) offs[i] = $urandom_range(2000);
      env.init_words(IdxBase + r * 4096, ieew / 8, offs);
      void'(p.v(bv_asm::vlr(8, 5'd24, ieew), IdxBase + r * 4096));
      void'(p.v(bv_asm::vlx(ieew, 5'd16, 5'd24, r[0], r[1]), DataBase + r * 4096 + 3));
      save(16, 1);
      void'(p.v(bv_asm::vsx(ieew, 5'd16, 5'd24, !r[0], r[2]), ResBase + 16 * 4096 + r * 4096));
    end
    // segments: unit-stride, strided and indexed, 2 to 8 fields; indexed ones take 64-bit
    // offsets from v24 to v31
    begin
      longint unsigned seg_offs[];
      seg_offs = new[8 * vlenb / 8];
      foreach (seg_offs[i]) seg_offs[i] = $urandom_range(3000);
      env.init_words(IdxBase + 12 * 4096, 8, seg_offs);
      void'(p.v(bv_asm::vlr(8, 5'd24, 64), IdxBase + 12 * 4096));
    end
    for (int nf = 2; nf <= 8; nf++) begin
      int sew = 8 << (nf % 4);
      p.vset(vlmax(sew, 0) - nf, sew, 0);
      p.ld(sew, 8, DataBase + 4096 * 12 + nf * 64 + 3, nf[0], nf - 1);
      save(8, 8);
      p.st(sew, 8, ResBase + 4096 * 30 + nf * 2048, !nf[0], nf - 1);
      void'(p.v(bv_asm::vlse(sew, 5'd16, 1, nf - 1), DataBase + 4096 * 13, 40));
      save(16, 8);
      void'(p.v(bv_asm::vsse(sew, 5'd16, 1, nf - 1), ResBase + 4096 * 50 + nf * 1024, -72));
      void'(p.v(bv_asm::vlx(64, 5'd8, 5'd24, nf[0], nf[1], nf - 1), DataBase + 4096 * 14 + nf));
      save(8, 8);
      void'(p.v(bv_asm::vsx(64, 5'd8, 5'd24, 1, !nf[1], nf - 1), ResBase + 4096 * (60 + nf)));
    end
    env.add_final(p);
  endfunction
endclass

// Memory faults on element 0, later elements and masked-off pages; each resumed
class bv_test_mem_fault extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned page;
    env.add_reg_init(p);
    env.init_random(DataBase, 32 * 4096);
    env.use_shadow = 1;
    // case list: element of the fault, load or store, fault kind
    for (int c = 0; c < 12; c++) begin
      int sew = 32;
      int l2 = 2;
      int n = vlmax(sew, l2);
      int felem = c % 3 == 0 ? 0 : $urandom_range(n - 1);
      bit store = c[0];
      int kind = c[1] ? 2 : 1;
      longint unsigned base;
      page = DataBase + (c + 1) * 4096 * 2;
      base = page - felem * 4;
      p.vset(n, sew, l2);
      p.arm(page, store, kind);
      if (store) p.st(32, 16, base);
      else begin
        p.ld(32, 16, base);
        save(16, 4);
      end
      // strided with the fault on a later element
      p.arm(page + 4096, store, kind);
      void'(p.v(
          store ? bv_asm::vsse(
              32, 5'd8
          ) : bv_asm::vlse(
              32, 5'd8
          ),
          page + 4096 - 64 * (felem % 8),
          64
      ));
      if (!store) save(8, 4);
    end
    // masked-off elements on a faulting page take no fault
    p.vset(16, 32, 0);
    p.vx(F6Mseq, 0, 8, 64'hdead_beef);
    p.arm(DataBase + 30 * 4096, 0, 1);
    p.ld(32, 16, DataBase + 30 * 4096 - 32, 0);
    save(16, 1);
    env.add_final(p);
  endfunction
endclass

// The unit-stride and element programs under AXI latency, reordering and backpressure
class bv_test_axi_stress extends bv_test_mem_elem;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    // data pages mapped to scattered physical pages
    for (int i = 0; i < 80; i++) env.pages.map[(DataBase>>12)+i] = (64'h5_0000 + 37 * i) ^ 64'h3;
    super.build();
    env.axi.r_lat_min = 1;
    env.axi.r_lat_max = 60;
    env.axi.reorder = 1;
    env.axi.interleave = 1;
    env.axi.ar_ready_pct = 60;
    env.axi.aw_ready_pct = 50;
    env.axi.w_ready_pct = 60;
    env.axi.r_valid_pct = 70;
    env.axi.b_valid_pct = 50;
    env.axi.b_lat = 10;
    env.tlb.lat_min = 1;
    env.tlb.lat_max = 8;
    env.tlb.req_ready_pct = 60;
    env.tlb.rsp_valid_pct = 70;
    env.commit_ready_pct = 70;
    env.issue_pct = 70;
  endfunction
endclass

// AXI error responses: imprecise after commit, precise on an uncommitted load
class bv_test_axi_error extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    env.expect_bus_err = 1;
    env.init_random(DataBase, 4 * 4096);
    p.vset(vlmax(32, 2), 32, 2);
    env.axi.rd_err[DataBase+64] = 2'd2;
    p.ld(32, 8, DataBase);
    p.check("after read error");
    p.csrr(CsrVbuserr);
    p.csrw(CsrVbuserr, 0);
    env.axi.wr_err[ResBase+32] = 2'd3;
    p.st(32, 8, ResBase);
    p.check("after write error");
    p.csrr(CsrVbuserr);
    p.csrw(CsrVbuserr, 0);
    env.add_final(p);
  endfunction

  virtual task body();
    env.load(p);
    fork
      env.run();
      watch();
    join_any
  endtask

  int unsigned irq_cycles;

  task watch();
    forever begin
      @(negedge vif.clk);
      if (vif.bus_err_irq) irq_cycles++;
    end
  endtask

  virtual function void check_end();
    env.log.check(irq_cycles != 0 || env.exceptions != 0,
                  "bus error: stimulus SLVERR on a load beat and DECERR on a store beat, expected bus_err_irq_o or a precise load access fault, seen neither");
    env.log.check(!vif.bus_err_irq,
                  "bus error: bus_err_irq_o still high after the syndrome CSR was written");
    measured.push_back(
        $sformatf(
        "bus_err_irq_o high for %0d cycles, precise faults %0d", irq_cycles, env.exceptions));
  endfunction
endclass

// Random instruction stream: integer, fixed-point, mask, permute and memory
class bv_test_stream extends bv_tb_test;
  bit mem_ops  = 1;
  bit long_ops = 1;
  int sew;
  int l2;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function int grp();
    int g[3] = '{8, 16, 24};
    return g[$urandom_range(2)];
  endfunction

  function void new_vtype();
    sew = 8 << $urandom_range(3);
    l2  = $urandom_range(3);
    p.vset($urandom_range(vlmax(sew, l2)), sew, l2, $urandom_range(1), $urandom_range(1));
  endfunction

  function void stream(int n);
    bit [5:0] alu[12] = '{
        F6Add,
        F6Sub,
        F6And,
        F6Or,
        F6Xor,
        F6Sll,
        F6Srl,
        F6Sra,
        F6Min,
        F6Maxu,
        F6Sadd,
        F6Ssubu
    };
    bit [5:0] mdu[6] = '{F6Mul, F6Mulh, F6Macc, F6Madd, F6Divu, F6Rem};
    new_vtype();
    for (int i = 0; i < n; i++) begin
      int vd = grp();
      int vs2 = grp();
      int vs1 = grp();
      bit vm = $urandom_range(3) != 0;
      longint unsigned base = DataBase + $urandom_range(12 * 1024);
      case ($urandom_range(
          15
      ))
        0:  new_vtype();
        1, 2, 3: begin
          if ($urandom_range(1)) p.vv(alu[$urandom_range(11)], vd, vs2, vs1, vm);
          else p.vx(alu[$urandom_range(11)], vd, vs2, rand64(), vm);
        end
        4: begin
          bit [5:0] f6 = mdu[$urandom_range(long_ops?5 : 3)];
          p.mvv(f6, vd, vs2, vs1, vm);
        end
        5:  p.vx(F6Msltu, $urandom_range(1, 7), vs2, rand64(), vm);
        6:  p.mvv(F6Mxor, $urandom_range(1, 7), $urandom_range(7), $urandom_range(7));
        7: begin
          if (vd == vs2) vd = vs2 == 8 ? 16 : 8;
          p.vx(F6Slideup, vd, vs2, $urandom_range(20), vm);
        end
        8:  p.vx(F6Slidedown, vd, vs2, $urandom_range(20), vm);
        9: begin
          if (vd == vs2) vd = vs2 == 8 ? 16 : 8;
          if (long_ops) p.vv(F6Rgather, vd, vs2, vs1 == vd ? vs2 : vs1, vm);
        end
        10: p.vi(F6Smul, vd, vs2, 0);
        default: begin
          if (!mem_ops) continue;
          case ($urandom_range(
              5
          ))
            0, 1: p.ld(sew, vd, base & ~64'(sew / 8 - 1), vm);
            2, 3: p.st(sew, vd, base + $urandom_range(7), vm);
            4: void'(p.v(bv_asm::vlse(sew, 5'(vd), vm), base, $urandom_range(64)));
            default: begin
              if (sew * (1 << l2) / 8 <= 8 && l2 <= 0)
                void'(p.v(bv_asm::vlx(8, 5'(vd), 5'd2, vm), base));
              else void'(p.v(bv_asm::vsse(sew, 5'(vd), vm), base, 8 + $urandom_range(40)));
            end
          endcase
        end
      endcase
    end
  endfunction

  virtual function void build();
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 1024);
    stream(300);
    env.add_final(p);
    env.commit_ready_pct = 80;
    env.issue_pct = 80;
    env.axi.r_lat_min = 5;
    env.axi.r_lat_max = 40;
    env.axi.reorder = 1;
    env.axi.w_ready_pct = 80;
  endfunction
endclass

// Random aborts over long instructions in flight, at a 30-cycle memory latency
class bv_test_intr_latency extends bv_test_stream;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned offs[];
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 1024);
    env.use_shadow = 1;
    offs = new[vlmax(8, 3)];
    foreach (offs[i]) offs[i] = $urandom_range(255);
    env.init_words(IdxBase, 1, offs);
    for (int r = 0; r < 12; r++) begin
      // LMUL 8 divide
      p.vset(vlmax(64, 3), 64, 3);
      p.mvv(F6Div, 16, 8, 24);
      p.abort_after($urandom_range(60));
      // indexed load at SEW 8
      p.vset(vlmax(8, 3), 8, 3);
      void'(p.v(bv_asm::vlr(8, 5'd24, 8), IdxBase));
      void'(p.v(bv_asm::vlx(8, 5'd16, 5'd24, 1, r[0]), DataBase));
      p.abort_after($urandom_range(80));
      // page-crossing unit-stride stores and strided stores
      p.vset(vlmax(32, 3), 32, 3);
      p.st(32, 8, DataBase + 4096 * 2 - 100 - 4 * r);
      p.st(32, 16, DataBase + 4096 * 3 - 36);
      void'(p.v(bv_asm::vsse(8, 5'd8), DataBase + 4096 * 3 + r, 3));
      p.abort_after($urandom_range(40));
      // indexed store and a segment store at SEW 8
      p.vset(vlmax(8, 1), 8, 1);
      void'(p.v(bv_asm::vsx(8, 5'd16, 5'd24, 1, 1), DataBase + 8192));
      p.st(8, 8, DataBase + 4096 + 17, 1, 3);
      p.abort_after($urandom_range(30));
    end
    stream(100);
    env.add_final(p);
    env.abort_pct_x1000 = 8;
    env.axi.r_lat_min   = 30;
    env.axi.r_lat_max   = 30;
  endfunction
endclass

// Page faults on random elements of a random stream, each resumed
class bv_test_fault_resume extends bv_test_stream;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 1024);
    env.use_shadow = 1;
    for (int r = 0; r < 8; r++) begin
      p.arm(DataBase + $urandom_range(3) * 4096, $urandom_range(1), $urandom_range(1, 2));
      p.arm(DataBase + $urandom_range(3) * 4096, $urandom_range(1), 1);
      stream(40);
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction
endclass

// Corner cases from the requirements
class bv_test_corner extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned idx[];
    env.add_reg_init(p);
    env.init_random(DataBase, 16 * 4096);
    env.use_shadow = 0;
    // vl 0
    void'(p.v(bv_asm::vsetvli(5'd5, 5'd11, bv_asm::vtypei(32, 1)), 0));
    p.vv(F6Add, 16, 8, 24);
    p.ld(32, 8, DataBase);
    p.st(32, 8, ResBase);
    p.csrr(CsrVl);
    // vstart at or past vl
    p.vset(16, 32, 1);
    p.csrw(CsrVstart, 16);
    p.vv(F6Add, 16, 8, 24);
    p.csrr(CsrVstart);
    p.csrw(CsrVstart, 40);
    p.ld(32, 16, DataBase);
    p.csrw(CsrVstart, 5);
    p.vv(F6Sub, 18, 8, 24, 0);
    p.csrw(CsrVstart, 3);
    p.st(32, 16, ResBase + 512);
    save(16, 2);
    // agnostic policies are left undisturbed
    p.vset(13, 16, 0, 1, 1);
    p.vv(F6Add, 16, 8, 24, 0);
    p.ld(16, 17, DataBase + 100, 0);
    p.vx(F6Mseq, 4, 8, 7, 0);
    save(16, 2);
    save(4, 1);
    // fault-only-first: fault on element 0 traps, a later element trims vl
    p.vset(vlmax(32, 2), 32, 2);
    p.arm(DataBase + 4 * 4096, 0, 1);
    void'(p.v(bv_asm::vleff(32, 5'd16), DataBase + 4 * 4096));
    p.csrr(CsrVl);
    p.vset(vlmax(32, 2), 32, 2);
    p.arm(DataBase + 6 * 4096, 0, 1);
    void'(p.v(bv_asm::vleff(32, 5'd16), DataBase + 6 * 4096 - 20));
    p.csrr(CsrVl);
    save(16, 4);
    // segment load split across a 4 KiB page
    p.vset(16, 32, 0);
    p.ld(32, 8, DataBase + 8 * 4096 - 5 * 12 - 4, 1, 2);
    save(8, 4);
    p.arm(DataBase + 10 * 4096, 0, 1);
    p.ld(32, 8, DataBase + 10 * 4096 - 7 * 12 - 8, 1, 2);
    save(8, 4);
    // vrgather with out-of-range indices
    p.vset(vlmax(16, 1), 16, 1);
    idx = new[vlmax(16, 1)];
    foreach (idx[i]) idx[i] = i % 3 == 0 ? 16'hffff - i : vlmax(16, 1) + i % 4 - 2;
    env.init_words(IdxBase, 2, idx);
    p.ld(16, 24, IdxBase);
    p.vv(F6Rgather, 16, 8, 24);
    save(16, 2);
    p.vx(F6Rgather, 16, 8, 64'h1_0000_0001);
    save(16, 2);
    // SEW change between chained instructions
    p.vset(vlmax(32, 1), 32, 1);
    p.vv(F6Add, 16, 8, 24);
    p.vset(vlmax(8, 1), 8, 1);
    p.vv(F6Add, 18, 16, 16);
    p.vset(vlmax(64, 0), 64, 0);
    p.mvv(F6Mul, 20, 18, 16);
    save(16, 8);
    // vsetvl forms and vill
    void'(p.v(bv_asm::vsetvl(5'd5, 5'd11, 5'd12), 37, {56'd0, 8'b1101_0001}));
    void'(p.v(bv_asm::vsetivli(5'd5, 5'd9, 10'b00_0001_0110)));
    void'(p.v(bv_asm::vsetvl(5'd5, 5'd11, 5'd12), 37, 64'h4));
    p.csrr(CsrVtype);
    p.vv(F6Add, 16, 8, 24);
    p.vset(-1, 16, 2);
    p.csrr(CsrVl);
    env.add_final(p);
  endfunction
endclass

// Kernel A: load, multiply, accumulate and store chain
class bv_test_kernel_a extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    env.init_random(DataBase, 4096);
    env.init_random(DataBase + 4096, 4096);
    p.vset(64, 32, 2);
    p.ld(32, 4, DataBase + 1024);
    p.ld(32, 16, DataBase + 2048);
    p.mark("kernel A");
    p.ld(32, 0, DataBase);
    p.mvv(F6Mul, 8, 0, 4);
    p.vv(F6Add, 16, 16, 8);
    p.st(32, 16, ResBase);
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  virtual function void check_end();
    longint t_w, t_r;
    int n;
    if (env.axi.wlast_cycles.size() == 0 || env.axi.r_cycles.size() == 0) begin
      env.log.error("kernel A: no load beat or store WLAST seen after the mark");
      return;
    end
    t_w = env.axi.wlast_cycles[0];
    t_r = -1;
    foreach (env.axi.r_cycles[i]) if (env.axi.r_cycles[i] <= t_w) t_r = env.axi.r_cycles[i];
    n = int'(t_w - t_r);
    measured.push_back($sformatf(
                       "kernel A: %0d cycles from the load's last R handshake to the store's WLAST handshake (limit 12)",
                       n
                       ));
    env.log.check(n <= 12, $sformatf(
                  "kernel A: stimulus vle32 v0; vmul.vv v8,v0,v4; vadd.vv v16,v16,v8; vse32 v16 at e32 m4 vl 64, expected at most 12 cycles, seen %0d",
                  n
                  ));
  endfunction
endclass

// Kernel B: vle32 and vfmacc.vf loop, FMA element groups per cycle
class bv_test_kernel_b extends bv_tb_test;
  bv_item fmas[$];

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    longint unsigned w[];
    int n = 64;
    w = new[n * 64];
    // small integers keep every FP32 sum exact
    foreach (w[i]) w[i] = {32'd0, bv_ref_model::real_bits32(real'($urandom_range(1, 64)))};
    env.init_words(DataBase, 4, w);
    p.vset(64, 32, 2);
    p.vx(F6Merge, 16, 0, 0);
    p.mark("kernel B");
    for (int i = 0; i < n; i++) begin
      p.ld(32, 8, DataBase + i * 256);
      p.fvf(F6Fmacc, 16, 8, {32'hffff_ffff, bv_ref_model::real_bits32(2.0)});
      fmas.push_back(p.items[$]);
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    env.tlb.lat_min   = 2;
    env.tlb.lat_max   = 2;
  endfunction

  virtual function void check_end();
    longint first = fmas[0].send_cycle;
    longint last = -1;
    real rate;
    foreach (fmas[i]) if (fmas[i].compl_cycle > last) last = fmas[i].compl_cycle;
    if (last < 0 || first < 0) begin
      env.log.error("kernel B: vfmacc completion reports missing");
      return;
    end
    rate = real'(8 * fmas.size()) / real'(last - first + 1);
    measured.push_back($sformatf(
                       "kernel B: %0d FMA EGs over %0d cycles from the first vfmacc issue handshake to the last vfmacc completion report = %0.3f per cycle (target 0.9)",
                       8 * fmas.size(),
                       last - first + 1,
                       rate
                       ));
    env.log.check(rate >= 0.9, $sformatf(
                  "kernel B: expected at least 0.9 FMA EGs per cycle, seen %0.3f", rate));
  endfunction
endclass

// Design-review cases
class bv_test_dr extends bv_test_stream;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function longint unsigned f32(real r);
    return {32'hffff_ffff, bv_ref_model::real_bits32(r)};
  endfunction

  // FP32 values that keep sums and products exact
  function void init_fp(longint unsigned va, int n, int lo = 1, int hi = 32);
    longint unsigned w[];
    w = new[n];
    foreach (w[i]) w[i] = bv_ref_model::real_bits32(real'($urandom_range(lo, hi)));
    env.init_words(va, 4, w);
  endfunction

  virtual function void build();
    env.init_random(DataBase, 32 * 4096);
    env.use_shadow = 1;
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    case (name)
      "dr1": begin
        env.add_reg_init(p);
        for (int k = 0; k < 2; k++) begin
          p.vset(vlmax(32, 2), 32, 2);
          if (k == 0) p.arm(DataBase + 4096 * 5, 0, 1);
          void'(p.v(bv_asm::vlse(32, 5'd8), DataBase + 4096 * 5 - 64 * 9, 64));
          if (k == 1) p.abort_after(6);
          p.vset(16, 8, 0);
          p.vv(F6Add, 16, 8, 24);
          void'(p.v(bv_asm::csrwi(CsrVxrm, 5'd3)));
          p.mvv(F6Aadd, 17, 8, 24);
          save(8, 4);
          save(16, 2);
          p.csrr(CsrVl);
          p.csrr(CsrVtype);
          p.csrr(CsrVxrm);
        end
      end
      "dr2": begin
        env.add_reg_init(p);
        for (int k = 0; k < 3; k++) begin
          p.vset(vlmax(32, 2), 32, 2);
          if (k == 0) p.arm(DataBase + 4096 * 7, 0, 1);
          if (k == 1) void'(p.v(bv_asm::opv(6'o01, 1, 5'd8, 5'd4, F3Ivv, 5'd20)));
          else void'(p.v(bv_asm::vlse(32, 5'd8), DataBase + 4096 * 7 - 64 * 3, 64));
          if (k == 2) p.abort_after(4);
          for (int i = 0; i < 12; i++) p.vv(F6Add, 20, 20, 4);
          save(20, 4);
        end
      end
      "dr3": begin
        longint unsigned w[];
        env.add_reg_init(p);
        p.vset(vlmax(8, 3), 8, 3);
        w = new[vlmax(8, 3) / 8];
        foreach (w[i]) w[i] = i == 0 ? 64'h7f00_0000 : 0;
        env.init_words(DataBase, 8, w);
        p.ld(8, 8, DataBase);
        p.vx(F6Sadd, 16, 8, 64'h7f);
        p.abort_after(8);
        save(16, 8);
        p.csrr(CsrVxsat);
        // vfdiv with a zero divisor at element 3 raises exactly DZ
        p.vset(vlmax(32, 3), 32, 3);
        init_fp(DataBase + 4096, vlmax(32, 3), 2, 2);
        w = new[vlmax(32, 3) / 2];
        foreach (w[i]) w[i] = {bv_ref_model::real_bits32(1.0), bv_ref_model::real_bits32(1.0)};
        w[1] = {32'd0, bv_ref_model::real_bits32(1.0)};
        env.init_words(DataBase + 2 * 4096, 8, w);
        p.ld(32, 8, DataBase + 2 * 4096);
        p.ld(32, 24, DataBase + 4096);
        p.fvv(F6Fdiv, 16, 24, 8);
        p.abort_after(10);
        save(16, 8);
      end
      "dr4": begin
        bit [4:0] subs[4] = '{UnMsbf, UnMsif, UnMsof, UnIota};
        env.add_reg_init(p);
        for (int k = 0; k < 2; k++) begin
          p.vset(vlmax(8, 3), 8, 3);
          p.mvv(F6Redsum, 5, 8, 24);
          if (k == 0) p.abort_after(2);
          p.mvv(F6Compress, 16, 8, 3);
          if (k == 0) p.abort_after(3);
          foreach (subs[i]) begin
            p.vset(vlmax(8, 3), 8, 3);
            if (k == 1) p.csrw(CsrVstart, 3);
            void'(p.v(
                bv_asm::opv(F6Munary0, 1, 5'd3, subs[i], F3Mvv, subs[i] == UnIota ? 5'd16 : 5'd5)
            ));
            if (k == 0) p.abort_after(2);
          end
          if (k == 1) p.csrw(CsrVstart, 3);
          void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd3, UnCpop, F3Mvv, 5'd10)));
          if (k == 1) p.csrw(CsrVstart, 3);
          void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd3, UnFirst, F3Mvv, 5'd10)));
          if (k == 1) p.csrw(CsrVstart, 1);
          p.mvv(F6Redsum, 5, 8, 24);
          save(5, 1);
          save(16, 8);
        end
      end
      "dr5": begin
        env.add_reg_init(p);
        p.vset(vlmax(16, 3), 16, 3);
        p.vv(F6Sadd, 8, 8, 16);
        void'(p.v(bv_asm::csrwi(CsrVxsat, 5'd0)));
        p.csrr(CsrVxsat);
        p.vv(F6Sadd, 8, 8, 16);
        void'(p.v(bv_asm::csrwi(CsrVcsr, 5'd0)));
        p.csrr(CsrVcsr);
        p.vv(F6Sadd, 8, 8, 16);
        void'(p.v(bv_asm::csr(3'd6, CsrVcsr, 5'd10, 5'd4)));
        p.vv(F6Ssub, 8, 8, 16);
        p.csrr(CsrVxsat);
        save(8, 8);
      end
      "dr6": begin
        env.add_reg_init(p);
        p.vset(vlmax(32, 3), 32, 3);
        p.ld(32, 16, DataBase);
        p.vv(F6Add, 8, 8, 16, 0);
        p.vx(F6Mseq, 0, 24, 64'h5);
        save(8, 8);
        p.ld(32, 16, DataBase + 4096);
        p.vv(F6Merge, 8, 8, 16, 0);
        p.vx(F6Msne, 0, 24, 64'h5);
        save(8, 8);
        p.ld(32, 16, DataBase + 8192);
        p.vv(F6Adc, 8, 8, 16, 0);
        p.vx(F6Msltu, 0, 16, 64'h8000_0000);
        save(8, 8);
        init_fp(DataBase + 3 * 4096, vlmax(32, 3));
        init_fp(DataBase + 4 * 4096, vlmax(32, 3));
        p.ld(32, 24, DataBase + 3 * 4096);
        p.ld(32, 16, DataBase + 4 * 4096);
        p.fvv(F6Fadd, 8, 24, 16, 0);
        p.vx(F6Mseq, 0, 16, 64'h3f80_0000);
        save(8, 8);
        p.st(32, 16, ResBase + 64'h1000, 0);
        void'(p.v(bv_asm::vlm(5'd0), DataBase + 5 * 4096));
        save(0, 1);
      end
      "dr7": begin
        env.add_reg_init(p);
        p.vset(vlmax(32, 1), 32, 1);
        for (int k = 0; k < 4; k++) begin
          longint unsigned a = DataBase + 9 * 4096 + k * 256;
          p.sst(a + 4, 4, 64'h1111_0000 + k);
          p.ld(32, 8, a);
          p.st(32, 16, a + 64);
          p.sld(a + 68, 4);
          p.ld(32, 18, a + 128);
          p.sst(a + 132, 8, 64'h2222_3333_4444_5555);
          p.sld(a + 132, 8);
          p.st(32, 8, a + 192);
          p.sst(a + 196, 2, 16'h6666);
          p.sld(a + 192, 8);
          save(8, 4);
        end
      end
      "dr10": begin
        longint unsigned offs[];
        env.add_reg_init(p);
        offs = new[vlmax(8, 1)];
        foreach (offs[i]) offs[i] = $urandom_range(255);
        env.init_words(IdxBase, 1, offs);
        for (int r = 0; r < 8; r++) begin
          p.vset(vlmax(8, 1), 8, 1);
          void'(p.v(bv_asm::vlr(2, 5'd24, 8), IdxBase));
          case (r % 4)
            0: void'(p.v(bv_asm::vsse(8, 5'd8), DataBase + r * 4096, 7));
            1: void'(p.v(bv_asm::vsx(8, 5'd8, 5'd24, 1, 1), DataBase + r * 4096));
            2: p.st(8, 8, DataBase + r * 4096 + 1, 1, 3);
            default: void'(p.v(bv_asm::vlse(8, 5'd16), DataBase + r * 4096, 9));
          endcase
          p.abort_after($urandom_range(2, 40));
          void'(p.v(bv_asm::vlx(8, 5'd16, 5'd24, 1, 0, 1), DataBase + r * 4096));
          p.abort_after($urandom_range(2, 40));
        end
      end
      "dr11": begin
        env.add_reg_init(p);
        p.vset(vlmax(32, 0), 32, 0);
        for (int r = 0; r < 4; r++) begin
          p.st(32, 1, DataBase);
          p.ld(32, 2, DataBase);
          p.st(32, 3, DataBase);
          p.ld(32, 4, DataBase);
          p.abort_after(r * 5);
          p.ld(32, 5, DataBase + 100);
          for (int i = 0; i < 14; i++) p.st(32, 8 + i, DataBase + (i + 1) * 4096 - 20);
          p.abort_after(r * 7 + 3);
        end
      end
      "dr12": begin
        env.add_reg_init(p);
        env.tlb.extra_delay = 200;
        p.vset(vlmax(32, 2), 32, 2);
        for (int i = 0; i < 4; i++) p.ld(32, 8, DataBase + i * 4096 + 3000);
        p.abort_after(10);
        p.wait_cycles(400);
        p.ld(32, 16, DataBase + 5 * 4096 + 7);
        save(16, 4);
      end
      "rev1": begin
        // a fault-only-first trim is not part of an unbroken run
        env.use_shadow = 0;
        env.add_reg_init(p);
        p.vset(16, 32, 0);
        p.arm(DataBase + 4096, 0, 1);
        void'(p.v(bv_asm::vleff(32, 5'd16), DataBase + 4096 - 20));
        p.arm(DataBase + 3 * 4096, 0, 1);
        void'(p.v(bv_asm::vlse(32, 5'd8), DataBase + 3 * 4096, 4));
        p.csrr(CsrVl);
        p.vset(16, 32, 0);
        p.arm(DataBase + 6 * 4096, 0, 1);
        void'(p.v(bv_asm::vleff(32, 5'd16), DataBase + 6 * 4096 - 20));
        p.abort_after(1);
        p.csrr(CsrVl);
        save(16, 1);
      end
      "rev2": begin
        env.add_reg_init(p);
        p.vset(vlmax(32, 1), 32, 1);
        for (int r = 0; r < 3; r++) begin
          longint unsigned a = DataBase + (2 * r + 1) * 4096 - 12;
          p.ld(32, 8, DataBase + 20 * 4096);
          p.arm(a + 12, 1, 1);
          p.st(32, 8, a);
          p.ld(32, 10, a + 8);
          p.sst(a, 4, 64'hcafe_0000 + r);
          p.sld(a + 8, 4);
          p.st(32, 16, a + 32);
          p.sld(a + 32, 8);
          save(10, 2);
        end
      end
      "rev3": begin
        env.add_reg_init(p);
        p.vset(vlmax(64, 3), 64, 3);
        p.mvv(F6Div, 16, 8, 24);
        p.sst(DataBase + 40, 4, 64'h0bad_f00d);
        p.vset(16, 32, 0);
        p.ld(32, 8, DataBase + 32);
        save(8, 1);
      end
      "rev4": begin
        env.add_reg_init(p);
        init_fp(DataBase, 64);
        p.vset(8, 32, 2);
        p.vx(F6Merge, 16, 0, 0);
        for (int r = 0; r < 3; r++) begin
          p.ld(32, 8, DataBase);
          for (int i = 0; i < 15; i++) p.fvf(F6Fmacc, 16, 8, f32(2.0));
          p.abort_after($urandom_range(1, 12));
        end
        save(16, 4);
      end
      "rev5": begin
        env.add_reg_init(p);
        init_fp(DataBase, 128);
        p.vset(vlmax(32, 3), 32, 3);
        p.vx(F6Merge, 16, 0, 0);
        p.ld(32, 8, DataBase);
        p.ld(32, 24, DataBase);
        p.vv(F6Sadd, 0, 24, 24);
        p.csrr(CsrVxsat);
        p.fvf(F6Fmacc, 16, 8, f32(4.0));
        p.abort_after(2);
        save(16, 8);
      end
      default: ;
    endcase
    env.add_final(p);
  endfunction

  virtual function void check_end();
    if (name == "dr3") begin
      env.log.check(env.core_fflags == 5'b01000, $sformatf(
                    "dr3: stimulus vfdiv with one zero divisor, interrupted and resumed, expected fflags DZ only (0x08), seen 0x%0h",
                    env.core_fflags
                    ));
    end
  endfunction
endclass

// Resets: alone, in mid-traffic, and an issue in the first cycle after reset
class bv_test_reset extends bv_test_stream;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
    watch_releases = 1;
  endfunction

  function void smoke_prog(bv_prog q);
    bv_prog keep = p;
    p = q;
    env.init_random(DataBase + 64'h8000, 512);
    // state the unit holds after reset
    p.csrr(CsrVl);
    p.csrr(CsrVtype);
    p.csrr(CsrVstart);
    p.csrr(CsrVxrm);
    p.csrr(CsrVxsat);
    p.vset(vlmax(32, 0), 32, 0);
    p.ld(32, 1, DataBase + 64'h8000);
    p.ld(32, 2, DataBase + 64'h8100);
    p.vv(F6Add, 3, 2, 1);
    p.st(32, 3, ResBase);
    save(3, 1);
    p = keep;
  endfunction

  // Traffic that leaves vxrm and vxsat set, then an LMUL 8 divide with ALU work behind it and
  // an abort over the divide, for a reset while quiesced_o is high
  function void quiesce_prog();
    env.add_reg_init(p);
    p.vset(vlmax(8, 0), 8, 0);
    p.csrw(CsrVxrm, 3);
    p.vx(F6Sadd, 1, 2, 64'h7f);
    p.check("before the abort");
    p.vset(vlmax(64, 3), 64, 3);
    p.mvv(F6Divu, 16, 24, 8);
    p.vv(F6Add, 8, 8, 24);
    p.vv(F6Xor, 24, 24, 8);
    p.abort_after(6);
  endfunction

  virtual function void build();
    if (name == "reset_quiesced") quiesce_prog();
    if (name inside {"reset_mid", "reset_mid_first"}) begin
      env.add_reg_init(p);
      env.init_random(DataBase, 16 * 1024);
      stream(200);
      env.axi.r_lat_min = 5;
      env.axi.r_lat_max = 40;
      env.axi.reorder   = 1;
    end
    // the power-on reset is the idle one, and the core offers from the release cycle
    if (name == "reset_first") begin
      smoke_prog(p);
      p.check("after the first release");
      env.load(p);
      offer_edge = 1;
    end
  endfunction

  // Raise rst_ni in the cycle both abort_req_i and quiesced_o are high
  task reset_at_quiesce();
    forever begin
      @(negedge vif.clk);
      #2;
      if (vif.rst_n && vif.abort_req && vif.quiesced) begin
        env.log.note($sformatf("reset of the unit alone at cycle %0d with quiesced_o high",
                               env.cycle));
        return;
      end
    end
  endtask

  // After the reset each test checks the state in the CSRs with its first instructions. The
  // resets of the _first tests and reset_quiesced, and the second one of reset_first, have the
  // core offer exactly in the first cycle issue_ready_o may be high, the others earlier.
  virtual task body();
    bv_prog first = new();
    bv_prog second = new();
    if (name inside {"reset_first", "reset_mid_first", "reset_alone_first", "reset_quiesced"})
      offer_edge = ReleaseEdges + 1;
    case (name)
      "reset_first": begin
        env.run();
        reset_dut(6);
        env.sync_mem();
      end
      "reset_quiesced": begin
        env.load(p);
        fork
          env.run();
          reset_at_quiesce();
        join_any
        disable fork;
        env.log.check(vif.abort_req && vif.quiesced, $sformatf(
                      "reset_quiesced: stimulus abort over an LMUL 8 vdivu.vv, expected quiesced_o high, seen the program end at cycle %0d",
                      env.cycle
                      ));
        reset_unit_alone(6);
        env.sync_mem();
      end
      "reset_alone_first": begin
        smoke_prog(first);
        first.check("before reset");
        env.load(first);
        env.run();
        reset_unit_alone(6);
        env.sync_mem();
      end
      "reset_mid", "reset_mid_first": begin
        env.load(p);
        env.stop_at_cycle = env.cycle + 300 + $urandom_range(300);
        env.run();
        env.log.note($sformatf(
                     "reset asserted in mid-traffic at cycle %0d with %0d instructions in flight",
                     env.cycle,
                     env.inflight.size()
                     ));
        env.stop_at_cycle = -1;
        reset_dut(6);
        env.sync_mem();
      end
      "reset_alone": begin
        // traffic, then a reset of the quiet unit alone
        smoke_prog(first);
        first.check("before reset");
        env.load(first);
        env.run();
        reset_dut(6);
        env.sync_mem();
      end
      default: ;
    endcase
    smoke_prog(second);
    env.add_final(second);
    env.load(second);
    env.run();
  endtask
endclass

// Replay of a Spike commit trace
class bv_test_vtrace extends bv_tb_test;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  static function longint unsigned hexval(string s);
    longint unsigned v = 0;
    for (int i = 0; i < s.len(); i++) begin
      byte c = s[i];
      v = v << 4;
      if (c >= "0" && c <= "9") v |= c - "0";
      else if (c >= "a" && c <= "f") v |= c - "a" + 10;
      else if (c >= "A" && c <= "F") v |= c - "A" + 10;
    end
    return v;
  endfunction

  static function byte unsigned hexbyte(string s, int pos);
    return 8'(hexval(s.substr(pos, pos + 1)));
  endfunction

  virtual function void build();
    string file, line, tag, a, b, c, d;
    int fd, every, count;
    bv_item last;
    if (!$value$plusargs("VTRACE=%s", file)) begin
      env.log.error("vtrace: no +VTRACE=<file> given");
      return;
    end
    if (!$value$plusargs("DUMP_EVERY=%d", every)) every = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      env.log.error({"vtrace: cannot open ", file});
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      a   = "";
      b   = "";
      c   = "";
      d   = "";
      tag = "";
      void'($sscanf(line, "%s %s %s %s %s", tag, a, b, c, d));
      case (tag)
        "M": begin
          byte unsigned bytes[];
          bytes = new[b.len() / 2];
          foreach (bytes[i]) bytes[i] = hexbyte(b, 2 * i);
          env.init_mem(hexval(a), bytes);
        end
        "S": p.sst(hexval(a), int'(hexval(b)), hexval(c));
        "I": begin
          p.frm = 3'(hexval(d));
          last  = p.v(32'(hexval(a)), hexval(b), hexval(c));
          count++;
          if (every != 0 && count % every == 0) begin
            for (int g = 0; g < 4; g++)
            void'(p.v(bv_asm::vsr(8, 5'(8 * g)), env.dump_base + g * vlen));
            p.check($sformatf("after trace instruction %0d", count));
          end
        end
        "R":
        if (last != null) begin
          last.has_res = 1;
          last.res_kind = a;
          last.res = hexval(b);
        end
        "V":
        if (last != null) begin
          bv_vrec_t r;
          r.vreg  = a.atoi();
          r.bytes = new[vlenb];
          foreach (r.bytes[i]) r.bytes[i] = hexbyte(b, b.len() - 2 * (i + 1));
          last.vrecs.push_back(r);
        end
        "C":
        if (last != null) begin
          bv_crec_t r;
          r.name  = a;
          r.value = hexval(b);
          last.crecs.push_back(r);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    measured.push_back($sformatf("vtrace %s: %0d instructions", file, count));
    if (!$test$plusargs("MODEL_ONLY")) env.add_final(p);
  endfunction

  // Reference model alone against the trace, no unit: checks the model itself
  task model_replay();
    bv_ref_model m = env.ref_model;
    int n = 0;
    m.reset();
    foreach (p.items[i]) begin
      bv_item  it = p.items[i];
      bv_exp_t e;
      if (it.kind == ItSst) begin
        m.scalar_store(it.addr, it.size, it.data);
        continue;
      end
      if (it.kind != ItVec) continue;
      n++;
      e = m.exec(it.insn, it.rs1, it.rs2, it.frm);
      env.log.check(e.status == 0, $sformatf(
                    "model: insn 0x%08h (item %0d) raised cause %0d, the trace executed it",
                    it.insn,
                    i,
                    e.cause
                    ));
      if (it.has_res) begin
        if (e.res_known && e.res_kind != 0)
          env.log.check(
              e.res == it.res, $sformatf(
              "model: insn 0x%08h (item %0d) result 0x%0h, trace 0x%0h", it.insn, i, e.res, it.res
              ));
        else env.log.skipped++;
      end
      env.apply_trace(it);
    end
    measured.push_back($sformatf("model-only replay: %0d instructions", n));
  endtask

  virtual task body();
    if ($test$plusargs("MODEL_ONLY")) model_replay();
    else super.body();
    measured.push_back($sformatf("trace register bytes kept unknown because undefined: %0d",
                                 env.trace_undefined));
  endtask

  virtual function void check_end();
  endfunction
endclass

`include "bv_tb_tests_mem.svh"
`include "bv_tb_tests_red.svh"
`include "bv_tb_tests_karev.svh"
`include "bv_tb_tests_qrev.svh"
`include "bv_tb_tests_trev.svh"
`include "bv_tb_tests_tmrev.svh"
`include "bv_tb_tests_rderr.svh"
`include "bv_tb_tests_lrev.svh"
`include "bv_tb_tests_chain.svh"
`include "bv_tb_tests_rf.svh"
`include "bv_tb_tests_fpconv.svh"
`include "bv_tb_tests_drain.svh"

// Test names
class bv_tb_tests;
  static function bv_tb_test create(string name, virtual bv_tb_if tif, int unsigned vlen,
                                    int unsigned dbytes);
    bv_tb_test t;
    bv_test_smoke smoke;
    bv_test_alu alu;
    bv_test_mul mul;
    bv_test_div div;
    bv_test_div9 div9;
    bv_test_fixpt fixpt;
    bv_test_mask mask;
    bv_test_perm perm;
    bv_test_mem_unit mem_unit;
    bv_test_mem_elem mem_elem;
    bv_test_mem_fault mem_fault;
    bv_test_axi_stress axi_stress;
    bv_test_axi_error axi_error;
    bv_test_stream stream;
    bv_test_intr_latency intr;
    bv_test_fault_resume fres;
    bv_test_corner corner;
    bv_test_kernel_a ka;
    bv_test_kernel_b kb;
    bv_test_dr dr;
    bv_test_reset rst;
    bv_test_vtrace vt;
    bv_test_mem memt;
    bv_test_fred fred;
    bv_test_dr9 dr9;
    bv_test_intr_fred intr_fred;
    bv_test_short_stream short_stream;
    bv_test_karev karev;
    bv_test_qrev qrev;
    bv_test_trev trev;
    bv_test_tmrev tmrev;
    bv_test_rderr rderr;
    bv_test_lrev lrev;
    bv_test_chain chain;
    bv_test_rf rf;
    bv_test_fpconv fpconv;
    bv_test_drain drain;
    case (name)
      "smoke": begin
        smoke = new(name, tif, vlen, dbytes);
        t = smoke;
      end
      "alu": begin
        alu = new(name, tif, vlen, dbytes);
        t   = alu;
      end
      "mul": begin
        mul = new(name, tif, vlen, dbytes);
        t   = mul;
      end
      "div": begin
        div = new(name, tif, vlen, dbytes);
        t   = div;
      end
      "div9": begin
        div9 = new(name, tif, vlen, dbytes);
        t = div9;
      end
      "fixpt": begin
        fixpt = new(name, tif, vlen, dbytes);
        t = fixpt;
      end
      "mask": begin
        mask = new(name, tif, vlen, dbytes);
        t = mask;
      end
      "perm": begin
        perm = new(name, tif, vlen, dbytes);
        t = perm;
      end
      "mem_unit": begin
        mem_unit = new(name, tif, vlen, dbytes);
        t = mem_unit;
      end
      "mem_elem": begin
        mem_elem = new(name, tif, vlen, dbytes);
        t = mem_elem;
      end
      "mem_fault": begin
        mem_fault = new(name, tif, vlen, dbytes);
        t = mem_fault;
      end
      "axi_stress": begin
        axi_stress = new(name, tif, vlen, dbytes);
        t = axi_stress;
      end
      "axi_error": begin
        axi_error = new(name, tif, vlen, dbytes);
        t = axi_error;
      end
      "random": begin
        stream = new(name, tif, vlen, dbytes);
        t = stream;
      end
      "intr_latency": begin
        intr = new(name, tif, vlen, dbytes);
        t = intr;
      end
      "fault_resume": begin
        fres = new(name, tif, vlen, dbytes);
        t = fres;
      end
      "corner": begin
        corner = new(name, tif, vlen, dbytes);
        t = corner;
      end
      "kernel_a", "dr14": begin
        ka = new(name, tif, vlen, dbytes);
        t  = ka;
      end
      "kernel_b", "dr8": begin
        kb = new(name, tif, vlen, dbytes);
        t  = kb;
      end
      "dr1", "dr2", "dr3", "dr4", "dr5", "dr6", "dr7", "dr10", "dr11", "dr12", "rev1",
          "rev2", "rev3", "rev4", "rev5": begin
        dr = new(name, tif, vlen, dbytes);
        t  = dr;
      end
      "reset_alone", "reset_mid", "reset_first", "reset_mid_first", "reset_alone_first",
          "reset_quiesced": begin
        rst = new(name, tif, vlen, dbytes);
        t   = rst;
      end
      "vtrace": begin
        vt = new(name, tif, vlen, dbytes);
        t  = vt;
      end
      "mem_seg_page", "mem_fof", "mem_probe", "mem_idx_resume", "mem_axi_err",
          "mem_rate_stride", "mem_rate_index", "mem_rate_seg", "mem_reads_out", "mem_xlat_out",
          "mem_elem_overlap", "mem_elem_gap": begin
        memt = new(name, tif, vlen, dbytes);
        t = memt;
      end
      "fred", "fred_model": begin
        fred = new(name, tif, vlen, dbytes);
        t = fred;
      end
      "dr9": begin
        dr9 = new(name, tif, vlen, dbytes);
        t   = dr9;
      end
      "intr_fred": begin
        intr_fred = new(name, tif, vlen, dbytes);
        t = intr_fred;
      end
      "short_stream": begin
        short_stream = new(name, tif, vlen, dbytes);
        t = short_stream;
      end
      "karev_abort", "karev_fault", "karev_partial", "karev_bank", "karev_v0",
          "karev_waw", "karev_starve", "karev_load_waw": begin
        karev = new(name, tif, vlen, dbytes);
        t = karev;
      end
      "qrev_raw", "qrev_war", "qrev_waw", "qrev_full", "qrev_intr", "qrev_empty", "qrev_vset",
          "qrev_units", "qrev_budget", "qrev_reset", "qrev_starve", "qrev_late", "qrev_intr_mix",
          "qrev_abort_ctx", "qrev_readpat": begin
        qrev = new(name, tif, vlen, dbytes);
        t = qrev;
      end
      "trev_v0", "trev_v0_abort", "trev_war", "trev_window", "trev_mlogic", "trev_pend",
          "trev_abort": begin
        trev = new(name, tif, vlen, dbytes);
        t = trev;
      end
      "dr16_rd_err", "dr18_flush", "intr_mask_chain", "store_rate", "intr_store_run",
          "tmrev_bank", "tmrev_full_abort": begin
        tmrev = new(name, tif, vlen, dbytes);
        t = tmrev;
      end
      "dr73_rd_err_order": begin
        rderr = new(name, tif, vlen, dbytes);
        t = rderr;
      end
      "lrev_fof_err", "lrev_wperm_err", "lrev_wperm_abort", "lrev_two_err", "lrev_v0_err",
          "lrev_xlat_flush", "lrev_lookahead_order", "lrev_lookahead_err", "lrev_compress_intr",
          "lrev_fred_budget", "lrev_reset_err": begin
        lrev = new(name, tif, vlen, dbytes);
        t = lrev;
      end
      "chain_lsu", "chain_mask", "chain_perm": begin
        chain = new(name, tif, vlen, dbytes);
        t = chain;
      end
      "rf_hop_lsu", "rf_hop_fma", "rf_hop_mask", "rf_hop_perm", "rf_ra1", "rf_ra2", "rf_ra3": begin
        rf = new(name, tif, vlen, dbytes);
        t  = rf;
      end
      "fpconv16", "fpconv32", "fpconv16_trap", "nanbox", "fpconv_model": begin
        fpconv = new(name, tif, vlen, dbytes);
        t = fpconv;
      end
      "drain_aw_held", "drain_reset", "drain_seg", "drain_xlat", "drain_store_rate",
          "drain_store_read", "drain_ar_held": begin
        drain = new(name, tif, vlen, dbytes);
        t = drain;
      end
      default: begin
        $display("unknown test %s", name);
        $display("0 passed, 1 failed");
        $fatal(1);
      end
    endcase
    return t;
  endfunction
endclass
