// Read front of a pipelined unit's sequencer.
// The front takes one micro-op at a time and walks its steps in order, one step per cycle. For
// each step it asks the scoreboard, requests the operand EGs that are still missing, and hands
// the step to the operand buffer once every read is granted. The question leaves a register, so
// we form the question of the next cycle from the state the front is about to take. The front
// also reports read progress and stops an aborted instruction at the next step where a stop
// leaves whole EGs behind.
module bv_seq_front
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         uop_t    = bv_uop_t,
    parameter  type         query_t  = bv_sb_query_t,
    parameter  type         prog_t   = bv_sb_rd_prog_t,
    parameter  type         rd_req_t = bv_vrf_rd_req_t,
    parameter  type         step_t   = bv_step_t,
    localparam int unsigned TagW     = tag_w(Cfg)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Input queue
    input  logic                           uop_valid_i,
    output logic                           uop_ready_o,
    input  uop_t                           uop_i,
    input  bv_op_class_t                   class_i,
    // Flush and abort stop
    input  logic         [ Cfg.Window-1:0] kill_i,
    input  logic                           stop_valid_i,
    input  logic         [       TagW-1:0] stop_tag_i,
    input  logic                           dropped_valid_i,
    input  logic         [       TagW-1:0] dropped_tag_i,
    // Scoreboard
    output query_t                         sb_query_o,
    input  logic                           sb_ok_i,
    output prog_t                          sb_rd_prog_o,
    input  logic                           fin_valid_i,
    input  logic         [       TagW-1:0] fin_tag_i,
    // Register file reads
    output rd_req_t      [NumOperands-1:0] rd_req_o,
    input  logic         [NumOperands-1:0] rd_gnt_i,
    // Operand buffer
    input  logic                           buf_free_i,
    output logic                           push_o,
    output step_t                          push_step_o,
    output logic                           abandon_o,
    output logic                           idle_o
);

  localparam int unsigned DlenLog = $clog2(dlen(Cfg));
  localparam int unsigned StepW = SeqStepW;
  localparam int unsigned ElemW = SeqElemW;

  typedef logic [StepW-1:0] step_idx_t;
  typedef logic [ElemW-1:0] elem_t;
  typedef logic [SeqEgW-1:0] eg_t;

  typedef struct packed {
    eg_t vs1;
    eg_t vs2;
    eg_t vd;
  } step_egs_t;

  // Current instruction
  logic                           cur_valid_q;
  uop_t                           cur_uop_q;
  bv_op_class_t                   cur_class_q;
  step_idx_t                      step_q;
  step_idx_t                      first_step_q;
  step_idx_t                      last_step_q;
  logic                           empty_q;
  logic         [NumOperands-1:0] granted_q;

  // Per-instruction shape
  logic                           wide;
  logic                           narrow;
  logic                           mask_dst;
  logic         [            3:0] work_log;
  logic         [            3:0] elems_log;
  logic         [            1:0] shift_vs1;
  logic         [            1:0] shift_vs2;

  // Working width of a step: the destination EEW when widening, the source EEW when narrowing
  // Only some fields of the micro-op matter in these helpers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] work_log_of(uop_t uop);
    return 4'(uop.sew) + 4'd3 + 4'(uop.dst_wide | uop.vs2_wide);
  endfunction

  function automatic logic [1:0] vs2_shift_of(uop_t uop);
    logic [1:0] shift;
    shift = uop.ext;
    if (uop.vs2_wide) begin
      shift = 2'd0;
    end else if (uop.dst_wide) begin
      shift = 2'd1;
    end
    return shift;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic step_egs_t egs_of(uop_t uop, step_idx_t step, logic [3:0] elems_lg);
    step_egs_t egs;
    elem_t     elem;
    elem = elem_t'(step) << elems_lg;
    egs.vs1 = uop.rng_vs1.lo + (eg_t'(step) >> (uop.dst_wide | uop.vs2_wide));
    egs.vs2 = uop.rng_vs2.lo + (eg_t'(step) >> vs2_shift_of(uop));
    if (uop.dst_mask) begin
      egs.vd = uop.rng_vd.lo + eg_t'(elem >> DlenLog);
    end else if (uop.vs2_wide && !uop.dst_wide) begin
      egs.vd = uop.rng_vd.lo + (eg_t'(step) >> 1);
    end else begin
      egs.vd = uop.rng_vd.lo + eg_t'(step);
    end
    return egs;
  endfunction

  // Shape of a step: its EGs, the operands it reads and whether it writes. It depends on the
  // micro-op and the step alone, so the front forms it for every candidate next step from its
  // registers and picks one late in the cycle.
  typedef struct packed {
    step_egs_t              egs;
    logic [NumOperands-1:0] need;
    logic                   writes;
  } shape_t;

  function automatic shape_t step_shape(uop_t uop, step_idx_t step, step_idx_t first_step,
                                        step_idx_t last_step);
    shape_t       shape;
    logic   [3:0] step_elems_log;
    /* verilator lint_off UNUSEDSIGNAL */
    elem_t        step_elem0;  // offsets inside an EG only
    elem_t        step_elem_next;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         step_mask_first;
    step_elems_log = 4'(DlenLog) - work_log_of(uop);
    shape.egs = egs_of(uop, step, step_elems_log);
    step_elem0 = elem_t'(step) << step_elems_log;
    step_elem_next = (elem_t'(step) + 1'b1) << step_elems_log;
    step_mask_first = uop.dst_mask && ((step == first_step) || (step_elem0[DlenLog-1:0] == '0));
    shape.writes = 1'b1;
    if (uop.dst_mask) begin
      shape.writes = (step == last_step) || (step_elem_next[DlenLog-1:0] == '0);
    end else if (uop.vs2_wide && !uop.dst_wide) begin
      shape.writes = (step == last_step) || step[0];
    end
    shape.need[OpndVs1] = uop.use_vs1;
    shape.need[OpndVs2] = uop.use_vs2;
    shape.need[OpndVd]  = uop.use_vd && (!uop.dst_mask || step_mask_first);
    return shape;
  endfunction

  // Question of a step from its shape. After a refused question for several operands we ask for
  // one of them alone (without the write check), so an operand that does not wait on a producer
  // is read ahead and the chained one needs a single bank when its producer announces.
  function automatic query_t form_query(logic [TagW-1:0] tag, logic use_v0, shape_t shape,
                                        logic [NumOperands-1:0] granted, logic partial_flag,
                                        logic [1:0] rotate);
    query_t                   q;
    logic   [NumOperands-1:0] step_missing;
    logic   [NumOperands-1:0] step_single;
    logic                     step_partial;
    logic   [NumOperands-1:0] step_ask;
    step_missing = shape.need & ~granted;
    step_single  = '0;
    for (int k = NumOperands - 1; k >= 0; k--) begin
      logic [2:0] slot;
      slot = 3'(rotate) + 3'(k);
      if (slot >= 3'(NumOperands)) begin
        slot = slot - 3'(NumOperands);
      end
      if (step_missing[slot[1:0]]) begin
        step_single = '0;
        step_single[slot[1:0]] = 1'b1;
      end
    end
    step_partial = partial_flag && ((step_missing & (step_missing - 1'b1)) != '0);
    step_ask = step_partial ? step_single : step_missing;
    q = '0;
    q.tag = tag;
    q.rd_use = {use_v0 && !step_partial, step_ask};
    q.eg_vs1 = shape.egs.vs1;
    q.eg_vs2 = shape.egs.vs2;
    q.eg_vd_rd = shape.egs.vd;
    q.wr_use = shape.writes && !step_partial;
    q.eg_wr = shape.egs.vd;
    return q;
  endfunction

  assign wide      = cur_uop_q.dst_wide | cur_uop_q.vs2_wide;
  assign narrow    = cur_uop_q.vs2_wide && !cur_uop_q.dst_wide;
  assign mask_dst  = cur_uop_q.dst_mask;
  assign work_log  = work_log_of(cur_uop_q);
  assign elems_log = 4'(DlenLog) - work_log;
  assign shift_vs1 = {1'b0, wide};
  assign shift_vs2 = vs2_shift_of(cur_uop_q);

  // Step shape
  step_egs_t                   egs;
  step_egs_t                   egs_next;
  elem_t                       elem0;
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t                       elem_next;  // offset inside an EG only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        first;
  logic                        last;
  logic                        mask_first;
  logic                        writes;
  logic                        boundary;
  logic      [NumOperands-1:0] need;
  logic                        stop_hit;
  logic                        killed;
  logic                        term;

  assign egs        = egs_of(cur_uop_q, step_q, elems_log);
  assign egs_next   = egs_of(cur_uop_q, step_q + 1'b1, elems_log);
  assign elem0      = elem_t'(step_q) << elems_log;
  assign elem_next  = (elem_t'(step_q) + 1'b1) << elems_log;
  assign first      = (step_q == first_step_q);
  assign last       = (step_q == last_step_q);
  assign mask_first = mask_dst && (first || (elem0[DlenLog-1:0] == '0));

  always_comb begin
    writes = 1'b1;
    if (mask_dst) begin
      writes = last || (elem_next[DlenLog-1:0] == '0);
    end else if (narrow) begin
      writes = last || step_q[0];
    end
    boundary = 1'b1;
    if (mask_dst) begin
      boundary = mask_first;
    end else if (narrow) begin
      boundary = first || !step_q[0];
    end
  end

  assign need[OpndVs1] = cur_uop_q.use_vs1;
  assign need[OpndVs2] = cur_uop_q.use_vs2;
  assign need[OpndVd] = cur_uop_q.use_vd && (!mask_dst || mask_first);

  assign stop_hit = stop_valid_i && (stop_tag_i == cur_uop_q.tag) && boundary;
  // Once the back end has stopped the instruction and reported it, commit drops the abort and
  // the tag loses its write permission, so steps still here could never be answered. We drop
  // them as if killed.
  assign killed = kill_i[cur_uop_q.tag] || (dropped_valid_i && (dropped_tag_i == cur_uop_q.tag));
  assign term = empty_q || stop_hit;

  // Question and reads
  logic [NumOperands-1:0] missing;
  logic [NumOperands-1:0] single;
  logic [NumOperands-1:0] ask_rd;
  logic                   asking;
  logic                   partial;
  logic                   partial_q;
  logic [            1:0] rotate_q;
  logic                   all_granted;
  logic                   step_now;
  logic                   reads_done;
  logic                   step_done;

  assign missing = need & ~granted_q;
  assign asking  = cur_valid_q && !killed && !term && buf_free_i;

  always_comb begin
    single = '0;
    for (int k = NumOperands - 1; k >= 0; k--) begin
      logic [2:0] s;
      s = 3'(rotate_q) + 3'(k);
      if (s >= 3'(NumOperands)) begin
        s = s - 3'(NumOperands);
      end
      if (missing[s[1:0]]) begin
        single         = '0;
        single[s[1:0]] = 1'b1;
      end
    end
  end

  assign partial = partial_q && ((missing & (missing - 1'b1)) != '0);
  assign ask_rd  = partial ? single : missing;

  // The registered question holds what the front asks in this cycle. A step that is killed,
  // stopped or has no buffer room sends no read, whatever the answer.
  query_t query_q;

  assign sb_query_o = query_q;

  always_comb begin
    for (int s = 0; s < NumOperands; s++) begin
      rd_req_o[s]       = '0;
      rd_req_o[s].valid = asking && sb_ok_i && query_q.rd_use[s];
      rd_req_o[s].tag   = query_q.tag;
    end
    rd_req_o[OpndVs1].eg = query_q.eg_vs1;
    rd_req_o[OpndVs2].eg = query_q.eg_vs2;
    rd_req_o[OpndVd].eg  = query_q.eg_vd_rd;
  end

  // A step with reads outstanding completes only on a yes to its whole question with every
  // missing operand granted. We keep that case apart from the outcomes known from registers, so
  // the late grant and answer reach the state and the next question through final muxes only.
  assign all_granted = ((missing & ~rd_gnt_i) == '0);
  assign step_now    = cur_valid_q && !killed && buf_free_i && term;
  assign reads_done  = asking && !partial && sb_ok_i && all_granted;
  assign step_done   = step_now || reads_done;
  assign push_o      = step_done;
  // Only a step with reads granted has an entry at the tail. With the buffer full the tail is
  // the head, whose operands must stay.
  assign abandon_o   = cur_valid_q && (granted_q != '0) && (killed || stop_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
      rotate_q  <= '0;
    end else begin
      partial_q <= asking && !partial && !sb_ok_i;
      if (partial) begin
        rotate_q <= (rotate_q == 2'(NumOperands - 1)) ? '0 : rotate_q + 1'b1;
      end
    end
  end

  // Step record
  always_comb begin
    push_step_o                = '0;
    push_step_o.tag            = cur_uop_q.tag;
    push_step_o.ctl.tag        = cur_uop_q.tag;
    push_step_o.ctl.op         = cur_uop_q.op;
    push_step_o.ctl.sew        = cur_uop_q.sew;
    push_step_o.ctl.dst_wide   = cur_uop_q.dst_wide;
    push_step_o.ctl.vs2_wide   = cur_uop_q.vs2_wide;
    push_step_o.ctl.ext        = cur_uop_q.ext;
    push_step_o.ctl.use_scalar = cur_uop_q.use_scalar;
    push_step_o.ctl.scalar     = cur_uop_q.scalar;
    push_step_o.ctl.frm        = cur_uop_q.frm;
    push_step_o.ctl.vxrm       = cur_uop_q.vxrm;
    push_step_o.step           = step_q;
    push_step_o.dst_eg         = egs.vd;
    push_step_o.wr             = writes && !term;
    push_step_o.last           = last || term;
    push_step_o.term           = term;
    push_step_o.intr           = stop_hit && !empty_q;
    push_step_o.vstart         = (first || empty_q) ? cur_uop_q.vstart : elem0;
    push_step_o.need           = term ? '0 : need;
    push_step_o.shift_vs1      = shift_vs1;
    push_step_o.shift_vs2      = shift_vs2;
    push_step_o.narrow         = narrow;
    push_step_o.dst_mask       = mask_dst;
    push_step_o.mask_first     = mask_first;
    push_step_o.iter           = cur_class_q.iter && !term;
    push_step_o.boundary       = boundary;
    push_step_o.elem0          = elem0;
    push_step_o.vl             = cur_uop_q.vl;
    push_step_o.first_elem     = cur_uop_q.vstart;
    push_step_o.vm             = cur_uop_q.vm;
    push_step_o.v0_operand     = cur_class_q.v0_operand;
  end

  // Instruction load
  logic            finish_now;
  logic            finish;
  logic            load_now;
  logic            load;
  uop_t            new_uop;
  logic      [3:0] new_elems_log;
  step_idx_t       new_first;
  step_idx_t       new_last;
  logic            new_empty;

  assign finish_now    = cur_valid_q && (killed || step_now);
  assign finish        = finish_now || (reads_done && last);
  assign uop_ready_o   = !cur_valid_q || finish;
  assign load_now      = uop_valid_i && (!cur_valid_q || finish_now);
  assign load          = load_now || (reads_done && last && uop_valid_i);
  assign new_uop       = uop_i;
  assign new_elems_log = 4'(DlenLog) - work_log_of(new_uop);
  assign new_first     = step_idx_t'(new_uop.vstart >> new_elems_log);
  assign new_last      = step_idx_t'((new_uop.vl - 1'b1) >> new_elems_log);
  assign new_empty     = (new_uop.vstart >= new_uop.vl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      step_q       <= '0;
      first_step_q <= '0;
      last_step_q  <= '0;
      empty_q      <= 1'b0;
      granted_q    <= '0;
    end else begin
      // A step completed by its grants moves on to the next step, the next micro-op or idle
      if (reads_done) begin
        granted_q <= '0;
        if (!last) begin
          step_q <= step_q + 1'b1;
        end else if (uop_valid_i) begin
          cur_valid_q  <= 1'b1;
          step_q       <= new_first;
          first_step_q <= new_first;
          last_step_q  <= new_last;
          empty_q      <= new_empty;
        end else begin
          cur_valid_q <= 1'b0;
        end
      end else if (load_now) begin
        cur_valid_q  <= 1'b1;
        step_q       <= new_first;
        first_step_q <= new_first;
        last_step_q  <= new_last;
        empty_q      <= new_empty;
        granted_q    <= '0;
      end else if (finish_now) begin
        cur_valid_q <= 1'b0;
        granted_q   <= '0;
      end else if (asking && sb_ok_i) begin
        granted_q <= granted_q | (rd_gnt_i & ask_rd);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_uop_q   <= uop_i;
      cur_class_q <= class_i;
    end
  end

  // Question of the next cycle, from the state the front takes at this edge. Every candidate
  // comes from registers: the first step of the next micro-op, the current step once finished
  // (invalid), the next step, and the current step again. The answer only picks among them, and
  // the grants pick the outcome of a completed step and drop granted operands from the repeat.
  logic                     next_partial;
  logic   [NumOperands-1:0] clear_rd;
  shape_t                   shape_stay;
  shape_t                   shape_advance;
  shape_t                   shape_new;
  query_t                   query_new;
  query_t                   query_finished;
  query_t                   query_advance;
  query_t                   query_stay;
  query_t                   query_wait;
  query_t                   query_done;
  query_t                   next_query;

  assign shape_stay    = step_shape(cur_uop_q, step_q, first_step_q, last_step_q);
  assign shape_advance = step_shape(cur_uop_q, step_q + 1'b1, first_step_q, last_step_q);
  assign shape_new     = step_shape(uop_i, new_first, new_first, new_last);
  assign next_partial  = asking && !partial && !sb_ok_i;
  assign clear_rd      = ask_rd & {NumOperands{asking && sb_ok_i}};

  always_comb begin
    query_new = form_query(uop_i.tag, uop_i.use_v0, shape_new, '0, 1'b0, rotate_q);
    query_new.valid = !new_empty;
    query_finished = form_query(cur_uop_q.tag, cur_uop_q.use_v0, shape_stay, '0, 1'b0, rotate_q);
    query_finished.valid = 1'b0;
    query_advance = form_query(cur_uop_q.tag, cur_uop_q.use_v0, shape_advance, '0, 1'b0, rotate_q);
    query_advance.valid = !empty_q;
    query_stay =
        form_query(cur_uop_q.tag, cur_uop_q.use_v0, shape_stay, granted_q, next_partial, rotate_q);
    query_stay.valid = cur_valid_q && !empty_q;
  end

  // Step still waiting, or an outcome known without the grants. A step that loads or finishes
  // here is not asking, so the clear of granted operands needs no other condition.
  always_comb begin
    query_wait = query_stay;
    if (load_now) begin
      query_wait = query_new;
    end else if (finish_now) begin
      query_wait = query_finished;
    end
    query_wait.rd_use[NumOperands-1:0] = query_wait.rd_use[NumOperands-1:0] &
        ~(rd_gnt_i & clear_rd);
  end

  // Step completed by its grants
  always_comb begin
    query_done = query_advance;
    if (last) begin
      query_done = uop_valid_i ? query_new : query_finished;
    end
  end

  assign next_query = reads_done ? query_done : query_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q <= '0;
    end else begin
      query_q <= next_query;
    end
  end

  assign idle_o = !cur_valid_q;

  // Read progress, one operand per cycle in rotation; v0 is released after the last step. When
  // the front moves on to the next instruction, what the previous one has not reported yet is
  // kept aside and sent first, so a younger writer of its last source EGs need not wait for fin.
  logic [  NumOperands:0] prog_dirty_q;
  logic [  NumOperands:0] prog_set;
  logic [  NumOperands:0] prog_pick;
  logic [  NumOperands:0] rr_pick;
  logic [  NumOperands:0] old_pick;
  logic [       TagW-1:0] prog_tag_q;
  eg_t  [NumOperands-1:0] prog_eg_q;
  logic [  NumOperands:0] old_dirty_q;
  logic [       TagW-1:0] old_tag_q;
  eg_t  [NumOperands-1:0] old_eg_q;
  logic                   prog_write;
  logic                   switch_tag;
  logic [NumOperands-1:0] slot_used;
  eg_t  [NumOperands-1:0] prog_eg_new;

  assign slot_used = {cur_uop_q.use_vd, cur_uop_q.use_vs2, cur_uop_q.use_vs1};
  assign prog_eg_new[OpndVs1] = last ? egs.vs1 + 1'b1 : egs_next.vs1;
  assign prog_eg_new[OpndVs2] = last ? egs.vs2 + 1'b1 : egs_next.vs2;
  assign prog_eg_new[OpndVd] = last ? egs.vd + 1'b1 : egs_next.vd;
  assign prog_set = {cur_uop_q.use_v0 && last, slot_used};
  assign prog_write = reads_done && (prog_set != '0);
  assign switch_tag = (prog_tag_q != cur_uop_q.tag);

  bv_rr_arb #(
      .N(NumOperands + 1)
  ) u_prog_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (prog_dirty_q & {(NumOperands + 1) {old_dirty_q == '0}}),
      .advance_i(1'b1),
      .gnt_o    (rr_pick)
  );

  always_comb begin
    old_pick = '0;
    for (int k = NumOperands; k >= 0; k--) begin
      if (old_dirty_q[k]) begin
        old_pick    = '0;
        old_pick[k] = 1'b1;
      end
    end
  end

  assign prog_pick = (old_dirty_q != '0) ? '0 : rr_pick;

  // A completed step with reads records its progress last, so its grants select the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_dirty_q <= '0;
      prog_tag_q   <= '0;
      prog_eg_q    <= '0;
      old_dirty_q  <= '0;
      old_tag_q    <= '0;
      old_eg_q     <= '0;
    end else begin
      // Nothing is reported for a tag after its fin, which releases everything anyway
      old_dirty_q <= old_dirty_q & ~old_pick;
      if (kill_i[old_tag_q] || (fin_valid_i && (fin_tag_i == old_tag_q))) begin
        old_dirty_q <= '0;
      end
      prog_dirty_q <= prog_dirty_q & ~prog_pick;
      if (kill_i[prog_tag_q] || (fin_valid_i && (fin_tag_i == prog_tag_q))) begin
        prog_dirty_q <= '0;
      end

      if (prog_write) begin
        prog_tag_q <= cur_uop_q.tag;
        for (int s = 0; s < NumOperands; s++) begin
          if (prog_set[s]) begin
            prog_eg_q[s] <= prog_eg_new[s];
          end
        end
        if (switch_tag) begin
          old_dirty_q  <= prog_dirty_q & ~prog_pick;
          old_tag_q    <= prog_tag_q;
          old_eg_q     <= prog_eg_q;
          prog_dirty_q <= prog_set;
        end else begin
          prog_dirty_q <= (prog_dirty_q & ~prog_pick) | prog_set;
        end
      end
    end
  end

  always_comb begin
    sb_rd_prog_o = '0;
    if (old_dirty_q != '0) begin
      sb_rd_prog_o.valid = 1'b1;
      sb_rd_prog_o.tag   = old_tag_q;
      sb_rd_prog_o.opnd  = 2'd3;
      for (int s = 0; s < NumOperands; s++) begin
        if (old_pick[s]) begin
          sb_rd_prog_o.opnd    = 2'(s);
          sb_rd_prog_o.next_eg = old_eg_q[s];
        end
      end
      sb_rd_prog_o.release_v0 = old_pick[NumOperands];
    end else begin
      sb_rd_prog_o.valid = (prog_pick != '0);
      sb_rd_prog_o.tag   = prog_tag_q;
      sb_rd_prog_o.opnd  = 2'd3;
      for (int s = 0; s < NumOperands; s++) begin
        if (prog_pick[s]) begin
          sb_rd_prog_o.opnd    = 2'(s);
          sb_rd_prog_o.next_eg = prog_eg_q[s];
        end
      end
      sb_rd_prog_o.release_v0 = prog_pick[NumOperands];
    end
  end

`ifndef SYNTHESIS
  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && !empty_q |-> step_q <= last_step_q);
  a_grant_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_gnt_i & ~{rd_req_o[2].valid, rd_req_o[1].valid, rd_req_o[0].valid}) == '0);
  a_query_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_query_o.valid |-> !$isunknown(
      sb_query_o
  ));
  // The registered question is the one of the current step
  a_query_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asking |-> query_q.valid &&
      (query_q.tag == cur_uop_q.tag) && (query_q.rd_use[NumOperands-1:0] == ask_rd) &&
      (query_q.eg_vs1 == egs.vs1) && (query_q.eg_vs2 == egs.vs2) && (query_q.eg_wr == egs.vd) &&
      (query_q.wr_use == (writes && !partial)) &&
      (query_q.rd_use[NumOperands] == (cur_uop_q.use_v0 && !partial)));
  a_uop_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load && !new_empty |-> (new_uop.vl - 1'b1) >> new_elems_log < (1 << StepW));
`endif

endmodule
