// Unit testbench of bv_mem_if with random bursts against an AXI subordinate model
// The models keep their state in blocking updates inside a clocked process, sample the reset
// synchronously and mix field widths freely, so these lint rules are waived for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SYNCASYNCNET */
module tb_memif;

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
  localparam int unsigned MaxReads = Cfg.MaxReads;
  localparam int unsigned MaxWrites = Cfg.MaxWrites;
  localparam longint unsigned ReadBase = 64'h8000_0000;
  localparam longint unsigned WriteBase = 64'h9000_0000;
  localparam int unsigned ReadPages = 8;
  localparam int unsigned WritePages = 2;
  localparam int unsigned Watchdog = 400000;

  typedef logic [DataW-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;

  // Test phases
  typedef enum int {
    PhaseRandom,
    PhaseLimits,
    PhaseArHeld,
    PhaseFill,
    PhaseCapacity,
    PhaseReset,
    PhaseAfterReset,
    PhaseDrain,
    PhaseDone
  } phase_e;

  logic        clk;
  logic        rst_n;
  bv_lsu2mem_t lsu2mem;
  bv_mem2lsu_t mem2lsu;
  axi_req_t    axi_req;
  axi_rsp_t    axi_rsp;
  bv_buserr_t  buserr;

  bv_mem_if #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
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

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("%0t ERROR: %s", $time, what);
      end
    end
  endfunction

  // Read memory contents, a fixed function of the address
  function automatic beat_t pattern(longint unsigned addr);
    beat_t data;
    for (int w = 0; w < DataW / 64; w++) begin
      data[w*64+:64] = (addr + 64'(w * 8)) * 64'h9e37_79b9_7f4a_7c15 ^ 64'h0123_4567_89ab_cdef;
    end
    return data;
  endfunction

  // Read bursts sent by the LSU side, by serial number
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    logic [3:0]      tag;
    bit              killed;
  } rd_burst_t;

  rd_burst_t rd_bursts  [int];
  int        rd_serial;
  int        rd_expect  [$];  // serial of each expected beat, in allocation order
  int        rd_beat_idx[$];
  int        rd_to_axi  [$];  // accepted bursts waiting for their AR on the bus
  logic [1:0] beat_resp [longint];  // response of each beat, by serial and beat

  // Subordinate read state, per AXI ID
  typedef struct {
    int              serial;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     sent;
    longint unsigned ready_at;
  } sub_rd_t;

  sub_rd_t sub_rd             [$];
  int      sub_rd_outstanding;
  int      max_rd_outstanding;

  // Write bursts
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } wr_burst_t;

  wr_burst_t             wr_pending         [ $];  // LSU side, waiting to be pushed
  wr_burst_t             sub_aw             [ $];  // AW received, W not complete
  longint unsigned       sub_b_at           [ $];  // B due times, in order
  longint unsigned       sub_b_addr         [ $];
  int                    sub_w_beat;
  int                    w_held;  // beats pushed and not yet sent on W
  int unsigned           w_idle_cycles;
  int unsigned           ar_settled_cycles;
  int unsigned           ar_queued_cycles;  // cycles a read waited behind the AR being offered
  bit                    ar_quiet_q;  // read side settled and handed no read in the cycle before
  bit                    ar_waiting_q;  // AR offered and not taken in the cycle before
  int unsigned           w_idle_traffic;  // cycles the write side held something
  int                    sub_wr_outstanding;
  int                    max_wr_outstanding;
  int                    b_expected;
  int                    b_seen;
  byte unsigned          ref_mem            [longint unsigned];
  byte unsigned          sub_mem            [longint unsigned];

  // LSU-side write stream state
  wr_burst_t             w_cur;
  int                    w_cur_beat;
  bit                    w_cur_active;

  // Stimulus knobs
  phase_e                phase;
  longint unsigned       cycle;
  int unsigned           rd_lat_min;
  int unsigned           rd_lat_span;
  int unsigned           reads_sent;
  int unsigned           writes_sent;
  int unsigned           beats_delivered;
  int unsigned           rd_errors;
  int unsigned           wr_errors;
  bit                    first_after_reset;
  bit                    second_after_reset;
  bit                    r_active;
  int                    r_pick;
  bit                    sub_rd_ids         [16];
  logic            [3:0] sub_rd_id_of       [ $];
  wr_burst_t             wr_sent_q          [ $];
  // Knobs of the reset phases: read and write rates, forced read length, LSU read readiness
  int unsigned           p_read = 50;
  int unsigned           p_write = 30;
  int                    rd_len_force = -1;
  int unsigned           p_r_ready = 75;
  bit                    no_kill;
  int unsigned           p_ar_ready = 70;
  int                    rd_tag_force = -1;
  bit                    rd_withdraw;  // drop a read not accepted, as a flush does
  int                    kill_once = -1;
  int unsigned           phase_beats;       // beats of reads accepted in the current phase
  int unsigned           phase_refused;     // cycles a read waited for ar_ready
  int unsigned           phase_delivered;   // beats the LSU took in the current phase

  function automatic longint unsigned pick_addr(longint unsigned base, int unsigned pages,
                                                int unsigned len);
    longint unsigned page;
    int unsigned     beat;
    page = base + 64'($urandom_range(pages - 1)) * 4096;
    beat = $urandom_range(4096 / BeatBytes - 1 - len);
    return page + 64'(beat * BeatBytes);
  endfunction

  // One synchronous process drives the LSU side and the subordinate and checks both
  always @(posedge clk) begin
    if (!rst_n) begin
      lsu2mem <= first_request();
      w_cur.addr = WriteBase;
      w_cur.len  = 0;
      w_cur_beat = 0;
      wr_sent_q.delete();
      sub_rd_id_of.delete();
      foreach (sub_rd_ids[i]) sub_rd_ids[i] = 1'b0;
      axi_rsp <= '0;
      rd_expect.delete();
      rd_beat_idx.delete();
      rd_to_axi.delete();
      sub_rd.delete();
      wr_pending.delete();
      sub_aw.delete();
      sub_b_at.delete();
      sub_b_addr.delete();
      sub_rd_outstanding = 0;
      sub_wr_outstanding = 0;
      sub_w_beat         = 0;
      w_held             = 0;
      w_cur_active       = 1'b1;
      b_expected         = 0;
      b_seen             = 0;
      r_active           = 1'b0;
      ref_mem.delete();
      sub_mem.delete();
      first_after_reset = 1'b1;
      second_after_reset = 1'b0;
    end else begin
      cycle++;
      stimulus_and_check();
    end
  end

  // Outputs must be quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !mem2lsu.ar_ready && !mem2lsu.aw_ready && !mem2lsu.w_ready && !mem2lsu.r_valid
            && !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid
            && !axi_req.r_ready && !axi_req.b_ready,
          "ready or valid high in reset");
    end
  end

  task automatic stimulus_and_check();
    bv_lsu2mem_t           next_req;
    axi_rsp_t              next_rsp;
    bit                    kill_now      [16];
    bit                    exp_err;
    bit                    exp_land;
    logic            [3:0] exp_land_tag;
    bit                    exp_err_write;
    longint unsigned       exp_err_addr;
    logic            [1:0] exp_err_resp;

    next_req = lsu2mem;
    next_rsp = axi_rsp;
    next_req.kill = '0;
    for (int t = 0; t < 16; t++) begin
      kill_now[t] = lsu2mem.kill[t];
    end
    exp_err = 1'b0;
    exp_err_write = 1'b0;
    exp_err_addr = 0;
    exp_err_resp = 2'b00;

    // The write side is empty exactly when no AW or beat it was given is still held and every
    // AW sent has had its WLAST, counted from the handshakes of the cycles before
    begin
      bit exp_idle;
      exp_idle = (wr_sent_q.size() == 0) && (w_held == 0) && (sub_aw.size() == 0);
      check(mem2lsu.w_idle == exp_idle, $sformatf(
            "w_idle %0d, expected %0d (%0d AWs and %0d beats held, %0d bursts without WLAST)",
            mem2lsu.w_idle, exp_idle, wr_sent_q.size(), w_held, sub_aw.size()));
      if (exp_idle) w_idle_cycles++;
      else w_idle_traffic++;
    end

    // The read side is settled exactly when at most one accepted read still waits for its AR,
    // and a settled side that is handed no read starts no new AR
    begin
      bit exp_settled;
      exp_settled = (rd_to_axi.size() < 2);
      check(mem2lsu.ar_settled == exp_settled, $sformatf(
            "ar_settled %0d, expected %0d with %0d reads waiting for AR", mem2lsu.ar_settled,
            exp_settled, rd_to_axi.size()));
      check(!ar_quiet_q || !axi_req.ar_valid || ar_waiting_q,
            "new AR offered after the read side reported itself settled");
      if (exp_settled) ar_settled_cycles++;
      else ar_queued_cycles++;
      ar_quiet_q   = mem2lsu.ar_settled && !(lsu2mem.ar_valid && mem2lsu.ar_ready);
      ar_waiting_q = axi_req.ar_valid && !axi_rsp.ar_ready;
    end

    // Kills apply to every burst of the tag accepted up to this cycle
    if (lsu2mem.ar_valid && mem2lsu.ar_ready) begin
      rd_burst_t b;
      b.addr   = lsu2mem.ar_addr;
      b.len    = lsu2mem.ar_len;
      b.tag    = lsu2mem.ar_tag;
      b.killed = 1'b0;
      rd_bursts[rd_serial] = b;
      rd_to_axi.push_back(rd_serial);
      for (int i = 0; i <= int'(b.len); i++) begin
        rd_expect.push_back(rd_serial);
        rd_beat_idx.push_back(i);
      end
      rd_serial++;
      reads_sent++;
      phase_beats += b.len + 1;
      next_req.ar_valid = 1'b0;
    end else if (lsu2mem.ar_valid) begin
      phase_refused++;
    end
    if (first_after_reset) begin
      check(lsu2mem.ar_valid && lsu2mem.aw_valid && !mem2lsu.ar_ready && !mem2lsu.aw_ready &&
              !mem2lsu.w_ready && !axi_req.r_ready && !axi_req.b_ready,
            "ready high in the first cycle after reset");
      first_after_reset  = 1'b0;
      second_after_reset = 1'b1;
    end else if (second_after_reset) begin
      check(lsu2mem.ar_valid && mem2lsu.ar_ready,
            "read not accepted in the second cycle after reset");
      check(lsu2mem.aw_valid && mem2lsu.aw_ready,
            "write not accepted in the second cycle after reset");
      second_after_reset = 1'b0;
    end
    foreach (rd_bursts[s]) begin
      if (kill_now[rd_bursts[s].tag]) begin
        rd_bursts[s].killed = 1'b1;
      end
    end

    // In-order delivery to the LSU
    while (rd_expect.size() > 0 && rd_bursts[rd_expect[0]].killed) begin
      void'(rd_expect.pop_front());
      void'(rd_beat_idx.pop_front());
    end
    if (mem2lsu.r_valid && lsu2mem.r_ready) begin
      if (rd_expect.size() == 0) begin
        check(1'b0, "beat delivered with none expected");
      end else begin
        rd_burst_t b;
        longint unsigned a;
        b = rd_bursts[rd_expect[0]];
        a = b.addr + 64'(rd_beat_idx[0] * BeatBytes);
        check(mem2lsu.r_data[DataW-1:0] == pattern(a) && mem2lsu.r_tag == b.tag, $sformatf(
              "read data at %h", a));
        check(beat_resp.exists(longint'(rd_expect[0]) * 64 + rd_beat_idx[0])
              && mem2lsu.r_resp == beat_resp[longint'(rd_expect[0]) * 64 + rd_beat_idx[0]]
              && mem2lsu.r_err == mem2lsu.r_resp[1], $sformatf("read response at %h", a));
        beat_resp.delete(longint'(rd_expect[0]) * 64 + rd_beat_idx[0]);
        void'(rd_expect.pop_front());
        void'(rd_beat_idx.pop_front());
        beats_delivered++;
        phase_delivered++;
      end
    end

    // Subordinate: AR
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      sub_rd_t r;
      check(rd_to_axi.size() > 0, "AR without an accepted request");
      if (rd_to_axi.size() > 0) begin
        r.serial = rd_to_axi.pop_front();
        check(
            axi_req.ar.addr == rd_bursts[r.serial].addr
              && axi_req.ar.len == 8'(rd_bursts[r.serial].len)
              && axi_req.ar.size == 3'($clog2(
            BeatBytes)) && axi_req.ar.burst == 2'b01, "AR fields");
        r.addr     = axi_req.ar.addr;
        r.len      = axi_req.ar.len;
        r.sent     = 0;
        r.ready_at = cycle + rd_lat_min + $urandom_range(rd_lat_span);
        sub_rd.push_back(r);
        sub_ids_check(axi_req.ar.id);
        sub_rd_ids[axi_req.ar.id] = 1'b1;
        sub_rd_id_of.push_back(axi_req.ar.id);
        sub_rd_outstanding++;
        if (sub_rd_outstanding > max_rd_outstanding) max_rd_outstanding = sub_rd_outstanding;
        check(sub_rd_outstanding <= int'(MaxReads), "more than the read limit outstanding");
      end
    end
    next_rsp.ar_ready = ($urandom_range(99) < p_ar_ready);

    // Subordinate: R, interleaving beats of different IDs
    exp_land = 1'b0;
    exp_land_tag = '0;
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      int k;
      rd_burst_t b;
      k = r_pick;
      b = rd_bursts[sub_rd[k].serial];
      // Read errors go with their beat, never to the syndrome
      beat_resp[longint'(sub_rd[k].serial) * 64 + sub_rd[k].sent] = axi_rsp.r.resp;
      sub_rd[k].sent++;
      if (axi_rsp.r.last && !b.killed) begin
        exp_land = 1'b1;
        exp_land_tag = b.tag;
      end
      if (axi_rsp.r.last) begin
        sub_rd_ids[sub_rd_id_of[k]] = 1'b0;
        sub_rd.delete(k);
        sub_rd_id_of.delete(k);
        sub_rd_outstanding--;
      end
      r_active = 1'b0;
      next_rsp.r_valid = 1'b0;
    end

    // Burst landing report, in the cycle of the last beat
    check(mem2lsu.land == exp_land && (!exp_land || mem2lsu.land_tag == exp_land_tag),
          "burst landing report");
    if (!r_active && sub_rd.size() > 0 && ($urandom_range(99) < 80)) begin
      int cand[$];
      for (int i = 0; i < sub_rd.size(); i++) begin
        if (sub_rd[i].ready_at <= cycle) begin
          cand.push_back(i);
        end
      end
      if (cand.size() > 0) begin
        int k;
        int e;
        k = cand[$urandom_range(cand.size()-1)];
        r_pick = k;
        r_active = 1'b1;
        next_rsp.r_valid = 1'b1;
        next_rsp.r.id = sub_rd_id_of[k];
        next_rsp.r.data = pattern(sub_rd[k].addr + 64'(sub_rd[k].sent * BeatBytes));
        next_rsp.r.last = (sub_rd[k].sent == sub_rd[k].len);
        e = $urandom_range(199);
        next_rsp.r.resp = (e == 0) ? 2'b10 : ((e == 1) ? 2'b11 : 2'b00);
        if (next_rsp.r.resp[1]) rd_errors++;
      end
    end

    // Subordinate: AW, W, B on the one write ID
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      wr_burst_t w;
      w.addr = axi_req.aw.addr;
      w.len  = axi_req.aw.len;
      check(axi_req.aw.id == '0, "AW ID not zero");
      check(wr_sent_q.size() > 0 && wr_sent_q[0].addr == w.addr && wr_sent_q[0].len == w.len,
            "AW out of program order");
      if (wr_sent_q.size() > 0) void'(wr_sent_q.pop_front());
      sub_aw.push_back(w);
      sub_wr_outstanding++;
      if (sub_wr_outstanding > max_wr_outstanding) max_wr_outstanding = sub_wr_outstanding;
      check(sub_wr_outstanding <= int'(MaxWrites), "more than the write limit outstanding");
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      w_held--;
      check(sub_aw.size() > 0, "W before its AW");
      if (sub_aw.size() > 0) begin
        longint unsigned a;
        a = sub_aw[0].addr + 64'(sub_w_beat * BeatBytes);
        for (int i = 0; i < int'(BeatBytes); i++) begin
          if (axi_req.w.strb[i]) sub_mem[a+64'(i)] = axi_req.w.data[i*8+:8];
        end
        check(axi_req.w.last == (sub_w_beat == int'(sub_aw[0].len)), "WLAST placement");
        if (axi_req.w.last) begin
          sub_b_at.push_back(cycle + 64'($urandom_range(rd_lat_min + rd_lat_span)));
          sub_b_addr.push_back(sub_aw[0].addr);
          void'(sub_aw.pop_front());
          sub_w_beat = 0;
        end else begin
          sub_w_beat++;
        end
      end
    end
    next_rsp.aw_ready = ($urandom_range(99) < 60);
    next_rsp.w_ready  = ($urandom_range(99) < 75);
    if (axi_rsp.b_valid && axi_req.b_ready && sub_b_at.size() > 0) begin
      if (axi_rsp.b.resp[1]) begin
        exp_err = 1'b1;
        exp_err_write = 1'b1;
        exp_err_addr = sub_b_addr[0];
        exp_err_resp = axi_rsp.b.resp;
      end
      void'(sub_b_at.pop_front());
      void'(sub_b_addr.pop_front());
      sub_wr_outstanding--;
      next_rsp.b_valid = 1'b0;
    end
    if (!next_rsp.b_valid && sub_b_at.size() > 0 && sub_b_at[0] <= cycle) begin
      int e;
      next_rsp.b_valid = ($urandom_range(99) < 70);
      next_rsp.b.id = '0;
      e = $urandom_range(99);
      next_rsp.b.resp = (e == 0) ? 2'b10 : ((e == 1) ? 2'b11 : 2'b00);
      if (next_rsp.b_valid && next_rsp.b.resp[1]) wr_errors++;
    end
    if (mem2lsu.b_done) begin
      b_seen++;
    end

    // Bus error report
    check(buserr.valid == exp_err, $sformatf(
          "bus error valid %0d, expected %0d", buserr.valid, exp_err));
    if (exp_err && buserr.valid) begin
      check(
          buserr.write == exp_err_write && buserr.addr == exp_err_addr && buserr.resp == exp_err_resp,
          "bus error syndrome");
    end

    // LSU side: reads
    if (!next_req.ar_valid && phase != PhaseDrain && phase != PhaseDone && ($urandom_range(
            99
        ) < p_read)) begin
      int unsigned len;
      len = $urandom_range((phase == PhaseLimits) ? 1 : 15);
      if (rd_len_force >= 0) len = rd_len_force;
      next_req.ar_valid = 1'b1;
      next_req.ar_len = 4'(len);
      next_req.ar_addr = pick_addr(ReadBase, ReadPages, len);
      next_req.ar_tag = 4'($urandom_range(15));
      if (rd_tag_force >= 0) next_req.ar_tag = 4'(rd_tag_force);
    end
    if (rd_withdraw) next_req.ar_valid = 1'b0;
    next_req.r_ready = ($urandom_range(99) < p_r_ready);

    // LSU side: writes, AW then beats, pushed only with room for two
    if (lsu2mem.aw_valid && mem2lsu.aw_ready) begin
      next_req.aw_valid = 1'b0;
      wr_sent_q.push_back(w_cur);
      b_expected++;
    end
    if (lsu2mem.w_valid) begin
      longint unsigned a;
      w_held++;
      a = w_cur.addr + 64'(w_cur_beat * BeatBytes);
      for (int i = 0; i < int'(BeatBytes); i++) begin
        if (lsu2mem.w_strb[i]) ref_mem[a+64'(i)] = lsu2mem.w_data[i*8+:8];
      end
      if (lsu2mem.w_last) begin
        w_cur_active = 1'b0;
      end else begin
        w_cur_beat++;
      end
    end
    next_req.w_valid = 1'b0;
    if (!w_cur_active && !next_req.aw_valid && phase != PhaseDrain && phase != PhaseDone
        && ($urandom_range(
            99
        ) < p_write)) begin
      int unsigned len;
      len = $urandom_range((phase == PhaseLimits) ? 1 : 15);
      w_cur.len = len;
      w_cur.addr = pick_addr(WriteBase, WritePages, len);
      w_cur_beat = 0;
      w_cur_active = 1'b1;
      next_req.aw_valid = 1'b1;
      next_req.aw_addr = w_cur.addr;
      next_req.aw_len = 4'(len);
      writes_sent++;
    end else if (w_cur_active && mem2lsu.w_ready && ($urandom_range(99) < 85)) begin
      beat_t d;
      strb_t s;
      for (int i = 0; i < int'(DataW / 32); i++) d[i*32+:32] = $urandom;
      s = strb_t'({$urandom, $urandom});
      if ($urandom_range(3) == 0) s = '1;
      next_req.w_valid = 1'b1;
      next_req.w_data = '0;
      next_req.w_strb = '0;
      next_req.w_data[DataW-1:0] = d;
      next_req.w_strb[BeatBytes-1:0] = s;
      next_req.w_last = (w_cur_beat == int'(w_cur.len));
    end

    // Random kills
    if (!no_kill && $urandom_range(99) < 5) begin
      next_req.kill[$urandom_range(15)] = 1'b1;
    end
    if (kill_once >= 0) begin
      next_req.kill[kill_once] = 1'b1;
      kill_once = -1;
    end

    lsu2mem <= next_req;
    axi_rsp <= next_rsp;
  endtask

  // An ID is reused only after its previous burst has completed
  function automatic void sub_ids_check(logic [3:0] id);
    check(!sub_rd_ids[id], $sformatf("read ID %0d reused while outstanding", id));
  endfunction

  // Sequence of phases
  initial begin
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    rd_serial = 0;
    cycle = 0;
    phase = PhaseRandom;
    rd_lat_min = 1;
    rd_lat_span = 12;
    max_rd_outstanding = 0;
    max_wr_outstanding = 0;
    w_idle_cycles = 0;
    w_idle_traffic = 0;
    ar_settled_cycles = 0;
    ar_queued_cycles = 0;
    ar_quiet_q = 1'b0;
    ar_waiting_q = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic with reordering and backpressure
    repeat (20000) @(posedge clk);

    // Long latency fills every read ID and write slot
    phase = PhaseLimits;
    rd_lat_min = 60;
    rd_lat_span = 40;
    repeat (8000) @(posedge clk);
    check(max_rd_outstanding == int'(MaxReads), $sformatf(
          "read limit reached (%0d)", max_rd_outstanding));
    check(max_wr_outstanding == int'(MaxWrites), $sformatf(
          "write limit reached (%0d)", max_wr_outstanding));

    // Two reads of a load queued behind ARREADY held low, then flushed
    phase = PhaseArHeld;
    ar_held_case();

    // Reset while the LROB is full of beats that the LSU has not taken
    phase = PhaseFill;
    rd_lat_min = 1;
    rd_lat_span = 4;
    p_read = 100;
    p_write = 0;
    p_r_ready = 0;
    no_kill = 1'b1;
    phase_refused = 0;
    repeat (600) @(posedge clk);
    check(phase_refused > 100, $sformatf(
          "LROB fill: stimulus reads with the LSU taking no beats, expected ar_ready to stay low once full, seen %0d refused cycles",
          phase_refused));
    check(!mem2lsu.ar_ready || !lsu2mem.ar_valid, "LROB fill: a read accepted while the LROB is full");
    reset_pulse();

    // Out of reset the LROB is empty: it takes one burst short of 64 beats while the LSU takes
    // none, and no more
    phase = PhaseCapacity;
    rd_lat_min = 300;
    rd_lat_span = 0;
    rd_len_force = 15;
    phase_beats = 0;
    phase_delivered = 0;
    repeat (80) @(posedge clk);
    check(phase_beats > int'(Cfg.LrobDepth) - 16 && phase_beats <= int'(Cfg.LrobDepth),
          $sformatf(
          "LROB after reset: stimulus 16-beat reads, no beat taken, expected between %0d and %0d beats accepted, seen %0d",
          Cfg.LrobDepth - 15, Cfg.LrobDepth, phase_beats));
    check(phase_delivered == 0 && !mem2lsu.r_valid, "LROB after reset: a beat offered before any arrived");
    $display("LROB after reset: %0d beats accepted with none taken", phase_beats);
    p_read = 0;
    p_r_ready = 75;
    rd_lat_min = 1;
    rd_lat_span = 12;
    repeat (600) @(posedge clk);
    check(phase_delivered == phase_beats, $sformatf(
          "LROB after reset: %0d beats delivered of %0d accepted", phase_delivered, phase_beats));
    rd_len_force = -1;
    p_read = 50;
    p_write = 30;
    no_kill = 1'b0;

    // Reset in mid-traffic, then an access from the first cycle after it
    phase = PhaseReset;
    rd_lat_min = 1;
    rd_lat_span = 12;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    phase = PhaseAfterReset;
    repeat (15000) @(posedge clk);

    // Drain and compare memory
    // No kills while draining, so every burst still expected must be delivered
    phase = PhaseDrain;
    no_kill = 1'b1;
    wait_drain();
    phase = PhaseDone;
    compare_memory();
    check(b_seen == b_expected, $sformatf("B responses %0d, expected %0d", b_seen, b_expected));
    check(w_idle_cycles > 1000 && w_idle_traffic > 1000, $sformatf(
          "w_idle compared over %0d empty and %0d busy cycles, expected over 1000 of each",
          w_idle_cycles, w_idle_traffic));
    check(ar_settled_cycles > 1000 && ar_queued_cycles > 100, $sformatf(
          "ar_settled compared over %0d settled and %0d queued cycles, expected over 1000 and 100",
          ar_settled_cycles, ar_queued_cycles));
    $display("ar_settled compared over %0d settled and %0d queued cycles", ar_settled_cycles,
             ar_queued_cycles);
    $display(
        "reads %0d, writes %0d, beats %0d, read errors %0d, write errors %0d, max reads %0d, max writes %0d",
        reads_sent, writes_sent, beats_delivered, rd_errors, wr_errors, max_rd_outstanding,
        max_wr_outstanding);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_memif failed");
    $finish;
  end

  // With ARREADY low the LSU hands over reads of tag 5 until two wait in the queue, then the load
  // is flushed. The read side must stay unsettled while the second read waits behind the one on
  // AR, and once ARREADY returns both reads leave in order and their beats are dropped.
  task automatic ar_held_case();
    int unsigned guard;
    int unsigned held;
    int unsigned ar_before;
    int unsigned delivered_before;
    p_read = 0;
    p_write = 0;
    no_kill = 1'b1;
    rd_withdraw = 1'b1;
    guard = 0;
    while ((rd_to_axi.size() != 0 || sub_rd.size() != 0 || rd_expect.size() != 0 ||
            lsu2mem.ar_valid) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 2000, "AR held: reads did not drain before the case");
    p_ar_ready = 0;
    repeat (2) @(posedge clk);

    rd_withdraw = 1'b0;
    rd_tag_force = 5;
    rd_len_force = 3;
    p_read = 100;
    guard = 0;
    while (rd_to_axi.size() < 2 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    p_read = 0;
    rd_withdraw = 1'b1;
    check(rd_to_axi.size() == 2, $sformatf(
          "AR held: stimulus reads with ARREADY low, expected two waiting for AR, seen %0d",
          rd_to_axi.size()));
    @(posedge clk);
    kill_once = 5;
    delivered_before = beats_delivered;
    held = 0;
    repeat (40) begin
      @(posedge clk);
      if (!mem2lsu.ar_settled && axi_req.ar_valid) held++;
    end
    check(held == 40, $sformatf(
          "AR held: two reads of a flushed load behind ARREADY low, expected the read side unsettled with an AR offered for 40 cycles, seen %0d",
          held));

    ar_before = reads_sent;
    p_ar_ready = 100;
    guard = 0;
    while ((rd_to_axi.size() != 0 || sub_rd.size() != 0) && guard < 400) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 400 && reads_sent == ar_before, $sformatf(
          "AR held: after ARREADY rose, expected both ARs sent and their bursts answered, %0d waiting and %0d open",
          rd_to_axi.size(), sub_rd.size()));
    check(beats_delivered == delivered_before,
          "AR held: a beat of the flushed load was delivered");

    rd_tag_force = -1;
    rd_len_force = -1;
    rd_withdraw = 1'b0;
    p_ar_ready = 70;
    p_read = 50;
    p_write = 30;
    no_kill = 1'b0;
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset drops the driver state and presents one read and one write from the first cycle on
  function automatic bv_lsu2mem_t first_request();
    bv_lsu2mem_t req;
    req = '0;
    req.ar_valid = 1'b1;
    req.ar_addr = ReadBase;
    req.ar_len = 4'd3;
    req.ar_tag = 4'd1;
    req.aw_valid = 1'b1;
    req.aw_addr = WriteBase;
    req.aw_len = 4'd0;
    return req;
  endfunction

  task automatic wait_drain();
    int unsigned guard;
    guard = 0;
    while ((rd_expect.size() != 0 || sub_rd.size() != 0 || sub_aw.size() != 0 || sub_b_at.size() != 0
            || w_cur_active || lsu2mem.ar_valid || lsu2mem.aw_valid) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    check(guard < 20000, "traffic did not drain");
  endtask

  task automatic compare_memory();
    int unsigned mism;
    mism = 0;
    foreach (ref_mem[a]) begin
      if (!sub_mem.exists(a) || sub_mem[a] != ref_mem[a]) mism++;
    end
    check(mism == 0, $sformatf("%0d memory bytes differ", mism));
    check(ref_mem.size() > 0, "no bytes written after reset");
  endtask

  initial begin
    #(Watchdog * 10);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_memif hung");
  end

endmodule
