// Proof harness of the chaining scoreboard: no element group is read before its producer writes
// it, no store's data is written by a younger tag before the store has read it, a store holds no
// reader back, and a registered go answer meets no hazard in the cycle it is used
module bv_fv_sb
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvReducedCfg
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [tag_w(Cfg)-1:0] watch_tag_i,
    input logic           [ eg_w(Cfg)-1:0] watch_eg_i,
    input logic           [           2:0] check_unit_i,
    input logic                            disp_valid_i,
    input bv_uop_t                         disp_uop_i,
    input logic           [Cfg.Window-1:0] kill_i,
    input logic           [Cfg.Window-1:0] wr_perm_i,
    input logic           [tag_w(Cfg)-1:0] head_tag_i,
    input bv_sb_query_t   [  NumUnits-1:0] query_i,
    input bv_sb_query_t   [  NumUnits-1:0] wr_query_i,
    input bv_sb_rd_prog_t [  NumUnits-1:0] rd_prog_i,
    input bv_vrf_wr_ann_t [  NumUnits-1:0] wr_early_i,
    input bv_vrf_wr_ann_t [  NumUnits-1:0] fix_ann_i,
    input logic           [  NumUnits-1:0] fix_full_i,
    input bv_sb_fin_t     [  NumUnits-1:0] fin_i
);

  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned EgW = eg_w(Cfg);
  localparam int unsigned NumEgs = num_egs(Cfg);
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned DlenLog = $clog2(dlen(Cfg));
  localparam int unsigned WideW = 24;
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned PtrW = EgW + 1;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [PtrW-1:0] ptr_t;

  // Watched producer: its tag, unit and whether EG watch_eg_i is still to be written
  logic     watch_pend_q;
  logic     watch_ordered_q;
  bv_unit_e watch_unit_q;

  // Legal dispatch: register ranges inside the file, and a store's data group as its old vd
  // operand, as decode builds them
  bv_uop_t  disp_uop;
  logic     disp_valid;
  logic     disp_store;

  always_comb begin
    disp_uop = disp_uop_i;
    disp_uop.tag = UopTagW'(disp_uop_i.tag[TagW-1:0]);
    disp_store = (disp_uop_i.unit == UnitLsu) && disp_uop_i.mem.store;
    disp_valid = disp_valid_i && (!disp_store || disp_uop_i.use_vd);
    for (int s = 0; s < 3; s++) begin
      bv_eg_range_t rng;
      case (s)
        0: rng = disp_uop_i.rng_vs1;
        1: rng = disp_uop_i.rng_vs2;
        default: rng = disp_uop_i.rng_vd;
      endcase
      if ((rng.cnt > 6'd16) || ((32'(rng.lo) + 32'(rng.cnt)) > NumEgs)) begin
        disp_valid = 1'b0;
      end
    end
  end

  // An announce of the watched tag counts when it comes from the unit the tag went to
  function automatic logic ann_of_watch(bv_vrf_wr_ann_t ann, int unsigned unit);
    return ann.valid && (tag_t'(ann.tag) == watch_tag_i) && (unit == 32'(watch_unit_q));
  endfunction

  // Registered announces (fixed-latency ones and variable writes granted a cycle ahead) of EGs
  // inside the register file. Writers write their destination EGs in increasing order, so an
  // ordered writer never announces past the watched EG while that EG is still to be written.
  bv_vrf_wr_ann_t [NumUnits-1:0] wr_early;
  bv_vrf_wr_ann_t [NumUnits-1:0] fix_ann;

  always_comb begin
    wr_early = wr_early_i;
    fix_ann  = fix_ann_i;
    for (int u = 0; u < NumUnits; u++) begin
      wr_early[u].tag = UopTagW'(wr_early_i[u].tag[TagW-1:0]);
      fix_ann[u].tag  = UopTagW'(fix_ann_i[u].tag[TagW-1:0]);
      wr_early[u].eg  = 7'(wr_early_i[u].eg[EgW-1:0]);
      fix_ann[u].eg   = 7'(fix_ann_i[u].eg[EgW-1:0]);

      // One announce per unit and cycle, and only the owning unit announces the watched tag
      if (fix_ann_i[u].valid) begin
        wr_early[u].valid = 1'b0;
      end
      if ((tag_t'(wr_early_i[u].tag) == watch_tag_i) && (u != 32'(watch_unit_q))) begin
        wr_early[u].valid = 1'b0;
      end
      if ((tag_t'(fix_ann_i[u].tag) == watch_tag_i) && (u != 32'(watch_unit_q))) begin
        fix_ann[u].valid = 1'b0;
      end

      if (watch_pend_q && watch_ordered_q) begin
        if (ann_of_watch(wr_early_i[u], u) && (wr_early[u].eg > 7'(watch_eg_i))) begin
          wr_early[u].valid = 1'b0;
        end
        if (ann_of_watch(fix_ann_i[u], u) && (fix_ann[u].eg > 7'(watch_eg_i))) begin
          fix_ann[u].valid = 1'b0;
        end
      end
    end
  end

  bv_sb_fin_t [NumUnits-1:0] fin;
  bv_sb_query_t [NumUnits-1:0] query;
  bv_sb_query_t [NumUnits-1:0] wr_query;
  bv_sb_rd_prog_t [NumUnits-1:0] rd_prog;

  always_comb begin
    fin = fin_i;
    query = query_i;
    wr_query = wr_query_i;
    rd_prog = rd_prog_i;
    for (int u = 0; u < NumUnits; u++) begin
      fin[u].tag = UopTagW'(fin_i[u].tag[TagW-1:0]);
      query[u].tag = UopTagW'(query_i[u].tag[TagW-1:0]);
      wr_query[u].tag = UopTagW'(wr_query_i[u].tag[TagW-1:0]);
      wr_query[u].rd_use = '0;
      rd_prog[u].tag = UopTagW'(rd_prog_i[u].tag[TagW-1:0]);
    end
  end

  logic       [NumUnits-1:0] ok;
  logic       [NumUnits-1:0] wr_ok;
  bv_sb_ans_t [NumUnits-1:0] ans;
  logic       [NumUnits-1:0] wr_ans;

  bv_scoreboard #(
      .Cfg(Cfg)
  ) u_scoreboard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .disp_valid_i(disp_valid),
      .disp_uop_i  (disp_uop),
      .kill_i      (kill_i),
      .wr_perm_i   (wr_perm_i),
      .head_tag_i  (head_tag_i),
      .query_i     (query),
      .ok_o        (ok),
      .ans_o       (ans),
      .wr_query_i  (wr_query),
      .wr_ok_o     (wr_ok),
      .wr_ans_o    (wr_ans),
      .rd_prog_i   (rd_prog),
      .wr_early_i  (wr_early),
      .fix_ann_i   (fix_ann),
      .fix_full_i  (fix_full_i),
      .fin_i       (fin)
  );

  // Shadow of the watched EG. A producer dispatched with a nonzero vstart starts at the EG that
  // holds element vstart, so the EGs below it stay as they are and count as written.
  logic                    disp_watch;
  logic        [WideW-1:0] start_eg;
  logic        [WideW-1:0] end_eg;
  int unsigned             dst_log;
  logic                    disp_ordered;

  always_comb begin
    dst_log = disp_uop.dst_mask ? 0 : 32'(disp_uop.sew) + 3 + 32'(disp_uop.dst_wide);
    start_eg = WideW'(disp_uop.rng_vd.lo) + ((WideW'(disp_uop.vstart) << dst_log) >> DlenLog);
    end_eg = WideW'(disp_uop.rng_vd.lo) + WideW'(disp_uop.rng_vd.cnt);
    disp_watch = disp_valid && (tag_t'(disp_uop.tag) == watch_tag_i);
    disp_ordered = !((disp_uop.unit == UnitPerm) &&
        !(disp_uop.op.perm inside {PrmCompress, PrmMvSX, PrmFmvSF})) &&
        !((disp_uop.unit == UnitLsu) && (disp_uop.mem.nf != 3'd0));
  end

  // Written this cycle: an ordered writer's announce of the watched EG
  logic written_now;
  logic finished_now;

  always_comb begin
    written_now  = 1'b0;
    finished_now = kill_i[watch_tag_i];
    for (int u = 0; u < NumUnits; u++) begin
      if (watch_ordered_q && ann_of_watch(
              wr_early[u], u
          ) && (wr_early[u].eg == 7'(watch_eg_i))) begin
        written_now = 1'b1;
      end
      if (watch_ordered_q && ann_of_watch(fix_ann[u], u) && (fix_ann[u].eg == 7'(watch_eg_i))) begin
        written_now = 1'b1;
      end
      if (fin[u].valid && (tag_t'(fin[u].tag) == watch_tag_i)) begin
        finished_now = 1'b1;
      end
    end
  end

  logic pend_now;

  assign pend_now = watch_pend_q && !written_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_pend_q    <= 1'b0;
      watch_ordered_q <= 1'b0;
      watch_unit_q    <= UnitNone;
    end else if (disp_watch) begin
      watch_pend_q <= (disp_uop.unit != UnitNone) && !disp_store &&
          (WideW'(watch_eg_i) >= start_eg) && (WideW'(watch_eg_i) < end_eg);
      watch_ordered_q <= disp_ordered;
      watch_unit_q <= disp_uop.unit;
    end else if (finished_now) begin
      watch_pend_q <= 1'b0;
    end else if (written_now) begin
      watch_pend_q <= 1'b0;
    end
  end

  // A read of the watched EG by a younger tag while the EG is still to be written, and such a
  // read granted
  logic [NumUnits-1:0] watched_ask;
  logic [NumUnits-1:0] watched_read;
  logic [NumUnits-1:0] early_read;
  logic [NumUnits-1:0] ans_go;

  for (genvar u = 0; u < NumUnits; u++) begin : g_ans_go
    assign ans_go[u] = ans[u].go;
  end

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      logic younger;
      logic reads;
      younger = (tag_t'(query[u].tag) != watch_tag_i) &&
          (tag_t'(watch_tag_i - head_tag_i) < tag_t'(tag_t'(query[u].tag) - head_tag_i));
      reads = (query[u].rd_use[OpndVs1] && (query[u].eg_vs1 == 7'(watch_eg_i))) ||
          (query[u].rd_use[OpndVs2] && (query[u].eg_vs2 == 7'(watch_eg_i))) ||
          (query[u].rd_use[OpndVd] && (query[u].eg_vd_rd == 7'(watch_eg_i))) ||
          (query[u].rd_use[3] && (32'(watch_eg_i) < V0Egs));
      watched_ask[u] = query[u].valid && younger && reads;
      watched_read[u] = watched_ask[u] && pend_now;
      early_read[u] = watched_read[u] && ok[u];
    end
  end

  // The registered answer to a read of the watched EG asked in the last cycle: go only if the EG
  // was written by then, unless the watched tag was dispatched again meanwhile
  logic [NumUnits-1:0] watched_ask_q;
  logic                disp_watch_q;
  logic [NumUnits-1:0] early_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_ask_q <= '0;
      disp_watch_q  <= 1'b0;
    end else begin
      watched_ask_q <= watched_ask;
      disp_watch_q  <= disp_watch;
    end
  end

  assign early_answer = watched_ask_q & ans_go & {NumUnits{watch_pend_q && !disp_watch_q}};

  // Watched store: whether it still has to read the watched EG of its data group. Read progress
  // of the old vd operand says that every EG below next_eg has been read, so it clears the bit,
  // as do fin and kill. Segment stores report no progress and keep the bit until fin.
  logic watch_store_q;
  logic watch_unread_q;
  logic read_now;

  always_comb begin
    read_now = 1'b0;
    for (int u = 0; u < NumUnits; u++) begin
      if (rd_prog[u].valid && (tag_t'(rd_prog[u].tag) == watch_tag_i) &&
          (rd_prog[u].opnd == OpndVd) && (rd_prog[u].next_eg > 7'(watch_eg_i))) begin
        read_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_store_q  <= 1'b0;
      watch_unread_q <= 1'b0;
    end else if (disp_watch) begin
      watch_store_q <= disp_store;
      watch_unread_q <= disp_store && (WideW'(watch_eg_i) >= WideW'(disp_uop.rng_vd.lo)) &&
          (WideW'(watch_eg_i) < end_eg);
    end else if (finished_now || read_now) begin
      watch_unread_q <= 1'b0;
    end
  end

  // A write of the watched EG by a younger tag, asked in this cycle
  logic [NumUnits-1:0] store_wr_ask;
  logic [NumUnits-1:0] store_wr_only_ask;
  logic [NumUnits-1:0] store_overwrite;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      store_wr_ask[u] = query[u].valid && query[u].wr_use &&
          (query[u].eg_wr == 7'(watch_eg_i)) && (tag_t'(query[u].tag) != watch_tag_i) &&
          (tag_t'(watch_tag_i - head_tag_i) < tag_t'(tag_t'(query[u].tag) - head_tag_i));
      store_wr_only_ask[u] = wr_query[u].valid && wr_query[u].wr_use &&
          (wr_query[u].eg_wr == 7'(watch_eg_i)) && (tag_t'(wr_query[u].tag) != watch_tag_i) &&
          (tag_t'(watch_tag_i - head_tag_i) < tag_t'(tag_t'(wr_query[u].tag) - head_tag_i));
      store_overwrite[u] = watch_unread_q && ((store_wr_ask[u] && ok[u]) ||
          (store_wr_only_ask[u] && wr_ok[u]));
    end
  end

  // Scoreboard entry of the watched tag
  logic watch_entry_ok;
  logic watch_store_ok;
  logic watch_unread_ok;

  assign watch_store_ok = !watch_store_q || !u_scoreboard.valid_q[watch_tag_i] ||
      ((u_scoreboard.wr_ptr_q[watch_tag_i] >= u_scoreboard.dst_q[watch_tag_i].hi) &&
       (disp_watch_q || !u_scoreboard.v0_wait_q[watch_tag_i]));
  assign watch_unread_ok = u_scoreboard.valid_q[watch_tag_i] &&
      (u_scoreboard.rd_ptr_q[watch_tag_i][OpndVd] <= (EgW + 1)'(watch_eg_i)) &&
      ((EgW + 1)'(watch_eg_i) < u_scoreboard.src_q[watch_tag_i][OpndVd].hi);

  assign watch_entry_ok = u_scoreboard.valid_q[watch_tag_i] &&
      (u_scoreboard.ordered_q[watch_tag_i] == watch_ordered_q) &&
      (u_scoreboard.wr_ptr_q[watch_tag_i] <= (EgW + 1)'(watch_eg_i)) &&
      ((EgW + 1)'(watch_eg_i) < u_scoreboard.dst_q[watch_tag_i].hi);

  // Every question of the last cycle with its older entries, and that cycle's announces
  bv_sb_query_t   [NumUnits-1:0]             query_q;
  bv_sb_query_t   [NumUnits-1:0]             wr_query_q;
  logic           [NumUnits-1:0][Window-1:0] older_q;
  logic           [NumUnits-1:0][Window-1:0] wr_older_q;
  logic           [  Window-1:0]             disp_q;
  bv_vrf_wr_ann_t [NumUnits-1:0]             fix_ann_q;
  logic           [NumUnits-1:0]             fix_full_q;
  bv_vrf_wr_ann_t [NumUnits-1:0]             wr_early_q;
  logic           [NumUnits-1:0][Window-1:0] older;
  logic           [NumUnits-1:0][Window-1:0] wr_older;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      for (int t = 0; t < Window; t++) begin
        older[u][t] = u_scoreboard.valid_q[t] && (tag_t'(t) != tag_t'(query[u].tag)) &&
            (tag_t'(tag_t'(t) - head_tag_i) < tag_t'(tag_t'(query[u].tag) - head_tag_i));
        wr_older[u][t] = u_scoreboard.valid_q[t] && (tag_t'(t) != tag_t'(wr_query[u].tag)) &&
            (tag_t'(tag_t'(t) - head_tag_i) < tag_t'(tag_t'(wr_query[u].tag) - head_tag_i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q    <= '0;
      wr_query_q <= '0;
      older_q    <= '0;
      wr_older_q <= '0;
      disp_q     <= '0;
      fix_ann_q  <= '0;
      fix_full_q <= '0;
      wr_early_q <= '0;
    end else begin
      query_q    <= query;
      wr_query_q <= wr_query;
      older_q    <= older;
      wr_older_q <= wr_older;
      for (int t = 0; t < Window; t++) begin
        disp_q[t] <= disp_valid && (tag_t'(disp_uop.tag) == tag_t'(t));
      end
      fix_ann_q  <= fix_ann;
      fix_full_q <= fix_full_i;
      wr_early_q <= wr_early;
    end
  end

  // A question that only reads, whose only older live entry is the watched store. It must get
  // ok, whatever it reads (v0 included), unless the store was dispatched in this cycle or the
  // one before, when the entry may still show its former tag's v0 flag to the LSU.
  logic [NumUnits-1:0] store_only_ask;
  logic [NumUnits-1:0] store_held;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      logic others;
      others = 1'b0;
      for (int t = 0; t < Window; t++) begin
        if ((tag_t'(t) != watch_tag_i) && older[u][t]) begin
          others = 1'b1;
        end
      end
      store_only_ask[u] = query[u].valid && !query[u].wr_use && older[u][watch_tag_i] &&
          !others && watch_store_q && !disp_watch && !disp_watch_q;
      store_held[u] = store_only_ask[u] && !ok[u];
    end
  end

  // Registered answers to the write and read questions above, asked in the last cycle
  logic [NumUnits-1:0] store_wr_ask_q;
  logic [NumUnits-1:0] store_wr_only_ask_q;
  logic [NumUnits-1:0] store_only_ask_q;
  logic [NumUnits-1:0] store_early_answer;
  logic [NumUnits-1:0] store_held_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wr_ask_q      <= '0;
      store_wr_only_ask_q <= '0;
      store_only_ask_q    <= '0;
    end else begin
      store_wr_ask_q      <= store_wr_ask;
      store_wr_only_ask_q <= store_wr_only_ask;
      store_only_ask_q    <= store_only_ask;
    end
  end

  assign store_early_answer = ((store_wr_ask_q & ans_go) | (store_wr_only_ask_q & wr_ans)) &
      {NumUnits{watch_unread_q && !disp_watch_q}};
  assign store_held_answer = store_only_ask_q & ~ans_go;

  // Hazards of a go answer against the pointers of the cycle it arrives in (RAW on the sources
  // and v0, WAR and WAW on the destination), for every older entry still live. Pointers only
  // advance and older entries only leave, so none appears later while the unit holds the answer.
  function automatic logic war_waw(logic use_wr, logic [6:0] eg7, tag_t t);
    ptr_t eg;
    logic hit;
    eg = ptr_t'(eg7);
    hit = (u_scoreboard.v0_live_q[t] && (eg < ptr_t'(V0Egs))) ||
        ((eg >= u_scoreboard.wr_ptr_q[t]) && (eg < u_scoreboard.dst_q[t].hi));
    for (int s = 0; s < NumOperands; s++) begin
      if ((eg >= u_scoreboard.rd_ptr_q[t][s]) && (eg < u_scoreboard.src_q[t][s].hi)) begin
        hit = 1'b1;
      end
    end
    return use_wr && hit;
  endfunction

  function automatic logic entry_hazard(int unsigned u, tag_t t);
    logic [NumOperands-1:0][6:0] eg;
    logic                        raw;
    logic                        hit;
    eg[OpndVs1] = query_q[u].eg_vs1;
    eg[OpndVs2] = query_q[u].eg_vs2;
    eg[OpndVd] = query_q[u].eg_vd_rd;
    raw = query_q[u].rd_use[3] && ((u == int'(UnitLsu)) ? u_scoreboard.v0_wait_q[t] :
        u_scoreboard.v0_wait[t]);
    for (int s = 0; s < NumOperands; s++) begin
      if (query_q[u].rd_use[s] && (ptr_t'(eg[s]) >= u_scoreboard.wr_ptr_q[t]) &&
          (ptr_t'(eg[s]) < u_scoreboard.dst_q[t].hi)) begin
        raw = 1'b1;
      end
    end
    hit = ans[u].go && older_q[u][t] && (raw || war_waw(query_q[u].wr_use, query_q[u].eg_wr, t));
    if (wr_ans[u] && wr_older_q[u][t] && war_waw(
            wr_query_q[u].wr_use, wr_query_q[u].eg_wr, t
        )) begin
      hit = 1'b1;
    end
    return hit && u_scoreboard.valid_q[t] && !disp_q[t];
  endfunction

  // A write-through source is read and written whole in this cycle by an older tag
  function automatic logic wt_unwritten(int unsigned u);
    logic [NumOperands-1:0][6:0] eg;
    logic                        written;
    logic                        bad;
    eg[OpndVs1] = query_q[u].eg_vs1;
    eg[OpndVs2] = query_q[u].eg_vs2;
    eg[OpndVd] = query_q[u].eg_vd_rd;
    bad = 1'b0;
    for (int s = 0; s < NumOperands; s++) begin
      written = 1'b0;
      for (int v = 0; v < NumUnits; v++) begin
        if (fix_ann_q[v].valid && fix_full_q[v] && (ptr_t'(fix_ann_q[v].eg) == ptr_t'(eg[s])) &&
            older_q[u][tag_t'(fix_ann_q[v].tag)]) begin
          written = 1'b1;
        end
        if (wr_early_q[v].valid && wr_early_q[v].full &&
            (ptr_t'(wr_early_q[v].eg) == ptr_t'(eg[s])) && older_q[u][tag_t'(wr_early_q[v].tag)])
        begin
          written = 1'b1;
        end
      end
      if (ans[u].wt[s] && !(ans[u].go && query_q[u].rd_use[s] && written)) begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction

  // The proof checks the answers of one unit against the watched entry, which stand for every
  // unit and entry because both are arbitrary. The Verilator run checks all of them.
  logic go_hazard;
  logic wt_bad;

  always_comb begin
    go_hazard = 1'b0;
    wt_bad    = 1'b0;
`ifdef FORMAL
    go_hazard = entry_hazard(32'(check_unit_i), watch_tag_i);
    wt_bad    = wt_unwritten(32'(check_unit_i));
`else
    for (int u = 0; u < NumUnits; u++) begin
      for (int t = 0; t < Window; t++) begin
        if (entry_hazard(u, tag_t'(t))) begin
          go_hazard = 1'b1;
        end
      end
      if (wt_unwritten(u)) begin
        wt_bad = 1'b1;
      end
    end
`endif
  end

`ifdef FORMAL
  // Reset in the first cycle, and one arbitrary watched tag and EG for the whole trace
  logic            init_q = 1'b1;
  logic [TagW-1:0] watch_tag_q;
  logic [ EgW-1:0] watch_eg_q;
  logic [     2:0] check_unit_q;

  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    watch_tag_q  <= watch_tag_i;
    watch_eg_q   <= watch_eg_i;
    check_unit_q <= check_unit_i;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  a_watch_fixed :
  assume property (@(posedge clk_i) init_q || ((watch_tag_i == watch_tag_q) &&
      (watch_eg_i == watch_eg_q) && (check_unit_i == check_unit_q)));
  a_watch_unit :
  assume property (@(posedge clk_i) 32'(check_unit_i) < NumUnits);

  a_no_early_read :
  assert property (@(posedge clk_i) !rst_ni || (early_read == '0));
  a_no_early_answer :
  assert property (@(posedge clk_i) !rst_ni || (early_answer == '0));
  a_go_no_hazard :
  assert property (@(posedge clk_i) !rst_ni || !go_hazard);
  a_wt_written :
  assert property (@(posedge clk_i) !rst_ni || !wt_bad);
  a_no_store_overwrite :
  assert property (@(posedge clk_i) !rst_ni || (store_overwrite == '0));
  a_no_store_early_answer :
  assert property (@(posedge clk_i) !rst_ni || (store_early_answer == '0));
  a_store_passes_reader :
  assert property (@(posedge clk_i) !rst_ni || ((store_held | store_held_answer) == '0));

  // Induction strengthening: the watched entry holds the EG as unwritten while the shadow does,
  // a watched store's entry has no destination left and no delayed v0 flag, the watched store's
  // entry holds the EG as unread while the shadow does, and the LSU's delayed v0 flag covers the
  // current one
  a_watch_live :
  assert property (@(posedge clk_i) !rst_ni || !watch_pend_q || watch_entry_ok);
  a_watch_store :
  assert property (@(posedge clk_i) !rst_ni || watch_store_ok);
  a_watch_unread :
  assert property (@(posedge clk_i) !rst_ni || !watch_unread_q || watch_unread_ok);
  a_v0_wait_held :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_scoreboard.v0_wait & ~u_scoreboard.v0_wait_q) == '0));
`else
  a_no_early_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_read == '0);
  a_no_early_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_answer == '0);
  a_go_no_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !go_hazard);
  a_wt_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wt_bad);
  a_no_store_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_overwrite == '0);
  a_no_store_early_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_early_answer == '0);
  a_store_passes_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (store_held | store_held_answer) == '0);
  a_watch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_pend_q |-> watch_entry_ok);
  a_watch_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_store_ok);
  a_watch_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_unread_q |-> watch_unread_ok);
  a_v0_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_scoreboard.v0_wait & ~u_scoreboard.v0_wait_q) == '0);
`endif

endmodule
