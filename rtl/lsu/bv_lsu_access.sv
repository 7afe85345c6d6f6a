// Unit-stride access sequencing. The translation pointer checks each entry's mask and sends one
// translation request per active page, and the load issue pointer starts the read bursts of
// each ready load in order, or hands element-path loads to the element engine.
module bv_lsu_access #(
    parameter bv_pkg::bv_cfg_t Cfg        = bv_pkg::BvDefaultCfg,
    parameter type             xlat_req_t = bv_pkg::bv_xlat_req_t,
    parameter type             xlat_rsp_t = bv_pkg::bv_xlat_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reset_done_i,

    input bv_lsu_pkg::bv_lsu_entry_t [Cfg.PtqDepth-1:0] entries_i,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,
    input logic [          Cfg.Vlen-1:0] v0_i,

    // Translation pointer and its mask check
    input  logic [$clog2(Cfg.PtqDepth)-1:0] xl_idx_i,
    input  logic                            xl_live_i,
    output logic                            xl_adv_o,
    output logic                            prep_q_req_o,
    output logic [  bv_pkg::tag_w(Cfg)-1:0] prep_q_tag_o,
    input  logic                            prep_ok_i,
    output logic                            prep_we_o,
    output logic                            prep_act_a_o,
    output logic                            prep_act_b_o,
    output logic [   bv_lsu_pkg::ElemW-1:0] prep_first_a_o,
    output logic [   bv_lsu_pkg::ElemW-1:0] prep_first_b_o,

    // Translation requests of the pointer and the element engine
    output logic                            xreq_sent_o,
    output logic                            xreq_page_o,
    input  logic                            el_xreq_valid_i,
    input  logic [    bv_lsu_pkg::VpnW-1:0] el_xreq_vpn_i,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] el_idx_i,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] el_xreq_idx_i,
    input  logic [  bv_pkg::tag_w(Cfg)-1:0] el_tag_i,
    input  logic                            el_store_i,
    output logic                            xreq_ready_o,
    output logic                            xrsp_valid_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] xrsp_idx_o,
    output logic                            xrsp_page_o,
    output logic [    bv_lsu_pkg::PpnW-1:0] xrsp_ppn_o,
    output logic                            xrsp_page_fault_o,
    output logic                            xrsp_access_fault_o,
    output logic                            rewind_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] rewind_idx_o,
    output logic                            xlat_idle_o,

    // Translation port
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    output logic      xlat_rsp_ready_o,
    input  xlat_rsp_t xlat_rsp_i,

    // Load issue pointer
    input  logic [$clog2(Cfg.PtqDepth)-1:0] ld_idx_i,
    input  logic                            ld_live_i,
    input  logic                            ld_at_xl_i,
    output logic                            ld_adv_o,
    output logic                            ld_none_o,
    output logic                            ld_skip_abort_o,
    input  logic                            el_busy_i,
    input  logic                            el_ready_i,
    output logic                            el_start_o,

    // Read bursts
    output logic                             ar_valid_o,
    input  logic                             ar_ready_i,
    output logic [                     63:0] ar_addr_o,
    output logic [bv_mem_pkg::MemBurstW-1:0] ar_len_o,
    output logic [   bv_pkg::tag_w(Cfg)-1:0] ar_tag_o,
    output logic [ bv_mem_pkg::MemBeatW-1:0] ar_beat_o,
    output logic [ $clog2(Cfg.PtqDepth)-1:0] ar_idx_o,
    output logic                             ar_req_o,
    output logic [    bv_lsu_pkg::BeatW-1:0] ar_last_o,
    output logic                             ar_done_o,
    output logic                             ar_stopped_o
);

  import bv_pkg::PageBits;
  import bv_lsu_pkg::*;

  // Entries are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t xl_e;
  bv_lsu_entry_t ld_e;
  bv_lsu_limit_t ld_lim;
  logic [63:0] page_b_va;  // only the page number is used
  /* verilator lint_on UNUSEDSIGNAL */

  logic prep_need_query;
  logic prep_ok_q;
  logic [$clog2(Cfg.PtqDepth)-1:0] prep_idx_q;
  logic [bv_pkg::tag_w(Cfg)-1:0] prep_tag_q;
  logic prep_ready;
  logic xreq_valid;
  logic xreq_ready;
  logic xreq_page;
  logic [VpnW-1:0] xreq_vpn;
  logic xl_adv;
  logic xl_quick;
  logic act_a_now;
  logic act_b_now;
  logic ld_abort_now;
  logic ld_adv;
  logic ld_skip_abort;
  logic ld_none;
  logic ar_start;
  logic el_ld_start;
  logic ar_busy;
  logic [$clog2(Cfg.PtqDepth)-1:0] ar_idx;
  logic ar_done;
  logic ar_abort;
  logic ar_kill;

  // Translation pointer: mask check, then one request per active page
  assign xl_e = entries_i[xl_idx_i];

  bv_lsu_mask #(
      .Cfg(Cfg)
  ) u_mask (
      .clk_i    (clk_i),
      .v0_i     (v0_i),
      .sample_i (prep_need_query && prep_ok_i),
      .use_i    (prep_we_o),
      .masked_i (xl_e.masked),
      .empty_i  (xl_e.empty),
      .cross_i  (xl_e.two_pages),
      .eew_i    (xl_e.eew),
      .vstart_i (xl_e.vstart),
      .evl_i    (xl_e.evl),
      .split_i  (xl_e.split),
      .act_a_o  (prep_act_a_o),
      .act_b_o  (prep_act_b_o),
      .first_a_o(prep_first_a_o),
      .first_b_o(prep_first_b_o)
  );

  // A masked entry is asked about v0, and its mask is searched in the cycle after the ok
  assign prep_need_query = xl_live_i && !xl_e.prepped && xl_e.masked && !xl_e.empty;
  assign prep_ready = prep_ok_q && (prep_idx_q == xl_idx_i) && (prep_tag_q == xl_e.tag);
  assign prep_q_req_o = prep_need_query && !prep_ready;
  assign prep_q_tag_o = xl_e.tag;
  assign prep_we_o = xl_live_i && !xl_e.prepped && (!prep_need_query || prep_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_ok_q  <= 1'b0;
      prep_idx_q <= '0;
      prep_tag_q <= '0;
    end else begin
      prep_ok_q  <= prep_need_query && prep_ok_i;
      prep_idx_q <= xl_idx_i;
      prep_tag_q <= xl_e.tag;
    end
  end
  assign page_b_va = xl_e.base + 64'(xl_e.split);

  // An unmasked entry is checked and sends its first request in one cycle. A masked one waits
  // a cycle for the v0 check, to keep the scoreboard answer off the request path.
  assign xl_quick  = !xl_e.prepped && !prep_need_query;
  assign act_a_now = xl_e.prepped ? xl_e.act_a : (xl_quick && !xl_e.empty);
  assign act_b_now = xl_e.prepped ? xl_e.act_b : (xl_quick && !xl_e.empty && xl_e.two_pages);

  always_comb begin
    xreq_valid = 1'b0;
    xreq_page  = 1'b0;
    xreq_vpn   = xl_e.lo[63:PageBits];
    xl_adv     = 1'b0;
    if (xl_live_i) begin
      // The element path translates as it goes, and younger accesses wait for all of it
      if (xl_e.elem) begin
        xl_adv = xl_e.issued || xl_e.finished;
      end else if (xl_e.prepped || xl_quick) begin
        if (act_a_now && !xl_e.sent[0]) begin
          xreq_valid = 1'b1;
          xl_adv     = xreq_ready && !act_b_now;
        end else if (act_b_now && !xl_e.sent[1]) begin
          xreq_valid = 1'b1;
          xreq_page  = 1'b1;
          xreq_vpn   = page_b_va[63:PageBits];
          xl_adv     = xreq_ready;
        end else begin
          xl_adv = 1'b1;
        end
      end
    end
  end

  assign xl_adv_o     = xl_adv;
  assign xreq_sent_o  = xreq_valid && xreq_ready;
  assign xreq_page_o  = xreq_page;
  assign xreq_ready_o = xreq_ready;

  bv_lsu_xlat #(
      .Cfg       (Cfg),
      .xlat_req_t(xlat_req_t),
      .xlat_rsp_t(xlat_rsp_t)
  ) u_xlat (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reset_done_i      (reset_done_i),
      .req_valid_i       (xreq_valid || el_xreq_valid_i),
      .req_ready_o       (xreq_ready),
      .req_idx_i         (el_xreq_valid_i ? el_xreq_idx_i : xl_idx_i),
      .req_page_i        (xreq_page),
      .req_tag_i         (el_xreq_valid_i ? el_tag_i : xl_e.tag),
      .req_vpn_i         (el_xreq_valid_i ? el_xreq_vpn_i : xreq_vpn),
      .req_store_i       (el_xreq_valid_i ? el_store_i : xl_e.store),
      .abort_i           (abort_i),
      .kill_i            (kill_i),
      .xlat_req_valid_o  (xlat_req_valid_o),
      .xlat_req_ready_i  (xlat_req_ready_i),
      .xlat_req_o        (xlat_req_o),
      .xlat_rsp_valid_i  (xlat_rsp_valid_i),
      .xlat_rsp_ready_o  (xlat_rsp_ready_o),
      .xlat_rsp_i        (xlat_rsp_i),
      .rsp_valid_o       (xrsp_valid_o),
      .rsp_idx_o         (xrsp_idx_o),
      .rsp_page_o        (xrsp_page_o),
      .rsp_ppn_o         (xrsp_ppn_o),
      .rsp_page_fault_o  (xrsp_page_fault_o),
      .rsp_access_fault_o(xrsp_access_fault_o),
      .rewind_o          (rewind_o),
      .rewind_idx_o      (rewind_idx_o),
      .idle_o            (xlat_idle_o)
  );

  // Load issue pointer. A load may pass older stores because the ready pointer has already
  // checked that their ranges do not meet.
  assign ld_e         = entries_i[ld_idx_i];
  assign ld_lim       = ld_e.lim;
  assign ld_abort_now = ld_e.aborting || (abort_i && (abort_tag_i == ld_e.tag));

  always_comb begin
    ld_adv        = 1'b0;
    ar_start      = 1'b0;
    ld_skip_abort = 1'b0;
    ld_none       = 1'b0;
    el_ld_start   = 1'b0;
    if (ld_live_i && !(ar_busy && (ar_idx == ld_idx_i))) begin
      if (ld_e.store || ld_e.issued) begin
        ld_adv = 1'b1;
      end else if (el_busy_i && (el_idx_i == ld_idx_i)) begin
        ld_adv = 1'b0;
      end else if (ld_abort_now) begin
        ld_skip_abort = 1'b1;
        ld_adv        = 1'b1;
      end else if (ld_e.ready) begin
        if (ld_e.elem && !ld_e.empty) begin
          el_ld_start = el_ready_i && ld_at_xl_i;
        end else if (ld_lim.none) begin
          ld_none = 1'b1;
          ld_adv  = 1'b1;
        end else begin
          ar_start = 1'b1;
        end
      end
    end
    if (ar_done && (ar_idx == ld_idx_i)) begin
      ld_adv = 1'b1;
    end
  end

  assign ld_adv_o = ld_adv;
  assign ld_none_o = ld_none;
  assign ld_skip_abort_o = ld_skip_abort;
  assign el_start_o = el_ld_start;

  // Read burst generator
  assign ar_abort = entries_i[ar_idx].aborting || (abort_i && (abort_tag_i == entries_i[ar_idx].tag));
  assign ar_kill = kill_i[entries_i[ar_idx].tag];

  bv_lsu_ar #(
      .Cfg(Cfg)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (ar_start),
      .start_idx_i(ld_idx_i),
      .start_tag_i(ld_e.tag),
      .base_i     (ld_e.base[11:0]),
      .r0_i       (ld_lim.r0),
      .rlim_i     (ld_lim.rlim),
      .none_i     (ld_lim.none),
      .cross_i    (ld_e.two_pages),
      .split_i    (ld_e.split),
      .ppn_i      (ld_e.ppn),
      .abort_i    (ar_abort),
      .kill_i     (ar_kill),
      .ar_valid_o (ar_valid_o),
      .ar_ready_i (ar_ready_i),
      .ar_addr_o  (ar_addr_o),
      .ar_len_o   (ar_len_o),
      .ar_tag_o   (ar_tag_o),
      .ar_beat_o  (ar_beat_o),
      .busy_o     (ar_busy),
      .idx_o      (ar_idx),
      .req_o      (ar_req_o),
      .last_o     (ar_last_o),
      .done_o     (ar_done),
      .stopped_o  (ar_stopped_o)
  );

  assign ar_idx_o  = ar_idx;
  assign ar_done_o = ar_done;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_one_xreq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_xreq_valid_i && xreq_valid));
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ar_start && el_ld_start));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
