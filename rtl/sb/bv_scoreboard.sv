// Chaining scoreboard.
// We keep one entry per tag with the EG ranges it reads (vs1, vs2, old vd, v0) and writes, a read
// pointer per source and a write pointer for the destination. Every unit asks once per cycle
// whether its tag may read its source EGs and write its destination EG; the answer is formed
// against every older entry in parallel. Only announces that leave a register of their writer
// count as written in their own cycle: those of the fixed-latency pipelines and the variable
// writes granted a cycle ahead. Any other granted announce counts from the next cycle, so no
// grant of one unit reaches another unit's answer in the same cycle.
module bv_scoreboard
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg      = BvDefaultCfg,
    parameter type     uop_t    = bv_uop_t,
    parameter type     query_t  = bv_sb_query_t,
    parameter type     prog_t   = bv_sb_rd_prog_t,
    parameter type     fin_t    = bv_sb_fin_t,
    parameter type     wr_ann_t = bv_vrf_wr_ann_t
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
    input  query_t  [          NumUnits-1:0] wr_query_i,
    output logic    [          NumUnits-1:0] wr_ok_o,
    input  prog_t   [          NumUnits-1:0] rd_prog_i,
    input  wr_ann_t [          NumUnits-1:0] wr_ann_i,
    input  logic    [          NumUnits-1:0] wr_gnt_i,
    input  wr_ann_t [          NumUnits-1:0] wr_early_i,
    input  wr_ann_t [          NumUnits-1:0] fix_ann_i,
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

  // Range of one operand
  function automatic range_t make_range(bv_eg_range_t rng, logic used);
    range_t r;
    r.lo = ptr_t'(rng.lo);
    r.hi = used ? ptr_t'(rng.lo) + ptr_t'(rng.cnt) : ptr_t'(rng.lo);
    return r;
  endfunction

  // EG of element vstart for an operand of 2^eew_log bits per element, clipped to the range
  function automatic ptr_t start_ptr(range_t r, logic [VlW-1:0] vstart, int unsigned eew_log);
    logic [VlW+6:0] bit_pos;
    ptr_t           offset;
    ptr_t           p;
    bit_pos = (VlW + 7)'(vstart) << eew_log;
    offset  = ptr_t'(bit_pos >> DlenLog);
    p       = r.lo + offset;
    return (p > r.hi) ? r.hi : p;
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

  // Entry update
  for (genvar t = 0; t < Window; t++) begin : g_entry
    range_t      [NumOperands-1:0] src_new;
    range_t                        dst_new;
    logic                          disp_hit;
    logic                          fin_hit;
    logic                          ann_hit;
    ptr_t                          ann_ptr;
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
      dst_new = make_range(disp_uop_i.rng_vd, 1'b1);
      disp_hit = disp_valid_i && (32'(disp_uop_i.tag) == t);
    end

    // Progress from the owning unit
    always_comb begin
      fin_hit  = 1'b0;
      ann_hit  = 1'b0;
      ann_ptr  = '0;
      prog_hit = '0;
      prog_ptr = '0;
      v0_rel   = 1'b0;
      for (int u = 0; u < NumUnits; u++) begin
        if (fin_i[u].valid && (32'(fin_i[u].tag) == t)) begin
          fin_hit = 1'b1;
        end
        if (wr_ann_i[u].valid && wr_gnt_i[u] && (32'(wr_ann_i[u].tag) == t)) begin
          ann_hit = 1'b1;
          ann_ptr = ptr_t'(wr_ann_i[u].eg) + 1'b1;
        end
        if (fix_ann_i[u].valid && (32'(fix_ann_i[u].tag) == t)) begin
          ann_hit = 1'b1;
          ann_ptr = ptr_t'(fix_ann_i[u].eg) + 1'b1;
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
        if (ann_hit && ordered_q[t] && (ann_ptr > wr_ptr_q[t])) begin
          wr_ptr_q[t] <= ann_ptr;
        end
      end
    end
  end

  // Write pointers seen by readers, with this cycle's registered announces counted as written
  ptr_t [Window-1:0] wr_ptr_now;

  for (genvar t = 0; t < Window; t++) begin : g_bypass
    always_comb begin
      wr_ptr_now[t] = wr_ptr_q[t];
      for (int u = 0; u < NumUnits; u++) begin
        if (fix_ann_i[u].valid && (32'(fix_ann_i[u].tag) == t) && ordered_q[t] &&
            (ptr_t'(fix_ann_i[u].eg) >= wr_ptr_q[t])) begin
          wr_ptr_now[t] = ptr_t'(fix_ann_i[u].eg) + 1'b1;
        end
        if (wr_early_i[u].valid && (32'(wr_early_i[u].tag) == t) && ordered_q[t] &&
            (ptr_t'(wr_early_i[u].eg) >= wr_ptr_q[t])) begin
          wr_ptr_now[t] = ptr_t'(wr_early_i[u].eg) + 1'b1;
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

    // A newly dispatched tag counts as a writer of v0 until its pointers are loaded
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        v0_wait_q[t] <= 1'b0;
      end else begin
        v0_wait_q[t] <= v0_wait[t] || g_entry[t].disp_hit;
      end
    end
  end

  // Hazard check of every query against every older entry
  for (genvar u = 0; u < NumUnits; u++) begin : g_query
    logic [     Window-1:0] older;
    logic [     Window-1:0] raw;
    logic [     Window-1:0] war;
    logic [     Window-1:0] waw;
    logic [       TagW-1:0] q_age;
    ptr_t [NumOperands-1:0] rd_eg;
    ptr_t                   wr_eg;

    assign q_age = TagW'(query_i[u].tag) - TagW'(head_tag_i);
    assign rd_eg[OpndVs1] = ptr_t'(query_i[u].eg_vs1);
    assign rd_eg[OpndVs2] = ptr_t'(query_i[u].eg_vs2);
    assign rd_eg[OpndVd] = ptr_t'(query_i[u].eg_vd_rd);
    assign wr_eg = ptr_t'(query_i[u].eg_wr);

    for (genvar t = 0; t < Window; t++) begin : g_vs_entry
      logic [TagW-1:0] t_age;
      ptr_t            seen_ptr;
      logic            v0_seen;

      assign t_age = TagW'(t) - TagW'(head_tag_i);
      assign older[t] = valid_q[t] && (TagW'(t) != TagW'(query_i[u].tag)) && (t_age < q_age);
      assign seen_ptr = wr_ptr_now[t];
      assign v0_seen = (u == int'(UnitLsu)) ? v0_wait_q[t] : v0_wait[t];

      always_comb begin
        raw[t] = 1'b0;
        for (int s = 0; s < NumOperands; s++) begin
          if (query_i[u].rd_use[s] && (rd_eg[s] >= seen_ptr) && (rd_eg[s] < dst_q[t].hi)) begin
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
    end

    always_comb begin
      ok_o[u] = query_i[u].valid && ((raw & older) == '0);
      if (query_i[u].wr_use) begin
        if (((war | waw) & older) != '0) begin
          ok_o[u] = 1'b0;
        end
        if (!wr_perm_i[query_i[u].tag]) begin
          ok_o[u] = 1'b0;
        end
      end
    end
  end

  // Write-only queries of the cross-lane units, for a tag other than the one they read for
  for (genvar u = 0; u < NumUnits; u++) begin : g_wr_query
    logic [Window-1:0] older;
    logic [Window-1:0] war;
    logic [Window-1:0] waw;
    logic [  TagW-1:0] q_age;
    ptr_t              wr_eg;

    assign q_age = TagW'(wr_query_i[u].tag) - TagW'(head_tag_i);
    assign wr_eg = ptr_t'(wr_query_i[u].eg_wr);

    for (genvar t = 0; t < Window; t++) begin : g_wr_entry
      logic [TagW-1:0] t_age;

      assign t_age = TagW'(t) - TagW'(head_tag_i);
      assign older[t] = valid_q[t] && (TagW'(t) != TagW'(wr_query_i[u].tag)) && (t_age < q_age);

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
    a_ann_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ann_i[u].valid && wr_gnt_i[u] |-> valid_q[wr_ann_i[u].tag]
        && (unit_q[wr_ann_i[u].tag] == bv_unit_e'(u)));
    a_fin_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_i[u].valid |-> valid_q[fin_i[u].tag] && (unit_q[fin_i[u].tag] == bv_unit_e'(u)));
    // A granted write stays inside the destination range and never moves backwards
    a_ann_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ann_i[u].valid && wr_gnt_i[u] |->
        (ptr_t'(wr_ann_i[u].eg) >= dst_q[wr_ann_i[u].tag].lo)
        && (ptr_t'(wr_ann_i[u].eg) < dst_q[wr_ann_i[u].tag].hi));
    a_fix_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_ann_i[u].valid |-> (ptr_t'(fix_ann_i[u].eg) >= wr_ptr_q[fix_ann_i[u].tag])
        && (ptr_t'(fix_ann_i[u].eg) < dst_q[fix_ann_i[u].tag].hi));
    // A write-only query reads nothing
    a_wr_query_reads_nothing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_query_i[u].valid |-> (wr_query_i[u].rd_use == '0));
    // A write granted a cycle ahead is announced unless its tag was killed meanwhile
    a_early_announced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_early_i[u].valid && valid_q[wr_early_i[u].tag] |-> wr_ann_i[u].valid && wr_gnt_i[u]
        && (wr_ann_i[u].eg == wr_early_i[u].eg));
    // Only one announce per unit and cycle
    a_one_ann :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fix_ann_i[u].valid && wr_ann_i[u].valid && wr_gnt_i[u]));
  end

  // A dispatch never reuses a live, unfinished tag
  a_disp_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i && (disp_uop_i.unit != UnitNone) |->
      !valid_q[disp_uop_i.tag] || (wr_ptr_q[disp_uop_i.tag] == dst_q[disp_uop_i.tag].hi));
`endif

endmodule
