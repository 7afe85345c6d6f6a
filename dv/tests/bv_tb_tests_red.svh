// FP reduction vectors, the DR-9 case, interrupted ordered reductions and short-instruction streams

localparam longint unsigned FredBase = 64'h4000_0000;
localparam int FredCaseBytes = 1024;

// One line of dv/tests/cases/bv_fred_vectors.txt
class bv_fred_case;
  string                 op;
  int                    sew;
  int                    l2;
  int                    vl;
  bit                    vm;
  bit              [2:0] frm;
  int                    vstart;
  string                 kind;
  bit                    has_expected;
  longint unsigned       expected;
  bit              [4:0] fflags;
  byte unsigned          vs1          [];
  byte unsigned          mask         [];
  byte unsigned          vs2          [];

  function bit [5:0] funct6();
    case (op)
      "fredusum":  return F6Fredusum;
      "fredosum":  return F6Fredosum;
      "fredmin":   return 6'o05;
      "fredmax":   return 6'o07;
      "fwredusum": return 6'o61;
      default:     return 6'o63;
    endcase
  endfunction

  function int width();
    return op.substr(0, 1) == "fw" ? 2 * sew : sew;
  endfunction

  static function void hex_bytes(string s, output byte unsigned b[]);
    b = new[s.len() / 2];
    foreach (b[i]) b[i] = bv_test_vtrace::hexbyte(s, 2 * i);
  endfunction

  function bit parse(string line);
    string f[13];
    int vm_field, frm_field;
    int n = $sscanf(
        line,
        "%s %d %d %d %d %d %d %s %s %s %s %s %s",
        op,
        sew,
        l2,
        vl,
        vm_field,
        frm_field,
        vstart,
        kind,
        f[8],
        f[9],
        f[10],
        f[11],
        f[12]
    );
    if (n != 13) return 0;
    vm = vm_field[0];
    frm = 3'(frm_field);
    has_expected = f[8] != "-";
    expected = bv_test_vtrace::hexval(f[8]);
    fflags = 5'(bv_test_vtrace::hexval(f[9]));
    hex_bytes(f[10], vs1);
    hex_bytes(f[11], mask);
    hex_bytes(f[12], vs2);
    return 1;
  endfunction

  function int active_count();
    int n = 0;
    for (int i = 0; i < vl; i++) n += vm || mask[i/8][i%8];
    return n;
  endfunction

  function string describe();
    return $sformatf(
        "vf%s.vs at e%0d lmul 2^%0d vl %0d vm %0d frm %0d vstart %0d (%s data)",
        op.substr(
            1, op.len() - 1
        ),
        sew,
        l2,
        vl,
        vm,
        frm,
        vstart,
        kind
    );
  endfunction
endclass

