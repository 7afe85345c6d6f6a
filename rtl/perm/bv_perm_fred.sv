// FP reduction datapath of the permute unit. The unordered forms add every source EG into an
// EG-wide accumulator through one reduction adder slice per 64-bit word, fold the accumulator with
// the log-step butterfly and add vs1[0] last. The ordered sums walk the active elements of each EG
// into one accumulator element. Every add depends on the one before, so we issue one add per
// FredLatency cycles and ask for the next source EG only once the held one has gone into the adder.
module bv_perm_fred
  import bv_pkg::*;
  import bv_perm_pkg::*;
  import bv_fred_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Source EG requests
    output logic step_ok_o,
    input  logic step_go_i,

    // Returning source EG
    input logic                                  step_valid_i,
    input logic                                  step_first_i,
    input logic                                  step_last_i,
    input logic        [              StepW-1:0] step_i,
    input bv_perm_op_e                           op_i,
    input logic        [                    1:0] sew_i,
    input logic                                  vm_i,
    input logic        [             UopVlW-1:0] vl_i,
    input logic        [                    2:0] frm_i,
    input logic        [                   63:0] vs1_i,
    input logic        [  bv_pkg::dlen(Cfg)-1:0] vs2_i,
    input logic        [bv_pkg::dlen(Cfg)/8-1:0] v0_elems_i,    // v0 bits of this EG

    // Element 0 of vd
    output logic                           next_o,   // done_o follows in the next cycle
    output logic                           done_o,
    output logic [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] be_o,
    output logic [                    4:0] fflags_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned Words = Dlen / 64;
  localparam int unsigned Singles = Dlen / 32;
  localparam int unsigned WordsLog2 = $clog2(Words);
  localparam int unsigned SinglesLog2 = $clog2(Singles);
  localparam int unsigned IndexW = SinglesLog2;
  localparam int unsigned Latency = FredLatency;
  localparam int unsigned FlagW = 5;
  localparam int unsigned RoundDown = 2;
  localparam logic [FlagW-1:0] FlagInvalid = 5'b10000;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseAccumulate,
    PhaseFold,
    PhaseFinal,
    PhaseResult,
    PhaseDrain
  } phase_e;

  // Identity of the operation, one 64-bit word: -0.0, +0.0 when rounding down, or the canonical
  // NaN, which minimumNumber and maximumNumber pass over
  function automatic logic [63:0] identity(bv_fred_op_e op, logic dbl, logic [2:0] frm);
    logic [63:0] one;
    if (op != FredAdd) begin
      one = dbl ? 64'h7ff8_0000_0000_0000 : {2{32'h7fc0_0000}};
    end else if (frm == 3'(RoundDown)) begin
      one = '0;
    end else begin
      one = dbl ? 64'h8000_0000_0000_0000 : {2{32'h8000_0000}};
    end
    return one;
  endfunction

  function automatic bv_fred_op_e fred_op(bv_perm_op_e op);
    case (op)
      PrmFredmin: return FredMin;
      PrmFredmax: return FredMax;
      default: return FredAdd;
    endcase
  endfunction

  // Configuration of the running reduction
  phase_e                    phase_q;
  bv_fred_op_e               cfg_op_q;
  logic                      cfg_dbl_q;
  logic                      cfg_widen_q;
  logic                      cfg_ordered_q;
  logic        [        2:0] cfg_frm_q;
  logic        [       63:0] cfg_ident_q;
  logic        [       63:0] scalar_q;
  logic                      any_active_q;
  logic        [  FlagW-1:0] flags_q;

  // Held source EG, with inactive elements replaced and widened to binary64 where needed
  logic                      pending_q;
  logic                      src_valid_q;
  logic                      src_first_q;
  logic                      src_last_q;
  logic        [   Dlen-1:0] src_lo_q;
  logic        [   Dlen-1:0] src_hi_q;
  logic        [Singles-1:0] src_active_q;
  logic        [Singles-1:0] walked_q;
  logic                      half_q;  // the high half of a widened EG is next
  logic        [ IndexW-1:0] fold_half_q;

  // Adder slices
  logic        [Latency-1:0] live_q;
  logic                      can_issue;
  logic                      add_valid;
  logic        [  Words-1:0] add_words;
  logic        [   Dlen-1:0] add_a;
  logic        [   Dlen-1:0] add_b;
  logic        [  Words-1:0] slice_valid;
  logic        [   Dlen-1:0] slice_res;
  logic        [  FlagW-1:0] slice_flags                                      [Words];
  logic        [   Dlen-1:0] acc_q;
  logic        [   Dlen-1:0] acc_cur;
  logic                      result;

  // Arrival of a source EG
  bv_fred_op_e               arrive_op;
  logic                      arrive_dbl;
  logic                      arrive_widen;
  logic        [       63:0] arrive_ident;
  logic        [Singles-1:0] arrive_active;
  logic        [   Dlen-1:0] arrive_lo;
  logic        [   Dlen-1:0] arrive_hi;
  logic        [ 2*Dlen-1:0] widened;
  logic        [Singles-1:0] widen_invalid;

  assign arrive_op    = fred_op(op_i);
  assign arrive_widen = (op_i == PrmFwredusum) || (op_i == PrmFwredosum);
  assign arrive_dbl   = arrive_widen || (sew_i == 2'd3);
  assign arrive_ident = identity(arrive_op, arrive_dbl, frm_i);

  always_comb begin
    logic [LogW-1:0] elem_log;
    elem_log = (sew_i == 2'd3) ? LogW'(WordsLog2) : LogW'(SinglesLog2);
    arrive_active = Singles'(elems_below(ElemW'(vl_i), step_i, elem_log)) &
        Singles'(v0_elems_i | {(Dlen / 8) {vm_i}});
    if (sew_i == 2'd3) begin
      arrive_active[Singles-1:Words] = '0;
    end
  end

  for (genvar k = 0; k < Singles; k++) begin : g_widen
    bv_fred_widen u_widen (
        .single_i (vs2_i[32*k+:32]),
        .double_o (widened[64*k+:64]),
        .invalid_o(widen_invalid[k])
    );
  end

  always_comb begin
    arrive_lo = '0;
    arrive_hi = '0;
    if (arrive_widen) begin
      for (int k = 0; k < Words; k++) begin
        arrive_lo[64*k+:64] = arrive_active[k] ? widened[64*k+:64] : arrive_ident;
        arrive_hi[64*k+:64] = arrive_active[Words+k] ? widened[Dlen+64*k+:64] : arrive_ident;
      end
    end else if (arrive_dbl) begin
      for (int k = 0; k < Words; k++) begin
        arrive_lo[64*k+:64] = arrive_active[k] ? vs2_i[64*k+:64] : arrive_ident;
      end
    end else begin
      for (int k = 0; k < Singles; k++) begin
        arrive_lo[32*k+:32] = arrive_active[k] ? vs2_i[32*k+:32] : arrive_ident[31:0];
      end
    end
  end

  // Next active element of an ordered walk
  logic [Singles-1:0] walk_left;
  logic [ IndexW-1:0] walk_next;
  logic               walk_any;
  logic               walk_final;

  assign walk_left = src_active_q & ~walked_q;

  always_comb begin
    walk_next = '0;
    walk_any  = 1'b0;
    for (int k = Singles - 1; k >= 0; k--) begin
      if (walk_left[k]) begin
        walk_next = IndexW'(k);
        walk_any  = 1'b1;
      end
    end
    walk_final = (walk_left & ~(Singles'(1) << walk_next)) == '0;
  end

  // Element k of the held EG as an adder operand, the upper binary32 lane set to the identity
  function automatic logic [63:0] walk_element(logic [IndexW-1:0] k, logic dbl, logic widen,
                                               logic [Dlen-1:0] lo, logic [Dlen-1:0] hi,
                                               logic [31:0] upper);
    logic [2*Dlen-1:0] both;
    both = {hi, lo};
    if (widen) begin
      return both[64*k+:64];
    end
    if (dbl) begin
      return lo[64*k+:64];
    end
    return {upper, lo[32*k+:32]};
  endfunction

  // Element 0 of a value, the upper binary32 lane set to the identity
  function automatic logic [63:0] element0(logic [63:0] value, logic dbl, logic [31:0] upper);
    return dbl ? value : {upper, value[31:0]};
  endfunction

  // Elements at or above half, replaced by the identity, for one fold level
  function automatic logic [Dlen-1:0] fold_keep(logic [Dlen-1:0] value, logic [IndexW-1:0] half,
                                                logic dbl, logic [63:0] ident);
    logic [Dlen-1:0] kept;
    for (int unsigned j = 0; j < Singles; j++) begin
      kept[32*j+:32] = ((dbl ? (j >> 1) : j) < 32'(half)) ? value[32*j+:32] : ident[32*(j%2)+:32];
    end
    return kept;
  endfunction

  // One dependent add in flight at most; its result is bypassed into the next one
  assign can_issue = (live_q[Latency-2:0] == '0);
  assign result    = live_q[Latency-1];

  always_comb begin
    for (int k = 0; k < Words; k++) begin
      acc_cur[64*k+:64] = (result && slice_valid[k]) ? slice_res[64*k+:64] : acc_q[64*k+:64];
    end
  end

  // Next add and the step that retires the held EG
  logic consume;
  logic copy_first;
  logic fold_shift;
  logic [Dlen-1:0] fold_src;

  assign fold_src = cfg_dbl_q ? (acc_cur >> {fold_half_q, 6'b0}) : (acc_cur >> {fold_half_q, 5'b0});

  always_comb begin
    add_valid  = 1'b0;
    add_words  = '0;
    add_a      = acc_cur;
    add_b      = half_q ? src_hi_q : src_lo_q;
    consume    = 1'b0;
    copy_first = 1'b0;
    fold_shift = 1'b0;
    done_o     = 1'b0;
    case (phase_q)
      PhaseAccumulate: begin
        if (src_valid_q && cfg_ordered_q) begin
          add_a = Dlen'(element0(acc_cur[63:0], cfg_dbl_q, cfg_ident_q[63:32]));
          add_b = Dlen'(walk_element(walk_next, cfg_dbl_q, cfg_widen_q, src_lo_q, src_hi_q,
                                     cfg_ident_q[63:32]));
          if (!walk_any) begin
            consume = 1'b1;
          end else if (can_issue) begin
            add_valid    = 1'b1;
            add_words[0] = 1'b1;
            consume      = walk_final;
          end
        end else if (src_valid_q && src_first_q && !half_q) begin
          copy_first = 1'b1;
          consume    = !cfg_widen_q;
        end else if (src_valid_q && can_issue) begin
          add_valid = 1'b1;
          add_words = '1;
          consume   = !cfg_widen_q || half_q;
        end
      end
      PhaseFold: begin
        add_a = fold_keep(acc_cur, fold_half_q, cfg_dbl_q, cfg_ident_q);
        add_b = fold_keep(fold_src, fold_half_q, cfg_dbl_q, cfg_ident_q);
        if (can_issue) begin
          add_valid  = 1'b1;
          fold_shift = 1'b1;
          for (int unsigned k = 0; k < Words; k++) begin
            add_words[k] = ((k << (cfg_dbl_q ? 0 : 1)) < 32'(fold_half_q));
          end
        end
      end
      PhaseFinal: begin
        add_a = Dlen'(element0(scalar_q, cfg_dbl_q, cfg_ident_q[63:32]));
        add_b = Dlen'(element0(acc_cur[63:0], cfg_dbl_q, cfg_ident_q[63:32]));
        if (can_issue) begin
          add_valid    = 1'b1;
          add_words[0] = 1'b1;
        end
      end
      PhaseResult: done_o = result;
      PhaseDrain: done_o = can_issue;
      default: ;
    endcase
  end

  for (genvar k = 0; k < Words; k++) begin : g_slice
    bv_fred_add u_add (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (add_valid && add_words[k]),
        .op_i    (cfg_op_q),
        .dbl_i   (cfg_dbl_q),
        .frm_i   (cfg_frm_q),
        .a_i     (add_a[64*k+:64]),
        .b_i     (add_b[64*k+:64]),
        .valid_o (slice_valid[k]),
        .res_o   (slice_res[64*k+:64]),
        .fflags_o(slice_flags[k])
    );
  end

  // Flags of every add that returns, and invalid from widening a signaling NaN
  logic [FlagW-1:0] flags_next;

  always_comb begin
    flags_next = (step_valid_i && step_first_i) ? '0 : flags_q;
    for (int k = 0; k < Words; k++) begin
      if (result && slice_valid[k]) begin
        flags_next = flags_next | slice_flags[k];
      end
    end
    if (step_valid_i && arrive_widen && ((widen_invalid & arrive_active) != '0)) begin
      flags_next = flags_next | FlagInvalid;
    end
  end

  // Sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PhaseIdle;
      live_q        <= '0;
      pending_q     <= 1'b0;
      src_valid_q   <= 1'b0;
      src_first_q   <= 1'b0;
      src_last_q    <= 1'b0;
      src_active_q  <= '0;
      walked_q      <= '0;
      half_q        <= 1'b0;
      fold_half_q   <= '0;
      cfg_op_q      <= FredAdd;
      cfg_dbl_q     <= 1'b0;
      cfg_widen_q   <= 1'b0;
      cfg_ordered_q <= 1'b0;
      cfg_frm_q     <= '0;
      cfg_ident_q   <= '0;
      any_active_q  <= 1'b0;
      flags_q       <= '0;
    end else if (flush_i) begin
      // A reduction with vl 0 never sends a step, so the flags of the last one must not stay
      phase_q      <= PhaseIdle;
      live_q       <= '0;
      pending_q    <= 1'b0;
      src_valid_q  <= 1'b0;
      any_active_q <= 1'b0;
      flags_q      <= '0;
    end else begin
      live_q <= {live_q[Latency-2:0], add_valid};

      if (step_go_i) begin
        pending_q <= 1'b1;
      end else if (consume) begin
        pending_q <= 1'b0;
      end

      flags_q <= flags_next;

      // Held EG
      if (step_valid_i) begin
        src_valid_q  <= 1'b1;
        src_first_q  <= step_first_i;
        src_last_q   <= step_last_i;
        src_active_q <= arrive_active;
        walked_q     <= '0;
        any_active_q <= (step_first_i ? 1'b0 : any_active_q) || (arrive_active != '0);
        if (step_first_i) begin
          phase_q       <= PhaseAccumulate;
          half_q        <= 1'b0;
          cfg_op_q      <= arrive_op;
          cfg_dbl_q     <= arrive_dbl;
          cfg_widen_q   <= arrive_widen;
          cfg_ordered_q <= (op_i == PrmFredosum) || (op_i == PrmFwredosum);
          cfg_frm_q     <= frm_i;
          cfg_ident_q   <= arrive_ident;
        end
      end else if (add_valid && cfg_ordered_q && (phase_q == PhaseAccumulate)) begin
        walked_q[walk_next] <= 1'b1;
      end

      if (consume) begin
        src_valid_q <= 1'b0;
        half_q      <= 1'b0;
        if (src_last_q) begin
          phase_q     <= cfg_ordered_q ? PhaseDrain : PhaseFold;
          fold_half_q <= IndexW'(cfg_dbl_q ? Words / 2 : Singles / 2);
        end
      end else if ((copy_first || add_valid) && (phase_q == PhaseAccumulate)) begin
        half_q <= 1'b1;
      end

      if (fold_shift) begin
        fold_half_q <= fold_half_q >> 1;
        if (fold_half_q == IndexW'(1)) begin
          phase_q <= PhaseFinal;
        end
      end
      if (add_valid && (phase_q == PhaseFinal)) begin
        phase_q <= PhaseResult;
      end
      if (done_o) begin
        phase_q <= PhaseIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      src_lo_q <= arrive_lo;
      src_hi_q <= arrive_hi;
      if (step_first_i) begin
        scalar_q <= arrive_dbl ? vs1_i : {32'h0, vs1_i[31:0]};
      end
    end
    for (int k = 0; k < Words; k++) begin
      if (result && slice_valid[k]) begin
        acc_q[64*k+:64] <= slice_res[64*k+:64];
      end
    end
    if (copy_first) begin
      acc_q <= src_lo_q;
    end
    if (step_valid_i && step_first_i && (op_i inside {PrmFredosum, PrmFwredosum})) begin
      acc_q[63:0] <= arrive_dbl ? vs1_i : {32'h0, vs1_i[31:0]};
    end
  end

  // The last add is one cycle from the end of the adder
  assign next_o = ((phase_q == PhaseResult) && live_q[Latency-2])
      || ((phase_q == PhaseDrain) && (live_q[Latency-2:0] == (Latency - 1)'(1 << (Latency - 2))));

  // Without an active element vd[0] takes vs1[0] unchanged and no flag is raised
  always_comb begin
    data_o   = '0;
    be_o     = '0;
    fflags_o = any_active_q ? flags_q : '0;
    if (cfg_dbl_q) begin
      data_o[63:0] = any_active_q ? acc_cur[63:0] : scalar_q;
      be_o[7:0]    = '1;
    end else begin
      data_o[31:0] = any_active_q ? acc_cur[31:0] : scalar_q[31:0];
      be_o[3:0]    = '1;
    end
  end

  assign step_ok_o = !pending_q || consume;

`ifndef SYNTHESIS
  a_held_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> !src_valid_q);
  a_one_add_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_valid |-> can_issue);
  a_request_one_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_go_i |-> step_ok_o);
  a_next_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_o && !flush_i |=> done_o);
  a_first_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && !step_first_i |-> (phase_q == PhaseAccumulate));
`endif

endmodule
