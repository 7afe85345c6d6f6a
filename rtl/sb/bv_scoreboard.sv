// Chaining scoreboard.
// We keep one entry per tag with the EG ranges it reads (vs1, vs2, old vd, v0) and writes, a read
// pointer per source and a write pointer for the destination. Every unit asks once per cycle
// whether its tag may read its source EGs and write its destination EG; the answer is formed
// against every older entry in parallel and registered, so it reaches the unit in the next cycle.
// Only registered announces move the write pointers, and they count as written in their own cycle.
module bv_scoreboard
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg      = BvDefaultCfg,
    parameter type     uop_t    = bv_uop_t,
    parameter type     query_t  = bv_sb_query_t,
    parameter type     prog_t   = bv_sb_rd_prog_t,
    parameter type     fin_t    = bv_sb_fin_t,
    parameter type     wr_ann_t = bv_vrf_wr_ann_t,
    parameter type     ans_t    = bv_sb_ans_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             disp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  uop_t                             disp_uop_i,    // ranges, flags and vstart only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [        Cfg.Window-1:0] kill_i,
    input  logic    [        Cfg.Window-1:0] wr_perm_i,
    input  logic    [bv_pkg::tag_w(Cfg)-1:0] head_tag_i,
    input  query_t  [          NumUnits-1:0] query_i,
    output logic    [          NumUnits-1:0] ok_o,
    output ans_t    [          NumUnits-1:0] ans_o,
    input  query_t  [          NumUnits-1:0] wr_query_i,
    output logic    [          NumUnits-1:0] wr_ok_o,
    output logic    [          NumUnits-1:0] wr_ans_o,
    input  prog_t   [          NumUnits-1:0] rd_prog_i,
    input  wr_ann_t [          NumUnits-1:0] wr_early_i,
    input  wr_ann_t [          NumUnits-1:0] fix_ann_i,
    input  logic    [          NumUnits-1:0] fix_full_i,
    input  fin_t    [          NumUnits-1:0] fin_i
);

  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned EgW = eg_w(Cfg);
  localparam int unsigned PtrW = EgW + 1;
  localparam int unsigned DlenLog = $clog2(dlen(Cfg));
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned VlW = $bits(disp_uop_i.vstart);

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    ptr_t lo;
    ptr_t hi;
  } range_t;

  // Entry state
  logic     [Window-1:0]                  valid_q;
  bv_unit_e [Window-1:0]                  unit_q;
  logic     [Window-1:0]                  ordered_q;
  range_t   [Window-1:0][NumOperands-1:0] src_q;
  ptr_t     [Window-1:0][NumOperands-1:0] rd_ptr_q;
  logic     [Window-1:0]                  v0_live_q;
  range_t   [Window-1:0]                  dst_q;
  ptr_t     [Window-1:0]                  wr_ptr_q;
  ptr_t     [Window-1:0]                  wr_ptr_now;
  logic     [Window-1:0]                  disp_tag;

  // Range of one operand
  function automatic range_t make_range(bv_eg_range_t rng, logic used);
    range_t r;
    r.lo = ptr_t'(rng.lo);
    r.hi = used ? ptr_t'(rng.lo) + ptr_t'(rng.cnt) : ptr_t'(rng.lo);
    return r;
  endfunction

  // EG of element vstart for an operand of 2^eew_log bits per element, clipped to the range. The
  // offset is compared before the add, because a vstart past the group (up to 127 EGs at 64 bits)
  // would wrap the pointer below the range.
  function automatic ptr_t start_ptr(range_t r, logic [VlW-1:0] vstart, int unsigned eew_log);
    logic [VlW+6:0] bit_pos;
    logic [VlW+6:0] offset;
    bit_pos = (VlW + 7)'(vstart) << eew_log;
    offset  = bit_pos >> DlenLog;
    return (offset > (VlW + 7)'(r.hi - r.lo)) ? r.hi : r.lo + ptr_t'(offset);
  endfunction

  // Units whose operand order we know start their pointers at the EG of vstart
  function automatic logic known_order(bv_unit_e unit);
    return (unit == UnitAlu) || (unit == UnitMdu) || (unit == UnitFpu);
  endfunction

  // Writers that do not write their destination in increasing EG order publish it at fin. Of
  // the permute instructions, vcompress and the moves from a scalar write in order.
  function automatic logic ordered_writer(bv_unit_e unit, bv_op_u op, logic [2:0] nf);
    logic ordered;
    ordered = 1'b1;
    if ((unit == UnitPerm) && !(op.perm inside {PrmCompress, PrmMvSX, PrmFmvSF})) begin
      ordered = 1'b0;
    end
    if ((unit == UnitLsu) && (nf != 3'd0)) begin
      ordered = 1'b0;
    end
    return ordered;
  endfunction

  // A store reads its data group as the old vd operand and writes no register, so its entry
  // gets an empty destination. Younger writers of the data group wait on its read pointer.
  logic disp_writes;

  assign disp_writes = !((disp_uop_i.unit == UnitLsu) && disp_uop_i.mem.store);

  // Entry update
  for (genvar t = 0; t < Window; t++) begin : g_entry
    range_t      [NumOperands-1:0] src_new;
    range_t                        dst_new;
    logic                          disp_hit;
    logic                          fin_hit;
    logic        [NumOperands-1:0] prog_hit;
    ptr_t        [NumOperands-1:0] prog_ptr;
    logic                          v0_rel;
    int unsigned                   sew_log;
    int unsigned                   vd_log;
    int unsigned                   vs2_log;

    always_comb begin
      sew_log = 32'(disp_uop_i.sew) + 3;
      vd_log = disp_uop_i.dst_mask ? 0 : sew_log + 32'(disp_uop_i.dst_wide);
      vs2_log = disp_uop_i.vs2_wide ? sew_log + 1 : sew_log - 32'(disp_uop_i.ext);
      src_new[OpndVs1] = make_range(disp_uop_i.rng_vs1, disp_uop_i.use_vs1);
      src_new[OpndVs2] = make_range(disp_uop_i.rng_vs2, disp_uop_i.use_vs2);
      src_new[OpndVd] = make_range(disp_uop_i.rng_vd, disp_uop_i.use_vd);
      dst_new = make_range(disp_uop_i.rng_vd, disp_writes);
      disp_hit = disp_valid_i && (32'(disp_uop_i.tag) == t);
    end

    assign disp_tag[t] = disp_hit;

    // Progress from the owning unit
    always_comb begin
      fin_hit  = 1'b0;
      prog_hit = '0;
      prog_ptr = '0;
      v0_rel   = 1'b0;
      for (int u = 0; u < NumUnits; u++) begin
        if (fin_i[u].valid && (32'(fin_i[u].tag) == t)) begin
          fin_hit = 1'b1;
        end
        if (rd_prog_i[u].valid && (32'(rd_prog_i[u].tag) == t)) begin
          for (int s = 0; s < NumOperands; s++) begin
            if (32'(rd_prog_i[u].opnd) == s) begin
              prog_hit[s] = 1'b1;
              prog_ptr[s] = ptr_t'(rd_prog_i[u].next_eg);
            end
          end
          v0_rel = v0_rel || rd_prog_i[u].release_v0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[t]   <= 1'b0;
        unit_q[t]    <= UnitNone;
        ordered_q[t] <= 1'b0;
        src_q[t]     <= '0;
        rd_ptr_q[t]  <= '0;
        v0_live_q[t] <= 1'b0;
        dst_q[t]     <= '0;
        wr_ptr_q[t]  <= '0;
      end else if (disp_hit) begin
        valid_q[t] <= (disp_uop_i.unit != UnitNone);
        unit_q[t] <= disp_uop_i.unit;
        ordered_q[t] <= ordered_writer(disp_uop_i.unit, disp_uop_i.op, disp_uop_i.mem.nf);
        src_q[t] <= src_new;
        dst_q[t] <= dst_new;
        v0_live_q[t] <= disp_uop_i.use_v0;
        if (known_order(disp_uop_i.unit)) begin
          rd_ptr_q[t][OpndVs1] <= start_ptr(src_new[OpndVs1], disp_uop_i.vstart, sew_log);
          rd_ptr_q[t][OpndVs2] <= start_ptr(src_new[OpndVs2], disp_uop_i.vstart, vs2_log);
          rd_ptr_q[t][OpndVd]  <= start_ptr(src_new[OpndVd], disp_uop_i.vstart, vd_log);
          wr_ptr_q[t]          <= start_ptr(dst_new, disp_uop_i.vstart, vd_log);
        end else begin
          rd_ptr_q[t][OpndVs1] <= src_new[OpndVs1].lo;
          rd_ptr_q[t][OpndVs2] <= src_new[OpndVs2].lo;
          rd_ptr_q[t][OpndVd]  <= src_new[OpndVd].lo;
          wr_ptr_q[t]          <= dst_new.lo;
        end
      end else if (kill_i[t]) begin
        valid_q[t] <= 1'b0;
      end else if (fin_hit) begin
        for (int s = 0; s < NumOperands; s++) begin
          rd_ptr_q[t][s] <= src_q[t][s].hi;
        end
        v0_live_q[t] <= 1'b0;
        wr_ptr_q[t]  <= dst_q[t].hi;
      end else begin
        for (int s = 0; s < NumOperands; s++) begin
          if (prog_hit[s] && (prog_ptr[s] > rd_ptr_q[t][s])) begin
            rd_ptr_q[t][s] <= prog_ptr[s];
          end
        end
        if (v0_rel) begin
          v0_live_q[t] <= 1'b0;
        end
        wr_ptr_q[t] <= wr_ptr_now[t];
      end
    end
  end

  // Registered announces of this cycle in increasing priority: a later unit wins, and within a
  // unit the early write wins over the fixed one
  localparam int unsigned NumAnn = 2 * NumUnits;

  logic [NumAnn-1:0]              ann_valid;
  logic [NumAnn-1:0][UopTagW-1:0] ann_tag;
  ptr_t [NumAnn-1:0]              ann_eg;
  logic [NumAnn-1:0]              ann_top;
  logic [Window-1:0][ NumAnn-1:0] ann_hit;
  logic [Window-1:0][ NumAnn-1:0] ann_sel;
  logic [Window-1:0]              ann_none;

  for (genvar u = 0; u < NumUnits; u++) begin : g_ann
    assign ann_valid[2*u]   = fix_ann_i[u].valid;
    assign ann_tag[2*u]     = fix_ann_i[u].tag;
    assign ann_eg[2*u]      = ptr_t'(fix_ann_i[u].eg);
    assign ann_valid[2*u+1] = wr_early_i[u].valid;
    assign ann_tag[2*u+1]   = wr_early_i[u].tag;
    assign ann_eg[2*u+1]    = ptr_t'(wr_early_i[u].eg);
  end

  // The pointer after an announce at the top EG wraps to zero
  for (genvar c = 0; c < NumAnn; c++) begin : g_ann_top
    assign ann_top[c] = (ann_eg[c] == '1);
  end

  // Write pointers seen by readers, with this cycle's registered announces counted as written.
  // They are also the next write pointers, so the answer never runs ahead of the entry. Each
  // announce is matched on its own and the last match is picked as a flat AND-OR, because the
  // readers compare against the picked announce rather than the picked pointer.
  for (genvar t = 0; t < Window; t++) begin : g_bypass
    for (genvar c = 0; c < NumAnn; c++) begin : g_hit
      assign ann_hit[t][c] = ann_valid[c] && (32'(ann_tag[c]) == t) && ordered_q[t] &&
          (ann_eg[c] >= wr_ptr_q[t]);
      if (c == NumAnn - 1) begin : g_last
        assign ann_sel[t][c] = ann_hit[t][c];
      end else begin : g_lower
        assign ann_sel[t][c] = ann_hit[t][c] && (ann_hit[t][NumAnn-1:c+1] == '0);
      end
    end

    assign ann_none[t] = (ann_hit[t] == '0);

    always_comb begin
      wr_ptr_now[t] = ann_none[t] ? wr_ptr_q[t] : '0;
      for (int c = 0; c < NumAnn; c++) begin
        if (ann_sel[t][c]) begin
          wr_ptr_now[t] = wr_ptr_now[t] | (ann_eg[c] + 1'b1);
        end
      end
    end
  end

  // Writers still owing v0 EGs. A masked read waits for the registered write pointer, so its
  // v0 sample (one cycle after the answer) finds the write in the shadow register. The LSU
  // samples v0 in its answer cycle, so it sees this flag a cycle later still.
  logic [Window-1:0] v0_wait;
  logic [Window-1:0] v0_wait_q;

  for (genvar t = 0; t < Window; t++) begin : g_v0_wait
    assign v0_wait[t] = (wr_ptr_q[t] < dst_q[t].hi) && (wr_ptr_q[t] < ptr_t'(V0Egs));

    // A newly dispatched tag other than a store counts as a writer of v0 until its pointers are
    // loaded
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        v0_wait_q[t] <= 1'b0;
      end else begin
        v0_wait_q[t] <= v0_wait[t] || (disp_tag[t] && disp_writes);
      end
    end
  end

  // Hazard check of every query against every older entry. A tag is older than the query when
  // it lies from the head up to the query's tag in window order: on the same side of the head,
  // the lower tag is older, and otherwise the one at or above the head is.
  logic [Window-1:0] head_le_t;
  logic [Window-1:0][NumUnits-1:0] t_below_query;
  logic [Window-1:0][NumUnits-1:0] t_below_wr_query;

  // Compares against the top tag are spelled out, as they are constant
  for (genvar t = 0; t < Window; t++) begin : g_head_le
    if (t + 1 == 2 ** TagW) begin : g_top
      assign head_le_t[t]        = 1'b1;
      assign t_below_query[t]    = '0;
      assign t_below_wr_query[t] = '0;
    end else begin : g_below_top
      assign head_le_t[t] = (TagW'(head_tag_i) <= TagW'(t));
      for (genvar u = 0; u < NumUnits; u++) begin : g_unit
        assign t_below_query[t][u]    = (TagW'(t) < TagW'(query_i[u].tag));
        assign t_below_wr_query[t][u] = (TagW'(t) < TagW'(wr_query_i[u].tag));
      end
    end
  end

  logic [NumUnits-1:0][     Window-1:0] query_older;
  logic [NumUnits-1:0][NumOperands-1:0] query_wt;
  logic [NumUnits-1:0][     Window-1:0] wr_query_older;

  for (genvar u = 0; u < NumUnits; u++) begin : g_query
    logic [     Window-1:0] older;
    logic [     Window-1:0] raw;
    logic [     Window-1:0] war;
    logic [     Window-1:0] waw;
    logic [     Window-1:0] hazard;
    logic                   head_le_q;
    ptr_t [NumOperands-1:0] rd_eg;
    ptr_t                   wr_eg;

    assign head_le_q = (TagW'(head_tag_i) <= TagW'(query_i[u].tag));
    assign rd_eg[OpndVs1] = ptr_t'(query_i[u].eg_vs1);
    assign rd_eg[OpndVs2] = ptr_t'(query_i[u].eg_vs2);
    assign rd_eg[OpndVd] = ptr_t'(query_i[u].eg_vd_rd);
    assign wr_eg = ptr_t'(query_i[u].eg_wr);
    assign query_older[u] = older;

    // Each source against each announce, which no entry state enters. A source at or past the
    // pointer after an announce is past the announce itself, or the pointer wrapped.
    logic [NumOperands-1:0][NumAnn-1:0] past_ann;

    for (genvar s = 0; s < NumOperands; s++) begin : g_past
      for (genvar c = 0; c < NumAnn; c++) begin : g_ann
        assign past_ann[s][c] = (rd_eg[s] > ann_eg[c]) || ann_top[c];
      end
    end

    for (genvar t = 0; t < Window; t++) begin : g_vs_entry
      logic [NumOperands-1:0] past_ptr;
      logic                   v0_seen;

      assign older[t] = valid_q[t] && ((head_le_t[t] == head_le_q) ?
          t_below_query[t][u] : head_le_t[t]);
      assign v0_seen = (u == int'(UnitLsu)) ? v0_wait_q[t] : v0_wait[t];

      // Source at or past the write pointer seen by readers
      for (genvar s = 0; s < NumOperands; s++) begin : g_src
        assign past_ptr[s] = (ann_none[t] && (rd_eg[s] >= wr_ptr_q[t])) ||
            ((ann_sel[t] & past_ann[s]) != '0);
      end

      always_comb begin
        raw[t] = 1'b0;
        for (int s = 0; s < NumOperands; s++) begin
          if (query_i[u].rd_use[s] && past_ptr[s] && (rd_eg[s] < dst_q[t].hi)) begin
            raw[t] = 1'b1;
          end
        end
        if (query_i[u].rd_use[3] && v0_seen) begin
          raw[t] = 1'b1;
        end

        war[t] = 1'b0;
        for (int s = 0; s < NumOperands; s++) begin
          if ((wr_eg >= rd_ptr_q[t][s]) && (wr_eg < src_q[t][s].hi)) begin
            war[t] = 1'b1;
          end
        end
        if (v0_live_q[t] && (wr_eg < ptr_t'(V0Egs))) begin
          war[t] = 1'b1;
        end

        waw[t] = (wr_eg >= wr_ptr_q[t]) && (wr_eg < dst_q[t].hi);
      end

      assign hazard[t] = raw[t] || (query_i[u].wr_use && (war[t] || waw[t]));
    end

    // The age compare is the latest input, so it meets the hazards in a single AND-OR
    assign ok_o[u] = query_i[u].valid && ((hazard & older) == '0) &&
        (!query_i[u].wr_use || wr_perm_i[query_i[u].tag]);

    // Sources that an older tag writes whole in the next cycle, announced from its registers now
    always_comb begin
      query_wt[u] = '0;
      for (int s = 0; s < NumOperands; s++) begin
        for (int v = 0; v < NumUnits; v++) begin
          if (fix_ann_i[v].valid && fix_full_i[v] && (ptr_t'(fix_ann_i[v].eg) == rd_eg[s]) &&
              older[fix_ann_i[v].tag]) begin
            query_wt[u][s] = 1'b1;
          end
          if (wr_early_i[v].valid && wr_early_i[v].full && (ptr_t'(wr_early_i[v].eg) == rd_eg[s]) &&
              older[wr_early_i[v].tag]) begin
            query_wt[u][s] = 1'b1;
          end
        end
        if (!query_i[u].rd_use[s]) begin
          query_wt[u][s] = 1'b0;
        end
      end
    end
  end

  // Write-only queries of the cross-lane units, for a tag other than the one they read for
  for (genvar u = 0; u < NumUnits; u++) begin : g_wr_query
    logic [Window-1:0] older;
    logic [Window-1:0] war;
    logic [Window-1:0] waw;
    logic              head_le_q;
    ptr_t              wr_eg;

    assign head_le_q = (TagW'(head_tag_i) <= TagW'(wr_query_i[u].tag));
    assign wr_eg = ptr_t'(wr_query_i[u].eg_wr);
    assign wr_query_older[u] = older;

    for (genvar t = 0; t < Window; t++) begin : g_wr_entry
      assign older[t] = valid_q[t] && ((head_le_t[t] == head_le_q) ?
          t_below_wr_query[t][u] : head_le_t[t]);

      always_comb begin
        war[t] = 1'b0;
        for (int s = 0; s < NumOperands; s++) begin
          if ((wr_eg >= rd_ptr_q[t][s]) && (wr_eg < src_q[t][s].hi)) begin
            war[t] = 1'b1;
          end
        end
        if (v0_live_q[t] && (wr_eg < ptr_t'(V0Egs))) begin
          war[t] = 1'b1;
        end
        waw[t] = (wr_eg >= wr_ptr_q[t]) && (wr_eg < dst_q[t].hi);
      end
    end

    assign wr_ok_o[u] = wr_query_i[u].valid && wr_query_i[u].wr_use
        && (((war | waw) & older) == '0) && wr_perm_i[wr_query_i[u].tag];
  end

  // Registered answers. A go answer stays true while its tag lives, because pointers only
  // advance, write permission is never withdrawn and older entries only leave.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_o    <= '0;
      wr_ans_o <= '0;
    end else begin
      for (int u = 0; u < NumUnits; u++) begin
        ans_o[u]    <= '0;
        ans_o[u].go <= ok_o[u];
        ans_o[u].wt <= ok_o[u] ? query_wt[u] : '0;
      end
      wr_ans_o <= wr_ok_o;
    end
  end

`ifndef SYNTHESIS
  // Pointers stay inside their ranges
  for (genvar t = 0; t < Window; t++) begin : g_sva_entry
    a_wr_ptr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[t] |-> (wr_ptr_q[t] >= dst_q[t].lo) && (wr_ptr_q[t] <= dst_q[t].hi));
    for (genvar s = 0; s < NumOperands; s++) begin : g_sva_src
      a_rd_ptr_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[t] |-> (rd_ptr_q[t][s] >= src_q[t][s].lo) && (rd_ptr_q[t][s] <= src_q[t][s].hi));
    end
  end

  for (genvar u = 0; u < NumUnits; u++) begin : g_sva_unit
    // Announces and finishes name a live tag of the announcing unit
    a_fix_ann_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_ann_i[u].valid |-> valid_q[fix_ann_i[u].tag] && (unit_q[fix_ann_i[u].tag] == bv_unit_e'(u)));
    a_fin_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_i[u].valid |-> valid_q[fin_i[u].tag] && (unit_q[fin_i[u].tag] == bv_unit_e'(u)));
    // A variable write granted a cycle ahead names a tag of its unit unless that tag was killed
    // meanwhile, and stays inside the destination range
    a_early_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_early_i[u].valid && valid_q[wr_early_i[u].tag] |->
        (unit_q[wr_early_i[u].tag] == bv_unit_e'(u))
        && (ptr_t'(wr_early_i[u].eg) >= dst_q[wr_early_i[u].tag].lo)
        && (ptr_t'(wr_early_i[u].eg) < dst_q[wr_early_i[u].tag].hi));
    a_fix_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_ann_i[u].valid |-> (ptr_t'(fix_ann_i[u].eg) >= wr_ptr_q[fix_ann_i[u].tag])
        && (ptr_t'(fix_ann_i[u].eg) < dst_q[fix_ann_i[u].tag].hi));
    // A write-only query reads nothing
    a_wr_query_reads_nothing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_query_i[u].valid |-> (wr_query_i[u].rd_use == '0));
    // Only one announce per unit and cycle
    a_one_ann :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fix_ann_i[u].valid && wr_early_i[u].valid));
  end

  // A dispatch never reuses a live tag that still writes or reads, a store included
  logic [Window-1:0] entry_done;

  for (genvar t = 0; t < Window; t++) begin : g_sva_done
    always_comb begin
      entry_done[t] = (wr_ptr_q[t] == dst_q[t].hi) && !v0_live_q[t];
      for (int s = 0; s < NumOperands; s++) begin
        if (rd_ptr_q[t][s] != src_q[t][s].hi) begin
          entry_done[t] = 1'b0;
        end
      end
    end
  end

  // Only the old vd operand keeps younger writers off a store's data group
  a_store_reads_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i && !disp_writes |-> disp_uop_i.use_vd);

  a_disp_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i && (disp_uop_i.unit != UnitNone) |->
      !valid_q[disp_uop_i.tag] || entry_done[disp_uop_i.tag]);

  // Each question of the last cycle with its older entries, and that cycle's registered
  // announces, to check the answers against the state in which they are used
  query_t  [NumUnits-1:0]             chk_query_q;
  query_t  [NumUnits-1:0]             chk_wr_query_q;
  logic    [NumUnits-1:0][Window-1:0] chk_older_q;
  logic    [NumUnits-1:0][Window-1:0] chk_wr_older_q;
  logic    [  Window-1:0]             chk_disp_q;
  wr_ann_t [NumUnits-1:0]             chk_fix_q;
  logic    [NumUnits-1:0]             chk_fix_full_q;
  wr_ann_t [NumUnits-1:0]             chk_early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_query_q    <= '0;
      chk_wr_query_q <= '0;
      chk_older_q    <= '0;
      chk_wr_older_q <= '0;
      chk_disp_q     <= '0;
      chk_fix_q      <= '0;
      chk_fix_full_q <= '0;
      chk_early_q    <= '0;
    end else begin
      chk_query_q    <= query_i;
      chk_wr_query_q <= wr_query_i;
      chk_older_q    <= query_older;
      chk_wr_older_q <= wr_query_older;
      chk_disp_q     <= disp_tag;
      chk_fix_q      <= fix_ann_i;
      chk_fix_full_q <= fix_full_i;
      chk_early_q    <= wr_early_i;
    end
  end

  // A go answer meets no hazard against the pointers of the cycle it arrives in. Pointers only
  // advance and older entries only leave, so this also holds in every later cycle in which the
  // unit reads or writes under that answer. An entry dispatched again meanwhile is a new tag.
  function automatic logic chk_raw(logic [3:0] use_rd, ptr_t [NumOperands-1:0] eg,
                                   int unsigned unit, int unsigned t);
    logic hit;
    hit = use_rd[3] && ((unit == int'(UnitLsu)) ? v0_wait_q[t] : v0_wait[t]);
    for (int s = 0; s < NumOperands; s++) begin
      if (use_rd[s] && (eg[s] >= wr_ptr_q[t]) && (eg[s] < dst_q[t].hi)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic chk_war_waw(logic use_wr, ptr_t eg, int unsigned t);
    logic hit;
    hit = (v0_live_q[t] && (eg < ptr_t'(V0Egs))) || ((eg >= wr_ptr_q[t]) && (eg < dst_q[t].hi));
    for (int s = 0; s < NumOperands; s++) begin
      if ((eg >= rd_ptr_q[t][s]) && (eg < src_q[t][s].hi)) begin
        hit = 1'b1;
      end
    end
    return use_wr && hit;
  endfunction

  // The EG of a source read under wt is announced whole for this cycle by an older tag
  function automatic logic chk_written(ptr_t eg, logic [Window-1:0] older);
    logic hit;
    hit = 1'b0;
    for (int v = 0; v < NumUnits; v++) begin
      if (chk_fix_q[v].valid && chk_fix_full_q[v] && (ptr_t'(chk_fix_q[v].eg) == eg) &&
          older[chk_fix_q[v].tag]) begin
        hit = 1'b1;
      end
      if (chk_early_q[v].valid && chk_early_q[v].full && (ptr_t'(chk_early_q[v].eg) == eg) &&
          older[chk_early_q[v].tag]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  for (genvar u = 0; u < NumUnits; u++) begin : g_sva_ans
    ptr_t [NumOperands-1:0] rd_eg;

    assign rd_eg[OpndVs1] = ptr_t'(chk_query_q[u].eg_vs1);
    assign rd_eg[OpndVs2] = ptr_t'(chk_query_q[u].eg_vs2);
    assign rd_eg[OpndVd]  = ptr_t'(chk_query_q[u].eg_vd_rd);

    for (genvar t = 0; t < Window; t++) begin : g_sva_ans_entry
      logic live;

      assign live = valid_q[t] && !chk_disp_q[t];

      a_go_no_raw :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ans_o[u].go && chk_older_q[u][t] && live |->
          !chk_raw(
          chk_query_q[u].rd_use, rd_eg, u, t
      ));
      a_go_no_war_waw :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ans_o[u].go && chk_older_q[u][t] && live |->
          !chk_war_waw(
          chk_query_q[u].wr_use, ptr_t'(chk_query_q[u].eg_wr), t
      ));
      a_wr_go_no_war_waw :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_ans_o[u] && chk_wr_older_q[u][t] && live |->
          !chk_war_waw(
          chk_wr_query_q[u].wr_use, ptr_t'(chk_wr_query_q[u].eg_wr), t
      ));
    end

    for (genvar s = 0; s < NumOperands; s++) begin : g_sva_wt
      a_wt_written :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ans_o[u].wt[s] |-> ans_o[u].go && chk_query_q[u].rd_use[s] &&
          chk_written(
          rd_eg[s], chk_older_q[u]
      ));
    end
  end
`endif

endmodule
