// Operand buffer of a sequencer: steps whose reads are granted, waiting for their data.
// Read data lands one cycle after the grant and passes the cross-lane shuffle on the way in, so
// a half, quarter or eighth width operand sits packed in the low bits of each lane word. In the
// cycle after a step arrives we also form its element-active bits from vl, vstart and the v0
// shadow, and the byte enables of its write.
module bv_opnd_buf
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg    = BvDefaultCfg,
    parameter  type         step_t = bv_step_t,
    parameter  type         opnd_t = bv_lane_opnd_t,
    parameter  int unsigned Depth  = 3,
    localparam int unsigned Dlen   = dlen(Cfg),
    localparam int unsigned Lanes  = Cfg.Lanes
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic  [ Cfg.Window-1:0]           kill_i,
    // From the read front
    input  logic                              push_i,
    input  step_t                             push_step_i,
    input  logic                              abandon_i,
    output logic                              free_o,
    input  logic  [NumOperands-1:0]           rd_gnt_i,
    input  logic  [NumOperands-1:0][Dlen-1:0] rd_data_i,
    input  logic  [   Cfg.Vlen-1:0]           v0_i,
    // Head, to the issue stage
    output logic                              head_valid_o,
    output logic                              head_dead_o,
    output step_t                             head_step_o,
    output opnd_t [      Lanes-1:0]           head_opnd_o,
    output logic  [     Dlen/8-1:0]           head_be_o,
    output logic  [       Dlen-1:0]           head_vd_o,
    input  logic                              pop_i,
    // Entry at the head in the next cycle, with all its operands by then
    output logic                              next_ready_o,
    output step_t                             next_step_o,
    output logic  [     Dlen/8-1:0]           next_be_o,
    output logic                              empty_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned ElemW = SeqElemW;

  typedef logic [Lanes-1:0][7:0] lane_bits_t;

  logic       [      Depth-1:0]                  valid_q;
  logic       [      Depth-1:0]                  dead_q;
  logic       [      Depth-1:0][NumOperands-1:0] have_q;
  logic       [      Depth-1:0]                  act_ok_q;
  step_t                                         step_q   [Depth];
  logic       [NumOperands-1:0][       Dlen-1:0] data_q   [Depth];
  lane_bits_t                                    active_q [Depth];
  lane_bits_t                                    v0bits_q [Depth];
  logic       [     Dlen/8-1:0]                  be_q     [Depth];
  logic       [       PtrW-1:0]                  head_q;
  logic       [       PtrW-1:0]                  tail_q;
  logic       [       CntW-1:0]                  count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Cross-lane shuffle: lane j takes element slice j of part q of the EG, packed low
  function automatic logic [Dlen-1:0] shuffle(logic [Dlen-1:0] eg, logic [1:0] shift,
                                              logic [2:0] step);
    logic [Dlen-1:0] out;
    out = '0;
    for (int j = 0; j < Lanes; j++) begin
      unique case (shift)
        2'd0: out[j*64+:64] = eg[j*64+:64];
        2'd1: out[j*64+:64] = 64'(eg[32*(int'(step[0])*Lanes+j)+:32]);
        2'd2: out[j*64+:64] = 64'(eg[16*(int'(step[1:0])*Lanes+j)+:16]);
        default: out[j*64+:64] = 64'(eg[8*(int'(step[2:0])*Lanes+j)+:8]);
      endcase
    end
    return out;
  endfunction

  // Fill registered at the grant, with the shuffle of the step being read
  logic [NumOperands-1:0]      fill_q;
  logic [NumOperands-1:0][1:0] fill_shift_q;
  logic [            2:0]      fill_step_q;
  logic [       PtrW-1:0]      fill_idx_q;
  logic                        fresh_q;
  logic [       PtrW-1:0]      fresh_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q       <= '0;
      fill_shift_q <= '0;
      fill_step_q  <= '0;
      fill_idx_q   <= '0;
      fresh_q      <= 1'b0;
      fresh_idx_q  <= '0;
    end else begin
      fill_q     <= rd_gnt_i;
      fill_idx_q <= tail_q;
      if (rd_gnt_i != '0) begin
        fill_shift_q[OpndVs1] <= push_step_i.shift_vs1;
        fill_shift_q[OpndVs2] <= push_step_i.shift_vs2;
        fill_shift_q[OpndVd]  <= 2'd0;
        fill_step_q           <= push_step_i.step[2:0];
      end
      fresh_q     <= push_i;
      fresh_idx_q <= tail_q;
    end
  end

  // Active bits and byte enables of the step that arrived last cycle
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                     fresh_step;  // shape fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [         3:0] work_log;
  logic       [         3:0] lane_log;
  logic       [Cfg.Vlen-1:0] v0_step;
  lane_bits_t                fresh_active;
  lane_bits_t                fresh_v0;
  logic       [  Dlen/8-1:0] fresh_be;

  assign fresh_step = step_q[fresh_idx_q];
  assign work_log   = 4'(fresh_step.ctl.sew) + 4'd3 +
      4'(fresh_step.ctl.dst_wide | fresh_step.ctl.vs2_wide);
  assign lane_log = 4'd6 - work_log;
  assign v0_step = v0_i >> fresh_step.elem0;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      for (int i = 0; i < 8; i++) begin
        logic [ElemW-1:0] elem;
        logic             in_lane;
        logic             body;
        elem = fresh_step.elem0 + ElemW'((j << lane_log) + i);
        in_lane = (i < (1 << lane_log));
        body = in_lane && (elem >= fresh_step.first_elem) && (elem < fresh_step.vl);
        // Unmasked carry ops take no carry in, so v0 reads as zero there
        fresh_v0[j][i] = in_lane && !fresh_step.vm && v0_step[(j<<lane_log)+i];
        fresh_active[j][i] = body && (fresh_step.vm || fresh_v0[j][i] || fresh_step.v0_operand);
      end
    end
  end

  always_comb begin
    fresh_be = '0;
    if (fresh_step.dst_mask) begin
      fresh_be = '1;
    end else if (fresh_step.narrow) begin
      for (int j = 0; j < Lanes; j++) begin
        for (int b = 0; b < 4; b++) begin
          fresh_be[int'(fresh_step.step[0])*(Dlen/16)+j*4+b] = fresh_active[j][b>>(work_log-4)];
        end
      end
    end else begin
      for (int j = 0; j < Lanes; j++) begin
        for (int b = 0; b < 8; b++) begin
          fresh_be[j*8+b] = fresh_active[j][b>>(work_log-3)];
        end
      end
    end
    if (fresh_step.term) begin
      fresh_be = '0;
    end
  end

  // Entry state
  logic             pop;
  logic [Depth-1:0] kill_hit;

  assign pop = pop_i && valid_q[head_q];

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      kill_hit[e] = valid_q[e] && kill_i[step_q[e].tag];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      dead_q   <= '0;
      have_q   <= '0;
      act_ok_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
    end else begin
      dead_q <= dead_q | kill_hit;
      for (int s = 0; s < NumOperands; s++) begin
        if (fill_q[s]) begin
          have_q[fill_idx_q][s] <= 1'b1;
        end
      end
      if (fresh_q) begin
        act_ok_q[fresh_idx_q] <= 1'b1;
      end
      if (abandon_i) begin
        have_q[tail_q] <= '0;
      end
      if (push_i) begin
        valid_q[tail_q]  <= 1'b1;
        dead_q[tail_q]   <= 1'b0;
        act_ok_q[tail_q] <= 1'b0;
        tail_q           <= next_ptr(tail_q);
      end
      if (pop) begin
        valid_q[head_q]  <= 1'b0;
        have_q[head_q]   <= '0;
        act_ok_q[head_q] <= 1'b0;
        head_q           <= next_ptr(head_q);
      end
      if (push_i && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Entry data
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      step_q[tail_q] <= push_step_i;
    end
    for (int s = 0; s < NumOperands; s++) begin
      if (fill_q[s]) begin
        data_q[fill_idx_q][s] <= shuffle(rd_data_i[s], fill_shift_q[s], fill_step_q);
      end
    end
    if (fresh_q) begin
      active_q[fresh_idx_q] <= fresh_active;
      v0bits_q[fresh_idx_q] <= fresh_v0;
      be_q[fresh_idx_q]     <= fresh_be;
    end
  end

  // Head
  step_t head_step;

  assign head_step = step_q[head_q];
  assign head_step_o = head_step;
  assign head_dead_o = valid_q[head_q] && (dead_q[head_q] || kill_i[head_step.tag]);
  assign head_valid_o = valid_q[head_q] && act_ok_q[head_q] &&
      ((have_q[head_q] & head_step.need) == head_step.need);
  assign head_be_o = be_q[head_q];
  assign head_vd_o = data_q[head_q][OpndVd];
  assign free_o = (count_q != CntW'(Depth));
  assign empty_o = (count_q == '0);

  // Head of the next cycle, for an issue decided a cycle ahead. An entry pushed in this cycle
  // gets its data only in the next, so it is never ready then.
  logic [PtrW-1:0] next_idx;
  logic [NumOperands-1:0] next_have;
  logic next_act;

  assign next_idx = pop ? next_ptr(head_q) : head_q;
  assign next_have = have_q[next_idx] | (fill_q & {NumOperands{fill_idx_q == next_idx}});
  assign next_act = act_ok_q[next_idx] || (fresh_q && (fresh_idx_q == next_idx));
  assign next_step_o = step_q[next_idx];
  assign next_ready_o = valid_q[next_idx] && !dead_q[next_idx] && !(pop && (next_idx == head_q)) &&
      next_act &&
      ((next_have & step_q[next_idx].need) == step_q[next_idx].need);
  assign next_be_o = (fresh_q && (fresh_idx_q == next_idx)) ? fresh_be : be_q[next_idx];

  for (genvar j = 0; j < Lanes; j++) begin : g_head_lane
    always_comb begin
      head_opnd_o[j]        = '0;
      head_opnd_o[j].vs1    = data_q[head_q][OpndVs1][j*64+:64];
      head_opnd_o[j].vs2    = data_q[head_q][OpndVs2][j*64+:64];
      head_opnd_o[j].vd     = data_q[head_q][OpndVd][j*64+:64];
      head_opnd_o[j].active = active_q[head_q][j];
      head_opnd_o[j].v0     = v0bits_q[head_q][j];
    end
  end

`ifndef SYNTHESIS
  a_push_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_o);
  a_fill_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_i != '0 |-> free_o);
  a_next_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_ready_o |=> valid_q[head_q] &&
      (head_step.tag == $past(
      next_step_o.tag
  )) && (head_step.step == $past(
      next_step_o.step
  )) && (head_valid_o || head_dead_o) && (head_be_o == $past(
      next_be_o
  )));
  // An abandoned step never takes the operands of a queued one
  a_abandon_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_i |-> !valid_q[tail_q]);
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o || head_dead_o);
`endif

endmodule
