// Issue and decode: instruction queue, one decode per cycle, in-order dispatch.
// The queue head is decoded against the speculative vtype, vl, vstart and vxrm held here,
// which run ahead of commit and are reloaded from commit's copies on every flush. A decoded
// instruction waits in the dispatch register for a tag and for its unit to be ready; vset*,
// CSR and illegal instructions take a tag too and complete in decode.
module bv_issue
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
#(
    parameter bv_cfg_t Cfg         = BvDefaultCfg,
    parameter type     issue_req_t = bv_issue_req_t,
    parameter type     uop_t       = bv_uop_t,
    parameter type     iss2cm_t    = bv_iss2cm_t,
    parameter type     cm2iss_t    = bv_cm2iss_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      issue_valid_i,
    output logic                      issue_ready_o,
    input  issue_req_t                issue_req_i,
    input  logic                      abort_i,
    output logic                      disp_valid_o,
    output uop_t                      disp_uop_o,
    input  logic       [NumUnits-1:0] unit_ready_i,
    output iss2cm_t                   iss2cm_o,
    input  cm2iss_t                   cm2iss_i
);

  localparam int unsigned CountW = $clog2(Cfg.IqDepth + 1);

  // Instruction queue
  logic                    iq_push;
  logic                    iq_push_ready;
  logic                    iq_valid;
  logic                    iq_pop;
  issue_req_t              iq_head;
  logic       [CountW-1:0] iq_count;
  logic                    hold;

  // The port also holds while a trap response waits, so every instruction the core sent
  // before it takes that response is either answered or flushed
  assign hold = abort_i || cm2iss_i.busy || cm2iss_i.trap_pending;

  // Ready waits for a register set on the first edge after reset, not for the reset itself,
  // so the reset net reaches only asynchronous clear pins and never a timed data path
  logic reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign issue_ready_o = reset_done_q && iq_push_ready && !hold && !cm2iss_i.flush;
  assign iq_push = issue_valid_i && issue_ready_o;

  bv_fifo #(
      .data_t(issue_req_t),
      .Depth (Cfg.IqDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cm2iss_i.flush),
      .push_valid_i(iq_push),
      .push_ready_o(iq_push_ready),
      .push_data_i (issue_req_i),
      .pop_valid_o (iq_valid),
      .pop_ready_i (iq_pop),
      .pop_data_o  (iq_head),
      .count_o     (iq_count)
  );

  // Speculative vector state
  bv_vtype_t       vtype_q;
  logic      [9:0] vl_q;
  logic      [9:0] vstart_q;
  logic      [1:0] vxrm_q;
  logic            fof_wait_q;
  logic            illegal_wait_q;

  // Decode
  uop_t            dec_uop;
  iss2cm_t         dec_iss;
  logic            dec_illegal;
  logic            dec_needs_older;
  logic            dec_fof;
  bv_vtype_t       dec_vtype;
  logic      [9:0] dec_vl;
  logic      [9:0] dec_vstart;
  logic      [1:0] dec_vxrm;

  bv_decode #(
      .Cfg        (Cfg),
      .issue_req_t(issue_req_t),
      .uop_t      (uop_t),
      .iss2cm_t   (iss2cm_t)
  ) u_decode (
      .req_i        (iq_head),
      .vtype_i      (vtype_q),
      .vl_i         (vl_q),
      .vstart_i     (vstart_q),
      .vxrm_i       (vxrm_q),
      .vxsat_i      (cm2iss_i.vxsat),
      .buserr_syn_i (cm2iss_i.buserr_syn),
      .uop_o        (dec_uop),
      .iss_o        (dec_iss),
      .illegal_o    (dec_illegal),
      .needs_older_o(dec_needs_older),
      .fof_o        (dec_fof),
      .vtype_o      (dec_vtype),
      .vl_o         (dec_vl),
      .vstart_o     (dec_vstart),
      .vxrm_o       (dec_vxrm)
  );

  // Dispatch register
  logic    disp_valid_q;
  uop_t    disp_uop_q;
  iss2cm_t disp_iss_q;
  logic    unit_ok;
  logic [7:0] ready_by_unit;
  logic    disp_fire;
  logic    older_clear;
  logic    dec_go;

  // UnitNone (index 7) and the unused index 6 need no unit
  assign ready_by_unit = {2'b11, unit_ready_i};
  assign unit_ok = ready_by_unit[disp_uop_q.unit];
  assign disp_fire = disp_valid_q && cm2iss_i.tag_free && unit_ok && !cm2iss_i.flush && !hold;

  // vxsat, vcsr and syndrome accesses wait for every older instruction to retire
  assign older_clear = !dec_needs_older || (cm2iss_i.older_done && !disp_valid_q);
  assign dec_go = iq_valid && !cm2iss_i.flush && !hold && !fof_wait_q && !illegal_wait_q &&
      older_clear && (!disp_valid_q || disp_fire);
  assign iq_pop = dec_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= 1'b0;
    end else if (cm2iss_i.flush) begin
      disp_valid_q <= 1'b0;
    end else if (dec_go) begin
      disp_valid_q <= 1'b1;
    end else if (disp_fire) begin
      disp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_go) begin
      disp_uop_q <= dec_uop;
      disp_iss_q <= dec_iss;
    end
  end

  // State update, flush reload and fault-only-first resolution
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtype_q <= '{vill: 1'b1, default: '0};
      vl_q <= '0;
      vstart_q <= '0;
      vxrm_q <= '0;
      fof_wait_q <= 1'b0;
      illegal_wait_q <= 1'b0;
    end else if (cm2iss_i.flush) begin
      vtype_q <= cm2iss_i.vtype;
      vl_q <= cm2iss_i.vl;
      vstart_q <= cm2iss_i.vstart;
      vxrm_q <= cm2iss_i.vxrm;
      fof_wait_q <= 1'b0;
      illegal_wait_q <= 1'b0;
    end else if (dec_go) begin
      vtype_q <= dec_vtype;
      vl_q <= dec_vl;
      vstart_q <= dec_vstart;
      vxrm_q <= dec_vxrm;
      fof_wait_q <= dec_fof;
      illegal_wait_q <= dec_illegal;
    end else if (fof_wait_q && cm2iss_i.ff_done) begin
      vl_q <= cm2iss_i.ff_vl;
      fof_wait_q <= 1'b0;
    end
  end

  // Outputs
  always_comb begin
    disp_valid_o = disp_fire;
    disp_uop_o = disp_uop_q;
    disp_uop_o.tag = cm2iss_i.tag_next;
    iss2cm_o = disp_iss_q;
    iss2cm_o.dec_done.tag = cm2iss_i.tag_next;
    iss2cm_o.dec_done.valid = disp_iss_q.dec_done.valid && disp_fire;
  end

`ifndef SYNTHESIS
  // A reset low from time zero reaches the flag only at the first edge, so the check in reset
  // starts at the second
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !issue_ready_o);
  a_no_accept_before_done :
  assert property (@(posedge clk_i) !reset_done_q |-> !issue_ready_o);
  a_disp_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |-> cm2iss_i.tag_free);
  a_disp_unit_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_o |-> ready_by_unit[disp_uop_o.unit]);
  a_disp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_q && !disp_fire && !cm2iss_i.flush |=> disp_valid_q && $stable(
      disp_uop_q
  ));
  a_no_dispatch_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold || cm2iss_i.flush |-> !disp_valid_o);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_count <= CountW'(Cfg.IqDepth));
`endif

endmodule
