// Proof harness of the chaining scoreboard: no element group is read before its producer writes it
module bv_fv_sb
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvReducedCfg
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [tag_w(Cfg)-1:0] watch_tag_i,
    input logic           [ eg_w(Cfg)-1:0] watch_eg_i,
    input logic                            disp_valid_i,
    input bv_uop_t                         disp_uop_i,
    input logic           [Cfg.Window-1:0] kill_i,
    input logic           [Cfg.Window-1:0] wr_perm_i,
    input logic           [tag_w(Cfg)-1:0] head_tag_i,
    input bv_sb_query_t   [  NumUnits-1:0] query_i,
    input bv_sb_query_t   [  NumUnits-1:0] wr_query_i,
    input bv_sb_rd_prog_t [  NumUnits-1:0] rd_prog_i,
    input bv_vrf_wr_ann_t [  NumUnits-1:0] wr_ann_i,
    input logic           [  NumUnits-1:0] wr_gnt_i,
    input bv_vrf_wr_ann_t [  NumUnits-1:0] wr_early_i,
    input bv_vrf_wr_ann_t [  NumUnits-1:0] fix_ann_i,
    input bv_sb_fin_t     [  NumUnits-1:0] fin_i
);

  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned EgW = eg_w(Cfg);
  localparam int unsigned NumEgs = num_egs(Cfg);
  localparam int unsigned V0Egs = egs_per_reg(Cfg);
  localparam int unsigned DlenLog = $clog2(dlen(Cfg));
  localparam int unsigned WideW = 24;

  typedef logic [TagW-1:0] tag_t;

  // Watched producer: its tag, unit and whether EG watch_eg_i is still to be written
  logic     watch_pend_q;
  logic     watch_ordered_q;
  bv_unit_e watch_unit_q;

  // Legal dispatch: register ranges inside the file, as decode builds them
  bv_uop_t  disp_uop;
  logic     disp_valid;

  always_comb begin
    disp_uop = disp_uop_i;
    disp_uop.tag = UopTagW'(disp_uop_i.tag[TagW-1:0]);
    disp_valid = disp_valid_i;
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
  function automatic logic ann_of_watch(bv_vrf_wr_ann_t ann, logic gnt, int unsigned unit);
    return ann.valid && gnt && (tag_t'(ann.tag) == watch_tag_i) && (unit == 32'(watch_unit_q));
  endfunction

  // Writers write their destination EGs in increasing order, so an ordered writer never
  // announces past the watched EG while that EG is still to be written.
  bv_vrf_wr_ann_t [NumUnits-1:0] wr_ann;
  bv_vrf_wr_ann_t [NumUnits-1:0] fix_ann;

  always_comb begin
    wr_ann  = wr_ann_i;
    fix_ann = fix_ann_i;
    for (int u = 0; u < NumUnits; u++) begin
      wr_ann[u].tag  = UopTagW'(wr_ann_i[u].tag[TagW-1:0]);
      fix_ann[u].tag = UopTagW'(fix_ann_i[u].tag[TagW-1:0]);

      // One announce per unit and cycle, and only the owning unit announces the watched tag
      if (fix_ann_i[u].valid) begin
        wr_ann[u].valid = 1'b0;
      end
      if ((tag_t'(wr_ann_i[u].tag) == watch_tag_i) && (u != 32'(watch_unit_q))) begin
        wr_ann[u].valid = 1'b0;
      end
      if ((tag_t'(fix_ann_i[u].tag) == watch_tag_i) && (u != 32'(watch_unit_q))) begin
        fix_ann[u].valid = 1'b0;
      end

      if (watch_pend_q && watch_ordered_q) begin
        if (ann_of_watch(wr_ann_i[u], wr_gnt_i[u], u) && (wr_ann_i[u].eg > 7'(watch_eg_i))) begin
          wr_ann[u].valid = 1'b0;
        end
        if (ann_of_watch(fix_ann_i[u], 1'b1, u) && (fix_ann_i[u].eg > 7'(watch_eg_i))) begin
          fix_ann[u].valid = 1'b0;
        end
      end
    end
  end

  // A write granted a cycle ahead is counted only as the announce of this cycle
  bv_vrf_wr_ann_t [NumUnits-1:0] wr_early;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      wr_early[u] = wr_ann[u];
      wr_early[u].valid = wr_ann[u].valid && wr_gnt_i[u] && wr_early_i[u].valid;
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

  logic [NumUnits-1:0] ok;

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
      .wr_query_i  (wr_query),
      .wr_ok_o     (),
      .rd_prog_i   (rd_prog),
      .wr_ann_i    (wr_ann),
      .wr_gnt_i    (wr_gnt_i),
      .wr_early_i  (wr_early),
      .fix_ann_i   (fix_ann),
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
              wr_ann[u], wr_gnt_i[u], u
          ) && (wr_ann[u].eg == 7'(watch_eg_i))) begin
        written_now = 1'b1;
      end
      if (watch_ordered_q && ann_of_watch(
              fix_ann[u], 1'b1, u
          ) && (fix_ann[u].eg == 7'(watch_eg_i))) begin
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
      watch_pend_q <= (disp_uop.unit != UnitNone) && (WideW'(watch_eg_i) >= start_eg) &&
          (WideW'(watch_eg_i) < end_eg);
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
  logic [NumUnits-1:0] watched_read;
  logic [NumUnits-1:0] early_read;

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
      watched_read[u] = query[u].valid && younger && reads && pend_now;
      early_read[u] = watched_read[u] && ok[u];
    end
  end

  // Scoreboard entry of the watched tag
  logic watch_entry_ok;

  assign watch_entry_ok = u_scoreboard.valid_q[watch_tag_i] &&
      (u_scoreboard.ordered_q[watch_tag_i] == watch_ordered_q) &&
      (u_scoreboard.wr_ptr_q[watch_tag_i] <= (EgW + 1)'(watch_eg_i)) &&
      ((EgW + 1)'(watch_eg_i) < u_scoreboard.dst_q[watch_tag_i].hi);

`ifdef FORMAL
  // Reset in the first cycle, and one arbitrary watched tag and EG for the whole trace
  logic            init_q = 1'b1;
  logic [TagW-1:0] watch_tag_q;
  logic [ EgW-1:0] watch_eg_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    watch_tag_q <= watch_tag_i;
    watch_eg_q  <= watch_eg_i;
  end

  a_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  a_watch_fixed :
  assume property (@(posedge clk_i) init_q || ((watch_tag_i == watch_tag_q) &&
      (watch_eg_i == watch_eg_q)));

  a_no_early_read :
  assert property (@(posedge clk_i) !rst_ni || (early_read == '0));

  // Induction strengthening: the watched entry holds the EG as unwritten while the shadow does
  a_watch_live :
  assert property (@(posedge clk_i) !rst_ni || !watch_pend_q || watch_entry_ok);
`else
  a_no_early_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_read == '0);
  a_watch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_pend_q |-> watch_entry_ok);
`endif

endmodule
