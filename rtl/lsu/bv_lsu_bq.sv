// Store completion queue. It holds one entry per store in program order and counts its write
// bursts and their B responses, so stores complete and are counted in order. Younger loads
// check their address range against every store still in the queue.
module bv_lsu_bq #(
    parameter int unsigned Depth = 16,
    parameter int unsigned CntW  = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Store start, sealed at once when it has no bursts. A start that waits for the store data
    // read's late grant comes on its own, so the grant is the last term of the write enables.
    input  logic        push_i,
    input  logic        push_granted_i,  // a push if gnt_i
    input  logic        gnt_i,
    input  logic [63:0] push_lo_i,
    input  logic [63:0] push_hi_i,
    input  logic        push_sealed_i,
    input  logic        push_count_i,
    input  logic        push_burst_i,    // the pushed store sends its first burst
    output logic        full_o,

    // Bursts and end of the youngest store before a push in the same cycle
    input logic burst_i,
    input logic seal_i,
    input logic seal_count_i,

    input logic b_done_i,

    // Range of a load to check
    input  logic [63:0] chk_lo_i,
    input  logic [63:0] chk_hi_i,
    output logic        chk_hit_o,

    output logic [CntW-1:0] done_cnt_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BurstCntW = 5;

  typedef struct packed {
    logic [63:0]          lo;
    logic [63:0]          hi;
    logic [BurstCntW-1:0] issued;
    logic [BurstCntW-1:0] completed;
    logic                 sealed;
    logic                 count_it;
  } entry_t;

  entry_t [Depth-1:0] q_q;
  logic   [   PtrW:0] head_q;
  logic   [   PtrW:0] tail_q;
  logic   [ CntW-1:0] cnt_q;
  logic   [   PtrW:0] used;
  logic   [ PtrW-1:0] hidx;
  logic   [ PtrW-1:0] last;
  logic   [ PtrW-1:0] b_idx;
  logic               b_found;
  logic               pop;
  logic               push;
  logic   [Depth-1:0] push_at;

  assign used   = tail_q - head_q;
  assign full_o = (used == (PtrW + 1)'(Depth));
  assign hidx   = head_q[PtrW-1:0];
  assign last   = tail_q[PtrW-1:0] - 1'b1;

  assign push   = push_i || (gnt_i && push_granted_i);

  always_comb begin
    for (int p = 0; p < Depth; p++) begin
      push_at[p] = ((tail_q[PtrW-1:0] == PtrW'(p)) && push_i)
                   || (gnt_i && (tail_q[PtrW-1:0] == PtrW'(p)) && push_granted_i);
    end
  end

  // A B response belongs to the oldest store with a burst still open
  always_comb begin
    b_found = 1'b0;
    b_idx   = hidx;
    for (int p = 0; p < Depth; p++) begin
      logic [PtrW-1:0] i;
      i = hidx + PtrW'(p);
      if (!b_found && ((PtrW + 1)'(p) < used) && (q_q[i].issued != q_q[i].completed)) begin
        b_found = 1'b1;
        b_idx   = i;
      end
    end
  end

  always_comb begin
    logic [BurstCntW-1:0] completed;
    completed = q_q[hidx].completed + BurstCntW'(b_done_i && (b_idx == hidx));
    pop       = (used != '0) && q_q[hidx].sealed && (completed == q_q[hidx].issued);
  end

  // Overlap with any store still in the queue
  always_comb begin
    chk_hit_o = 1'b0;
    for (int p = 0; p < Depth; p++) begin
      logic [PtrW-1:0] age;
      age = PtrW'(p) - hidx;
      if (((PtrW + 1)'(age) < used) && (q_q[p].lo < chk_hi_i) && (chk_lo_i < q_q[p].hi)) begin
        chk_hit_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q    <= '0;
      head_q <= '0;
      tail_q <= '0;
      cnt_q  <= '0;
    end else begin
      for (int p = 0; p < Depth; p++) begin
        if (push_at[p]) begin
          q_q[p] <= '{
              lo: push_lo_i,
              hi: push_hi_i,
              issued: BurstCntW'(push_burst_i),
              completed: '0,
              sealed: push_sealed_i,
              count_it: push_count_i
          };
        end
      end
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (burst_i) begin
        q_q[last].issued <= q_q[last].issued + 1'b1;
      end
      if (seal_i) begin
        q_q[last].sealed   <= 1'b1;
        q_q[last].count_it <= seal_count_i;
      end
      if (b_done_i) begin
        q_q[b_idx].completed <= q_q[b_idx].completed + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
        if (q_q[hidx].count_it) begin
          cnt_q <= cnt_q + 1'b1;
        end
      end
    end
  end

  assign done_cnt_o = cnt_q;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full_o);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_done_i |-> b_found);
  a_burst_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_i || seal_i |-> (used != '0) && !q_q[last].sealed);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