// Test base that loads vector cases and places them in the program
class bv_test_fred_base extends bv_tb_test;
  bv_fred_case cases  [$];
  int          placed;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void read_cases();
    string file, line;
    int fd, row;
    if (!$value$plusargs("FRED_VECTORS=%s", file)) file = "dv/tests/cases/bv_fred_vectors.txt";
    fd = $fopen(file, "r");
    if (fd == 0) begin
      env.log.error({"fred: cannot open ", file, " (run make fred-vectors)"});
      return;
    end
    while (!$feof(
        fd
    )) begin
      bv_fred_case c;
      line = "";
      void'($fgets(line, fd));
      row++;
      if (line.len() < 2 || line[0] == "#") continue;
      c = new();
      if (!c.parse(line)) begin
        env.log.error($sformatf("fred: %s line %0d does not parse", file, row));
        continue;
      end
      cases.push_back(c);
    end
    $fclose(fd);
    if (cases.size() == 0) env.log.error({"fred: no vectors in ", file});
  endfunction

  // The reference model alone against the vectors, no unit: every result must be known and equal
  task model_check();
    bv_ref_model m = env.ref_model;
    int reductions = 0;
    foreach (p.items[i]) begin
      bv_item  it = p.items[i];
      bv_exp_t e;
      if (it.kind == ItSetRef) begin
        env.check_set_ref(it, 1);
        m.wr_elem(int'(it.addr), it.cycles, it.size, it.data, 1);
      end
      if (it.kind != ItVec) continue;
      e = m.exec(it.insn, it.rs1, it.rs2, it.frm);
      if (e.status != 0) m.vstart = 0;
      if (!it.fflags_set) continue;
      reductions++;
      env.log.check(e.status == 0 && e.fflags_known && e.fflags == it.fflags_exp, $sformatf(
                    "model: %s: status %0d, fflags 0x%0h (known %0d), vectors 0x%0h",
                    it.label,
                    e.status,
                    e.fflags,
                    e.fflags_known,
                    it.fflags_exp
                    ));
    end
    measured.push_back($sformatf("model-only: %0d reductions checked against SoftFloat", reductions
                       ));
  endtask

  virtual task body();
    if ($test$plusargs("MODEL_ONLY")) model_check();
    else super.body();
  endtask

  // Registers from memory, the reduction with its expected result, then vd to a result slot
  function bv_item place(bv_fred_case c, int vd, int vs1, bit [4:0] vs2 = 5'd8, bit settle = 0);
    longint unsigned base = FredBase + placed * FredCaseBytes;
    int regs = c.l2 > 0 ? 1 << c.l2 : 1;
    bv_item it;
    placed++;
    env.init_mem(base, c.vs2);
    env.init_mem(base + 512, c.mask);
    env.init_mem(base + 576, c.vs1);
    void'(p.v(bv_asm::vlr(regs, vs2), base));
    void'(p.v(bv_asm::vlr(1, 5'd0), base + 512));
    void'(p.v(bv_asm::vlr(1, 5'(vs1)), base + 576));
    if (settle) p.wait_cycles(1);
    p.vset(c.vl, c.sew, c.l2);
    if (c.vstart != 0) p.csrw(CsrVstart, c.vstart);
    p.frm = c.frm;
    it = p.v(bv_asm::opv(c.funct6(), c.vm, vs2, 5'(vs1), F3Fvv, 5'(vd)), 0, 0, c.describe());
    p.frm = 0;
    if (c.vstart == 0) begin
      it.fflags_set = 1;
      it.fflags_exp = c.fflags;
    end
    if (c.has_expected) p.set_ref(vd, 0, c.width() / 8, c.expected);
    save(5'(vd), 1);
    return it;
  endfunction
endclass

// Every vector: six instructions, both formats, masks, rounding modes, special values
class bv_test_fred extends bv_test_fred_base;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    int vds  [4] = '{16, 17, 24, 8};
    int vs1s [3] = '{16, 24, 25};
    int count[string];
    read_cases();
    env.add_reg_init(p);
    foreach (cases[i]) begin
      if (cases[i].kind == "intr") continue;
      void'(place(cases[i], vds[i%4], vs1s[i%3]));
      count[cases[i].op]++;
    end
    foreach (count[op])
    measured.push_back($sformatf("fred: %0d vf%s cases", count[op], op.substr(1, op.len() - 1)));
    env.add_final(p);
    env.commit_ready_pct = 90;
    env.axi.r_lat_min = 5;
    env.axi.r_lat_max = 30;
  endfunction
endclass

// DR-9: the directed tree-order case, then the random vfredusum and vfwredusum vectors
class bv_test_dr9 extends bv_test_fred_base;
  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    bv_item it;
    int n;
    read_cases();
    env.init_words(DataBase, 4, '{64'h4b80_0000, 64'h3f80_0000, 64'h3f80_0000, 64'hcb80_0000});
    p.vset(4, 32, 0);
    p.ld(32, 8, DataBase);
    p.mvx(F6Wxunary0, 9, 0, 0);
    it = p.v(bv_asm::opv(F6Fredusum, 1, 5'd8, 5'd9, F3Fvv, 5'd10), 0, 0, "DR-9 directed case");
    // the tree rounds 2^24 + 1 to 2^24, so NX and a result of 1.0 (element order gives 0.0)
    it.fflags_set = 1;
    it.fflags_exp = 5'h01;
    p.set_ref(10, 0, 4, 64'h3f80_0000);
    p.vset(1, 32, 0);
    p.st(32, 10, ResBase);
    measured.push_back(
        "dr9: vfredusum of {2^24, 1, 1, -2^24} expected 1.0 in tree order (0.0 in element order)");
    foreach (cases[i]) begin
      if (!(cases[i].op inside {"fredusum", "fwredusum"}) || cases[i].kind == "intr") continue;
      void'(place(cases[i], 16 + n % 2, 24));
      n++;
    end
    measured.push_back($sformatf("dr9: %0d random vfredusum and vfwredusum vectors", n));
    env.add_final(p);
  endfunction
endclass

// LMUL 8 ordered reductions interrupted in flight, resumed from element 0
class bv_test_intr_fred extends bv_test_fred_base;
  bv_item reds[$];

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  virtual function void build();
    read_cases();
    env.add_reg_init(p);
    env.init_random(DataBase, 4096);
    env.use_shadow = 1;
    foreach (cases[i]) begin
      if (cases[i].kind != "intr") continue;
      // operands loaded first, so that the reduction is the oldest uncommitted instruction
      reds.push_back(place(cases[i], 16, 24, 8, 1));
      p.abort_after($urandom_range(5, 20 + 2 * cases[i].active_count()));
      p.vv(F6Add, 24, 24, 24);
      void'(p.v(bv_asm::vlr(2, 5'd30), DataBase));
      p.wait_cycles(1);
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  virtual function void check_end();
    int hit = 0;
    foreach (reds[i]) if (reds[i].interrupts != 0) hit++;
    measured.push_back($sformatf(
                       "intr_fred: %0d of %0d LMUL 8 ordered reductions interrupted and resumed, worst abort to quiesced_o %0d cycles (bound 96)",
                       hit,
                       reds.size(),
                       env.max_quiesce
                       ));
    env.log.check(reds.size() != 0, "intr_fred: no LMUL 8 ordered reduction vectors");
    env.log.check(
        hit == reds.size(), $sformatf(
        "intr_fred: only %0d of %0d aborts found an ordered reduction in flight", hit, reds.size()
        ));
  endfunction
endclass

// Back-to-back one-EG mask and permute instructions on independent registers
class bv_test_short_stream extends bv_tb_test;
  localparam int StreamLength = 32;
  bv_item streams[4][$];
  string titles[4] = '{
      "mask logic",
      "slides",
      "mask logic and slides interleaved",
      "mask logic and slides by a register offset interleaved"
  };

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void mask_op(int s, int i);
    p.mvv(F6Mandn + 6'(i % 8), 1 + i % 7, 24 + i % 4, 28 + i % 4);
    streams[s].push_back(p.items[$]);
  endfunction

  function void slide_op(int s, int i);
    case (i % 4)
      0: p.vi(F6Slidedown, 9 + i % 7, 24 + i % 8, 1 + i % 5);
      1: p.vi(F6Slideup, 9 + i % 7, 24 + i % 8, 1 + i % 5);
      2: p.mvx(F6Slide1down, 9 + i % 7, 24 + i % 8, rand64());
      default: p.mvx(F6Slide1up, 9 + i % 7, 24 + i % 8, rand64());
    endcase
    streams[s].push_back(p.items[$]);
  endfunction

  function void slide_x_op(int s, int i);
    if (i % 4 == 1) p.vx(F6Slideup, 9 + i % 7, 24 + i % 8, 1 + i % 5);
    else p.vx(F6Slidedown, 9 + i % 7, 24 + i % 8, 1 + i % 5);
    streams[s].push_back(p.items[$]);
  endfunction

  virtual function void build();
    env.add_reg_init(p);
    // 256 mask bits, then 8 elements of SEW 32: one EG either way
    p.vset(256, 8, 2);
    p.mark(titles[0]);
    for (int i = 0; i < StreamLength; i++) mask_op(0, i);
    p.vset(8, 32, 0);
    p.mark(titles[1]);
    for (int i = 0; i < StreamLength; i++) slide_op(1, i);
    p.mark(titles[2]);
    for (int i = 0; i < StreamLength; i++) begin
      if (i % 2 == 0) mask_op(2, i);
      else slide_op(2, i);
    end
    // mask logic at the slides' vtype: 8 elements of SEW 32 give 8 mask bits in one EG
    p.mark(titles[3]);
    for (int i = 0; i < StreamLength; i++) begin
      if (i % 2 == 0) mask_op(3, i);
      else slide_x_op(3, i);
    end
    env.add_final(p);
  endfunction

  // EGs per cycle from the first to the last completion report, so pipeline fill is excluded
  virtual function void check_end();
    foreach (streams[s]) begin
      longint first = streams[s][0].compl_cycle;
      longint last = streams[s][$].compl_cycle;
      real rate;
      if (first < 0 || last <= first) begin
        env.log.error($sformatf("short_stream: %s: completion reports missing", titles[s]));
        continue;
      end
      rate = real'(streams[s].size() - 1) / real'(last - first);
      measured.push_back($sformatf(
                         "short_stream: %s, %0d one-EG instructions, %0d EGs over %0d cycles between the first and last completion reports = %0.3f EG per cycle (target 1.0)",
                         titles[s],
                         streams[s].size(),
                         streams[s].size() - 1,
                         last - first,
                         rate
                         ));
      env.log.check(last - first <= streams[s].size() - 1, $sformatf(
                    "short_stream: %s: expected one EG per cycle, seen %0.3f", titles[s], rate));
    end
  endfunction
endclass
