// Memory corner cases: page splits, fault-only-first, the store probe pass, faults on indexed
// elements and AXI read errors, and the element-path rates seen at the ports

localparam longint unsigned MemSrcBase = 64'h4000_0000;
localparam longint unsigned MemDstBase = 64'h4800_0000;

// Port events of one directed case, counted from the mark that opens it
typedef struct {
  string           label;
  longint          start;
  longint          fault_rsp;     // first translation response with a fault
  longint          first_w;       // first W handshake
  longint          exc_rsp;       // first exception response
  longint unsigned guard_va[$];   // bytes that must keep their value until the exception
  byte unsigned    guard_val[$];
  bit              guard_bad;
  int              multi_beat;    // AR or AW with len above 0 on the case pages
  longint unsigned page_lo;       // physical pages of the case
  longint unsigned page_hi;
} bv_mem_case_t;

// Reads of one element-path load after the mark, told apart by physical page
typedef struct {
  string           label;
  int              reads;         // single-beat reads the load must send
  longint unsigned page_lo;
  longint unsigned page_hi;
  int              ar_n;
  longint          ar_first;
  longint          ar_last;
  longint          r_last;
  int              out;
  int              out_peak;
  bit              store;         // counted on AW instead of AR
  int              aw_n;
  longint          aw_first;
  longint          aw_last;
} bv_mem_stream_t;

// Two element-path accesses in a row and the most idle cycles allowed between them
typedef struct {
  string label;
  int    older;
  int    younger;
  int    bound;
} bv_mem_pair_t;

