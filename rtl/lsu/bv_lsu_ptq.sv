// Pre-translation queue. Memory uops enter in order and complete from the head. Five pointers
// walk the entries in program order (translation, ready, load issue, store issue, writeback) and
// are pulled back into the survivors when commit kills the youngest entries. The ready pointer
// applies the ordering rules here, and the engines report their progress to the entries. A
// unit-stride store leaves its entry once the store path has taken it, and the store path
// reports its end through the completion register here.
module bv_lsu_ptq #(
    parameter bv_pkg::bv_cfg_t Cfg    = bv_pkg::BvDefaultCfg,
    parameter type             uop_t  = bv_pkg::bv_uop_t,
    parameter type             done_t = bv_pkg::bv_done_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reset_done_i,

    // Intake
    input  logic uop_valid_i,
    output logic uop_ready_o,
    input  uop_t uop_i,

    // Commit control
    input logic [        Cfg.Window-1:0] kill_i,
    input logic [        Cfg.Window-1:0] wr_perm_i,
    input logic                          abort_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] abort_tag_i,

    // Entries
    output bv_lsu_pkg::bv_lsu_entry_t [Cfg.PtqDepth-1:0] entries_o,
    output logic                      [Cfg.PtqDepth-1:0] valid_o,

    // Translation pointer
    output logic [$clog2(Cfg.PtqDepth)-1:0] xl_idx_o,
    output logic                            xl_live_o,
    input  logic                            xl_adv_i,
    input  logic                            rewind_i,
    input  logic [$clog2(Cfg.PtqDepth)-1:0] rewind_idx_i,

    // Ready pointer and the safe report
    output logic [$clog2(Cfg.PtqDepth)-1:0] sf_idx_o,
    output logic sf_ready_o,
    output bv_lsu_pkg::bv_lsu_limit_t sf_lim_o,
    input logic [Cfg.CntW-1:0] st_drained_cnt_i,
    input logic bq_hit_i,  // a load meets a store still completing
    output logic safe_valid_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] safe_tag_o,

    // Issue pointers. The store pointer steps past a unit-stride store as the store path takes
    // it (st_adv_i), or past any other store it is done with (st_step_i).
    output logic [$clog2(Cfg.PtqDepth)-1:0] ld_idx_o,
    output logic                            ld_live_o,
    output logic                            ld_at_xl_o,
    input  logic                            ld_adv_i,
    input  logic                            ld_none_i,
    input  logic                            ld_skip_abort_i,
    output logic [$clog2(Cfg.PtqDepth)-1:0] st_idx_o,
    output logic                            st_live_o,
    output logic                            st_at_xl_o,
    input  logic                            st_adv_i,
    input  logic                            st_step_i,
    input  logic                            st_none_i,
    input  logic                            st_skip_abort_i,

    // Writeback pointer, and the slot after it for a finished engine, which the engine's end
    // picks late in the cycle
    output logic [$clog2(Cfg.PtqDepth)-1:0] wb_idx_o,
    output logic                            wb_live_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] wb_next_idx_o,
    output logic                            wb_next_live_o,
    input  logic                            wb_skip_i,

    // Mask check
    input logic                         prep_we_i,
    input logic                         prep_act_a_i,
    input logic                         prep_act_b_i,
    input logic [bv_lsu_pkg::ElemW-1:0] prep_first_a_i,
    input logic [bv_lsu_pkg::ElemW-1:0] prep_first_b_i,

    // Translation
    input logic                            xreq_sent_i,
    input logic                            xreq_page_i,
    input logic                            xrsp_valid_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] xrsp_idx_i,
    input logic                            xrsp_page_i,
    input logic [    bv_lsu_pkg::PpnW-1:0] xrsp_ppn_i,
    input logic                            xrsp_page_fault_i,
    input logic                            xrsp_access_fault_i,

    // Read bursts
    input logic                            ar_req_i,
    input logic                            ar_done_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] ar_idx_i,
    input logic [   bv_lsu_pkg::BeatW-1:0] ar_last_i,
    input logic                            ar_stopped_i,

    // Landed loads
    input  logic                          land_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] land_tag_i,
    output logic                          land_valid_o,
    output logic [bv_pkg::tag_w(Cfg)-1:0] land_tag_o,

    // Load writeback
    input logic                            wb_fin_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] wb_eng_idx_i,
    input logic                            wb_wrote_i,
    input logic [   bv_lsu_pkg::ByteW-1:0] wb_written_end_i,
    input logic                            wb_err_i,          // ended below a precise read error
    input logic [   bv_lsu_pkg::ElemW-1:0] wb_err_elem_i,
    input logic [                    63:0] wb_err_tval_i,

    // End reports of unit-stride stores, the stores in the store path not yet reported, and
    // how many of those are still in the queue
    input  done_t                          st_rep_i,
    input  logic  [$clog2(Cfg.PtqDepth):0] st_open_i,
    output logic  [$clog2(Cfg.PtqDepth):0] st_handed_o,

    // Element path, with its end also given for both values of its data read's grant
    input logic                                               el_issued_i,
    input logic                                               el_fin_i,
    input logic                                               el_fin_granted_i,
    input logic                                               el_fin_ungranted_i,
    input logic                                               el_gnt_i,
    input logic                    [$clog2(Cfg.PtqDepth)-1:0] el_idx_i,
    input logic                    [$clog2(Cfg.PtqDepth)-1:0] el_fin_idx_i,
    input bv_lsu_pkg::bv_lsu_end_e                            el_result_i,
    input logic                    [   bv_lsu_pkg::ElemW-1:0] el_vstart_i,
    input logic                    [                     5:0] el_cause_i,
    input logic                    [                    63:0] el_tval_i,

    // Completion from the head
    output done_t                             done_o,
    output bv_pkg::bv_sb_fin_t                sb_fin_o,
    output logic               [Cfg.CntW-1:0] vld_done_cnt_o,
    output logic                              idle_o
);

  import bv_pkg::*;
  import bv_lsu_pkg::*;

  localparam int unsigned Depth = Cfg.PtqDepth;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned VlenBytesLog = $clog2(Cfg.Vlen / 8);
  localparam int unsigned EgsLog = $clog2(egs_per_reg(Cfg));
  localparam int unsigned TagW = tag_w(Cfg);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [IdxW-1:0] idx_t;

  // Entries are read field by field, so many of their bits have no reader here
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t [Depth-1:0] ptq_q;
  bv_lsu_entry_t sf_e;
  bv_lsu_entry_t ld_e;
  bv_lsu_entry_t st_e;
  bv_lsu_entry_t wb_eng_e;
  bv_lsu_entry_t head_e;
  bv_lsu_limit_t st_lim;
  bv_lsu_limit_t wb_eng_lim;
  bv_lsu_limit_t head_lim;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots and pointers
  logic [Depth-1:0] vld_q;
  ptr_t head_q;
  ptr_t tail_q;
  ptr_t xl_q;
  ptr_t sf_q;
  ptr_t ld_q;
  ptr_t st_q;
  ptr_t wb_q;
  ptr_t count;
  logic [Depth-1:0] killed;
  ptr_t survivors;
  logic intake;
  bv_lsu_entry_t in_entry;
  ptr_t wb_next;
  idx_t xl_idx;
  idx_t sf_idx;
  idx_t ld_idx;
  idx_t st_idx_q;
  idx_t wb_idx;
  idx_t wb_next_idx;
  idx_t head_idx;

  // Engine slots
  idx_t ar_idx;
  idx_t wb_eng_idx;
  idx_t el_idx;
  idx_t el_fin_idx;
  logic [Depth-1:0] el_fin_at;

  // Ready pointer
  bv_lsu_limit_t sf_lim;
  logic sf_live;
  logic sf_trans_done;
  logic sf_st_ok;
  logic sf_order_ok;
  logic [Cfg.CntW-1:0] st_gap;
  logic sf_adv;
  logic sf_ready;
  logic safe_q;
  logic [TagW-1:0] safe_tag_q;

  // Completion
  logic [Depth-1:0] handed;
  ptr_t handed_cnt;
  logic pop;
  logic pop_report;
  done_t done_q;
  bv_sb_fin_t fin_q;
  logic [Cfg.CntW-1:0] vld_cnt_q;

  // Landed loads
  logic [Depth-1:0] land_hit;
  logic [Depth-1:0] land_ready;
  logic land_pick_valid;
  idx_t land_pick;
  logic land_q;
  logic [TagW-1:0] land_tag_q;

  function automatic ptr_t rel(ptr_t p, ptr_t head);
    return p - head;
  endfunction

  // Position of queue slot i from the head, computed in slot width so it wraps
  function automatic ptr_t slot_rel(idx_t i, idx_t head);
    idx_t d;
    d = i - head;
    return ptr_t'(d);
  endfunction

  function automatic logic overlap(logic [63:0] alo, logic [63:0] ahi, logic [63:0] blo,
                                   logic [63:0] bhi);
    return (alo < bhi) && (blo < ahi);
  endfunction

  // EGs per field of a segment access, log2: EMUL = LMUL * EEW / SEW, at least one register
  function automatic logic [2:0] field_log(logic [2:0] lmul, logic [1:0] sew, logic [1:0] eew);
    int emul;
    emul = (lmul[2] ? int'(lmul) - 8 : int'(lmul)) + int'(eew) - int'(sew);
    if (emul < 0) begin
      emul = 0;
    end
    return 3'(emul + int'(EgsLog));
  endfunction

  // Entry fields from a uop
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bv_lsu_entry_t make_entry(uop_t u);
    bv_lsu_entry_t e;
    logic [63:0] first_va;
    logic [63:0] last_va;
    logic [63:0] page_b;
    logic [ByteW-1:0] seg_bytes;
    e = '0;
    e.tag = u.tag;
    e.store = u.mem.store;
    e.elem = (u.mem.mop != MopUnit)
             || (((u.mem.umop == UmopNormal) || (u.mem.umop == UmopFof)) && (u.mem.nf != '0));
    e.indexed = u.mem.mop[0];
    e.fof = (u.mem.umop == UmopFof);
    e.masked = !u.vm && ((u.mem.umop == UmopNormal) || (u.mem.umop == UmopFof));
    e.eew = (u.mem.umop == UmopMask) ? 2'd0 : u.mem.eew;
    // Indexed accesses move data at SEW and read indices at the encoded EEW
    if (e.indexed) begin
      e.eew  = u.sew;
      e.ieew = u.mem.eew;
    end
    e.nf = e.elem ? u.mem.nf : '0;
    seg_bytes = (ByteW'(u.mem.nf) + ByteW'(1)) << u.mem.eew;
    unique case (u.mem.mop)
      MopStrided: e.stride = u.scalar2;
      MopUnit:    e.stride = 64'(seg_bytes);
      default:    e.stride = '0;
    endcase
    e.vs2_eg0   = EgW'(u.vs2) << EgsLog;
    e.field_log = field_log(u.lmul, u.sew, e.eew);
    unique case (u.mem.umop)
      UmopWhole: e.evl = ElemW'(((ByteW'(u.mem.nf) + 1'b1) << VlenBytesLog) >> e.eew);
      default:   e.evl = ElemW'(u.vl);
    endcase
    e.vstart    = ElemW'(u.vstart);
    e.empty     = (e.vstart >= e.evl);
    e.base      = u.scalar;
    e.eg0       = EgW'(u.vd) << EgsLog;
    e.st_cnt    = u.st_cnt;
    e.rs        = ByteW'(e.vstart) << e.eew;
    e.re        = ByteW'(e.evl) << e.eew;
    first_va    = e.base + 64'(e.rs);
    last_va     = e.base + 64'(e.re) - 64'd1;
    page_b      = {last_va[63:PageBits], PageBits'(0)};
    e.two_pages = !e.empty && (first_va[63:PageBits] != last_va[63:PageBits]);
    e.split     = ByteW'(page_b - e.base);
    e.lo        = first_va;
    e.hi        = e.base + 64'(e.re);
    // The element path is ordered against every access of the other kind, as if its range
    // were all of memory
    if (e.elem) begin
      e.lo        = '0;
      e.hi        = '1;
      e.two_pages = 1'b0;
      e.prepped   = 1'b1;
    end
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clamp a pointer into the surviving entries after kills and the head pop. The result is
  // picked among the pointer itself and two sums of the head, so that a late step of the
  // pointer, which selects between two clamps, is not moved in front of an adder.
  function automatic ptr_t clamp(ptr_t p, ptr_t head, ptr_t live, logic popped);
    ptr_t r;
    ptr_t q;
    r = p - head;
    q = p;
    if (r > live) begin
      r = live;
      q = head + live;
    end
    if (popped && (r == '0)) begin
      q = head + 1'b1;
    end
    return q;
  endfunction

  assign count = tail_q - head_q;

  // Kills, which always take the youngest entries
  always_comb begin
    survivors = '0;
    for (int i = 0; i < Depth; i++) begin
      killed[i] = vld_q[i] && kill_i[ptq_q[i].tag];
      if (vld_q[i] && !killed[i]) begin
        survivors = survivors + 1'b1;
      end
    end
  end

  // Intake
  assign uop_ready_o = reset_done_i && (count != ptr_t'(Depth));
  assign intake = uop_valid_i && uop_ready_o;
  assign in_entry = make_entry(uop_i);

  // Pointer views
  assign xl_idx = idx_t'(xl_q);
  assign sf_idx = idx_t'(sf_q);
  assign ld_idx = idx_t'(ld_q);
  assign st_idx_q = idx_t'(st_q);
  assign wb_next = wb_q + 1'b1;
  assign head_idx = idx_t'(head_q);
  assign xl_live_o = (rel(xl_q, head_q) < count) && vld_q[xl_idx] && !killed[xl_idx];
  assign sf_live = (rel(sf_q, head_q) < count) && vld_q[sf_idx] && !killed[sf_idx];
  assign ld_live_o = (rel(ld_q, head_q) < count) && vld_q[ld_idx] && !killed[ld_idx];
  assign st_live_o = (rel(st_q, head_q) < count) && vld_q[st_idx_q] && !killed[st_idx_q];
  assign wb_idx = idx_t'(wb_q);
  assign wb_live_o = (rel(wb_q, head_q) < count) && vld_q[wb_idx] && !killed[wb_idx];
  assign wb_next_idx = idx_t'(wb_next);
  assign wb_next_live_o = (wb_next - head_q < count) && vld_q[wb_next_idx] && !killed[wb_next_idx];
  assign ld_at_xl_o = (xl_q == ld_q);
  assign st_at_xl_o = (xl_q == st_q);
  assign xl_idx_o = xl_idx;
  assign sf_idx_o = sf_idx;
  assign ld_idx_o = ld_idx;
  assign st_idx_o = st_idx_q;
  assign wb_idx_o = wb_idx;
  assign wb_next_idx_o = wb_next_idx;

  assign ar_idx = ar_idx_i;
  assign wb_eng_idx = wb_eng_idx_i;
  // The element path's end comes late, so its slot is not picked by it, except for the issued
  // bit, which an end sets as well
  assign el_idx = el_fin_i ? el_fin_idx_i : el_idx_i;
  assign el_fin_idx = el_fin_idx_i;

  // The end of the element path hangs on its store data read's grant, which comes late from the
  // bank arbiter, so the grant is the last term of the slot's write enable
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      el_fin_at[i] = ((el_fin_idx == idx_t'(i)) && el_fin_ungranted_i)
                     || (el_gnt_i && (el_fin_idx == idx_t'(i)) && el_fin_granted_i);
    end
  end
  assign sf_e = ptq_q[sf_idx];
  assign ld_e = ptq_q[ld_idx];
  assign st_e = ptq_q[st_idx_q];
  assign st_lim = st_e.lim;
  assign wb_eng_e = ptq_q[wb_eng_idx];
  assign wb_eng_lim = wb_eng_e.lim;

  // Ready pointer: translation complete and ordering waits met, in program order
  assign sf_lim = entry_limit(sf_e);
  assign st_gap = sf_e.st_cnt - st_drained_cnt_i;
  assign sf_st_ok = (st_gap == '0) || st_gap[Cfg.CntW-1];
  assign sf_trans_done = sf_e.prepped && (!sf_e.act_a || sf_e.got[0]) && (!sf_e.act_b || sf_e.got[1]);

  // A unit-stride store marked issued but not finished has left for the store path, which
  // checks it against younger loads from then on
  always_comb begin
    handed_cnt = '0;
    for (int i = 0; i < Depth; i++) begin
      handed[i] = ptq_q[i].store && !ptq_q[i].elem && ptq_q[i].issued && !ptq_q[i].finished;
      if (vld_q[i] && handed[i]) begin
        handed_cnt = handed_cnt + 1'b1;
      end
    end
  end

  // A load waits for older overlapping stores, a store for older overlapping loads
  always_comb begin
    sf_order_ok = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      logic older;
      logic other_kind;
      logic hit;
      older      = vld_q[i] && (slot_rel(idx_t'(i), idx_t'(head_q)) < rel(sf_q, head_q));
      other_kind = !ptq_q[i].finished && !handed[i] && (ptq_q[i].store != sf_e.store);
      hit        = overlap(ptq_q[i].lo, ptq_q[i].hi, sf_e.lo, sf_e.hi);
      if (older && other_kind && hit) begin
        sf_order_ok = 1'b0;
      end
    end
    if (!sf_e.store && bq_hit_i) begin
      sf_order_ok = 1'b0;
    end
  end

  always_comb begin
    sf_adv   = 1'b0;
    sf_ready = 1'b0;
    if (sf_live) begin
      if (sf_e.aborting || sf_e.finished) begin
        sf_adv = 1'b1;
      end else if (sf_trans_done && sf_st_ok && sf_order_ok) begin
        sf_adv   = 1'b1;
        sf_ready = 1'b1;
      end
    end
  end

  // A load whose bursts have all landed is reported to commit, which then charges only its
  // writeback. One report per cycle, lowest slot first.
  always_comb begin
    land_pick_valid = 1'b0;
    land_pick       = '0;
    for (int i = 0; i < Depth; i++) begin
      land_hit[i] = land_i && vld_q[i] && !ptq_q[i].store && (ptq_q[i].tag == land_tag_i);
      land_ready[i] = vld_q[i] && !killed[i] && !ptq_q[i].store && !ptq_q[i].elem
                      && ptq_q[i].issued && !ptq_q[i].stopped && ptq_q[i].any_req
                      && !ptq_q[i].land_seen && !ptq_q[i].finished
                      && (ptq_q[i].landed == ptq_q[i].bursts);
    end
    for (int i = Depth - 1; i >= 0; i--) begin
      if (land_ready[i]) begin
        land_pick_valid = 1'b1;
        land_pick       = idx_t'(i);
      end
    end
  end

  // Completion from the head, only with write permission, so a reported tag is never flushed
  // and the counts never include flushed work. A store taken by the store path leaves without a
  // report, in the cycle it is taken if it is at the head, and the store path reports it once
  // it has left. Reports stay in program order, so the head reports only when every store that
  // left before it has been reported.
  assign head_e = ptq_q[head_idx];
  assign head_lim = head_e.lim;
  assign pop_report = (count != '0) && vld_q[head_idx] && !killed[head_idx] && head_e.finished
                      && wr_perm_i[head_e.tag] && (st_open_i == handed_cnt);
  assign pop = pop_report || ((count != '0) && vld_q[head_idx] && !killed[head_idx]
               && (handed[head_idx] || (st_adv_i && (st_idx_q == head_idx))));

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptq_q  <= '0;
      vld_q  <= '0;
      head_q <= '0;
      tail_q <= '0;
      xl_q   <= '0;
      sf_q   <= '0;
      ld_q   <= '0;
      st_q   <= '0;
      wb_q   <= '0;
    end else begin
      // Pointers. Their steps come late, from the memory interface and the scoreboard answer,
      // so each pointer is clamped for every step and the step picks the result.
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      tail_q <= head_q + survivors + ptr_t'(intake);
      if (rewind_i && (slot_rel(rewind_idx_i, idx_t'(head_q)) < rel(xl_q, head_q))) begin
        xl_q <= clamp(head_q + slot_rel(rewind_idx_i, idx_t'(head_q)), head_q, survivors, pop);
      end else if (xl_adv_i) begin
        xl_q <= clamp(xl_q + 1'b1, head_q, survivors, pop);
      end else begin
        xl_q <= clamp(xl_q, head_q, survivors, pop);
      end
      sf_q <= clamp(sf_q + ptr_t'(sf_adv), head_q, survivors, pop);
      if (ld_adv_i) begin
        ld_q <= clamp(ld_q + 1'b1, head_q, survivors, pop);
      end else begin
        ld_q <= clamp(ld_q, head_q, survivors, pop);
      end
      if (st_adv_i || st_step_i) begin
        st_q <= clamp(st_q + 1'b1, head_q, survivors, pop);
      end else begin
        st_q <= clamp(st_q, head_q, survivors, pop);
      end
      if (wb_fin_i && wb_skip_i) begin
        wb_q <= clamp(wb_q + ptr_t'(2), head_q, survivors, pop);
      end else if (wb_fin_i || wb_skip_i) begin
        wb_q <= clamp(wb_q + 1'b1, head_q, survivors, pop);
      end else begin
        wb_q <= clamp(wb_q, head_q, survivors, pop);
      end

      for (int i = 0; i < Depth; i++) begin
        if (killed[i]) begin
          vld_q[i] <= 1'b0;
        end
        if (vld_q[i] && abort_i && (abort_tag_i == ptq_q[i].tag)) begin
          ptq_q[i].aborting <= 1'b1;
        end
        if (rewind_i) begin
          ptq_q[i].sent <= ptq_q[i].sent & ptq_q[i].got;
        end
      end
      if (pop) begin
        vld_q[head_idx] <= 1'b0;
      end

      // Mask check and translation
      if (prep_we_i) begin
        ptq_q[xl_idx].prepped <= 1'b1;
        ptq_q[xl_idx].act_a   <= prep_act_a_i;
        ptq_q[xl_idx].act_b   <= prep_act_b_i;
        ptq_q[xl_idx].first_a <= prep_first_a_i;
        ptq_q[xl_idx].first_b <= prep_first_b_i;
      end
      if (xreq_sent_i && !rewind_i) begin
        ptq_q[xl_idx].sent[xreq_page_i] <= 1'b1;
      end
      if (xrsp_valid_i) begin
        ptq_q[xrsp_idx_i].got[xrsp_page_i]          <= 1'b1;
        ptq_q[xrsp_idx_i].ppn[xrsp_page_i]          <= xrsp_ppn_i;
        ptq_q[xrsp_idx_i].page_fault[xrsp_page_i]   <= xrsp_page_fault_i;
        ptq_q[xrsp_idx_i].access_fault[xrsp_page_i] <= xrsp_access_fault_i;
      end

      // Ready and issue
      if (sf_ready) begin
        ptq_q[sf_idx].ready <= 1'b1;
        ptq_q[sf_idx].lim   <= sf_lim;
      end
      if (sf_adv) begin
        ptq_q[sf_idx].safe_seen <= 1'b1;
      end
      if (ar_req_i) begin
        ptq_q[ar_idx].any_req  <= 1'b1;
        ptq_q[ar_idx].last_req <= ar_last_i;
        ptq_q[ar_idx].bursts   <= ptq_q[ar_idx].bursts + 1'b1;
      end
      for (int i = 0; i < Depth; i++) begin
        if (land_hit[i]) begin
          ptq_q[i].landed <= ptq_q[i].landed + 1'b1;
        end
      end
      if (land_pick_valid) begin
        ptq_q[land_pick].land_seen <= 1'b1;
      end
      if (ar_done_i) begin
        ptq_q[ar_idx].issued  <= 1'b1;
        ptq_q[ar_idx].stopped <= ar_stopped_i;
      end
      if (ld_none_i) begin
        ptq_q[ld_idx].issued <= 1'b1;
        if (ld_e.elem) begin
          ptq_q[ld_idx].finished   <= 1'b1;
          ptq_q[ld_idx].result     <= EndNormal;
          ptq_q[ld_idx].vstart_out <= ld_e.vstart;
        end
      end
      if (ld_skip_abort_i) begin
        ptq_q[ld_idx].issued  <= 1'b1;
        ptq_q[ld_idx].stopped <= 1'b1;
        // An element-path load with no element left completes instead
        if (ld_e.elem) begin
          ptq_q[ld_idx].finished   <= 1'b1;
          ptq_q[ld_idx].result     <= ld_e.empty ? EndNormal : EndIntr;
          ptq_q[ld_idx].vstart_out <= ld_e.vstart;
        end
      end
      if (st_adv_i) begin
        ptq_q[st_idx_q].issued <= 1'b1;
      end
      if (st_skip_abort_i) begin
        ptq_q[st_idx_q].issued     <= 1'b1;
        ptq_q[st_idx_q].stopped    <= 1'b1;
        ptq_q[st_idx_q].finished   <= 1'b1;
        ptq_q[st_idx_q].result     <= EndIntr;
        ptq_q[st_idx_q].vstart_out <= st_e.vstart;
      end
      if (st_none_i) begin
        ptq_q[st_idx_q].issued     <= 1'b1;
        ptq_q[st_idx_q].finished   <= 1'b1;
        ptq_q[st_idx_q].result     <= st_lim.fault ? EndExc : EndNormal;
        ptq_q[st_idx_q].vstart_out <= st_lim.fault ? st_lim.fault_elem : st_e.vstart;
      end

      // Element path
      if (el_issued_i) begin
        ptq_q[el_idx].issued <= 1'b1;
      end
      for (int i = 0; i < Depth; i++) begin
        if (el_fin_at[i]) begin
          ptq_q[i].issued     <= 1'b1;
          ptq_q[i].finished   <= 1'b1;
          ptq_q[i].result     <= el_result_i;
          ptq_q[i].vstart_out <= el_vstart_i;
          ptq_q[i].lim.cause  <= el_cause_i;
          ptq_q[i].lim.tval   <= el_tval_i;
        end
      end

      // Load and store completion
      if (wb_fin_i) begin
        ptq_q[wb_eng_idx].finished <= 1'b1;
        if (wb_eng_e.stopped) begin
          ptq_q[wb_eng_idx].result     <= EndIntr;
          ptq_q[wb_eng_idx].vstart_out <= wb_eng_e.vstart;
          if (wb_wrote_i && (ElemW'(wb_written_end_i >> wb_eng_e.eew) > wb_eng_e.vstart)) begin
            ptq_q[wb_eng_idx].vstart_out <= ElemW'(wb_written_end_i >> wb_eng_e.eew);
          end
          // The group holding the errored element was written only below it
          if (wb_err_i) begin
            ptq_q[wb_eng_idx].vstart_out <= wb_err_elem_i;
          end
        end else if (wb_err_i) begin
          ptq_q[wb_eng_idx].result <= (wb_eng_e.fof && (wb_err_elem_i != '0)) ? EndTrim : EndExc;
          ptq_q[wb_eng_idx].vstart_out <= wb_err_elem_i;
          ptq_q[wb_eng_idx].lim.cause <= CauseLoadAccess;
          ptq_q[wb_eng_idx].lim.tval <= wb_err_tval_i;
        end else if (wb_eng_lim.fault) begin
          ptq_q[wb_eng_idx].result     <= (wb_eng_e.fof && (wb_eng_lim.fault_elem != '0))
                                          ? EndTrim : EndExc;
          ptq_q[wb_eng_idx].vstart_out <= wb_eng_lim.fault_elem;
        end else begin
          ptq_q[wb_eng_idx].result     <= EndNormal;
          ptq_q[wb_eng_idx].vstart_out <= wb_eng_e.vstart;
        end
      end
      // New entry
      if (intake) begin
        ptq_q[idx_t'(head_q+survivors)] <= in_entry;
        vld_q[idx_t'(head_q+survivors)] <= 1'b1;
      end
    end
  end

  // Completion report, safe and landed pulses, load counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      fin_q      <= '0;
      safe_q     <= 1'b0;
      safe_tag_q <= '0;
      land_q     <= 1'b0;
      land_tag_q <= '0;
      vld_cnt_q  <= '0;
    end else begin
      done_q <= '0;
      fin_q  <= '0;
      if (st_rep_i.valid) begin
        done_q      <= st_rep_i;
        fin_q.valid <= 1'b1;
        fin_q.tag   <= st_rep_i.tag;
      end else if (pop_report) begin
        done_q.valid  <= 1'b1;
        done_q.tag    <= head_e.tag;
        done_q.vstart <= head_e.vstart_out;
        fin_q.valid   <= 1'b1;
        fin_q.tag     <= head_e.tag;
        unique case (head_e.result)
          EndExc: begin
            done_q.exc   <= 1'b1;
            done_q.cause <= head_lim.cause;
            done_q.tval  <= head_lim.tval;
          end
          EndIntr: done_q.intr <= 1'b1;
          EndTrim: done_q.vl_trim <= 1'b1;
          default: ;
        endcase
        if (!head_e.store && ((head_e.result == EndNormal) || (head_e.result == EndTrim))) begin
          vld_cnt_q <= vld_cnt_q + 1'b1;
        end
      end

      safe_q     <= sf_ready && !sf_lim.fault && !sf_e.elem;
      safe_tag_q <= sf_e.tag;
      land_q     <= land_pick_valid;
      land_tag_q <= ptq_q[land_pick].tag;
    end
  end

  assign entries_o      = ptq_q;
  assign valid_o        = vld_q;
  assign done_o         = done_q;
  assign sb_fin_o       = fin_q;
  assign vld_done_cnt_o = vld_cnt_q;
  assign idle_o         = (count == '0) && !done_q.valid && (st_open_i == '0);
  assign safe_valid_o   = safe_q && !kill_i[safe_tag_q];
  assign safe_tag_o     = safe_tag_q;
  assign sf_ready_o     = sf_ready;
  assign sf_lim_o       = sf_lim;
  assign st_handed_o    = handed_cnt;
  assign land_valid_o   = land_q && !kill_i[land_tag_q];
  assign land_tag_o     = land_tag_q;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Killed entries are the youngest ones
  logic kill_suffix;
  always_comb begin
    kill_suffix = 1'b1;
    for (int r = 1; r < Depth; r++) begin
      if (ptr_t'(r) < count && killed[idx_t'(head_q + ptr_t'(r - 1))]
          && !killed[idx_t'(head_q + ptr_t'(r))]) begin
        kill_suffix = 1'b0;
      end
    end
  end

  ptr_t xl_pos;
  ptr_t sf_pos;
  ptr_t ld_pos;
  ptr_t st_pos;
  ptr_t wb_pos;
  logic ptrs_in_range;
  assign xl_pos = xl_q - head_q;
  assign sf_pos = sf_q - head_q;
  assign ld_pos = ld_q - head_q;
  assign st_pos = st_q - head_q;
  assign wb_pos = wb_q - head_q;
  assign ptrs_in_range = (xl_pos <= count) && (sf_pos <= count) && (ld_pos <= count)
      && (st_pos <= count) && (wb_pos <= count);

  a_kill_suffix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_suffix);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= ptr_t'(Depth));
  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptrs_in_range);
  a_one_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_rep_i.valid && pop_report));
  a_one_land_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(land_hit));
  a_land_after_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    land_pick_valid |-> ptq_q[land_pick].bursts != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
