// Chained reads of load, mask and permute results by a consumer queued right behind them

class bv_test_chain extends bv_tb_test;
  localparam longint unsigned ChainData = 64'h4800_0000;
  localparam longint unsigned ChainRes = 64'h4c00_0000;

  // Every writer announces from a register, so an ALU consumer of an announce in cycle A writes
  // in A + 3, two cycles after the producer's write, and reads one EG per cycle once a
  // destination is published at finish. The completion reports may differ by up to two more
  // cycles, because the specification fixes no latency from a unit's last write to its report.
  localparam int HopWrite = 2;
  localparam int ReportSlack = 2;

  typedef enum int {
    ProdLoad,
    ProdMask,
    ProdPerm
  } bv_prod_e;

  typedef struct {
    string  label;
    bv_prod_e kind;
    bit     per_eg;        // the producer writes its destination EG by EG, in order
    int     egs;           // EGs the consumer reads from the producer's destination
    int     base;          // the same case without the consumer, or -1
    int     r_lat_min;
    int     r_lat_max;
    int     r_valid_pct;
    longint start;
    longint r_cycles[$];
    longint wlast_cycles[$];
    bv_item producer;
    bv_item consumer;
    bv_item store;
  } bv_chain_case_t;

  bv_chain_case_t cases[$];
  int cur = -1;
  longint seen_mark = -1;

  function new(string n, virtual bv_tb_if t, int unsigned v, int unsigned d);
    super.new(n, t, v, d);
  endfunction

  function void open_case(string label, bv_prod_e kind, bit per_eg, int base = -1,
                          int r_lat_min = 30, int r_lat_max = 30, int r_valid_pct = 100);
    bv_chain_case_t c;
    c.label = label;
    c.kind = kind;
    c.per_eg = per_eg;
    c.egs = 0;
    c.base = base;
    c.r_lat_min = r_lat_min;
    c.r_lat_max = r_lat_max;
    c.r_valid_pct = r_valid_pct;
    c.start = -1;
    cases.push_back(c);
    p.mark(label);
  endfunction

  // Consumer and store of one case: vadd.vv v24, <vd>, v16 and a store of v24, or without the
  // consumer a store of the producer's destination
  function void finish_case(int vd, int sew, int vl, bit with_consumer);
    longint unsigned res = ChainRes + 4096 * cases.size();
    cases[$].egs = (vl * sew / 8 + int'(env.dbytes) - 1) / int'(env.dbytes);
    if (with_consumer) begin
      p.vv(F6Add, 24, vd, 16);
      cases[$].consumer = p.items[$];
      p.st(sew, 24, res);
    end else begin
      cases[$].consumer = null;
      p.st(sew, vd, res);
    end
    cases[$].store = p.items[$];
    p.check(cases[$].label);
  endfunction

  function void load_cases();
    int shapes[7][3] = '{
        '{32, 0, 16},
        '{32, 1, 32},
        '{32, 2, 64},
        '{32, 3, 128},
        '{8, 3, 512},
        '{16, 3, 200},
        '{64, 2, 29}
    };
    // a fixed 30-cycle memory streams the beats, and a short one with R gaps makes the consumer
    // wait for every EG
    int lat[3][3] = '{'{30, 30, 100}, '{4, 12, 35}, '{2, 2, 20}};
    foreach (lat[l])
    foreach (shapes[s]) begin
      int sew = shapes[s][0];
      int l2 = shapes[s][1];
      int vl = shapes[s][2];
      longint unsigned va = ChainData + 4096 * cases.size();
      env.init_random(va, 512);
      p.vset(vl, sew, l2);
      open_case($sformatf(
                "vle%0d.v v8 at e%0d m%0d vl %0d, memory latency %0d to %0d with R valid %0d%%, vadd.vv v24,v8,v16 and vse%0d.v v24 behind it",
                sew,
                sew,
                1 << l2,
                vl,
                lat[l][0],
                lat[l][1],
                lat[l][2],
                sew
                ), ProdLoad, 1, -1, lat[l][0], lat[l][1], lat[l][2]);
      p.ld(sew, 8, va);
      cases[$].producer = p.items[$];
      finish_case(8, sew, vl, 1);
    end
  endfunction

  // One mask-unit or permute producer, first alone with its store, then with the consumer
  function void pair(string text, bv_prod_e kind, bit per_eg, int sew, int l2, int vl,
                     bit [31:0] insn, longint unsigned rs1 = 0, int consumer_vl = -1);
    int base = cases.size();
    for (int with_consumer = 0; with_consumer < 2; with_consumer++) begin
      p.vset(vl, sew, l2);
      open_case($sformatf(
                "%s at e%0d m%0d vl %0d, %s", text, sew, 1 << l2, vl, with_consumer ?
                    "vadd.vv v24,v8,v16 and a store of v24 behind it" : "a store of v8 behind it"),
                kind, per_eg, with_consumer ? base : -1);
      void'(p.v(insn, rs1));
      cases[$].producer = p.items[$];
      // a mask result is read as SEW 8 data at LMUL 1
      if (consumer_vl >= 0) p.vset(consumer_vl, 8, 0);
      finish_case(8, consumer_vl >= 0 ? 8 : sew, consumer_vl >= 0 ? consumer_vl : vl,
                  with_consumer == 1);
    end
  endfunction

  function void mask_cases();
    int shapes[6][2] = '{'{32, 0}, '{32, 1}, '{32, 2}, '{32, 3}, '{8, 3}, '{64, 3}};
    foreach (shapes[s]) begin
      int sew = shapes[s][0];
      int l2 = shapes[s][1];
      int vl = vlmax(sew, l2);
      pair("vid.v v8", ProdMask, 1, sew, l2, vl, bv_asm::opv(F6Munary0, 1, 5'd0, UnId, F3Mvv,
                                                                5'd8));
      pair("viota.m v8,v1", ProdMask, 1, sew, l2, vl - 3, bv_asm::opv(F6Munary0, 1, 5'd1,
                                                                         UnIota, F3Mvv, 5'd8));
    end
    // mask results of 512 bits fill both EGs of v8
    pair("vmand.mm v8,v1,v2", ProdMask, 1, 8, 3, 512, bv_asm::opv(F6Mand, 1, 5'd1, 5'd2, F3Mvv,
                                                                  5'd8), 0, 64);
    pair("vmxor.mm v8,v1,v2", ProdMask, 1, 8, 3, 400, bv_asm::opv(F6Mxor, 1, 5'd1, 5'd2, F3Mvv,
                                                                  5'd8), 0, 64);
    pair("vmsbf.m v8,v1", ProdMask, 1, 8, 3, 512, bv_asm::opv(F6Munary0, 1, 5'd1, UnMsbf, F3Mvv,
                                                              5'd8), 0, 64);
  endfunction

  function void perm_cases();
    int shapes[5][2] = '{'{32, 0}, '{32, 1}, '{32, 2}, '{32, 3}, '{8, 3}};
    foreach (shapes[s]) begin
      int sew = shapes[s][0];
      int l2 = shapes[s][1];
      int vl = vlmax(sew, l2);
      // every element kept, so every EG fills in turn and none is left to the tail
      pair("vcompress.vm v8,v16,v3 (all kept)", ProdPerm, 1, sew, l2, vl, bv_asm::opv(
           F6Compress, 1, 5'd16, 5'd3, F3Mvv, 5'd8));
      pair("vcompress.vm v8,v16,v1 (random mask)", ProdPerm, 0, sew, l2, vl, bv_asm::opv(
           F6Compress, 1, 5'd16, 5'd1, F3Mvv, 5'd8));
      pair("vslidedown.vi v8,v16,3", ProdPerm, 0, sew, l2, vl, bv_asm::opv(F6Slidedown, 1, 5'd16,
                                                                            5'd3, F3Ivi, 5'd8));
      pair("vslideup.vx v8,v16,5", ProdPerm, 0, sew, l2, vl, bv_asm::opv(F6Slideup, 1, 5'd16,
                                                                          5'd12, F3Ivx, 5'd8), 5);
      pair("vmv.s.x v8", ProdPerm, 0, sew, l2, vl, bv_asm::opv(F6Wxunary0, 1, 5'd0, 5'd12, F3Mvx,
                                                               5'd8), rand64());
    end
  endfunction

  virtual function void build();
    env.add_reg_init(p);
    // v3 is all ones for the compress that keeps every element
    p.vset(512, 8, 3);
    p.mvv(F6Mxnor, 3, 3, 3);
    p.check("register setup");
    case (name)
      "chain_lsu":  load_cases();
      "chain_mask": mask_cases();
      default:      perm_cases();
    endcase
    // closes the last case, so the register dump is not counted in it
    p.mark("end of the cases");
    env.add_final(p);
  endfunction

  virtual task body();
    env.load(p);
    fork
      env.run();
      watch();
    join_any
    disable fork;
  endtask

  // Port events of the open case, sampled after the drive of the cycle
  task watch();
    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) continue;
      if (env.mark_cycle != seen_mark && env.mark_cycle != 0) begin
        seen_mark = env.mark_cycle;
        cur++;
        if (cur < cases.size()) begin
          cases[cur].start = env.cycle;
          env.axi.r_lat_min = cases[cur].r_lat_min;
          env.axi.r_lat_max = cases[cur].r_lat_max;
          env.axi.r_valid_pct = cases[cur].r_valid_pct;
        end
      end
      if (cur < 0 || cur >= cases.size()) continue;
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready) cases[cur].r_cycles.push_back(env.cycle);
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready && vif.axi_req.w.last)
        cases[cur].wlast_cycles.push_back(env.cycle);
    end
  endtask

  virtual function void check_end();
    int worst_load = -1;
    int worst_report = -1;
    int worst_hop = -999;
    foreach (cases[i]) begin
      bv_chain_case_t c = cases[i];
      longint wlast;
      if (c.wlast_cycles.size() == 0 || c.producer == null || c.producer.send_cycle < 0 ||
          c.producer.compl_cycle < 0) begin
        env.log.error($sformatf(
                      "chain: %s: producer issue, completion report or store WLAST missing",
                      c.label));
        continue;
      end
      wlast = c.wlast_cycles[$];

      // the consumer finishes one hop after its producer, or after reading every EG of a
      // destination published at finish
      if (c.consumer != null) begin
        int d;
        int limit = HopWrite + ReportSlack + (c.per_eg ? 0 : c.egs - 1);
        if (c.consumer.compl_cycle < 0) begin
          env.log.error($sformatf("chain: %s: consumer completion report missing", c.label));
          continue;
        end
        d = int'(c.consumer.compl_cycle - c.producer.compl_cycle);
        if (c.per_eg && d > worst_report) worst_report = d;
        env.log.check(d <= limit, $sformatf(
                      "chain: %s: expected the vadd.vv completion report at most %0d cycles after the producer's, seen %0d (cycles %0d and %0d)",
                      c.label,
                      limit,
                      d,
                      c.producer.compl_cycle,
                      c.consumer.compl_cycle
                      ));
      end

      // Store timing is printed, not checked: the store shares the LSU's one query slot with the
      // load's write-back and its reads meet the ALU's on the banks, and the specification gives
      // no bound for either.
      if (c.kind == ProdLoad && c.r_cycles.size() != 0) begin
        int n = int'(wlast - c.r_cycles[$]);
        if (n > worst_load) worst_load = n;
      end
      if (c.base >= 0) begin
        bv_chain_case_t b = cases[c.base];
        if (b.wlast_cycles.size() != 0 && b.producer.send_cycle >= 0) begin
          int extra = int'((wlast - c.producer.send_cycle) -
                           (b.wlast_cycles[$] - b.producer.send_cycle));
          if (extra > worst_hop) worst_hop = extra;
        end
      end
    end
    if (worst_report >= 0)
      measured.push_back($sformatf(
                         "chain: worst %0d cycles from an EG-by-EG producer's completion report to its consumer's (limit %0d)",
                         worst_report,
                         HopWrite + ReportSlack
                         ));
    if (worst_load >= 0)
      measured.push_back($sformatf(
                         "chain: worst %0d cycles from a load's last R handshake to the last WLAST of the store behind its vadd.vv",
                         worst_load
                         ));
    if (worst_hop > -999)
      measured.push_back($sformatf(
                         "chain: worst %0d cycles added to a store's last WLAST by a vadd.vv between it and its producer",
                         worst_hop
                         ));
  endfunction
endclass