class bv_test_mem extends bv_tb_test;
  bv_mem_case_t   cases[$];
  int             cur = -1;
  longint         seen_mark = -1;
  int unsigned    irq_cycles;

  // rate tests
  bv_mem_stream_t streams[$];
  int             read_stream[int];
  longint unsigned xlat_vpn_lo;
  longint unsigned xlat_vpn_hi;
  bit             xlat_on_case[$];
  int             xlat_out;
  int             xlat_peak;
  bv_mem_pair_t   pairs[$];
  int             all_reads_out;
  bit             reads_full[longint];
  int             mark_rlat[$];   // read latency set at each mark

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  // Open a directed case: wait for quiet, then watch the ports until the next one
  function void open_case(string label, longint unsigned va_lo, longint unsigned va_hi);
    bv_mem_case_t c;
    c.label     = label;
    c.start     = -1;
    c.fault_rsp = -1;
    c.first_w   = -1;
    c.exc_rsp   = -1;
    c.page_lo   = env.pages.pa(va_lo) >> 12;
    c.page_hi   = env.pages.pa(va_hi) >> 12;
    cases.push_back(c);
    p.mark(label);
  endfunction

  // Bytes of the case that no W beat may change before its exception response
  function void guard(longint unsigned va, int bytes);
    for (int b = 0; b < bytes; b++) begin
      cases[$].guard_va.push_back(va + b);
      cases[$].guard_val.push_back(env.vmem.rd(va + b));
    end
  endfunction

  function longint unsigned page_of(longint unsigned pa);
    return pa >> 12;
  endfunction

  function void add_stream(string label, int reads, longint unsigned va_lo,
                          longint unsigned va_hi);
    bv_mem_stream_t s;
    s.label    = label;
    s.reads    = reads;
    s.page_lo  = env.pages.pa(va_lo) >> 12;
    s.page_hi  = env.pages.pa(va_hi) >> 12;
    s.ar_n     = 0;
    s.ar_first = -1;
    s.ar_last  = -1;
    s.r_last   = -1;
    s.out      = 0;
    s.out_peak = 0;
    s.store    = 0;
    s.aw_n     = 0;
    s.aw_first = -1;
    s.aw_last  = -1;
    streams.push_back(s);
  endfunction

  function int stream_of(longint unsigned pa);
    foreach (streams[i])
    if (page_of(pa) >= streams[i].page_lo && page_of(pa) <= streams[i].page_hi) return i;
    return -1;
  endfunction

  // Reads of the stream pages and translations of the case pages. Only the measured loads touch
  // these pages, so counting starts at reset.
  function void watch_streams();
    // cycles that start with every read ID in use, in which no AR can go out
    if (all_reads_out == env.axi.max_reads) reads_full[env.cycle] = 1;
    if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready) all_reads_out++;
    if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.last) all_reads_out--;
    if (vif.axi_rsp.r_valid && vif.axi_req.r_ready && vif.axi_rsp.r.last &&
        read_stream.exists(int'(vif.axi_rsp.r.id))) begin
      int s = read_stream[int'(vif.axi_rsp.r.id)];
      streams[s].out--;
      streams[s].r_last = env.cycle;
      read_stream.delete(int'(vif.axi_rsp.r.id));
    end
    if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready) begin
      int s = stream_of(vif.axi_req.ar.addr);
      if (s >= 0) begin
        if (streams[s].ar_first < 0) streams[s].ar_first = env.cycle;
        streams[s].ar_last = env.cycle;
        streams[s].ar_n++;
        streams[s].out++;
        if (streams[s].out > streams[s].out_peak) streams[s].out_peak = streams[s].out;
        read_stream[int'(vif.axi_req.ar.id)] = s;
      end
    end
    if (vif.axi_req.aw_valid && vif.axi_rsp.aw_ready) begin
      int s = stream_of(vif.axi_req.aw.addr);
      if (s >= 0) begin
        if (streams[s].aw_first < 0) streams[s].aw_first = env.cycle;
        streams[s].aw_last = env.cycle;
        streams[s].aw_n++;
      end
    end
    if (vif.xlat_rsp_valid && vif.xlat_rsp_ready && xlat_on_case.size() != 0)
      if (xlat_on_case.pop_front()) xlat_out--;
    if (vif.xlat_req_valid && vif.xlat_req_ready) begin
      bit on_case = vif.xlat_req.vpn >= xlat_vpn_lo && vif.xlat_req.vpn <= xlat_vpn_hi;
      xlat_on_case.push_back(on_case);
      if (on_case) xlat_out++;
      if (xlat_out > xlat_peak) xlat_peak = xlat_out;
    end
  endfunction

  virtual task body();
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Handshakes sampled where the environment samples them, after the drive of the cycle
  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (vif.bus_err_irq) irq_cycles++;
      if (!vif.rst_n) continue;
      watch_streams();
      if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
        seen_mark = env.mark_cycle;
        cur++;
        if (cur < mark_rlat.size()) begin
          env.axi.r_lat_min = mark_rlat[cur];
          env.axi.r_lat_max = mark_rlat[cur];
        end
        if (cur < cases.size()) cases[cur].start = env.cycle;
      end
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.xlat_rsp_valid && vif.xlat_rsp_ready &&
          (vif.xlat_rsp.page_fault || vif.xlat_rsp.access_fault) && cases[cur].fault_rsp < 0)
        cases[cur].fault_rsp = env.cycle;
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready && cases[cur].first_w < 0)
        cases[cur].first_w = env.cycle;
      if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready && vif.axi_req.ar.len != 0 &&
          page_of(vif.axi_req.ar.addr) >= cases[cur].page_lo &&
          page_of(vif.axi_req.ar.addr) <= cases[cur].page_hi)
        cases[cur].multi_beat++;
      if (vif.axi_req.aw_valid && vif.axi_rsp.aw_ready && vif.axi_req.aw.len != 0 &&
          page_of(vif.axi_req.aw.addr) >= cases[cur].page_lo &&
          page_of(vif.axi_req.aw.addr) <= cases[cur].page_hi)
        cases[cur].multi_beat++;
      if (vif.commit_valid && vif.commit_ready && vif.commit_rsp.status == RspException &&
          cases[cur].exc_rsp < 0) begin
        cases[cur].exc_rsp = env.cycle;
        foreach (cases[cur].guard_va[i])
        if (env.phys.rd(env.pages.pa(cases[cur].guard_va[i])) != cases[cur].guard_val[i])
          cases[cur].guard_bad = 1;
      end
    end
  endtask

  // Segment accesses across a 4 KiB page, the split inside a field, at a field and at a segment
  function void seg_page();
    env.add_reg_init(p);
    for (int c = 0; c < 7; c++) begin
      int nf = 2 + c % 7;
      int eb = 1 << (c % 4);
      int seg = nf * eb;
      int vl = vlmax(8 * eb, 0) - c % 3;
      int k = 1 + (c * 5) % (vl - 2);
      int cut;
      bit vm = c % 4 != 3;
      longint unsigned page = MemSrcBase + (2 * c + 1) * 4096;
      longint unsigned dpage = MemDstBase + (2 * c + 1) * 4096;
      case (c % 3)
        0: cut = eb * (1 + c % (nf - 1));
        1: cut = eb > 1 ? eb * (c % nf) + eb / 2 : seg - 1;
        default: cut = 0;
      endcase
      p.vset(vl, 8 * eb, 0);
      // unit stride: segment k straddles the page
      p.ld(8 * eb, 8, page - k * seg - cut, vm, nf - 1);
      save(8, 8);
      p.st(8 * eb, 8, dpage - k * seg - cut, !vm, nf - 1);
      // strided, positive and negative: only segment k straddles
      void'(p.v(bv_asm::vlse(8 * eb, 5'd16, 1, nf - 1), page + 4096 * 40 - k * (seg + 24) - cut,
                seg + 24));
      save(16, 8);
      void'(p.v(bv_asm::vsse(8 * eb, 5'd16, vm, nf - 1), dpage + 4096 * 40 + k * (seg + 8) - cut,
                -(seg + 8)));
    end
    // indexed segments with 16-bit offsets, one segment split across the page
    for (int c = 0; c < 4; c++) begin
      int nf = 2 + 2 * c;
      int sew = 8 << c;
      int eb = sew / 8;
      int vl = vlmax(sew, 0);
      int k = vl / 2;
      longint unsigned base = MemSrcBase + 4096 * (80 + 4 * c);
      longint unsigned offs[];
      if (nf > 8) nf = 8;
      offs = new[vl];
      foreach (offs[i]) offs[i] = i == k ? 4096 - eb * (nf / 2) - 1 + (eb == 1) : (i * 97) % 3000;
      env.init_words(IdxBase + c * 4096, 2, offs);
      p.vset(vl, sew, 0);
      void'(p.v(bv_asm::vlr(8, 5'd24, 16), IdxBase + c * 4096));
      void'(p.v(bv_asm::vlx(16, 5'd8, 5'd24, c != 1, c[0], nf - 1), base));
      save(8, 8);
      void'(p.v(bv_asm::vsx(16, 5'd8, 5'd24, 1, !c[0], nf - 1), MemDstBase + 4096 * (80 + 4 * c)));
    end
    // a fault on the second page traps at the split segment, then the access resumes
    for (int c = 0; c < 4; c++) begin
      int nf = 3 + c;
      longint unsigned page = MemSrcBase + 4096 * (100 + 4 * c);
      bit store = c[0];
      p.vset(16, 16, 0);
      p.arm(page, store, 1 + c / 2);
      if (c < 2) begin
        if (store) p.st(16, 8, page - 7 * nf * 2 - 3, 1, nf - 1);
        else begin
          p.ld(16, 8, page - 7 * nf * 2 - 3, 1, nf - 1);
          save(8, 8);
        end
      end else begin
        if (store) void'(p.v(bv_asm::vsse(16, 5'd8, 1, nf - 1), page - 5 * 100 - 2, 100));
        else begin
          void'(p.v(bv_asm::vlse(16, 5'd8, 1, nf - 1), page - 5 * 100 - 2, 100));
          save(8, 8);
        end
      end
    end
    env.add_final(p);
  endfunction

  // Fault-only-first: a fault on element 0 traps, a fault on a later element trims vl
  function void fof();
    env.add_reg_init(p);
    for (int e = 0; e < 4; e++) begin
      int eew = 8 << e;
      int eb = eew / 8;
      int vl = vlmax(eew, 1);
      int k = 3 + 3 * e;
      longint unsigned page = MemSrcBase + 4096 * (8 * e + 2);
      p.vset(vl, eew, 1);
      p.arm(page, 0, 1 + e % 2);
      void'(p.v(bv_asm::vleff(eew, 5'd16), page));
      p.csrr(CsrVl);
      save(16, 2);
      p.vset(vl, eew, 1);
      p.arm(page + 2 * 4096, 0, 2 - e % 2);
      void'(p.v(bv_asm::vleff(eew, 5'd16), page + 2 * 4096 - k * eb));
      p.csrr(CsrVl);
      save(16, 2);
      // a misaligned element that straddles into the faulting page trims there too
      if (eb > 1) begin
        p.vset(vl, eew, 1);
        p.arm(page + 4 * 4096, 0, 1);
        void'(p.v(bv_asm::vleff(eew, 5'd16), page + 4 * 4096 - k * eb - eb / 2));
        p.csrr(CsrVl);
        save(16, 2);
      end
    end
    // segments: a fault in a later field of segment 0 traps, a fault in segment k trims to k
    for (int c = 0; c < 6; c++) begin
      int nf = c < 3 ? 2 + c : 8;
      int eew = 8 << (c % 4);
      int eb = eew / 8;
      int f = (c + 1) % nf;
      int k = 2 + c;
      longint unsigned page = MemSrcBase + 4096 * (40 + 6 * c);
      int vl = vlmax(eew, 0);
      if (f == 0) f = 1;
      p.vset(vl, eew, 0);
      p.arm(page, 0, 1);
      void'(p.v(bv_asm::vmem(0, eew, 5'd8, 2'd0, LumFof, 1, nf - 1), page - f * eb));
      p.csrr(CsrVl);
      save(8, 8);
      p.vset(vl, eew, 0);
      p.arm(page + 2 * 4096, 0, 1);
      void'(p.v(bv_asm::vmem(0, eew, 5'd8, 2'd0, LumFof, c[0], nf - 1),
                page + 2 * 4096 - (k * nf + (c % 2 ? f : 0)) * eb));
      p.csrr(CsrVl);
      save(8, 8);
    end
    // element 0 masked off: only an active element 0 traps, so a fault at element 1 trims
    env.init_mem(MemSrcBase + 4096 * 90, '{8'hfe, 8'hff, 8'hff, 8'hff});
    for (int c = 0; c < 2; c++) begin
      longint unsigned page = MemSrcBase + 4096 * (92 + 2 * c);
      p.vset(16, 32, 0);
      void'(p.v(bv_asm::vlm(5'd0), MemSrcBase + 4096 * 90));
      p.arm(page, 0, 1);
      void'(p.v(bv_asm::vleff(32, 5'd16, 0), c == 0 ? page - 4 : page));
      p.csrr(CsrVl);
      save(16, 1);
    end
    env.add_final(p);
  endfunction

  // Strided and indexed stores whose probe pass faults on the last element: no W beat leaves
  // before that translation has answered, and the last element is not written before the trap
  function void probe();
    env.add_reg_init(p);
    env.use_shadow = 1;
    env.init_mem(MemSrcBase + 4096 * 120, '{8'hfa, 8'hff});
    for (int c = 0; c < 8; c++) begin
      int n = 6 + c % 3;
      int sew = 8 << (c % 4);
      int eb = sew / 8;
      int nf = c == 6 ? 2 : 1;
      bit neg = c == 2 || c == 5;
      bit indexed = c inside {1, 4, 5};
      int ieew = c == 1 ? 32 : (c == 4 ? 64 : 16);
      longint unsigned step = 4096 + 8 * eb;
      longint unsigned start = MemDstBase + 4096 * (16 * c + 1) + 8 * c;
      longint unsigned base, last, fault_va, stride, lo, hi;
      longint unsigned offs[];
      // the last element of case 3 straddles into the faulting page
      if (c == 3) start = MemDstBase + 4096 * (16 * c + 1) + 4096 - eb / 2 - (n - 1) * 8 * eb;
      base = neg ? start + (n - 1) * step : start;
      stride = neg ? -step : step;
      last = base + (n - 1) * stride;
      fault_va = c == 3 ? last + eb / 2 : last;
      lo = neg ? last : base;
      hi = neg ? base + eb * nf : last + eb * nf;
      p.vset(n, sew, 0);
      // elements 0 and 2 masked off in case 7
      if (c == 7) void'(p.v(bv_asm::vlm(5'd0), MemSrcBase + 4096 * 120));
      if (indexed) begin
        offs = new[n];
        foreach (offs[i]) offs[i] = (neg ? n - 1 - i : i) * step;
        env.init_words(IdxBase + 4096 * (8 + c), ieew / 8, offs);
        void'(p.v(bv_asm::vlr(8, 5'd24, ieew), IdxBase + 4096 * (8 + c)));
        base = neg ? start : base;
      end
      p.arm(fault_va, 1, 1 + c % 2);
      open_case($sformatf("probe case %0d (%s store, SEW %0d, %0d elements)", c,
                          indexed ? "indexed" : "strided", sew, n), lo, hi);
      guard(last, eb * nf);
      if (indexed) void'(p.v(bv_asm::vsx(ieew, 5'd8, 5'd24, 1, c == 4), base));
      else void'(p.v(bv_asm::vsse(sew, 5'd8, c != 7, nf - 1), base, stride));
    end
    env.add_final(p);
  endfunction

  // Indexed loads with a page per element and faults on random elements, each resumed
  function void idx_resume();
    env.add_reg_init(p);
    env.use_shadow = 1;
    for (int c = 0; c < 8; c++) begin
      int ieew = 16 << (c % 3);
      int sew = 8 << (c % 4);
      int eb = sew / 8;
      int nf = c % 4 == 3 ? 2 : 1;
      int n = sew == 8 ? 16 : vlmax(sew, 0);
      longint unsigned base = MemSrcBase + 4096 * 64 * (c + 1);
      longint unsigned offs[];
      int order[$];
      if (n > 16) n = 16;
      for (int i = 0; i < n; i++) order.push_back(i);
      order.shuffle();
      offs = new[n];
      foreach (offs[i]) begin
        offs[i] = order[i] * 4096 + $urandom_range(4096 - eb * nf);
        // a few elements straddle two pages
        if (i % 5 == 4 && eb > 1) offs[i] = order[i] * 4096 + 4096 - eb / 2;
      end
      env.init_words(IdxBase + 4096 * (16 + c), ieew / 8, offs);
      p.vset(n, sew, 0);
      void'(p.v(bv_asm::vlr(8, 5'd24, ieew), IdxBase + 4096 * (16 + c)));
      for (int f = 0; f < 3; f++) p.arm(base + order[$urandom_range(n - 1)] * 4096, 0, 1 + f % 2);
      void'(p.v(bv_asm::vlx(ieew, 5'd16, 5'd24, c % 3 != 2, c[0], nf - 1), base));
      if (c % 2 == 1) p.abort_after($urandom_range(5, 60));
      save(16, 2);
    end
    env.add_final(p);
    env.axi.r_lat_min = 30;
    env.axi.r_lat_max = 30;
  endfunction

  // Read errors: precise on an uncommitted element-path load, imprecise after commit
  longint unsigned usr_err_pa;

  function void axi_err();
    longint unsigned offs[];
    longint unsigned a;
    bv_item it;
    env.add_reg_init(p);
    env.init_random(MemSrcBase, 16 * 4096);
    // strided: SLVERR on the beat of element 5 only
    p.vset(16, 32, 0);
    a = MemSrcBase + 100 + 5 * 64;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd2;
    void'(p.v(bv_asm::vlse(32, 5'd8), MemSrcBase + 100, 64));
    save(8, 1);
    // strided, two elements share the failing beat: the first of them faults
    a = MemSrcBase + 4096 + 8 * 9;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd3;
    void'(p.v(bv_asm::vlse(32, 5'd8), MemSrcBase + 4096, 8));
    save(8, 1);
    // indexed, DECERR on a random element
    offs = new[16];
    foreach (offs[i]) offs[i] = 64 * ((i * 7) % 16) + 4;
    env.init_words(IdxBase, 4, offs);
    void'(p.v(bv_asm::vlr(8, 5'd24, 32), IdxBase));
    a = MemSrcBase + 2 * 4096 + offs[$urandom_range(15)];
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd3;
    void'(p.v(bv_asm::vlx(32, 5'd8, 5'd24, 1, 1), MemSrcBase + 2 * 4096));
    save(8, 1);
    // segment: the error hits field 2 of segment 6, in the second half of a split element
    p.vset(16, 16, 0);
    a = MemSrcBase + 3 * 4096 + 6 * 6 + 4 - 1;
    a = (a | 64'(env.dbytes - 1)) + 1;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd2;
    void'(p.v(bv_asm::vlse(16, 5'd8, 1, 2), a - 6 * 6 - 4 - 1, 6));
    save(8, 4);
    // a failing beat touched only by a masked-off element is never read
    env.init_mem(MemSrcBase + 4096 * 10, '{8'hef, 8'hff});
    p.vset(16, 32, 0);
    void'(p.v(bv_asm::vlm(5'd0), MemSrcBase + 4096 * 10));
    a = MemSrcBase + 4 * 4096 + 4 * 64;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd2;
    void'(p.v(bv_asm::vlse(32, 5'd8, 0), MemSrcBase + 4 * 4096, 64));
    save(8, 1);
    // segment fault-only-first: a read error first touched by segment 8 trims vl to 8, one in a
    // later field of segment 0 traps
    p.vset(16, 32, 0);
    a = MemSrcBase + 6 * 4096 + 8 * 12;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd2;
    void'(p.v(bv_asm::vmem(0, 32, 5'd8, 2'd0, LumFof, 1, 2), MemSrcBase + 6 * 4096));
    p.csrr(CsrVl);
    save(8, 4);
    p.vset(16, 32, 0);
    a = MemSrcBase + 7 * 4096 + 64;
    env.axi.rd_err[env.pages.pa(a) & ~64'(env.dbytes - 1)] = 2'd3;
    void'(p.v(bv_asm::vmem(0, 32, 5'd8, 2'd0, LumFof, 1, 2), a - 8));
    p.csrr(CsrVl);
    save(8, 4);
    // none of these latched the syndrome
    it = p.v(bv_asm::csrr(CsrVbuserr));
    it.has_res = 1;
    it.res = 0;
    // a unit-stride load is committed before its data returns: bus-error interrupt
    p.check("before the unit-stride read error");
    p.vset(16, 32, 1);
    a = MemSrcBase + 5 * 4096 + 32;
    usr_err_pa = env.pages.pa(a) & ~64'(env.dbytes - 1);
    env.axi.rd_err[usr_err_pa] = 2'd2;
    p.ld(32, 8, MemSrcBase + 5 * 4096);
    save(8, 2);
    p.check("after the unit-stride read error");
    it = p.v(bv_asm::csrr(CsrVbuserr));
    it.has_res = 1;
    it.res = {1'b1, 1'b0, 2'd2, 4'd0, 56'(usr_err_pa)};
    p.csrw(CsrVbuserr, 0);
    it = p.v(bv_asm::csrr(CsrVbuserr));
    it.has_res = 1;
    it.res = 0;
    env.expect_bus_err = 1;
    env.add_final(p);
  endfunction

  // Element-path rates: one element field per cycle, 16 reads and 4 translations outstanding.
  // Every field below sits inside one beat, so each takes exactly one read.
  function void rate();
    longint unsigned base = MemSrcBase + 4096 * 200;
    longint unsigned offs[];
    env.add_reg_init(p);
    env.axi.r_lat_min = 4;
    env.axi.r_lat_max = 4;
    case (name)
      "mem_rate_stride": begin
        p.vset(256, 16, 3);
        p.mark("strided load rate");
        add_stream("vlse16.v v8, stride 12, e16 m8 vl 256", 256, base, base + 4095);
        void'(p.v(bv_asm::vlse(16, 5'd8), base + 6, 12));
        save(8, 8);
      end
      "mem_rate_index": begin
        offs = new[128];
        foreach (offs[i]) offs[i] = 2 * $urandom_range(2000);
        env.init_words(IdxBase, 2, offs);
        void'(p.v(bv_asm::vlr(8, 5'd24, 16), IdxBase));
        p.vset(128, 16, 2);
        p.mark("indexed load rate");
        add_stream("vluxei16.v v8, (a0), v24, e16 m4 vl 128, offsets in one page", 128, base,
                   base + 4095);
        void'(p.v(bv_asm::vlx(16, 5'd8, 5'd24), base));
        save(8, 4);
      end
      "mem_rate_seg": begin
        p.vset(64, 16, 1);
        p.mark("segment load rate");
        add_stream("vlseg3e16.v v8, e16 m2 vl 64", 192, base, base + 4095);
        p.ld(16, 8, base + 64, 1, 2);
        save(8, 8);
      end
      "mem_reads_out": begin
        env.axi.r_lat_min = 30;
        env.axi.r_lat_max = 30;
        p.vset(64, 64, 3);
        p.mark("reads outstanding");
        add_stream("vlse64.v v8, stride 40, e64 m8 vl 64, 30-cycle memory", 64, base,
                   base + 4095);
        void'(p.v(bv_asm::vlse(64, 5'd8), base + 8, 40));
        save(8, 8);
      end
      "mem_xlat_out": begin
        int order[$];
        for (int i = 0; i < 16; i++) order.push_back(i);
        order.shuffle();
        offs = new[16];
        foreach (offs[i]) offs[i] = order[i] * 4096 + 8 * $urandom_range(511);
        env.init_words(IdxBase, 8, offs);
        void'(p.v(bv_asm::vlr(8, 5'd24, 64), IdxBase));
        env.tlb.lat_min = 10;
        env.tlb.lat_max = 10;
        xlat_vpn_lo = base >> 12;
        xlat_vpn_hi = (base >> 12) + 15;
        p.vset(16, 64, 1);
        p.mark("translations outstanding");
        add_stream("vluxei64.v v8, (a0), v24, e64 m2 vl 16, one page per element, 10-cycle TLB",
                   16, base, base + 16 * 4096 - 1);
        void'(p.v(bv_asm::vlx(64, 5'd8, 5'd24), base));
        save(8, 2);
      end
      "mem_elem_overlap", "mem_elem_gap": begin
        env.axi.r_lat_min = 30;
        env.axi.r_lat_max = 30;
        p.vset(64, 32, 2);
        p.mark("two strided loads in a row");
        add_stream("vlse32.v v8, stride 36", 64, base, base + 4095);
        add_stream("vlse32.v v16, stride 36", 64, base + 2 * 4096, base + 3 * 4096 - 1);
        void'(p.v(bv_asm::vlse(32, 5'd8), base + 4, 36));
        void'(p.v(bv_asm::vlse(32, 5'd16), base + 2 * 4096 + 4, 36));
        save(8, 4);
        save(16, 4);
        if (name == "mem_elem_gap") begin
          mark_rlat.push_back(30);
          overlap_pairs(base + 4 * 4096);
        end
      end
      default: env.log.error({"unknown memory test ", name});
    endcase
    env.add_final(p);
  endfunction

  // Pairs of strided, indexed and segment loads and stores at 8 and 30 cycles of memory latency.
  // At most two AR cycles may idle between two loads, besides the cycles in which all 16 read
  // IDs are in use, and at most two AW cycles between two stores. The younger store probes and
  // walks while the older one writes, so only the hand-over of write permission is left.
  function void overlap_pairs(longint unsigned base);
    longint unsigned offs[];
    offs = new[64];
    foreach (offs[i]) offs[i] = 4 * ((i * 37) % 1000);
    env.init_words(IdxBase + 4096, 4, offs);
    void'(p.v(bv_asm::vlr(4, 5'd24, 32), IdxBase + 4096));
    for (int lat = 0; lat < 2; lat++)
    for (int kind = 0; kind < 6; kind++) begin
      bit store = kind >= 3;
      int fields = 64;
      string what[6] = '{"vlse32.v", "vluxei32.v", "vlseg2e32.v", "vsse32.v", "vsuxei32.v",
                         "vsseg2e32.v"};
      longint unsigned a = base + 4096 * (4 * (6 * lat + kind));
      string label = $sformatf("%s v8 then v16, %0d-cycle memory", what[kind], lat ? 30 : 8);
      mark_rlat.push_back(lat ? 30 : 8);
      if (kind % 3 == 2) p.vset(32, 32, 1);
      else p.vset(64, 32, 2);
      p.mark(label);
      for (int k = 0; k < 2; k++) begin
        longint unsigned lo = a + 2 * 4096 * k;
        add_stream({label, k ? " (younger)" : " (older)"}, store ? 0 : fields, lo,
                   lo + 4095);
        streams[$].store = store;
        case (kind % 3)
          0: void'(p.v(bv_asm::vmem(store, 32, 5'(8 + 8 * k), 2'd2, 5'd11), lo + 4, 36));
          1: void'(p.v(bv_asm::vmem(store, 32, 5'(8 + 8 * k), 2'd1, 5'd24), lo));
          default: void'(p.v(bv_asm::vmem(store, 32, 5'(8 + 8 * k), 2'd0, LumUnit, 1, 1), lo + 8));
        endcase
      end
      pairs.push_back('{label, streams.size() - 2, streams.size() - 1, 2});
      if (!store) begin
        save(8, 4);
        save(16, 4);
      end
    end
  endfunction

  function void check_pairs();
    foreach (pairs[i]) begin
      bv_mem_stream_t o = streams[pairs[i].older];
      bv_mem_stream_t y = streams[pairs[i].younger];
      longint last = o.store ? o.aw_last : o.ar_last;
      longint first = y.store ? y.aw_first : y.ar_first;
      string ch = o.store ? "AW" : "AR";
      int full = 0;
      if (last < 0 || first < 0) begin
        env.log.error($sformatf("%s: no %s seen on the pages of one of the two", pairs[i].label,
                                ch));
        continue;
      end
      // cycles with 16 reads outstanding are idle by the read limit, not by the hand-over
      for (longint c = last + 1; c < first; c++) if (!o.store && reads_full.exists(c)) full++;
      measured.push_back($sformatf(
                         "%s: %0d idle %s cycles between them, %0d of them with 16 reads outstanding (at most %0d more)",
                         pairs[i].label, first - last - 1, ch, full, pairs[i].bound));
      env.log.check(first - last - 1 - full <= pairs[i].bound, $sformatf(
                    "%s: expected at most %0d idle %s cycles from the older access's last %s (cycle %0d) to the younger's first beyond the %0d with 16 reads outstanding, seen %0d",
                    pairs[i].label, pairs[i].bound, ch, ch, last, full, first - last - 1 - full));
    end
  endfunction

  function void check_rate();
    foreach (streams[i]) begin
      bv_mem_stream_t s = streams[i];
      longint span = s.ar_last - s.ar_first + 1;
      if (s.store) begin
        env.log.check(s.aw_n == 64, $sformatf("%s: expected 64 single-beat writes, seen %0d",
                                              s.label, s.aw_n));
        continue;
      end
      if (s.ar_n == 0) begin
        env.log.error($sformatf("%s: no read seen on its pages", s.label));
        return;
      end
      measured.push_back($sformatf(
                         "%s: %0d reads, first to last AR %0d cycles (%0.2f per cycle), at most %0d outstanding",
                         s.label, s.ar_n, span, real'(s.ar_n) / real'(span), s.out_peak));
      env.log.check(s.ar_n == s.reads, $sformatf(
                    "%s: expected %0d single-beat reads, seen %0d", s.label, s.reads, s.ar_n));
    end
    case (name)
      "mem_rate_stride", "mem_rate_index", "mem_rate_seg": begin
        bv_mem_stream_t s = streams[0];
        env.log.check(s.ar_last - s.ar_first + 1 == s.ar_n, $sformatf(
                      "%s: expected one read per cycle (%0d reads over %0d cycles), seen %0d cycles from first to last AR",
                      s.label, s.ar_n, s.ar_n, s.ar_last - s.ar_first + 1));
      end
      "mem_reads_out":
      env.log.check(streams[0].out_peak == 16, $sformatf(
                    "%s: expected 16 reads outstanding at the peak, seen %0d",
                    streams[0].label, streams[0].out_peak));
      "mem_xlat_out": begin
        measured.push_back($sformatf("%s: at most %0d translations outstanding",
                                     streams[0].label, xlat_peak));
        env.log.check(xlat_peak == 4, $sformatf(
                      "%s: expected 4 translations outstanding at the peak, seen %0d",
                      streams[0].label, xlat_peak));
      end
      "mem_elem_overlap", "mem_elem_gap": begin
        measured.push_back($sformatf(
                           "two strided loads: first AR of the second at cycle %0d, last R of the first at cycle %0d",
                           streams[1].ar_first, streams[0].r_last));
        env.log.check(streams[1].ar_first < streams[0].r_last, $sformatf(
                      "vlse32.v v8 then vlse32.v v16 at e32 m4 vl 64, 30-cycle memory: expected the second load's first AR before the first load's last R beat (cycle %0d), seen cycle %0d",
                      streams[0].r_last, streams[1].ar_first));
        check_pairs();
      end
      default: ;
    endcase
  endfunction

  virtual function void build();
    case (name)
      "mem_seg_page": seg_page();
      "mem_fof": fof();
      "mem_probe": probe();
      "mem_idx_resume": idx_resume();
      "mem_axi_err": axi_err();
      default: rate();
    endcase
  endfunction

  virtual function void check_end();
    if (streams.size() != 0) check_rate();
    foreach (cases[i]) begin
      bv_mem_case_t c = cases[i];
      env.log.check(c.start >= 0, $sformatf("%s: the case never started", c.label));
      env.log.check(c.fault_rsp >= 0 && c.exc_rsp >= 0, $sformatf(
                    "%s: expected a faulting translation and an exception response, seen cycles %0d and %0d",
                    c.label, c.fault_rsp, c.exc_rsp));
      env.log.check(c.first_w < 0 || c.first_w > c.fault_rsp, $sformatf(
                    "%s: first W beat at cycle %0d, before the faulting translation answered at cycle %0d",
                    c.label, c.first_w, c.fault_rsp));
      env.log.check(!c.guard_bad, $sformatf(
                    "%s: the faulting element was written before the exception response",
                    c.label));
      env.log.check(c.multi_beat == 0, $sformatf(
                    "%s: %0d element-path bursts with len above 0", c.label, c.multi_beat));
    end
    if (name == "mem_axi_err")
      env.log.check(irq_cycles != 0, "mem_axi_err: SLVERR on a unit-stride read, expected bus_err_irq_o, never seen");
    if (cases.size() != 0)
      measured.push_back($sformatf("%0d probe cases checked at the AXI and translation ports",
                                   cases.size()));
  endfunction
endclass
