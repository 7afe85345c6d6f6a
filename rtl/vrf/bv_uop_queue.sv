// Input queue of a unit: micro-ops in dispatch order, killed entries dropped at the head
module bv_uop_queue
  import bv_pkg::*;
#(
    parameter bv_cfg_t     Cfg   = BvDefaultCfg,
    parameter type         uop_t = bv_uop_t,
    parameter int unsigned Depth = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  uop_t                  push_uop_i,
    input  logic [Cfg.Window-1:0] kill_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output uop_t                  pop_uop_o,
    output logic                  empty_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);

  uop_t             mem_q     [Depth];
  logic [Depth-1:0] dead_q;
  logic [ PtrW-1:0] rd_ptr_q;
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ CntW-1:0] count_q;
  logic             push;
  logic             pop_ready;
  logic             pop_dead;
  logic             head_dead;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [CntW-1:0] next_count(logic [CntW-1:0] count, logic pushed,
                                                 logic popped);
    logic [CntW-1:0] next;
    next = count;
    if (pushed && !popped) begin
      next = count + 1'b1;
    end else if (popped && !pushed) begin
      next = count - 1'b1;
    end
    return next;
  endfunction

  assign head_dead    = dead_q[rd_ptr_q] || kill_i[mem_q[rd_ptr_q].tag];
  assign push_ready_o = (count_q != CntW'(Depth));
  assign pop_valid_o  = (count_q != '0) && !head_dead;
  assign pop_uop_o    = mem_q[rd_ptr_q];
  assign empty_o      = (count_q == '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop_ready    = (count_q != '0);
  assign pop_dead     = (count_q != '0) && head_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      dead_q   <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (kill_i[mem_q[i].tag]) begin
          dead_q[i] <= 1'b1;
        end
      end
      if (push) begin
        wr_ptr_q         <= next_ptr(wr_ptr_q);
        dead_q[wr_ptr_q] <= 1'b0;
      end
      // The front's ready follows its read grants, so it picks the pointer and count last
      if (pop_ready_i) begin
        if (pop_ready) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        count_q <= next_count(count_q, push, pop_ready);
      end else begin
        if (pop_dead) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        count_q <= next_count(count_q, push, pop_dead);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_uop_i;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CntW'(Depth));
  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_ready_o);
  // A waiting head stays valid and unchanged unless a flush kills it
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o && !pop_ready_i |=> $stable(
      pop_uop_o
  ) && (pop_valid_o || kill_i[pop_uop_o.tag]));
`endif

endmodule
