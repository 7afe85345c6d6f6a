// int16 and binary32 conversions at SEW 16, their reserved forms, and NaN-boxed FP scalars

localparam longint unsigned FpconvBase = 64'h5000_0000;
localparam int FpconvCaseBytes = 2048;

// One case of dv/tests/cases/bv_fpconv_vectors.txt
class bv_fpconv_case;
  string                  group;
  string                  label;
  int                     sew;
  int                     l2;
  int                     vl;
  int                     vm;
  int                     ta;
  int                     ma;
  int                     frm;
  int                     vstart;
  bit              [31:0] insn;
  longint unsigned        rs1;
  bit                     trap;
  bit              [ 4:0] fflags;
  int                     vd;
  int                     dregs;
  int                     deb;
  bv_vrec_t               src       [$];
  bv_vrec_t               res       [$];
  int                     number;
  bv_item                 item;
  longint unsigned        save_base;

  static function void hex_bytes(string s, output byte unsigned b[]);
    b = new[s.len() / 2];
    foreach (b[i]) b[i] = bv_test_vtrace::hexbyte(s, 2 * i);
  endfunction

  function bit parse(string line);
    string kind, insn_text, rs1_text, flags_text;
    int trap_field;
    int n = $sscanf(
        line,
        "%s %s %s %d %d %d %d %d %d %d %d %s %s %d %s %d %d %d",
        kind,
        group,
        label,
        sew,
        l2,
        vl,
        vm,
        ta,
        ma,
        frm,
        vstart,
        insn_text,
        rs1_text,
        trap_field,
        flags_text,
        vd,
        dregs,
        deb
    );
    if (n != 18 || kind != "case") return 0;
    insn = 32'(bv_test_vtrace::hexval(insn_text));
    rs1 = bv_test_vtrace::hexval(rs1_text);
    trap = trap_field[0];
    fflags = 5'(bv_test_vtrace::hexval(flags_text));
    return 1;
  endfunction

  // A src or res line: a register image, byte 0 first
  function bit add_image(string line);
    string kind, text;
    bv_vrec_t r;
    if ($sscanf(line, "%s %d %s", kind, r.vreg, text) != 3) return 0;
    hex_bytes(text, r.bytes);
    if (kind == "src") src.push_back(r);
    else if (kind == "res") res.push_back(r);
    else return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s at e%0d lmul 2^%0d vl %0d vm %0d ta %0d ma %0d frm %0d vstart %0d rs1 0x%016h (case %0d)",
        label,
        sew,
        l2,
        vl,
        vm,
        ta,
        ma,
        frm,
        vstart,
        rs1,
        number
    );
  endfunction

  static function longint unsigned element(byte unsigned bytes[], int idx, int eb);
    longint unsigned v = 0;
    for (int b = eb - 1; b >= 0; b--) v = (v << 8) | bytes[idx*eb+b];
    return v;
  endfunction

  // Source element behind a conversion result, for the report
  function string source_of(int idx, int vlenb);
    int src_eb = deb == sew / 8 ? 2 * deb : deb / 2;
    int offset = idx * src_eb;
    int vreg = int'(insn[24:20]) + offset / vlenb;
    if (!(group inside {"cvt16", "cvt32"})) return "";
    foreach (src[k])
    if (src[k].vreg == vreg)
      return $sformatf(
          " from vs2 element 0x%0h", element(src[k].bytes, (offset % vlenb) / src_eb, src_eb)
      );
    return "";
  endfunction
endclass

