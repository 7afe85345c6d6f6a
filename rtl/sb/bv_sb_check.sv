// Checker of the chaining invariant: no element group is read before its producer writes it.
// For every tag we keep the EGs it still has to write, cleared by granted announces (writers go
// in increasing EG order), by fin and by kill, and check every read grant against all older tags.
// A read granted in the cycle of a fixed-latency announce or of a write granted a cycle ahead
// passes, because the bank forwards the write to it. Only these registered announces count, as
// in the scoreboard, so every granted variable announce must have been granted a cycle ahead.
// Units on the registered read protocol read later than they ask: a write-through serve takes
// the write of its request cycle, and a bank read happens in the cycle after its grant, which we
// see only as the registered grant. We keep each of their requesters' bank requests in order, as
// the register file serves them, and check the head against the written EGs in the cycle its
// registered grant arrives. Producers dispatched with a nonzero vstart are left out, since they
// never write the EGs below vstart. Stores write no register, so they are no producers here,
// and we check instead that no store reads data that a younger tag has written. The module holds
// no logic for synthesis.
module bv_sb_check
  import bv_pkg::*;
#(
    parameter bv_cfg_t                Cfg      = BvDefaultCfg,
    parameter type                    uop_t    = bv_uop_t,
    parameter type                    rd_req_t = bv_vrf_rd_req_t,
    parameter type                    wr_ann_t = bv_vrf_wr_ann_t,
    parameter type                    fin_t    = bv_sb_fin_t,
    // Units on the registered read protocol, bit index = unit
    parameter logic    [NumUnits-1:0] RegRead  = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic disp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t disp_uop_i,  // tag, unit, op, memory fields, vstart and vd range only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.Window-1:0] kill_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] head_tag_i,
    input rd_req_t [NumUnits-1:0][NumOperands-1:0] rd_req_i,
    input logic [NumUnits-1:0][NumOperands-1:0] rd_gnt_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumUnits-1:0][NumOperands-1:0] rd_gnt_q_i,  // read only for RegRead units
    /* verilator lint_on UNUSEDSIGNAL */
    input wr_ann_t [NumUnits-1:0] wr_ann_i,
    input logic [NumUnits-1:0] wr_gnt_i,
    input wr_ann_t [NumUnits-1:0] wr_early_i,
    input wr_ann_t [NumUnits-1:0] fix_ann_i,
    input fin_t [NumUnits-1:0] fin_i
);

