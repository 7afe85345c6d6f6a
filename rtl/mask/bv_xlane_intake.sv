// Two-slot dispatch intake of a cross-lane unit (mask, permute).
// The head slot holds the uop that waits for a context and the second slot takes the next one,
// so ready comes from a register and the unit still takes one uop per cycle. Kills empty either
// slot at once, and an abort of a held tag is kept with it until the unit takes the uop.
module bv_xlane_intake
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg   = BvDefaultCfg,
    parameter type     uop_t = bv_uop_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic uop_valid_i,
    output logic uop_ready_o,
    input  uop_t uop_i,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,

    // Head to the unit
    output logic head_valid_o,  // held and not killed this cycle
    output uop_t head_uop_o,
    output logic head_abort_o,  // aborted while held, or in this cycle
    input  logic take_i,
    output logic empty_o
);

  uop_t pend_uop_q;
  uop_t next_uop_q;
  logic pend_valid_q;
  logic pend_abort_q;
  logic next_valid_q;
  logic next_abort_q;
  logic kill_pend;
  logic accept;
  logic head_stays;
  logic next_live;
  logic next_abort;
  logic reset_done_q;

  // Ready waits for a register set on the first edge after reset, not for the reset itself, so
  // the reset net reaches only asynchronous clear pins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign uop_ready_o  = reset_done_q && !next_valid_q;

  assign kill_pend    = pend_valid_q && kill_i[pend_uop_q.tag];
  assign accept       = uop_valid_i && uop_ready_o && !kill_i[uop_i.tag];
  assign head_stays   = pend_valid_q && !kill_pend && !take_i;
  assign next_live    = next_valid_q && !kill_i[next_uop_q.tag];
  assign next_abort   = next_abort_q || (abort_i && (abort_tag_i == next_uop_q.tag));

  assign head_valid_o = pend_valid_q && !kill_pend;
  assign head_uop_o   = pend_uop_q;
  assign head_abort_o = pend_abort_q || (abort_i && (abort_tag_i == pend_uop_q.tag));
  assign empty_o      = !pend_valid_q && !next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_abort_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_abort_q <= 1'b0;
    end else if (head_stays) begin
      pend_abort_q <= head_abort_o;
      if (next_live) begin
        next_abort_q <= next_abort;
      end else begin
        next_valid_q <= accept;
        next_abort_q <= 1'b0;
      end
    end else if (next_live) begin
      pend_valid_q <= 1'b1;
      pend_abort_q <= next_abort;
      next_valid_q <= accept;
      next_abort_q <= 1'b0;
    end else begin
      pend_valid_q <= accept;
      pend_abort_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_abort_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!head_stays) begin
      pend_uop_q <= next_live ? next_uop_q : uop_i;
    end
    if (head_stays ? !next_live : next_live) begin
      next_uop_q <= uop_i;
    end
  end

`ifndef SYNTHESIS
  a_no_dispatch_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop_valid_i |-> uop_ready_o);
  a_pend_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> pend_valid_q);
  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> head_valid_o);
`endif

endmodule
