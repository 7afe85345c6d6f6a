// Quiesce with committed stores, translations and reads still on their way, and streams of
// stores that read one register

class bv_test_drain extends bv_tb_test;
  localparam longint unsigned HeldBase = 64'h8000_0000;
  localparam longint unsigned SegBase = 64'h8400_0000;
  localparam longint unsigned XlatBase = 64'h9000_0000;
  localparam longint unsigned RateBase = 64'h8800_0000;
  localparam longint unsigned ReadBase = 64'h8c00_0000;
  localparam longint unsigned ArBase = 64'h9400_0000;
  // bytes of a drain_ar_held case, rewritten while the unit is quiesced
  localparam int ArCaseBytes = 'h6000;
  // cycles AW, W and AR stay stalled after the abort, past the 96 of the interrupt bound
  localparam int Stall = 120;
  // cycles W stays stalled after the store of v0 commits
  localparam int ReadStall = 200;

  typedef struct {
    string           label;
    longint          start;
    bv_item          store;
    bv_item          readers[$];        // instructions that read the store's data register
    bit              hold_aw;           // AWREADY low from the mark until the release
    bit              hold_w;
    bit              hold_ar;
    bit              reset_at_quiesce;  // the unit is reset alone at quiesce instead of resumed
    longint unsigned base;              // virtual base of the case's loads
    int              delay;             // cycles from the trigger to abort_req_i
    int              beats;             // W beats of the case
    longint unsigned lo;                // physical bytes of the case's store
    longint unsigned hi;
    int              stride;            // segment or element stride of the store, in bytes
    int              fields;
    int              field_bytes;
    int              vl;
    // seen at the ports
    longint          trigger;
    longint          abort_cycle;
    longint          quiesce_cycle;
    longint          release_cycle;
    int              aw_n;
    int              w_n;
    longint          w_cycles[$];
    int              vstart;            // interrupted response of the store, -1 for none
    int              writes_at_abort;
    int              xlat_at_abort;
    bit              early_quiesce;
    bit              closed;            // the unit was reset after the case
    // AR and translation offers over the abort
    bit              ar_at_abort;
    bit              ar_kept;           // an AR was offered in the cycle quiesced_o rose
    bv_axi_ax_t      ar_kept_req;
    longint          ar_kept_taken;
    int              ar_kept_beats;     // R beats of the kept AR
    bit              xlat_kept;
    bv_xlat_req_t    xlat_kept_req;
    longint          xlat_kept_taken;
    int              rule_errors;
    longint          rewrite_cycle;
  } bv_drain_case_t;

  bv_drain_case_t cases[$];
  int cur = -1;
  longint seen_mark = -1;
  bit abort_q;
  // AR left waiting in the cycle before, for the AXI rule
  bit ar_wait_q;
  bv_axi_ax_t ar_q;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void open_case(string label, int delay = 0);
    bv_drain_case_t c;
    c.label = label;
    c.start = -1;
    c.delay = delay;
    c.trigger = -1;
    c.abort_cycle = -1;
    c.quiesce_cycle = -1;
    c.release_cycle = -1;
    c.vstart = -1;
    c.writes_at_abort = -1;
    c.xlat_at_abort = -1;
    c.ar_kept_taken = -1;
    c.xlat_kept_taken = -1;
    c.rewrite_cycle = -1;
    cases.push_back(c);
    p.mark(label);
    // the case's ready levels are set at the mark, before the store is sent
    p.wait_cycles(2);
  endfunction

  function void store_range(longint unsigned va, int bytes);
    cases[$].lo = env.pages.pa(va);
    cases[$].hi = env.pages.pa(va + bytes - 1);
  endfunction

  function bit in_case(longint unsigned pa);
    return pa >= (cases[cur].lo & ~64'(env.dbytes - 1)) && pa <= cases[cur].hi;
  endfunction

  // Committed AW and W beats of a unit-stride store held by the interconnect, with the abort in
  // the cycles after its commit response
  function void aw_held();
    env.add_reg_init(p);
    env.quiesce_hold = 40;
    env.abort_bound  = Stall + 96;
    for (int held = 0; held < 2; held++)
    for (int k = 0; k < 3; k++) begin
      int delay[3] = '{1, 4, 12};
      longint unsigned va = HeldBase + 8192 * (3 * held + k);
      open_case($sformatf(
                "vse32.v v8 at e32 m8 with %s held low, abort %0d cycles after its commit response",
                held == 0 ? "AWREADY and WREADY" : "WREADY",
                delay[k]
                ), delay[k]);
      cases[$].hold_aw = held == 0;
      cases[$].hold_w  = 1;
      cases[$].beats   = 16;
      store_range(va, 512);
      p.vset(128, 32, 3);
      p.st(32, 8, va);
      cases[$].store = p.items[$];
      p.check($sformatf("case %0d", cases.size() - 1));
    end
    p.mark("end of the cases");
    env.add_final(p);
  endfunction

  // The same store with AW and W held, and a reset of the unit alone once quiesced_o is high and
  // nothing is outstanding on AXI or the translation port. The handler then reads the stored
  // bytes with scalar loads and a vector load.
  function void reset_prog(bv_prog q, int k);
    longint unsigned va = HeldBase + 64'h10_0000 + 8192 * k;
    bv_prog keep = p;
    p = q;
    // the register file is undefined after a reset
    env.add_reg_init(p);
    open_case($sformatf(
              "vse32.v v8 at e32 m8 with AWREADY and WREADY held low, abort %0d cycles after its commit response, reset at quiesce",
              1 + 3 * k
              ), 1 + 3 * k);
    cases[$].hold_aw = 1;
    cases[$].hold_w = 1;
    cases[$].reset_at_quiesce = 1;
    cases[$].beats = 16;
    store_range(va, 512);
    p.vset(128, 32, 3);
    p.st(32, 8, va);
    cases[$].store = p.items[$];
    // keeps the core model running until the abort
    p.wait_cycles(40);
    p = keep;
  endfunction

  function void after_reset(bv_prog q, int k, bit last);
    longint unsigned va = HeldBase + 64'h10_0000 + 8192 * k;
    for (int b = 0; b < 512; b += 104) q.sld(va + b, 8);
    q.sld(va + 504, 8);
    q.vset(128, 32, 3);
    q.ld(32, 16, va);
    q.st(32, 16, va + 4096);
    q.check($sformatf("after reset %0d", k));
    if (last) env.add_final(q);
  endfunction

  // Wait for quiesced_o in a case that ends in a reset, with nothing outstanding or offered on
  // the AXI and translation ports, releasing the held channels after the stall
  task quiesce_for_reset(output bit reached);
    reached = 0;
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      watch_cycle();
      if (cur >= 0 && cur < cases.size() && cases[cur].reset_at_quiesce &&
          cases[cur].abort_cycle >= 0 && cases[cur].release_cycle >= 0 && vif.abort_req &&
          vif.quiesced && ports_idle()) begin
        reached = 1;
        return;
      end
    end
  endtask

  // An LMUL 8 vdivu.vx that the abort interrupts, with three masked loads behind it whose reads
  // wait on ARREADY, held low from the start of the case until Stall cycles after the abort. The
  // indexed load comes first in the even cases and last in the odd ones. Case 4 has a single
  // load of one element instead, so that one AR is left to send at the abort. Every case but the
  // last of a round is resumed, and the loads' bytes are rewritten once the reads sent at quiesce
  // have returned, so stale R data that reached a register or a resumed load would differ from
  // the model.
  function void ar_held_prog(bv_prog q, int k);
    int delay[2][6] = '{'{1, 4, 12, 30, 1, 6}, '{2, 8, 20, 40, 1, 3}};
    bv_prog keep = p;
    p = q;
    env.add_reg_init(p);
    if (k == 0) begin
      longint unsigned offs[];
      offs = new[32];
      foreach (offs[i]) offs[i] = (i % 4) * 4096 + 36 * i;
      env.init_words(IdxBase, 4, offs);
    end
    void'(p.v(bv_asm::vlr(2, 5'd28, 32), IdxBase));
    for (int c = 0; c < 6; c++) begin
      longint unsigned va = ArBase + 64'h1_0000 * cases.size();
      bit last = c == 5;
      bit single = c == 4;
      bit indexed_first = c % 2 == 0;
      string loads = "vluxei32.v v2 and two vle32.v";
      string ending = "";
      if (!indexed_first) loads = "two vle32.v and vluxei32.v v2";
      if (single && k == 0) loads = "vluxei32.v v2 of one element";
      if (single && k == 1) loads = "vle32.v v4 of one element";
      if (last) ending = ", reset at quiesce";
      open_case($sformatf(
                "vdivu.vx at e32 m8, then %s behind ARREADY held low, abort %0d cycles after the first AR%s",
                loads,
                delay[k][c],
                ending
                ), delay[k][c]);
      cases[$].hold_ar = 1;
      cases[$].reset_at_quiesce = last;
      cases[$].base = va;
      env.init_random(va, ArCaseBytes);
      p.vset(128, 32, 3);
      p.mvx(F6Divu, 16, 24, 3);
      if (single) begin
        p.vset(1, 32, 1);
        if (k == 0) void'(p.v(bv_asm::vlx(32, 5'd2, 5'd28), va + 'h2000));
        else p.ld(32, 4, va + 8);
      end else begin
        p.vset(24, 32, 1);
        if (indexed_first) void'(p.v(bv_asm::vlx(32, 5'd2, 5'd28, 0), va + 'h2000));
        p.ld(32, 4, va + 8, 0);
        p.ld(32, 6, va + 'h1000 + 8, 0);
        if (!indexed_first) void'(p.v(bv_asm::vlx(32, 5'd2, 5'd28, 0), va + 'h2000));
      end
      if (last) begin
        // keeps the core model running until the abort
        p.wait_cycles(40);
        break;
      end
      p.check($sformatf("case %0d", cases.size() - 1));
      save(2, 2);
      save(4, 2);
      save(6, 2);
    end
    p = keep;
  endfunction

  // Unmasked loads, because v0 is undefined after the reset, and stores of what they read
  function void ar_after_reset(bv_prog q, int k, bit last);
    longint unsigned va = cases[$].base;
    void'(q.v(bv_asm::vlr(2, 5'd28, 32), IdxBase));
    q.vset(24, 32, 1);
    void'(q.v(bv_asm::vlx(32, 5'd2, 5'd28), va + 'h2000));
    q.ld(32, 4, va + 8);
    q.st(32, 2, va + 'h8000);
    q.st(32, 4, va + 'h9000);
    q.check($sformatf("after reset %0d", k));
    if (last) env.add_final(q);
  endfunction

  // vsseg3e16.v across a page with eight single-beat writes outstanding, B 30 cycles after WLAST,
  // and the abort 1 to 36 cycles after the store's 16th AW
  function void seg_store();
    env.add_reg_init(p);
    env.use_shadow   = 1;
    env.quiesce_hold = 40;
    for (int d = 1; d <= 36; d++) begin
      longint unsigned va = SegBase + 8192 * d + 4096 - 32;
      open_case($sformatf(
                "vsseg3e16.v v8 32 bytes below a page, vl 40, abort %0d cycles after its 16th AW", d
                ), d);
      cases[$].stride = 6;
      cases[$].fields = 3;
      cases[$].field_bytes = 2;
      cases[$].vl = 40;
      store_range(va, 240);
      p.vset(40, 16, 1);
      p.st(16, 8, va, 1, 2);
      cases[$].store = p.items[$];
      p.check($sformatf("case %0d", cases.size() - 1));
    end
    p.mark("end of the cases");
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
    env.axi.b_lat = 30;
  endfunction

  // vsuxei32.v with a page per element, then vsse32.v across pages, against a TLB that takes
  // every request at once and answers 30 cycles later, with the abort swept over their run
  function void xlat_held();
    longint unsigned offs[];
    env.add_reg_init(p);
    env.use_shadow = 1;
    env.quiesce_hold = 40;
    offs = new[32];
    foreach (offs[i]) offs[i] = i * 4096 + 4 * ((i * 13 + 2) % 1000);
    env.init_words(IdxBase, 4, offs);
    void'(p.v(bv_asm::vlr(2, 5'd24, 32), IdxBase));
    for (int d = 1; d <= 600; d += 10) begin
      longint unsigned va = XlatBase + 64'h4_0000 * cases.size();
      open_case($sformatf(
                "vsuxei32.v v8 on 32 pages and vsse32.v v16 by 300 bytes, abort %0d cycles after the first translation",
                d
                ), d);
      store_range(va, 40 * 4096);
      p.vset(32, 32, 1);
      void'(p.v(bv_asm::vsx(32, 5'd8, 5'd24), va));
      cases[$].store = p.items[$];
      void'(p.v(bv_asm::vsse(32, 5'd16), va + 36 * 4096 - 4000, 300));
      p.check($sformatf("case %0d", cases.size() - 1));
    end
    p.mark("end of the cases");
    env.add_final(p);
    env.tlb.lat_min = 30;
    env.tlb.lat_max = 30;
  endfunction

  // Sixteen unit-stride stores of one register group, of 1, 2 and 4 EGs, with AW, W and B never
  // stalled
  function void store_rate();
    int egs[3] = '{1, 2, 4};
    env.add_reg_init(p);
    for (int s = 0; s < 3; s++) begin
      open_case($sformatf("16 vse32.v v8 of %0d EG%s each at e32 m8", egs[s], egs[s] == 1 ? "" : "s"
                ));
      cases[$].beats = 16 * egs[s];
      p.vset(8 * egs[s], 32, 3);
      for (int k = 0; k < 16; k++) p.st(32, 8, RateBase + 8192 * s + 32 * egs[s] * k);
      p.check($sformatf("stream %0d", s));
    end
    p.mark("end of the cases");
    env.add_final(p);
    env.axi.b_lat   = 2;
    env.tlb.lat_min = 1;
    env.tlb.lat_max = 1;
  endfunction

  localparam longint unsigned ReadElemBase = 64'h8c10_0000;
  // registers read by vmv.x.s behind an element-path store (v9 only behind the segment store)
  localparam int ReadRegs[5] = '{20, 21, 13, 8, 9};
  // form of the element-path store of a case, which may wait for W room
  string elem_form[int];

  // A store of v0 kept from finishing by two LMUL 8 stores in front while WREADY is low, then
  // masked instructions and readers of the stored registers that return a scalar, and a writer
  // of v0 last
  function void store_read();
    env.add_reg_init(p);
    for (int r = 0; r < 2; r++) begin
      longint unsigned va = ReadBase + 8192 * r;
      open_case($sformatf("vse32.v v0 behind two LMUL 8 stores with WREADY held low, round %0d", r
                ));
      cases[$].hold_w = 1;
      p.vset(128, 32, 3);
      p.st(32, 16, va);
      p.st(32, 24, va + 512);
      p.vset(16, 32, 0);
      if (r == 0) p.st(32, 0, va + 1024);
      else void'(p.v(bv_asm::vsm(5'd0), va + 1024));
      cases[$].store = p.items[$];
      void'(p.v(bv_asm::opv(F6Wxunary0, 0, 5'd4, UnCpop, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
      void'(p.v(bv_asm::opv(F6Wxunary0, 0, 5'd5, UnFirst, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd0, UnCpop, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
      p.vv(F6Add, 20, 8, 12, 0);
      p.mvx(F6Slide1down, 21, 20, 0, 0);
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd20, UnMvXS, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'd24, UnMvXS, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
      p.mvv(F6Mxor, 0, 0, 1);
      p.st(32, 20, va + 1536);
      p.st(32, 21, va + 1600);
      p.check($sformatf("round %0d", r));
      save(0, 1);
    end

    // indices of vsuxei32.v, one beat each
    env.init_words(ReadElemBase + 64'h8_0000, 4, '{200, 8, 460, 96, 332, 40});
    p.vset(6, 32, 0);
    p.ld(32, 24, ReadElemBase + 64'h8_0000);

    for (int form = 0; form < 3; form++)
    for (int beats = 1; beats <= 16; beats++) store_read_elem(form, beats);
    p.mark("end of the cases");
    env.add_final(p);
  endfunction

  // An element-path store of six pieces behind a unit-stride store of 1 to 16 beats with WREADY
  // held low, so that the write path fills before, at or after the store's last piece. Readers of
  // its data registers and of v13, whose EGs share the banks of v8, write other registers, and a
  // writer of v8 comes last.
  function void store_read_elem(int form, int beats);
    string forms[3] = '{"vsse32.v v8 by 68 bytes", "vsuxei32.v v8 by v24", "vsseg3e32.v v8"};
    longint unsigned va = ReadElemBase + 8192 * cases.size();
    open_case(
        $sformatf(
        "%s of 6 pieces behind vse32.v v0 of %0d beats with WREADY held low", forms[form], beats));
    cases[$].hold_w = 1;
    elem_form[cases.size()-1] = forms[form];
    p.vset(8 * beats, 32, 3);
    p.st(32, 0, va);

    // store of six single-beat pieces
    p.vset(form == 2 ? 2 : 6, 32, 0);
    case (form)
      0: void'(p.v(bv_asm::vsse(32, 5'd8), va + 4096, 68));
      1: void'(p.v(bv_asm::vsx(32, 5'd8, 5'd24), va + 4096));
      default: p.st(32, 8, va + 4096, 1, 2);
    endcase
    cases[$].store = p.items[$];

    // readers
    p.vset(16, 32, 0);
    p.vv(F6Add, 20, 8, 13);
    cases[$].readers.push_back(p.items[$]);
    p.mvx(F6Slide1down, 21, form == 2 ? 10 : 8, 0);
    cases[$].readers.push_back(p.items[$]);
    foreach (ReadRegs[i]) begin
      if (ReadRegs[i] == 9 && form != 2) continue;
      void'(p.v(bv_asm::opv(F6Wxunary0, 1, 5'(ReadRegs[i]), UnMvXS, F3Mvv, 5'd10)));
      cases[$].readers.push_back(p.items[$]);
    end

    // writer of the data register
    p.vi(F6Add, 8, 8, 1);
    p.st(32, 20, va + 1024);
    p.st(32, 21, va + 1088);
    p.check($sformatf("case %0d", cases.size() - 1));
  endfunction

  virtual function void build();
    case (name)
      "drain_aw_held": aw_held();
      "drain_reset", "drain_ar_held": ;
      "drain_seg": seg_store();
      "drain_xlat": xlat_held();
      "drain_store_rate": store_rate();
      "drain_store_read": store_read();
      default: env.log.error({"unknown test ", name});
    endcase
  endfunction

  virtual task body();
    if (name == "drain_reset") begin
      reset_body();
      return;
    end
    if (name == "drain_ar_held") begin
      ar_held_body();
      return;
    end
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Every program but the first begins after a reset of the unit alone, which also resets the
  // core model, and every run but the last ends at such a reset. A run that ends with its program
  // leaves that cycle undriven, so a further run without a reset between would see the
  // handshakes of the cycle before again at the next edge.
  task reset_body();
    bv_prog prog = new();
    env.quiesce_hold = 400;
    env.abort_bound  = Stall + 96;
    reset_prog(prog, 0);
    for (int k = 0; k < 2; k++) begin
      bv_prog next = new();
      bit reached;
      env.load(prog);
      fork
        env.run();
        quiesce_for_reset(reached);
      join_any
      disable fork;
      env.log.check(reached, $sformatf(
                    "%s: expected quiesced_o with nothing outstanding, seen none by cycle %0d",
                    cases[k].label,
                    env.cycle
                    ));
      if (!reached) return;
      env.log.note($sformatf("%s: reset of the unit alone at cycle %0d", cases[k].label, env.cycle
                   ));
      reset_unit_alone(6);
      cases[k].closed = 1;
      env.axi.aw_ready_pct = 100;
      env.axi.w_ready_pct = 100;
      after_reset(next, k, k == 1);
      if (k == 0) reset_prog(next, 1);
      prog = next;
    end
    env.load(prog);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Every program but the first begins after a reset of the unit alone, and every run but the
  // last ends at one. A run that ends with its program leaves the ports at the drive of the cycle
  // before, so a further run straight after it would repeat that cycle's handshakes at the next
  // edge.
  task ar_held_body();
    bv_prog prog = new();
    env.quiesce_hold = 400;
    env.abort_bound  = Stall + 96;
    ar_held_prog(prog, 0);
    for (int k = 0; k < 2; k++) begin
      bv_prog next = new();
      bit reached;
      env.load(prog);
      fork
        env.run();
        quiesce_for_reset(reached);
      join_any
      disable fork;
      env.log.check(reached, $sformatf(
                    "%s: expected quiesced_o with nothing outstanding or offered, seen none by cycle %0d",
                    cases[$].label,
                    env.cycle
                    ));
      if (!reached) return;
      env.log.note($sformatf("%s: reset of the unit alone at cycle %0d", cases[cur].label, env.cycle
                   ));
      reset_unit_alone(6);
      cases[cur].closed = 1;
      ar_wait_q = 0;
      env.axi.ar_ready_pct = 100;
      ar_after_reset(next, k, k == 1);
      if (k == 0) ar_held_prog(next, 1);
      prog = next;
    end
    env.load(prog);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      watch_cycle();
    end
  endtask

  // Sampled after the drive of the cycle, where the environment samples
  function void watch_cycle();
    bit aw_fire = vif.axi_req.aw_valid && vif.axi_rsp.aw_ready;
    bit w_fire = vif.axi_req.w_valid && vif.axi_rsp.w_ready;
    bit commit_fire = vif.commit_valid && vif.commit_ready;
    bit both = vif.abort_req && vif.quiesced;
    bit ours;
    if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
      seen_mark = env.mark_cycle;
      cur++;
      if (cur < cases.size()) begin
        cases[cur].start = env.cycle;
        env.axi.aw_ready_pct = cases[cur].hold_aw ? 0 : 100;
        env.axi.w_ready_pct = cases[cur].hold_w ? 0 : 100;
        env.axi.ar_ready_pct = cases[cur].hold_ar ? 0 : 100;
      end
    end
    if (cur < 0 || cur >= cases.size() || cases[cur].closed) begin
      abort_q   = vif.abort_req;
      ar_wait_q = 0;
      return;
    end
    ours = commit_fire && env.inflight.size() != 0 && env.inflight[0].item == cases[cur].store;

    // the quiesce checks see the handshakes of the cycles before
    if (both && cases[cur].quiesce_cycle < 0 && cases[cur].abort_cycle >= 0) begin
      cases[cur].quiesce_cycle = env.cycle;
      if (name inside {"drain_seg"}) check_segments();
    end
    if (both && name inside {"drain_aw_held", "drain_reset"} && !cases[cur].early_quiesce &&
        (cases[cur].aw_n < 1 || cases[cur].w_n < cases[cur].beats)) begin
      cases[cur].early_quiesce = 1;
      env.log.error($sformatf(
                    "%s: expected quiesced_o only once the committed store's AW and W beats have left, seen it high at cycle %0d, %0d cycles after abort_req_i, with %0d of 1 AW and %0d of %0d W beats sent",
                    cases[cur].label,
                    env.cycle,
                    env.cycle - cases[cur].abort_cycle,
                    cases[cur].aw_n,
                    cases[cur].w_n,
                    cases[cur].beats
                    ));
    end

    // abort triggers
    if (ours && rsp_status() == RspCommitted && name inside {"drain_aw_held", "drain_reset"} &&
        cases[cur].trigger < 0) begin
      cases[cur].trigger = env.cycle;
      env.abort_wanted = 1;
      env.abort_at = env.cycle + cases[cur].delay;
    end
    if (name == "drain_seg" && aw_fire && in_case(
            vif.axi_req.aw.addr
        ) && cases[cur].aw_n == 15 && cases[cur].trigger < 0) begin
      cases[cur].trigger = env.cycle;
      env.abort_wanted = 1;
      env.abort_at = env.cycle + cases[cur].delay;
    end
    if (name == "drain_xlat" && vif.xlat_req_valid && vif.xlat_req_ready &&
        cases[cur].trigger < 0) begin
      cases[cur].trigger = env.cycle;
      env.abort_wanted = 1;
      env.abort_at = env.cycle + cases[cur].delay;
    end
    if (name == "drain_ar_held" && vif.axi_req.ar_valid && cases[cur].trigger < 0) begin
      cases[cur].trigger = env.cycle;
      env.abort_wanted = 1;
      env.abort_at = env.cycle + cases[cur].delay;
    end
    if (vif.abort_req && !abort_q && cases[cur].abort_cycle < 0 && cases[cur].trigger >= 0) begin
      cases[cur].abort_cycle = env.cycle;
      cases[cur].writes_at_abort = env.axi.writes_out;
      cases[cur].xlat_at_abort = env.tlb.pending.size();
      cases[cur].ar_at_abort = vif.axi_req.ar_valid;
    end
    abort_q = vif.abort_req;

    // stalled channels come back after the stall, or once the reset is over
    if (cases[cur].abort_cycle >= 0 && cases[cur].release_cycle < 0 &&
        env.cycle >= cases[cur].abort_cycle + Stall && name != "drain_store_read") begin
      cases[cur].release_cycle = env.cycle;
      env.axi.aw_ready_pct = 100;
      env.axi.w_ready_pct = 100;
      env.axi.ar_ready_pct = 100;
    end
    if (name == "drain_store_read" && ours && rsp_status() == RspCommitted &&
        cases[cur].release_cycle < 0) begin
      cases[cur].trigger = env.cycle;
    end
    // WREADY comes back after the stall, or anyway once the store of v0 has had 1,000 cycles
    if (name == "drain_store_read" && cases[cur].release_cycle < 0 &&
        (cases[cur].trigger >= 0 && env.cycle >= cases[cur].trigger + ReadStall ||
         env.cycle >= cases[cur].start + 1000)) begin
      cases[cur].release_cycle = env.cycle;
      env.axi.w_ready_pct = 100;
    end

    if (ours && rsp_status() == RspInterrupted) cases[cur].vstart = int'(vif.commit_rsp.vstart);
    if (aw_fire && (cases[cur].lo == 0 || in_case(vif.axi_req.aw.addr))) cases[cur].aw_n++;
    if (w_fire) begin
      cases[cur].w_n++;
      cases[cur].w_cycles.push_back(env.cycle);
    end
    if (name == "drain_ar_held") watch_ar_held();
  endfunction

  // Nothing outstanding or offered on the AXI and translation ports, in either direction
  function bit ports_idle();
    return env.axi.reads_out == 0 && env.axi.writes_out == 0 && env.axi.wbeats.size() == 0 &&
        env.tlb.pending.size() == 0 && !vif.axi_req.ar_valid && !vif.axi_req.aw_valid &&
        !vif.axi_req.w_valid && !vif.axi_rsp.r_valid && !vif.axi_rsp.b_valid &&
        !vif.xlat_req_valid && !vif.xlat_rsp_valid;
  endfunction

  // The first three breaches of a case are listed, and every one fails the test
  function void ar_rule_error(string what);
    cases[cur].rule_errors++;
    if (cases[cur].rule_errors <= 3)
      env.log.error($sformatf(
                    "%s: %s at cycle %0d (abort at cycle %0d, quiesced_o at cycle %0d)",
                    cases[cur].label,
                    what,
                    env.cycle,
                    cases[cur].abort_cycle,
                    cases[cur].quiesce_cycle
                    ));
    else env.log.failed++;
  endfunction

  // While abort_req_i and quiesced_o are both high, only an AR or translation request offered
  // in the cycle quiesced_o rose may be high, unchanged, until its handshake
  function void watch_ar_held();
    bit both = vif.abort_req && vif.quiesced;
    bit ar_fire = vif.axi_req.ar_valid && vif.axi_rsp.ar_ready;
    bit xlat_fire = vif.xlat_req_valid && vif.xlat_req_ready;
    bit rise = both && cases[cur].quiesce_cycle == env.cycle;

    // AXI rule on AR
    if (ar_wait_q && !vif.axi_req.ar_valid)
      ar_rule_error($sformatf("AR (addr 0x%0h) withdrawn before its handshake", ar_q.addr));
    else if (ar_wait_q && vif.axi_req.ar != ar_q)
      ar_rule_error($sformatf(
                    "AR payload changed from addr 0x%0h to 0x%0h before its handshake",
                    ar_q.addr,
                    vif.axi_req.ar.addr
                    ));
    ar_wait_q = vif.axi_req.ar_valid && !vif.axi_rsp.ar_ready;
    ar_q = vif.axi_req.ar;

    if (rise) begin
      cases[cur].ar_kept = vif.axi_req.ar_valid;
      cases[cur].ar_kept_req = vif.axi_req.ar;
      cases[cur].xlat_kept = vif.xlat_req_valid;
      cases[cur].xlat_kept_req = vif.xlat_req;
    end
    if (both && !rise && cases[cur].quiesce_cycle >= 0) begin
      if (vif.axi_req.ar_valid && (!cases[cur].ar_kept || cases[cur].ar_kept_taken >= 0))
        ar_rule_error($sformatf(
                      "ARVALID high (addr 0x%0h id %0d) while abort_req_i and quiesced_o are both high, %s",
                      vif.axi_req.ar.addr,
                      vif.axi_req.ar.id,
                      cases[cur].ar_kept ? $sformatf(
                          "after the AR offered at quiesce was taken at cycle %0d",
                          cases[cur].ar_kept_taken
                      ) : "with no AR offered at quiesce"
                      ));
      if (vif.xlat_req_valid && (!cases[cur].xlat_kept || cases[cur].xlat_kept_taken >= 0))
        ar_rule_error($sformatf(
                      "xlat_req_valid_o high (vpn 0x%0h) while abort_req_i and quiesced_o are both high",
                      vif.xlat_req.vpn
                      ));
    end
    if (both && cases[cur].quiesce_cycle >= 0) begin
      if (vif.axi_req.aw_valid)
        ar_rule_error($sformatf(
                      "AWVALID high (addr 0x%0h) while abort_req_i and quiesced_o are both high",
                      vif.axi_req.aw.addr
                      ));
      if (vif.axi_req.w_valid)
        ar_rule_error("WVALID high while abort_req_i and quiesced_o are both high");
    end

    // the kept offers and the R data of the kept AR
    if (cases[cur].ar_kept && cases[cur].ar_kept_taken < 0 && ar_fire &&
        vif.axi_req.ar == cases[cur].ar_kept_req)
      cases[cur].ar_kept_taken = env.cycle;
    if (cases[cur].xlat_kept && cases[cur].xlat_kept_taken < 0 && xlat_fire)
      cases[cur].xlat_kept_taken = env.cycle;
    if (cases[cur].ar_kept_taken >= 0 && vif.axi_rsp.r_valid && vif.axi_req.r_ready &&
        vif.axi_rsp.r.id == cases[cur].ar_kept_req.id &&
        cases[cur].ar_kept_beats <= int'(cases[cur].ar_kept_req.len))
      cases[cur].ar_kept_beats++;

    // the handler rewrites the loads' bytes once every read has returned
    if (both && !cases[cur].reset_at_quiesce && cases[cur].release_cycle >= 0 &&
        cases[cur].rewrite_cycle < 0 && env.axi.reads_out == 0 && !vif.axi_rsp.r_valid &&
        !ar_fire) begin
      env.init_random(cases[cur].base, ArCaseBytes);
      cases[cur].rewrite_cycle = env.cycle;
    end
  endfunction

  function bv_rsp_status_e rsp_status();
    return bv_rsp_status_e'(vif.commit_rsp.status);
  endfunction

  // Every field of every segment below the reported vstart has reached memory through its AW
  // and W beat before quiesced_o
  function void check_segments();
    bv_drain_case_t c = cases[cur];
    int missing = 0;
    string first = "";
    if (c.vstart < 0) return;
    for (int s = 0; s < c.vstart; s++)
    for (int f = 0; f < c.fields; f++)
    for (int b = 0; b < c.field_bytes; b++) begin
      longint unsigned pa = c.lo + s * c.stride + f * c.field_bytes + b;
      if (!env.phys.wlog.exists(pa)) begin
        if (missing == 0) first = $sformatf("segment %0d field %0d (0x%0h)", s, f, pa);
        missing++;
      end
    end
    env.log.check(missing == 0, $sformatf(
                  "%s: interrupted at vstart %0d, expected every field below it written by quiesced_o (cycle %0d), seen %0d bytes not written, first in %s",
                  c.label,
                  c.vstart,
                  c.quiesce_cycle,
                  missing,
                  first
                  ));
  endfunction

  function void check_aw_held();
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      if (c.abort_cycle < 0) begin
        env.log.error($sformatf("%s: abort_req_i never rose", c.label));
        continue;
      end
      env.log.check(c.abort_cycle == c.trigger + c.delay, $sformatf(
                    "%s: stimulus abort %0d cycles after the commit response, seen %0d",
                    c.label,
                    c.delay,
                    c.abort_cycle - c.trigger
                    ));
      env.log.check(
          c.aw_n == 1 && c.w_n == c.beats, $sformatf(
          "%s: expected 1 AW and %0d W beats, seen %0d and %0d", c.label, c.beats, c.aw_n, c.w_n));
      measured.push_back($sformatf(
                         "%s: quiesced_o %0d cycles after abort_req_i (channels released after %0d)",
                         c.label,
                         c.quiesce_cycle < 0 ? -1 : c.quiesce_cycle - c.abort_cycle,
                         Stall
                         ));
    end
  endfunction

  function void check_seg();
    int interrupted = 0;
    int full = 0;
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      if (c.vstart >= 0) interrupted++;
      if (c.vstart >= 0 && c.writes_at_abort == env.axi.max_writes) full++;
      measured.push_back($sformatf(
                         "%s: %0d writes outstanding at the abort, %s, quiesced_o %0d cycles after abort_req_i",
                         c.label,
                         c.writes_at_abort,
                         c.vstart >= 0 ? $sformatf(
                             "interrupted at vstart %0d", c.vstart
                         ) : "not interrupted",
                         c.quiesce_cycle < 0 ? -1 : c.quiesce_cycle - c.abort_cycle
                         ));
    end
    env.log.check(full != 0, $sformatf(
                  "drain_seg: stimulus must interrupt the store with eight writes outstanding, seen %0d interrupted cases, none with eight",
                  interrupted
                  ));
    measured.push_back($sformatf(
                       "drain_seg: %0d of %0d cases interrupted, %0d of them with eight writes outstanding",
                       interrupted,
                       cases.size(),
                       full
                       ));
  endfunction

  function void check_xlat();
    int interrupted = 0;
    int full = 0;
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      if (c.vstart >= 0) interrupted++;
      if (c.vstart >= 0 && c.xlat_at_abort == env.tlb.max_outstanding) full++;
    end
    env.log.check(full != 0, $sformatf(
                  "drain_xlat: stimulus must interrupt the indexed store with four translations outstanding, seen %0d interrupted cases, none with four",
                  interrupted
                  ));
    measured.push_back($sformatf(
                       "drain_xlat: %0d of %0d cases interrupted, %0d of them with four translations outstanding",
                       interrupted,
                       cases.size(),
                       full
                       ));
  endfunction

  function void check_rate();
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      longint span;
      if (c.w_cycles.size() < c.beats) begin
        env.log.error($sformatf(
                      "%s: expected %0d W beats, seen %0d", c.label, c.beats, c.w_cycles.size()));
        continue;
      end
      span = c.w_cycles[c.beats-1] - c.w_cycles[0] + 1;
      measured.push_back($sformatf(
                         "%s: %0d W beats over %0d cycles (%0.3f per cycle)",
                         c.label,
                         c.beats,
                         span,
                         real'(c.beats) / real'(span)
                         ));
      env.log.check(span == c.beats, $sformatf(
                    "%s, AW, W and B never stalled: expected one W beat per cycle (%0d beats in %0d cycles), seen %0d cycles",
                    c.label,
                    c.beats,
                    c.beats,
                    span
                    ));
    end
  endfunction

  function void check_read();
    int committed[string];
    int waited[string];
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      string sweep = elem_form.exists(i) ? elem_form[i] : "";
      string answers = "";
      longint stored = c.store == null ? -1 : c.store.rsp_first[int'(RspCommitted)];
      longint from = c.trigger >= 0 ? c.trigger : stored;
      foreach (c.readers[r]) begin
        longint at = c.readers[r].rsp_first[int'(RspCommitted)];
        answers = {
          answers, r == 0 ? "" : ", ", at < 0 || from < 0 ? "none" : $sformatf("%0d", at - from)
        };
      end

      // an element-path store answers only once its last piece is placed
      if (sweep != "") begin
        if (!committed.exists(sweep)) begin
          committed[sweep] = 0;
          waited[sweep] = 0;
        end
        if (c.trigger >= 0) committed[sweep]++;
        else waited[sweep]++;
        env.log.check(stored >= 0, $sformatf(
                      "%s: expected a committed response of the store, seen none", c.label));
        measured.push_back($sformatf(
                           "%s: store %s, readers answered %s cycles after its commit response",
                           c.label,
                           c.trigger >= 0 ? "committed while WREADY was low" : $sformatf(
                               "committed %0d cycles after WREADY returned",
                               stored - c.release_cycle
                           ),
                           answers
                           ));
        if (c.trigger < 0) continue;
      end

      if (c.trigger < 0) begin
        env.log.error($sformatf(
                      "%s: expected the store of v0 to commit while WREADY is low, seen no committed response in 1,000 cycles",
                      c.label
                      ));
        continue;
      end
      foreach (c.readers[r]) begin
        longint at = c.readers[r].rsp_first[int'(RspCommitted)];
        env.log.check(at >= 0 && at <= c.release_cycle, $sformatf(
                      "%s: %s reads a register the unfinished store only reads, expected its committed response while WREADY is low (released at cycle %0d, %0d cycles after the store's commit response), seen %s",
                      c.label,
                      bv_asm::dis(
                          c.readers[r].insn
                      ),
                      c.release_cycle,
                      ReadStall,
                      at < 0 ? "none" : $sformatf(
                          "it at cycle %0d", at
                      )
                      ));
        if (at >= 0 && sweep == "")
          measured.push_back($sformatf(
                             "%s: %s answered %0d cycles after the store's commit response",
                             c.label,
                             bv_asm::dis(
                                 c.readers[r].insn
                             ),
                             at - c.trigger
                             ));
      end
    end

    // each sweep must cross the point where the write path fills
    foreach (committed[form])
    env.log.check(committed[form] != 0 && waited[form] != 0, $sformatf(
                  "%s: stimulus must commit the store while WREADY is low in some rounds and fill the write path before its last piece in others, seen %0d and %0d rounds",
                  form,
                  committed[form],
                  waited[form]
                  ));
    env.log.check(committed.size() == 3, $sformatf(
                  "drain_store_read: expected rounds of 3 element-path store forms, seen %0d",
                  committed.size()
                  ));
  endfunction

  function void check_ar_held();
    int waited = 0;
    int kept = 0;
    foreach (cases[i]) begin
      bv_drain_case_t c = cases[i];
      if (c.abort_cycle < 0) begin
        env.log.error($sformatf("%s: abort_req_i never rose", c.label));
        continue;
      end
      if (c.ar_at_abort) waited++;
      if (c.ar_kept) kept++;
      env.log.check(c.quiesce_cycle >= 0, $sformatf("%s: quiesced_o never rose", c.label));
      if (c.ar_kept)
        env.log.check(c.ar_kept_taken >= 0 && c.ar_kept_beats == int'(c.ar_kept_req.len) + 1,
                      $sformatf(
                      "%s: expected the AR offered at quiesce (addr 0x%0h len %0d) taken and its %0d R beats returned, seen %s and %0d beats",
                      c.label,
                      c.ar_kept_req.addr,
                      c.ar_kept_req.len,
                      int'(c.ar_kept_req.len) + 1,
                      c.ar_kept_taken >= 0 ? $sformatf(
                          "it taken at cycle %0d", c.ar_kept_taken
                      ) : "it never taken",
                      c.ar_kept_beats
                      ));
      if (!c.reset_at_quiesce)
        env.log.check(c.rewrite_cycle >= 0, $sformatf(
                      "%s: stimulus must rewrite the loads' bytes while quiesced with no read outstanding, seen no such cycle",
                      c.label
                      ));
      measured.push_back($sformatf(
                         "%s: AR %s at the abort, quiesced_o %0d cycles after abort_req_i (ARREADY released after %0d), %s",
                         c.label,
                         c.ar_at_abort ? string'("waiting") : string'("not offered"),
                         c.quiesce_cycle < 0 ? -1 : c.quiesce_cycle - c.abort_cycle,
                         Stall,
                         c.ar_kept ? $sformatf(
                             "AR 0x%0h offered at quiesce, taken %0d cycles after quiesced_o, %0d R beats discarded",
                             c.ar_kept_req.addr,
                             c.ar_kept_taken - c.quiesce_cycle,
                             c.ar_kept_beats
                         ) : "no AR offered at quiesce"
                         ));
    end
    env.log.check(waited != 0 && kept != 0, $sformatf(
                  "drain_ar_held: stimulus must reach an abort with an AR waiting and quiesced_o with an AR offered, seen %0d and %0d of %0d cases",
                  waited,
                  kept,
                  cases.size()
                  ));
    measured.push_back($sformatf(
                       "drain_ar_held: %0d of %0d cases with an AR waiting at the abort, %0d with an AR offered when quiesced_o rose",
                       waited,
                       cases.size(),
                       kept
                       ));
  endfunction

  virtual function void check_end();
    foreach (cases[i])
    env.log.check(cases[i].start >= 0, $sformatf("%s: the case never started", cases[i].label));
    case (name)
      "drain_aw_held", "drain_reset": check_aw_held();
      "drain_seg": check_seg();
      "drain_xlat": check_xlat();
      "drain_store_rate": check_rate();
      "drain_store_read": check_read();
      "drain_ar_held": check_ar_held();
      default: ;
    endcase
  endfunction
endclass
