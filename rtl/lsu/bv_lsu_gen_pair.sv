// Pair of element address generators. One serves the access in work and the other walks the
// access behind it, and they swap roles when the one behind takes over. We present both by role,
// mux their translation requests with the access in work first, and pick whose index or v0
// question goes out.
module bv_lsu_gen_pair #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic swap_i,      // the generator behind becomes the one in work
    input logic abort_all_i,

    input logic [Cfg.Vlen-1:0] v0_i,

    // Generator of the access in work
    input  logic                                                 cur_start_i,
    input  bv_lsu_pkg::bv_lsu_einst_t                            cur_inst_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] cur_idx_i,
    input  logic                                                 cur_keep_i,
    input  logic                                                 cur_reuse_i,
    input  logic                                                 cur_stop_i,
    input  logic                                                 cur_kill_i,
    input  logic                                                 cur_piece_ready_i,
    output logic                                                 cur_piece_valid_o,
    output bv_lsu_pkg::bv_lsu_piece_t                            cur_piece_o,
    output bv_lsu_pkg::bv_lsu_page_t                             cur_page_o,
    output logic                                                 cur_done_o,
    output logic                                                 cur_final_o,
    output logic                                                 cur_quiet_o,

    // Generator of the access behind
    input  logic                                                 la_start_i,
    input  bv_lsu_pkg::bv_lsu_einst_t                            la_inst_i,
    input  logic                      [$clog2(Cfg.PtqDepth)-1:0] la_idx_i,
    input  logic                                                 la_keep_i,
    input  logic                                                 la_reuse_i,
    input  logic                                                 la_stop_i,
    input  logic                                                 la_kill_i,
    input  logic                                                 la_piece_ready_i,
    output logic                                                 la_piece_valid_o,
    output bv_lsu_pkg::bv_lsu_piece_t                            la_piece_o,
    output bv_lsu_pkg::bv_lsu_page_t                             la_page_o,
    output logic                                                 la_done_o,
    output logic                                                 la_quiet_o,
    output logic                                                 la_busy_o,

    // Index and v0 questions and the index reads, the access in work first
    output logic                         q_req_o,
    output logic                         q_v0_o,
    output logic [  bv_lsu_pkg::EgW-1:0] q_eg_o,
    output logic [  bv_pkg::UopTagW-1:0] q_tag_o,
    output logic                         q_masked_o,
    input  logic                         q_gnt_i,
    input  logic                         q_ok_i,
    output logic                         rd_valid_o,
    input  logic                         rd_gnt_i,
    input  logic [bv_pkg::dlen(Cfg)-1:0] rd_data_i,

    // Translation
    output logic                                                xreq_valid_o,
    input  logic                                                xreq_ready_i,
    output logic                     [    bv_lsu_pkg::VpnW-1:0] xreq_vpn_o,
    output logic                     [$clog2(Cfg.PtqDepth)-1:0] xreq_idx_o,
    output logic                     [     bv_pkg::UopTagW-1:0] xreq_tag_o,
    output logic                                                xreq_store_o,
    input  logic                                                xrsp_valid_i,
    input  logic                     [$clog2(Cfg.PtqDepth)-1:0] xrsp_idx_i,
    output logic                                                xrsp_mine_o,
    input  bv_lsu_pkg::bv_lsu_page_t                            xrsp_i
);

  import bv_pkg::*;
  import bv_lsu_pkg::*;

  localparam int unsigned IdxW = $clog2(Cfg.PtqDepth);

  logic                        cur_q;
  logic          [        1:0] g_start;
  bv_lsu_einst_t               g_inst        [2];
  logic          [        1:0] g_keep;
  logic          [        1:0] g_reuse;
  logic          [        1:0] g_stop;
  logic          [        1:0] g_kill;
  logic          [        1:0] g_q_req;
  logic          [        1:0] g_q_v0;
  logic          [    EgW-1:0] g_q_eg        [2];
  logic          [        1:0] g_q_gnt;
  logic          [        1:0] g_rd_valid;
  logic          [        1:0] g_xreq_valid;
  logic          [        1:0] g_xreq_ready;
  logic          [   VpnW-1:0] g_xreq_vpn    [2];
  logic          [        1:0] g_xrsp_valid;
  logic          [        1:0] g_piece_valid;
  bv_lsu_piece_t               g_piece       [2];
  bv_lsu_page_t                g_page        [2];
  logic          [        1:0] g_piece_ready;
  logic          [        1:0] g_done;
  logic          [        1:0] g_final;
  logic          [        1:0] g_quiet;
  logic          [        1:0] g_busy;
  logic          [        1:0] g_own;
  logic          [   IdxW-1:0] g_idx         [2];
  logic          [   IdxW-1:0] g_idx_q       [2];
  logic          [UopTagW-1:0] g_tag_q       [2];
  logic          [        1:0] g_store_q;
  logic          [        1:0] g_masked_q;
  logic                        ag_sel;
  logic                        xl_sel;

  // Roles onto generators
  always_comb begin
    g_start               = '0;
    g_inst[0]             = cur_inst_i;
    g_inst[1]             = cur_inst_i;
    g_idx[0]              = cur_idx_i;
    g_idx[1]              = cur_idx_i;
    g_keep                = '0;
    g_reuse               = '0;
    g_stop                = '0;
    g_kill                = '0;
    g_piece_ready         = '0;
    g_start[cur_q]        = cur_start_i;
    g_keep[cur_q]         = cur_keep_i;
    g_reuse[cur_q]        = cur_reuse_i;
    g_stop[cur_q]         = cur_stop_i;
    g_kill[cur_q]         = cur_kill_i;
    g_piece_ready[cur_q]  = cur_piece_ready_i;
    g_start[!cur_q]       = la_start_i;
    g_inst[!cur_q]        = la_inst_i;
    g_idx[!cur_q]         = la_idx_i;
    g_keep[!cur_q]        = la_keep_i;
    g_reuse[!cur_q]       = la_reuse_i;
    g_stop[!cur_q]        = la_stop_i;
    g_kill[!cur_q]        = la_kill_i;
    g_piece_ready[!cur_q] = la_piece_ready_i;
  end

  assign cur_piece_valid_o = g_piece_valid[cur_q];
  assign cur_piece_o       = g_piece[cur_q];
  assign cur_page_o        = g_page[cur_q];
  assign cur_done_o        = g_done[cur_q];
  assign cur_final_o       = g_final[cur_q];
  assign cur_quiet_o       = g_quiet[cur_q];
  assign la_piece_valid_o  = g_piece_valid[!cur_q];
  assign la_piece_o        = g_piece[!cur_q];
  assign la_page_o         = g_page[!cur_q];
  assign la_done_o         = g_done[!cur_q];
  assign la_quiet_o        = g_quiet[!cur_q];
  assign la_busy_o         = g_busy[!cur_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= 1'b0;
    end else if (swap_i) begin
      cur_q <= !cur_q;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_gen
    bv_lsu_eagen #(
        .Cfg(Cfg)
    ) u_eagen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (g_start[c]),
        .inst_i       (g_inst[c]),
        .keep_i       (g_keep[c]),
        .reuse_i      (g_reuse[c]),
        .stop_i       (g_stop[c]),
        .abort_i      (abort_all_i),
        .kill_i       (g_kill[c]),
        .v0_i         (v0_i),
        .q_req_o      (g_q_req[c]),
        .q_v0_only_o  (g_q_v0[c]),
        .q_eg_o       (g_q_eg[c]),
        .q_gnt_i      (g_q_gnt[c]),
        .sb_ok_i      (q_ok_i),
        .rd_valid_o   (g_rd_valid[c]),
        .rd_gnt_i     (rd_gnt_i),
        .rd_data_i    (rd_data_i),
        .xreq_valid_o (g_xreq_valid[c]),
        .xreq_ready_i (g_xreq_ready[c]),
        .xreq_vpn_o   (g_xreq_vpn[c]),
        .xrsp_valid_i (g_xrsp_valid[c]),
        .xrsp_i       (xrsp_i),
        .piece_valid_o(g_piece_valid[c]),
        .piece_o      (g_piece[c]),
        .page_o       (g_page[c]),
        .piece_ready_i(g_piece_ready[c]),
        .done_o       (g_done[c]),
        .final_o      (g_final[c]),
        .quiet_o      (g_quiet[c]),
        .busy_o       (g_busy[c])
    );

    // A generator owns its entry's translation responses until it has stopped and is quiet
    assign g_own[c] = g_busy[c] || !g_quiet[c];
    assign g_xrsp_valid[c] = xrsp_valid_i && g_own[c] && (g_idx_q[c] == xrsp_idx_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        g_idx_q[c]    <= '0;
        g_tag_q[c]    <= '0;
        g_store_q[c]  <= 1'b0;
        g_masked_q[c] <= 1'b0;
      end else if (g_start[c]) begin
        g_idx_q[c]    <= g_idx[c];
        g_tag_q[c]    <= g_inst[c].tag;
        g_store_q[c]  <= g_inst[c].store;
        g_masked_q[c] <= g_inst[c].masked;
      end
    end
  end

  assign xrsp_mine_o = xrsp_valid_i && (g_xrsp_valid != '0);

  // Translation requests, the access in work first
  assign xl_sel = g_xreq_valid[cur_q] ? cur_q : !cur_q;
  always_comb begin
    g_xreq_ready         = '0;
    g_xreq_ready[cur_q]  = xreq_ready_i;
    g_xreq_ready[!cur_q] = xreq_ready_i && !g_xreq_valid[cur_q];
  end

  assign xreq_valid_o = (g_xreq_valid != '0);
  assign xreq_vpn_o   = g_xreq_vpn[xl_sel];
  assign xreq_idx_o   = g_idx_q[xl_sel];
  assign xreq_tag_o   = g_tag_q[xl_sel];
  assign xreq_store_o = g_store_q[xl_sel];

  // Index and v0 questions, the access in work first
  assign ag_sel       = g_q_req[cur_q] ? cur_q : !cur_q;
  assign g_q_gnt[0]   = q_gnt_i && g_q_req[0] && (ag_sel == 1'b0);
  assign g_q_gnt[1]   = q_gnt_i && g_q_req[1] && (ag_sel == 1'b1);
  assign q_req_o      = (g_q_req != '0);
  assign q_v0_o       = g_q_v0[ag_sel];
  assign q_eg_o       = g_q_eg[ag_sel];
  assign q_tag_o      = g_tag_q[ag_sel];
  assign q_masked_o   = g_masked_q[ag_sel];
  assign rd_valid_o   = (g_rd_valid != '0);

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_one_index_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(g_rd_valid));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