// The cases of one group, each loaded into its registers, run and saved with its expected values
class bv_test_fpconv extends bv_tb_test;
  bv_fpconv_case cases  [$];
  int            placed;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function bit selected(bv_fpconv_case c);
    case (name)
      "fpconv16": return c.group == "cvt16";
      "fpconv32": return c.group == "cvt32";
      "fpconv16_trap": return c.group == "trap";
      "nanbox": return c.group == "nanbox";
      default: return 1;
    endcase
  endfunction

  function void read_cases();
    string file, line;
    int fd, row, count;
    bv_fpconv_case c;
    if (!$value$plusargs("FPCONV_VECTORS=%s", file)) file = "dv/tests/cases/bv_fpconv_vectors.txt";
    fd = $fopen(file, "r");
    if (fd == 0) begin
      env.log.error({"fpconv: cannot open ", file, " (run make fpconv-vectors)"});
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      row++;
      if (line.len() < 2 || line[0] == "#") continue;
      if (line.substr(0, 3) == "case") begin
        c = new();
        count++;
        c.number = count;
        if (!c.parse(line)) begin
          env.log.error($sformatf("fpconv: %s line %0d does not parse", file, row));
          c = null;
          continue;
        end
        if (selected(c)) cases.push_back(c);
      end else if (c == null || !c.add_image(line)) begin
        env.log.error($sformatf("fpconv: %s line %0d does not parse", file, row));
      end
    end
    $fclose(fd);
    if (cases.size() == 0) env.log.error({"fpconv: no cases for ", name, " in ", file});
    foreach (cases[i])
    if (cases[i].res.size() != cases[i].dregs)
      env.log.error($sformatf(
                    "fpconv: case %0d has %0d result registers, expected %0d",
                    cases[i].number,
                    cases[i].res.size(),
                    cases[i].dregs
                    ));
  endfunction

  // Registers from memory, the instruction with its expected values, then vd to a result slot
  function void place(bv_fpconv_case c);
    longint unsigned base = FpconvBase + placed * FpconvCaseBytes;
    placed++;
    foreach (c.src[k]) begin
      env.init_mem(base + k * vlenb, c.src[k].bytes);
      void'(p.v(bv_asm::vlr(1, 5'(c.src[k].vreg)), base + k * vlenb));
    end
    p.vset(c.vl, c.sew, c.l2, c.ta[0], c.ma[0]);
    if (c.vstart != 0) p.csrw(CsrVstart, c.vstart);
    p.frm  = 3'(c.frm);
    c.item = p.v(c.insn, c.rs1, 0, c.describe());
    p.frm  = 0;
    if (!c.trap) begin
      c.item.fflags_set = 1;
      c.item.fflags_exp = c.fflags;
      foreach (c.res[k])
      for (int j = 0; j < int'(vlenb) / c.deb; j++)
      p.set_ref(c.res[k].vreg, j, c.deb, bv_fpconv_case::element(c.res[k].bytes, j, c.deb));
    end
    save(5'(c.vd), c.dregs);
    c.save_base = env.region_base[$];
  endfunction

  virtual function void build();
    int count[string];
    read_cases();
    env.add_reg_init(p);
    foreach (cases[i]) begin
      place(cases[i]);
      count[cases[i].label]++;
    end
    foreach (count[label])
    measured.push_back($sformatf("%s: %0d %s cases", name, count[label], label));
    env.add_final(p);
    env.commit_ready_pct = 90;
    env.axi.r_lat_min = 5;
    env.axi.r_lat_max = 30;
  endfunction

  // Results the model computes itself, so that it must know them
  function bit model_knows(bv_fpconv_case c);
    return c.group inside {"cvt16", "trap"} || c.label inside {"vfmv.s.f", "vfslide1up.vf",
                                                                  "vfslide1down.vf", "vfmv.v.f",
                                                                  "vfmerge.vfm"};
  endfunction

  // The reference model alone against the vectors, no unit
  task model_check();
    bv_ref_model m = env.ref_model;
    int next = 0;
    int elements = 0;
    int checked = 0;
    foreach (p.items[i]) begin
      bv_item it = p.items[i];
      bv_exp_t e;
      bv_fpconv_case c;
      int bad = 0;
      if (it.kind == ItSetRef) m.wr_elem(int'(it.addr), it.cycles, it.size, it.data, 1);
      if (it.kind != ItVec) continue;
      e = m.exec(it.insn, it.rs1, it.rs2, it.frm);
      if (e.status != 0) m.vstart = 0;
      if (next >= cases.size() || it != cases[next].item) continue;
      c = cases[next];
      next++;
      checked++;
      env.log.check(e.status == int'(c.trap) && (!c.trap || e.cause == 2), $sformatf(
                    "model: %s: status %0d cause %0d, vectors %s",
                    c.describe(),
                    e.status,
                    e.cause,
                    c.trap ? "illegal instruction" : "committed"
                    ));
      if (!c.trap && model_knows(c))
        env.log.check(e.fflags_known && e.fflags == c.fflags, $sformatf(
                      "model: %s: fflags 0x%0h (known %0d), vectors 0x%0h",
                      c.describe(),
                      e.fflags,
                      e.fflags_known,
                      c.fflags
                      ));
      foreach (c.res[k])
      for (int j = 0; j < int'(vlenb) / c.deb; j++) begin
        logic [63:0] mine;
        bit known;
        longint unsigned want = bv_fpconv_case::element(c.res[k].bytes, j, c.deb);
        m.rd_elem(c.res[k].vreg, j, c.deb, mine, known);
        if (known) elements++;
        if ((known || model_knows(c)) && !(known && mine == want)) begin
          bad++;
          if (bad <= 4)
            env.log.note($sformatf(
                         "model: %s: v%0d[%0d] = %s, vectors 0x%0h",
                         c.describe(),
                         c.res[k].vreg,
                         j,
                         known ? $sformatf(
                             "0x%0h", mine
                         ) : "unknown",
                         want
                         ));
        end
      end
      env.log.check(bad == 0, $sformatf(
                    "model: %s: %0d destination elements differ from the vectors", c.describe(), bad
                    ));
    end
    env.log.check(checked == cases.size(), $sformatf(
                  "model: %0d of %0d cases reached", checked, cases.size()));
    measured.push_back($sformatf(
                       "model-only: %0d cases, %0d destination elements known to the model and checked against SoftFloat",
                       checked,
                       elements
                       ));
  endtask

  virtual task body();
    if ($test$plusargs("MODEL_ONLY")) model_check();
    else super.body();
  endtask

  // Each case's response and its saved destination group in the unit's memory
  virtual function void check_end();
    int failed_cases = 0;
    if ($test$plusargs("MODEL_ONLY")) return;
    foreach (cases[i]) begin
      bv_fpconv_case c = cases[i];
      int bad = 0;
      int total = 0;
      if (c.trap)
        env.log.check(c.item.rsp_count[RspException] == 1 && c.item.rsp_count[RspCommitted] == 0,
                      $sformatf(
                      "%s: expected an illegal-instruction exception, seen %0d committed and %0d exception responses",
                      c.describe(),
                      c.item.rsp_count[RspCommitted],
                      c.item.rsp_count[RspException]
                      ));
      else
        env.log.check(c.item.rsp_count[RspCommitted] == 1 && c.item.rsp_count[RspException] == 0,
                      $sformatf(
                      "%s: expected committed, seen %0d committed and %0d exception responses",
                      c.describe(),
                      c.item.rsp_count[RspCommitted],
                      c.item.rsp_count[RspException]
                      ));
      foreach (c.res[k])
      for (int j = 0; j < int'(vlenb) / c.deb; j++) begin
        longint unsigned addr = c.save_base + k * vlenb + j * c.deb;
        longint unsigned want = bv_fpconv_case::element(c.res[k].bytes, j, c.deb);
        longint unsigned seen = 0;
        int idx = k * int'(vlenb) / c.deb + j;
        for (int b = c.deb - 1; b >= 0; b--)
        seen = (seen << 8) | env.phys.rd(env.pages.pa(addr + b));
        total++;
        if (seen == want) continue;
        bad++;
        if (bad <= 4)
          env.log.note($sformatf(
                       "%s: %s vd element %0d (v%0d)%s expected 0x%0h, seen 0x%0h",
                       name,
                       c.describe(),
                       idx,
                       c.res[k].vreg,
                       c.source_of(
                           idx, vlenb
                       ),
                       want,
                       seen
                       ));
      end
      if (bad != 0) failed_cases++;
      env.log.check(bad == 0, $sformatf(
                    "%s: %s: %0d of %0d destination elements differ", name, c.describe(), bad, total
                    ));
    end
    measured.push_back($sformatf(
                       "%s: %0d cases, %0d with a destination that differs from the vectors",
                       name,
                       cases.size(),
                       failed_cases
                       ));
  endfunction
endclass