`ifndef SYNTHESIS
  localparam int unsigned Window = Cfg.Window;
  localparam int unsigned NumEgs = num_egs(Cfg);
  localparam int unsigned TagW = tag_w(Cfg);

  logic [Window-1:0][NumEgs-1:0] pend_q;
  logic [Window-1:0][NumEgs-1:0] pend_now;
  logic [Window-1:0]             ordered_q;

  // This cycle's registered announces count as written
  always_comb begin
    pend_now = pend_q;
    for (int u = 0; u < NumUnits; u++) begin
      for (int p = 0; p < NumEgs; p++) begin
        if (fix_ann_i[u].valid && ordered_q[fix_ann_i[u].tag] && (p <= int'(fix_ann_i[u].eg))) begin
          pend_now[fix_ann_i[u].tag][p] = 1'b0;
        end
        if (wr_early_i[u].valid && ordered_q[wr_early_i[u].tag] &&
            (p <= int'(wr_early_i[u].eg))) begin
          pend_now[wr_early_i[u].tag][p] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      ordered_q <= '0;
    end else begin
      pend_q <= pend_now;
      for (int u = 0; u < NumUnits; u++) begin
        if (fin_i[u].valid) begin
          pend_q[fin_i[u].tag] <= '0;
        end
      end
      for (int t = 0; t < Window; t++) begin
        if (kill_i[t]) begin
          pend_q[t] <= '0;
        end
      end
      if (disp_valid_i) begin
        pend_q[disp_uop_i.tag] <= '0;
        ordered_q[disp_uop_i.tag] <= !((disp_uop_i.unit == UnitPerm) &&
            !(disp_uop_i.op.perm inside {PrmCompress, PrmMvSX, PrmFmvSF})) &&
            !((disp_uop_i.unit == UnitLsu) && (disp_uop_i.mem.nf != 3'd0));
        if ((disp_uop_i.unit != UnitNone) && (disp_uop_i.vstart == '0) &&
            !((disp_uop_i.unit == UnitLsu) && disp_uop_i.mem.store)) begin
          for (int p = 0; p < NumEgs; p++) begin
            if ((p >= int'(disp_uop_i.rng_vd.lo)) &&
                (p < int'(disp_uop_i.rng_vd.lo) + int'(disp_uop_i.rng_vd.cnt))) begin
              pend_q[disp_uop_i.tag][p] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Store data. A store writes no register, but no younger tag may write an EG of its data group
  // before the store has read it for the last time. For every live store we mark the EGs of its
  // group that a younger tag has announced, and check every data read of the store against them.
  // A write lands in the cycle after its announce, and a read counts in the cycle the bank reads.
  localparam int unsigned EgIdxW = $clog2(NumEgs);
  localparam int unsigned EgW = EgIdxW + 1;

  typedef logic [EgW-1:0] eg_t;

  logic    [Window-1:0]             st_live_q;
  eg_t     [Window-1:0]             st_lo_q;
  eg_t     [Window-1:0]             st_hi_q;
  logic    [Window-1:0][NumEgs-1:0] st_over_q;
  logic                             st_rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  rd_req_t                          st_rd;  // tag and EG only
  /* verilator lint_on UNUSEDSIGNAL */

  if (RegRead[UnitLsu]) begin : g_st_reg_read
    assign st_rd_valid = (rd_req_i[UnitLsu][OpndVd].valid && rd_req_i[UnitLsu][OpndVd].wt) ||
        (rd_gnt_q_i[UnitLsu][OpndVd] &&
         !kill_i[g_read[UnitLsu].g_slot[OpndVd].g_reg_read.served.tag[TagW-1:0]]);
    assign st_rd = rd_req_i[UnitLsu][OpndVd].wt ? rd_req_i[UnitLsu][OpndVd] :
        g_read[UnitLsu].g_slot[OpndVd].g_reg_read.served;
  end else begin : g_st_read
    assign st_rd_valid = rd_req_i[UnitLsu][OpndVd].valid && rd_gnt_i[UnitLsu][OpndVd];
    assign st_rd = rd_req_i[UnitLsu][OpndVd];
  end

  // An announce of a tag younger than live store t into its data group
  function automatic logic st_hit(logic valid, logic [TagW-1:0] tag, eg_t eg, int unsigned t);
    return valid && st_live_q[t] && (TagW'(t) != tag) &&
        (TagW'(TagW'(t) - head_tag_i) < TagW'(tag - head_tag_i)) && (eg >= st_lo_q[t]) &&
        (eg < st_hi_q[t]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_live_q <= '0;
      st_lo_q   <= '0;
      st_hi_q   <= '0;
      st_over_q <= '0;
    end else begin
      for (int t = 0; t < Window; t++) begin
        for (int u = 0; u < NumUnits; u++) begin
          if (st_hit(fix_ann_i[u].valid, TagW'(fix_ann_i[u].tag), eg_t'(fix_ann_i[u].eg), t)) begin
            st_over_q[t][fix_ann_i[u].eg[EgIdxW-1:0]] <= 1'b1;
          end
          if (st_hit(
                  wr_early_i[u].valid, TagW'(wr_early_i[u].tag), eg_t'(wr_early_i[u].eg), t
              )) begin
            st_over_q[t][wr_early_i[u].eg[EgIdxW-1:0]] <= 1'b1;
          end
        end
      end
      st_live_q <= st_live_q & ~kill_i;
      for (int u = 0; u < NumUnits; u++) begin
        if (fin_i[u].valid) begin
          st_live_q[fin_i[u].tag[TagW-1:0]] <= 1'b0;
        end
      end
      if (disp_valid_i) begin
        st_live_q[disp_uop_i.tag[TagW-1:0]] <= (disp_uop_i.unit == UnitLsu) && disp_uop_i.mem.store;
        st_lo_q[disp_uop_i.tag[TagW-1:0]] <= eg_t'(disp_uop_i.rng_vd.lo);
        st_hi_q[disp_uop_i.tag[TagW-1:0]] <= eg_t'(disp_uop_i.rng_vd.lo) +
            eg_t'(disp_uop_i.rng_vd.cnt);
        st_over_q[disp_uop_i.tag[TagW-1:0]] <= '0;
      end
    end
  end

  a_no_store_data_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_rd_valid && st_live_q[st_rd.tag[TagW-1:0]] |->
        !st_over_q[st_rd.tag[TagW-1:0]][st_rd.eg[EgIdxW-1:0]]);

  for (genvar u = 0; u < NumUnits; u++) begin : g_ann
    a_ann_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_ann_i[u].valid && wr_gnt_i[u] |-> wr_early_i[u].valid
        && (wr_early_i[u].tag == wr_ann_i[u].tag) && (wr_early_i[u].eg == wr_ann_i[u].eg));
  end

  for (genvar u = 0; u < NumUnits; u++) begin : g_read
    for (genvar s = 0; s < NumOperands; s++) begin : g_slot
      logic early;

      always_comb begin
        early = 1'b0;
        for (int t = 0; t < Window; t++) begin
          if ((TagW'(t) != TagW'(rd_req_i[u][s].tag)) &&
              (TagW'(TagW'(t) - head_tag_i) < TagW'(TagW'(rd_req_i[u][s].tag) - head_tag_i)) &&
              pend_now[t][rd_req_i[u][s].eg[$clog2(
                  NumEgs
              )-1:0]]) begin
            early = 1'b1;
          end
        end
      end

      a_no_early_read :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_req_i[u][s].valid && rd_gnt_i[u][s] |-> !early);

      if (RegRead[u]) begin : g_reg_read
        localparam int unsigned Depth = 4;

        rd_req_t     [Depth-1:0] queue_q;
        int unsigned             count_q;
        /* verilator lint_off UNUSEDSIGNAL */
        rd_req_t                 served;  // tag and EG only
        /* verilator lint_on UNUSEDSIGNAL */
        logic                    served_early;
        logic                    wt_early;

        // The bank request granted in the cycle before leaves first, then killed requests, and the
        // new bank request joins at the tail
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            count_q <= 0;
          end else begin
            rd_req_t     [Depth-1:0] next;
            int unsigned             count;
            count = 0;
            next  = '0;
            for (int i = 0; i < Depth; i++) begin
              if ((i < count_q) && !((i == 0) && rd_gnt_q_i[u][s]) &&
                  !kill_i[queue_q[i].tag[TagW-1:0]]) begin
                next[count] = queue_q[i];
                count++;
              end
            end
            if (rd_req_i[u][s].valid && !rd_req_i[u][s].wt &&
                !kill_i[rd_req_i[u][s].tag[TagW-1:0]] && (count < Depth)) begin
              next[count] = rd_req_i[u][s];
              count++;
            end
            queue_q <= next;
            count_q <= count;
          end
        end

        assign served = queue_q[0];

        // A read in this cycle must find every older producer's write of its EG done, or landing
        // now (announced in the cycle before)
        always_comb begin
          served_early = 1'b0;
          wt_early = 1'b0;
          for (int t = 0; t < Window; t++) begin
            if ((TagW'(t) != TagW'(served.tag)) &&
                (TagW'(TagW'(t) - head_tag_i) < TagW'(TagW'(served.tag) - head_tag_i)) &&
                pend_q[t][served.eg[$clog2(
                    NumEgs
                )-1:0]]) begin
              served_early = 1'b1;
            end
            if ((TagW'(t) != TagW'(rd_req_i[u][s].tag)) &&
                (TagW'(TagW'(t) - head_tag_i) < TagW'(TagW'(rd_req_i[u][s].tag) - head_tag_i)) &&
                pend_q[t][rd_req_i[u][s].eg[$clog2(
                    NumEgs
                )-1:0]]) begin
              wt_early = 1'b1;
            end
          end
        end

        a_grant_has_request :
        assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_q_i[u][s] |-> count_q != 0);
        a_no_early_bank_read :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rd_gnt_q_i[u][s] && !kill_i[served.tag[TagW-1:0]] |-> !served_early);
        a_no_early_wt_read :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rd_req_i[u][s].valid && rd_req_i[u][s].wt |-> !wt_early);
      end
    end
  end
`endif

endmodule
