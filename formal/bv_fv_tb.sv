// Random stimulus for the three proof harnesses under Verilator, with their properties as
// concurrent assertions
module bv_fv_tb
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
;

  localparam bv_cfg_t Cfg = BvReducedCfg;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetEvery = 2500;

  logic clk;
  logic rst_n;

  // Random bits for any packed input
  function automatic logic [4095:0] random_bits();
    logic [4095:0] bits;
    for (int i = 0; i < 128; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits;
  endfunction

  // One in n
  function automatic logic chance(int unsigned n);
    return ($urandom % n) == 0;
  endfunction

  // Scoreboard inputs
  logic           [          tag_w(Cfg)-1:0] sb_watch_tag;
  logic           [           eg_w(Cfg)-1:0] sb_watch_eg;
  logic           [                     2:0] sb_check_unit;
  logic                                      sb_disp_valid;
  bv_uop_t                                   sb_disp_uop;
  logic           [          Cfg.Window-1:0] sb_kill;
  logic           [          Cfg.Window-1:0] sb_wr_perm;
  logic           [          tag_w(Cfg)-1:0] sb_head_tag;
  bv_sb_query_t   [            NumUnits-1:0] sb_query;
  bv_sb_query_t   [            NumUnits-1:0] sb_wr_query;
  bv_sb_rd_prog_t [            NumUnits-1:0] sb_rd_prog;
  bv_vrf_wr_ann_t [            NumUnits-1:0] sb_wr_early;
  bv_vrf_wr_ann_t [            NumUnits-1:0] sb_fix_ann;
  logic           [            NumUnits-1:0] sb_fix_full;
  bv_sb_fin_t     [            NumUnits-1:0] sb_fin;

  // Commit inputs
  logic           [          tag_w(Cfg)-1:0] cm_watch_tag;
  logic                                      cm_disp_valid;
  bv_uop_t                                   cm_disp_uop;
  bv_iss2cm_t                                cm_iss2cm;
  bv_done_t       [            NumUnits-1:0] cm_done;
  logic                                      cm_safe_valid;
  logic           [          tag_w(Cfg)-1:0] cm_safe_tag;
  logic                                      cm_land_valid;
  logic           [          tag_w(Cfg)-1:0] cm_land_tag;
  logic           [            NumUnits-1:0] cm_unit_idle;
  bv_buserr_t                                cm_buserr;
  bv_ld_err_t                                cm_ld_err;
  logic                                      cm_commit_ready;
  logic                                      cm_abort_req;
  logic                                      cm_elem_wr_valid;
  logic           [                     9:0] cm_elem_wr_idx;

  // Memory interface inputs
  logic                                      mi_pick;
  bv_lsu2mem_t                               mi_lsu2mem;
  logic                                      mi_ar_ready;
  logic                                      mi_aw_ready;
  logic                                      mi_w_ready;
  logic                                      mi_r_valid;
  logic           [$clog2(Cfg.MaxReads)-1:0] mi_r_id;
  logic           [                     1:0] mi_r_resp;
  logic                                      mi_b_valid;
  logic           [                     1:0] mi_b_resp;
  logic                                      mi_kills;

  bv_fv_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .watch_tag_i (sb_watch_tag),
      .watch_eg_i  (sb_watch_eg),
      .check_unit_i(sb_check_unit),
      .disp_valid_i(sb_disp_valid),
      .disp_uop_i  (sb_disp_uop),
      .kill_i      (sb_kill),
      .wr_perm_i   (sb_wr_perm),
      .head_tag_i  (sb_head_tag),
      .query_i     (sb_query),
      .wr_query_i  (sb_wr_query),
      .rd_prog_i   (sb_rd_prog),
      .wr_early_i  (sb_wr_early),
      .fix_ann_i   (sb_fix_ann),
      .fix_full_i  (sb_fix_full),
      .fin_i       (sb_fin)
  );

  bv_fv_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .watch_tag_i     (cm_watch_tag),
      .disp_valid_i    (cm_disp_valid),
      .disp_uop_i      (cm_disp_uop),
      .iss2cm_i        (cm_iss2cm),
      .done_i          (cm_done),
      .lsu_safe_valid_i(cm_safe_valid),
      .lsu_safe_tag_i  (cm_safe_tag),
      .lsu_land_valid_i(cm_land_valid),
      .lsu_land_tag_i  (cm_land_tag),
      .unit_idle_i     (cm_unit_idle),
      .buserr_i        (cm_buserr),
      .ld_err_i        (cm_ld_err),
      .commit_ready_i  (cm_commit_ready),
      .abort_req_i     (cm_abort_req),
      .elem_wr_valid_i (cm_elem_wr_valid),
      .elem_wr_idx_i   (cm_elem_wr_idx)
  );

  bv_fv_memif_write #(
      .Cfg(Cfg)
  ) u_memif (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lsu2mem_i (mi_lsu2mem),
      .aw_ready_i(mi_aw_ready),
      .w_ready_i (mi_w_ready),
      .b_valid_i (mi_b_valid),
      .b_resp_i  (mi_b_resp)
  );

  // Read path harnesses, each at the proof size and at the reduced configuration with 16-beat
  // bursts: the watched beat of the unbounded job and the numbered beats of the bounded one
  logic        [1:0] rd_small_id;
  logic        [3:0] rd_offset;
  logic        [3:0] rd_small_offset;
  logic              rd_pick;
  bv_lsu2mem_t       rd_small_lsu2mem;

  assign rd_small_id = 2'(mi_r_id);
  assign rd_offset = 4'(mi_lsu2mem.ar_beat);
  assign rd_small_offset = {2'b00, rd_offset[1:0]};

  always_comb begin
    rd_small_lsu2mem = mi_lsu2mem;
    rd_small_lsu2mem.ar_len[3:2] = 2'b00;
  end

  bv_fv_memif_read #(
      .LrobDepth(8),
      .MaxReads (4),
      .MaxLen   (3),
      .Window   (4)
  ) u_read_small (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .watch_pick_i  (rd_pick),
      .watch_offset_i(rd_small_offset),
      .lsu2mem_i     (rd_small_lsu2mem),
      .ar_ready_i    (mi_ar_ready),
      .r_valid_i     (mi_r_valid),
      .r_id_i        (rd_small_id),
      .r_resp_i      (mi_r_resp)
  );

  bv_fv_memif_read u_read_full (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .watch_pick_i  (rd_pick),
      .watch_offset_i(rd_offset),
      .lsu2mem_i     (mi_lsu2mem),
      .ar_ready_i    (mi_ar_ready),
      .r_valid_i     (mi_r_valid),
      .r_id_i        (mi_r_id),
      .r_resp_i      (mi_r_resp)
  );

  bv_fv_memif_read_bound #(
      .LrobDepth(8),
      .MaxReads (4),
      .MaxLen   (3)
  ) u_bound_small (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lsu2mem_i (rd_small_lsu2mem),
      .ar_ready_i(mi_ar_ready),
      .r_valid_i (mi_r_valid),
      .r_id_i    (rd_small_id),
      .r_resp_i  (mi_r_resp)
  );

  bv_fv_memif_read_bound u_bound_full (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lsu2mem_i (mi_lsu2mem),
      .ar_ready_i(mi_ar_ready),
      .r_valid_i (mi_r_valid),
      .r_id_i    (mi_r_id),
      .r_resp_i  (mi_r_resp)
  );

  // Scoreboard stimulus: dispatches and queries near the watched pair, sparse kills and fins
  task automatic drive_sb();
    sb_disp_valid = chance(2);
    sb_disp_uop = bv_uop_t'(random_bits());
    sb_disp_uop.rng_vd.lo = 7'($urandom % 32);
    sb_disp_uop.rng_vd.cnt = 6'($urandom % 9);
    sb_disp_uop.rng_vs1 = '0;
    sb_disp_uop.rng_vs2 = '0;
    sb_disp_uop.vstart = chance(4) ? 10'($urandom % 64) : '0;
    if (chance(4)) begin
      sb_disp_uop.unit = UnitLsu;
      sb_disp_uop.mem.store = 1'b1;
      sb_disp_uop.use_vd = 1'b1;
    end
    sb_kill = chance(16) ? 16'($urandom) : '0;
    sb_wr_perm = 16'($urandom);
    sb_head_tag = chance(8) ? (chance(2) ? sb_watch_tag : 4'($urandom)) : sb_head_tag;
    sb_query = (NumUnits * $bits(bv_sb_query_t))'(random_bits());
    sb_wr_query = '0;
    sb_rd_prog = '0;
    sb_wr_early = (NumUnits * $bits(bv_vrf_wr_ann_t))'(random_bits());
    sb_fix_ann = (NumUnits * $bits(bv_vrf_wr_ann_t))'(random_bits());
    sb_fix_full = 6'($urandom);
    sb_fin = '0;
    for (int u = 0; u < NumUnits; u++) begin
      sb_query[u].eg_vs1 = 7'($urandom % 32);
      sb_query[u].eg_vs2 = chance(2) ? 7'(sb_watch_eg) : 7'($urandom % 32);
      sb_query[u].eg_vd_rd = 7'($urandom % 32);
      sb_wr_early[u].eg = 7'($urandom % 32);
      sb_fix_ann[u].eg = 7'($urandom % 32);
      sb_fin[u].valid = chance(16);
      sb_fin[u].tag = 4'($urandom);
      sb_query[u].eg_wr = chance(2) ? 7'(sb_watch_eg) : 7'($urandom % 32);
      if (chance(4)) begin
        sb_query[u].tag = sb_watch_tag + 4'(1 + $urandom % 2);
      end
      sb_rd_prog[u].valid = chance(4);
      sb_rd_prog[u].tag = chance(2) ? sb_watch_tag : 4'($urandom);
      sb_rd_prog[u].opnd = 2'($urandom);
      sb_rd_prog[u].next_eg = chance(2) ? 7'(sb_watch_eg + 5'($urandom % 2)) : 7'($urandom % 33);
      sb_rd_prog[u].release_v0 = chance(4);
    end
    // Write-only questions of the mask and permute units
    for (int u = int'(UnitMask); u <= int'(UnitPerm); u++) begin
      sb_wr_query[u].valid = chance(2);
      sb_wr_query[u].tag = chance(2) ? sb_watch_tag + 4'(1 + $urandom % 2) : 4'($urandom);
      sb_wr_query[u].wr_use = 1'b1;
      sb_wr_query[u].eg_wr = chance(2) ? 7'(sb_watch_eg) : 7'($urandom % 32);
    end
    // Sources that an announce of this cycle writes, for the write-through flags
    for (int u = 0; u < NumUnits; u++) begin
      if (chance(2)) begin
        sb_query[u].eg_vs1 = chance(2) ? sb_fix_ann[$urandom%NumUnits].eg :
            sb_wr_early[$urandom%NumUnits].eg;
      end
    end
  endtask

  // Commit stimulus: a dispatch stream, reports on random tags, aborts held for a while
  task automatic drive_commit();
    cm_disp_valid = chance(2);
    cm_disp_uop = bv_uop_t'(random_bits());
    cm_disp_uop.unit = bv_unit_e'(chance(3) ? 3'(UnitLsu) : 3'($urandom % 6));
    if (chance(8)) begin
      cm_disp_uop.unit = UnitNone;
    end
    cm_iss2cm = bv_iss2cm_t'(random_bits());
    cm_iss2cm.charge = 8'($urandom % 16);
    cm_done = (NumUnits * $bits(bv_done_t))'(random_bits());
    for (int u = 0; u < NumUnits; u++) begin
      cm_done[u].valid = chance(3);
      cm_done[u].exc = chance(4);
      cm_done[u].intr = chance(2);
      cm_done[u].vl_trim = chance(4);
    end
    cm_safe_valid = chance(3);
    cm_safe_tag = 4'($urandom);
    cm_land_valid = chance(3);
    cm_land_tag = 4'($urandom);
    cm_unit_idle = chance(2) ? '1 : 6'($urandom);
    cm_buserr = '0;
    cm_ld_err = bv_ld_err_t'(random_bits());
    cm_ld_err.valid = chance(4);
    cm_ld_err.elem = 10'($urandom % 64);
    if (chance(2)) begin
      cm_ld_err.tag = 4'(cm_watch_tag);
    end
    cm_commit_ready  = !chance(3);
    cm_elem_wr_valid = chance(2);
    cm_elem_wr_idx   = 10'($urandom);
    if (chance(cm_abort_req ? 20 : 60)) begin
      cm_abort_req = !cm_abort_req;
    end
  endtask

  // Memory interface stimulus: LSU requests and AXI answers with random stalls
  task automatic drive_memif();
    mi_pick = chance(8);
    rd_pick = chance(2);
    mi_lsu2mem = bv_lsu2mem_t'(random_bits());
    mi_lsu2mem.ar_valid = chance(2);
    mi_lsu2mem.aw_valid = chance(4);
    mi_lsu2mem.w_valid = chance(2);
    mi_lsu2mem.w_last = chance(3);
    mi_lsu2mem.r_ready = !chance(4);
    mi_lsu2mem.kill = (mi_kills && chance(16)) ? 16'($urandom) : '0;
    mi_ar_ready = !chance(3);
    mi_aw_ready = !chance(3);
    mi_w_ready = !chance(3);
    mi_r_valid = chance(2);
    mi_r_id = 4'($urandom);
    mi_r_resp = chance(8) ? 2'b10 : 2'b00;
    mi_b_valid = chance(2);
    mi_b_resp = 2'b00;
  endtask

  // How often each property was reached
  int unsigned sb_reads;
  int unsigned sb_go_older;
  int unsigned sb_wt;
  int unsigned sb_store_reads;
  int unsigned sb_store_writes;
  int unsigned cm_stops;
  int unsigned cm_killed_writes;
  int unsigned cm_err_stops;
  int unsigned mi_due_writes;
  int unsigned mi_idle_handover;
  int unsigned rd_beats[2];
  int unsigned rd_skips[2];
  int unsigned rd_wraps[2];
  int unsigned rd_waits[2];
  int unsigned rd_watched[2];
  int unsigned rd_watch_due[2];

  always @(posedge clk) begin
    if (rst_n) begin
      sb_reads <= sb_reads + 32'(u_sb.watched_read != '0);
      sb_go_older <= sb_go_older + 32'((u_sb.ans_go & u_sb.watched_ask_q) != '0);
      sb_wt <= sb_wt + 32'((u_sb.ans & {NumUnits{4'b0111}}) != '0);
      sb_store_reads <= sb_store_reads + 32'(u_sb.store_only_ask != '0);
      sb_store_writes <= sb_store_writes + 32'(u_sb.watch_unread_q &&
                                               ((u_sb.store_wr_ask | u_sb.store_wr_only_ask) != '0));
      cm_stops <= cm_stops + 32'(u_commit.watch_rsp);
      cm_err_stops <= cm_err_stops + 32'(u_commit.watch_err_now);
      cm_killed_writes <= cm_killed_writes + 32'(u_commit.fault_killed_q && cm_elem_wr_valid);
      mi_due_writes <= mi_due_writes + 32'(u_memif.w_due && mi_w_ready);
      mi_idle_handover <= mi_idle_handover + 32'(u_memif.mem2lsu.w_idle &&
                                                 ((u_memif.lsu2mem.aw_valid &&
                                                   u_memif.mem2lsu.aw_ready) ||
                                                  u_memif.lsu2mem.w_valid));
      rd_beats[0] <= rd_beats[0] + 32'(u_bound_small.out_fire);
      rd_beats[1] <= rd_beats[1] + 32'(u_bound_full.out_fire);
      rd_skips[0] <= rd_skips[0] + 32'(u_bound_small.out_fire &&
                                      (u_bound_small.out_number != u_bound_small.due_q));
      rd_skips[1] <= rd_skips[1] + 32'(u_bound_full.out_fire &&
                                      (u_bound_full.out_number != u_bound_full.due_q));
      rd_wraps[0] <= rd_wraps[0] + 32'(u_bound_small.rd_acc && (u_bound_small.acc_q[2:0] > 3'(
          u_bound_small.acc_q[2:0] + 3'(u_bound_small.lsu2mem.ar_len) + 1'b1)));
      rd_wraps[1] <= rd_wraps[1] + 32'(u_bound_full.rd_acc && (u_bound_full.acc_q[5:0] > 6'(
          u_bound_full.acc_q[5:0] + 6'(u_bound_full.lsu2mem.ar_len) + 1'b1)));
      rd_watched[0] <= rd_watched[0] + 32'(u_read_small.out_fire && u_read_small.watch_pending &&
                                          (u_read_small.out_number == u_read_small.watch_number_q));
      rd_watched[1] <= rd_watched[1] + 32'(u_read_full.out_fire && u_read_full.watch_pending &&
                                          (u_read_full.out_number == u_read_full.watch_number_q));
      rd_watch_due[0] <= rd_watch_due[0] + 32'(u_read_small.watch_due);
      rd_watch_due[1] <= rd_watch_due[1] + 32'(u_read_full.watch_due);
      rd_waits[0] <= rd_waits[0] + 32'(u_bound_small.r_wait_q != '0);
      rd_waits[1] <= rd_waits[1] + 32'(u_bound_full.r_wait_q != '0);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    sb_watch_tag = 4'($urandom);
    sb_watch_eg = 5'($urandom);
    sb_check_unit = 3'($urandom % NumUnits);
    cm_watch_tag = 4'($urandom);
    sb_head_tag = '0;
    sb_reads = 0;
    sb_go_older = 0;
    sb_wt = 0;
    sb_store_reads = 0;
    sb_store_writes = 0;
    cm_stops = 0;
    cm_killed_writes = 0;
    cm_err_stops = 0;
    mi_due_writes = 0;
    mi_idle_handover = 0;
    rd_beats = '{0, 0};
    rd_skips = '{0, 0};
    rd_wraps = '{0, 0};
    rd_waits = '{0, 0};
    rd_watched = '{0, 0};
    rd_watch_due = '{0, 0};
    mi_kills = 1'b1;
    cm_abort_req = 1'b0;
    rst_n = 1'b0;
    drive_sb();
    drive_commit();
    drive_memif();
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = !((cycle % ResetEvery) >= (ResetEvery - 2));
      // Read progress is checked only between kills, so every other reset period has none
      mi_kills = ((cycle / ResetEvery) % 2) == 0;
      drive_sb();
      drive_commit();
      drive_memif();
    end
    $display(
        "bv_fv_tb: %0d cycles, %0d reads of a pending watched EG, %0d stop responses of the watched tag",
        Cycles, sb_reads, cm_stops);
    $display(
        "bv_fv_tb: %0d precise load errors of the watched tag, %0d element writes tried by a killed stopped tag, %0d cycles with a W beat due",
        cm_err_stops, cm_killed_writes, mi_due_writes);
    $display("bv_fv_tb: %0d go answers to reads of the watched EG, %0d with write-through sources",
             sb_go_older, sb_wt);
    $display("bv_fv_tb: %0d AWs or W beats handed to an empty write side", mi_idle_handover);
    $display(
        "bv_fv_tb: %0d reads behind the watched store alone, %0d writes of its unread data asked",
        sb_store_reads, sb_store_writes);
    for (int h = 0; h < 2; h++) begin
      $display(
          "bv_fv_tb: read path at %s: %0d beats delivered, %0d past killed beats, %0d LROB wraps, %0d cycles with the oldest live beat waiting, %0d watched beats delivered, %0d cycles with one due",
          (h == 0) ? "the proof size" : "the reduced size", rd_beats[h], rd_skips[h], rd_wraps[h],
          rd_waits[h], rd_watched[h], rd_watch_due[h]);
    end
    if ((sb_reads == 0) || (sb_go_older == 0) || (sb_wt == 0) || (sb_store_reads == 0) ||
        (sb_store_writes == 0) || (cm_stops == 0) ||
        (cm_err_stops == 0) || (cm_killed_writes == 0) || (mi_due_writes == 0) ||
        (mi_idle_handover == 0) ||
        (rd_beats[0] == 0) || (rd_beats[1] == 0) || (rd_skips[0] == 0) || (rd_wraps[0] == 0) ||
        (rd_wraps[1] == 0) || (rd_waits[0] == 0) || (rd_waits[1] == 0) || (rd_watched[0] == 0) ||
        (rd_watched[1] == 0) || (rd_watch_due[0] == 0) || (rd_watch_due[1] == 0)) begin
      $fatal(1, "bv_fv_tb: the stimulus did not reach every property");
    end
    $finish;
  end

endmodule
