// AXI4 subordinate memory model with latency, reordering, backpressure and error injection

class bv_tb_axi;
  virtual bv_tb_if       vif;
  bv_tb_log              log;
  bv_tb_mem              mem;
  int                    dbytes;
  int                    r_lat_min                 = 30;
  int                    r_lat_max                 = 30;
  int                    b_lat                     = 4;
  int                    ar_ready_pct              = 100;
  int                    aw_ready_pct              = 100;
  int                    w_ready_pct               = 100;
  int                    r_valid_pct               = 100;
  int                    b_valid_pct               = 100;
  bit                    reorder;
  bit                    interleave;
  // serve the read issued last among those due, so a later burst overtakes an earlier one
  bit                    newest_first;
  int                    max_reads                 = 16;
  int                    max_writes                = 8;
  // error injection by beat address: 2 SLVERR, 3 DECERR
  bit              [1:0] rd_err[longint unsigned];
  bit              [1:0] wr_err[longint unsigned];
  // extra read latency by beat address: a burst that holds such a beat is answered later
  int                    rd_delay[longint unsigned];
  // SLVERR only for reads sent before the given cycle, so the reads of a flushed copy still fail
  // after the beat was repaired for the copy sent again
  longint                rd_err_before[longint unsigned];

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          due;
    longint          ar_cycle;
  } rd_t;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              got;
    bit [1:0]        resp;
  } wr_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } wbeat_t;

  typedef struct {
    bit [1:0] resp;
    longint   due;
  } b_t;

  rd_t         rds              [$];
  wr_t         aws              [$];
  wbeat_t      wbeats           [$];
  b_t          bq               [$];
  int          cur_r;
  int          locked_r;
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned max_reads_seen;
  int unsigned max_writes_seen;
  int unsigned ar_count,             r_beats, aw_count, w_beats, b_count, err_count;
  longint      last_r_cycle;
  longint      last_wlast_cycle;
  longint      r_cycles         [$];
  longint      wlast_cycles     [$];
  bit          ar_fire,              r_fire,  aw_fire,  w_fire,  b_fire;
  bv_axi_req_t req_q;

  function new(virtual bv_tb_if tif, bv_tb_log l, bv_tb_mem m, int data_bytes);
    vif    = tif;
    log    = l;
    mem    = m;
    dbytes = data_bytes;
    reset();
  endfunction

  function void reset();
    rds.delete();
    aws.delete();
    wbeats.delete();
    bq.delete();
    cur_r = -1;
    locked_r = -1;
    reads_out = 0;
    writes_out = 0;
    {ar_fire, r_fire, aw_fire, w_fire, b_fire} = '0;
  endfunction

  function void clear_marks();
    r_cycles.delete();
    wlast_cycles.delete();
  endfunction

  function void check_ax(bv_axi_ax_t ax, bit write);
    string ch = write ? "AW" : "AR";
    longint unsigned end_addr = ax.addr + longint'((int'(ax.len) + 1) * dbytes) - 1;
    log.check(ax.burst == 2'b01 || ax.len == 0, $sformatf(
              "%s 0x%0h: expected INCR burst, seen burst %0d", ch, ax.addr, ax.burst));
    log.check(int'(ax.size) == $clog2(dbytes), $sformatf(
              "%s 0x%0h: expected size %0d, seen %0d", ch, ax.addr, $clog2(dbytes), ax.size));
    log.check(ax.addr % dbytes == 0, $sformatf(
              "%s 0x%0h: address not aligned to the data width", ch, ax.addr));
    log.check((ax.addr >> 12) == (end_addr >> 12), $sformatf(
              "%s 0x%0h len %0d: burst crosses a 4 KiB boundary", ch, ax.addr, ax.len));
    log.check(
        ax.cache == 4'b0011 && ax.prot == 3'b000, $sformatf(
        "%s 0x%0h: expected cache 3 prot 0, seen cache %0d prot %0d", ch, ax.addr, ax.cache, ax.prot
        ));
    if (write)
      log.check(ax.id == 0, $sformatf("AW 0x%0h: expected AWID 0, seen %0d", ax.addr, ax.id));
  endfunction

  function void apply(longint cycle);
    // AR
    if (ar_fire) begin
      rd_t r;
      check_ax(req_q.ar, 0);
      ar_count++;
      r.id = req_q.ar.id;
      r.addr = req_q.ar.addr;
      r.len = int'(req_q.ar.len);
      r.beat = 0;
      r.ar_cycle = cycle;
      r.due = cycle + r_lat_min +
          (r_lat_max > r_lat_min ? $urandom_range(r_lat_max - r_lat_min) : 0);
      for (int b = 0; b <= r.len; b++) begin
        longint unsigned ba = r.addr + longint'(b * dbytes);
        if (rd_delay.exists(ba)) r.due += rd_delay[ba];
      end
      // read IDs come from a free pool
      foreach (rds[i])
      log.check(rds[i].id != r.id, $sformatf(
                "AR 0x%0h: read ID %0d reused while its earlier read is outstanding", r.addr, r.id));
      rds.push_back(r);
      reads_out++;
      if (reads_out > max_reads_seen) max_reads_seen = reads_out;
      log.check(
          reads_out <= max_reads, $sformatf(
          "AR 0x%0h: reads outstanding expected at most %0d, seen %0d", r.addr, max_reads, reads_out
          ));
    end
    // R
    if (r_fire) begin
      r_beats++;
      last_r_cycle = cycle;
      r_cycles.push_back(cycle);
      rds[cur_r].beat++;
      if (rds[cur_r].beat > rds[cur_r].len) begin
        rds.delete(cur_r);
        reads_out--;
        locked_r = -1;
      end else begin
        locked_r = interleave ? -1 : cur_r;
      end
      cur_r = -1;
    end
    // AW
    if (aw_fire) begin
      wr_t w;
      check_ax(req_q.aw, 1);
      aw_count++;
      w.addr = req_q.aw.addr;
      w.len  = int'(req_q.aw.len);
      w.got  = 0;
      w.resp = 0;
      aws.push_back(w);
      writes_out++;
      if (writes_out > max_writes_seen) max_writes_seen = writes_out;
      log.check(writes_out <= max_writes, $sformatf(
                "AW 0x%0h: writes outstanding expected at most %0d, seen %0d",
                w.addr,
                max_writes,
                writes_out
                ));
    end
    // W
    if (w_fire) begin
      wbeat_t b;
      w_beats++;
      b.data = 256'(req_q.w.data);
      b.strb = 32'(req_q.w.strb);
      b.last = req_q.w.last;
      if (b.last) begin
        last_wlast_cycle = cycle;
        wlast_cycles.push_back(cycle);
      end
      wbeats.push_back(b);
    end
    // match W beats to AW in order
    while (aws.size() != 0 && wbeats.size() != 0) begin
      int idx = -1;
      foreach (aws[i]) if (aws[i].got <= aws[i].len && idx < 0) idx = i;
      if (idx < 0) break;
      begin
        wbeat_t b = wbeats.pop_front();
        longint unsigned ba = aws[idx].addr + longint'(aws[idx].got * dbytes);
        log.check(b.last == (aws[idx].got == aws[idx].len), $sformatf(
                  "W beat %0d of AW 0x%0h len %0d: WLAST expected %0d, seen %0d",
                  aws[idx].got,
                  aws[idx].addr,
                  aws[idx].len,
                  aws[idx].got == aws[idx].len,
                  b.last
                  ));
        if (wr_err.exists(ba)) aws[idx].resp = wr_err[ba];
        for (int k = 0; k < dbytes; k++) if (b.strb[k]) mem.wr(ba + k, b.data[8*k+:8]);
        aws[idx].got++;
        if (aws[idx].got > aws[idx].len) begin
          b_t bb;
          bb.resp = aws[idx].resp;
          bb.due  = cycle + b_lat;
          bq.push_back(bb);
        end
      end
      if (aws[0].got > aws[0].len) void'(aws.pop_front());
    end
    // B
    if (b_fire) begin
      log.check(bq.size() != 0 && writes_out != 0, $sformatf(
                "B handshake at cycle %0d with no B response due", cycle));
      b_count++;
      if (bq.size() != 0) void'(bq.pop_front());
      if (writes_out != 0) writes_out--;
    end
  endfunction

  function void drive(longint cycle);
    bv_axi_rsp_t rsp = '0;
    // R channel, held stable while valid
    if (!(vif.axi_rsp.r_valid && !r_fire && cur_r >= 0)) begin
      int cand[$];
      cur_r = -1;
      if (locked_r >= 0) begin
        if (rds[locked_r].due <= cycle) cand.push_back(locked_r);
      end else begin
        foreach (rds[i]) begin
          bit older_same = 0;
          for (int j = 0; j < i; j++) if (rds[j].id == rds[i].id) older_same = 1;
          if (!older_same && rds[i].due <= cycle) cand.push_back(i);
        end
      end
      if (cand.size() != 0 && $urandom_range(99) < r_valid_pct)
        cur_r = reorder ? cand[$urandom_range(cand.size()-1)] : newest_first ? cand[$] : cand[0];
    end
    if (cur_r >= 0) begin
      longint unsigned ba = rds[cur_r].addr + longint'(rds[cur_r].beat * dbytes);
      rsp.r_valid = 1;
      rsp.r.id = rds[cur_r].id;
      rsp.r.last = rds[cur_r].beat == rds[cur_r].len;
      for (int k = 0; k < dbytes; k++) rsp.r.data[8*k+:8] = mem.rd(ba + k);
      rsp.r.resp = rd_err.exists(ba) ? rd_err[ba] :
          rd_err_before.exists(ba) && rds[cur_r].ar_cycle < rd_err_before[ba] ? 2'b10 : 2'b00;
      if (rsp.r.resp != 2'b00) err_count++;
    end
    // B channel
    if (bq.size() != 0 && bq[0].due <= cycle && (vif.axi_rsp.b_valid && !b_fire || $urandom_range(
            99
        ) < b_valid_pct)) begin
      rsp.b_valid = 1;
      rsp.b.id = 0;
      rsp.b.resp = bq[0].resp;
    end
    rsp.ar_ready = $urandom_range(99) < ar_ready_pct;
    rsp.aw_ready = $urandom_range(99) < aw_ready_pct;
    rsp.w_ready  = $urandom_range(99) < w_ready_pct;
    vif.axi_rsp  = rsp;
  endfunction

  function void sample ();
    req_q   = vif.axi_req;
    ar_fire = req_q.ar_valid && vif.axi_rsp.ar_ready;
    aw_fire = req_q.aw_valid && vif.axi_rsp.aw_ready;
    w_fire  = req_q.w_valid && vif.axi_rsp.w_ready;
    r_fire  = vif.axi_rsp.r_valid && req_q.r_ready;
    b_fire  = vif.axi_rsp.b_valid && req_q.b_ready;
  endfunction

  function void end_checks();
    log.check(reads_out == 0, $sformatf("AXI reads left outstanding at the end: %0d", reads_out));
    log.check(writes_out == 0, $sformatf("AXI writes left outstanding at the end: %0d", writes_out
              ));
    log.check(wbeats.size() == 0, $sformatf("W beats without an AW at the end: %0d", wbeats.size()
              ));
  endfunction
endclass
