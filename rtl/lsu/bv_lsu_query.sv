// Scoreboard question of the load-store unit. The oldest querier's question for the next cycle
// is picked in this cycle and leaves a register, and the answer goes back to that querier in the
// next cycle. The writeback engine, the store sequencer and the element load path's register
// writes form their next question themselves. The translation pointer and the element path's
// index, v0 and store data reads present the question they wait on, which is answered a cycle
// later if it is still the same. The last eight ok answers of element-path store data reads are
// kept and answer a repeated question at once, so a segment store that reads a field of another
// register group at every piece asks about each group only once. The element path's register
// reads are requested from here, from the question register, the kept answers and the answer.
module bv_lsu_query #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [bv_pkg::tag_w(Cfg)-1:0] head_tag_i,
    input logic [        Cfg.Window-1:0] kill_i,
    input logic                          abort_i,
    input logic                          retire_i,    // an LSU tag finished or completed

    // Next questions of the writeback engine, the store sequencer and the element load path
    input  logic                          wb_req_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] wb_tag_i,
    input  logic [   bv_lsu_pkg::EgW-1:0] wb_eg_i,
    input  logic                          wb_masked_i,
    output logic                          wb_gnt_o,
    input  logic                          st_req_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] st_tag_i,
    input  logic [   bv_lsu_pkg::EgW-1:0] st_eg_i,
    input  logic                          st_masked_i,
    input  logic                          st_start_i,         // the first question below instead
    input  logic [bv_pkg::tag_w(Cfg)-1:0] st_first_tag_i,
    input  logic [   bv_lsu_pkg::EgW-1:0] st_first_eg_i,
    input  logic                          st_first_masked_i,
    output logic                          st_gnt_o,
    input  logic                          el_wr_req_i,
    input  logic [bv_pkg::tag_w(Cfg)-1:0] el_wr_tag_i,
    input  logic [   bv_lsu_pkg::EgW-1:0] el_wr_eg_i,
    input  logic                          el_wr_v0_i,
    output logic                          el_wr_gnt_o,

    // Current questions of the translation pointer and the element path
    input  logic                                          prep_req_i,
    input  logic                 [bv_pkg::tag_w(Cfg)-1:0] prep_tag_i,
    output logic                                          prep_ok_o,
    input  logic                                          el_req_i,
    input  bv_pkg::bv_sb_query_t                          el_query_i,
    input  bv_pkg::bv_sb_query_t                          el_gen_query_i,  // index and v0 form
    output logic                                          el_gen_gnt_o,
    output logic                                          el_data_ok_o,

    // Element-path store data question without its abort, kill and go terms
    input bv_pkg::bv_sb_query_t el_want_i,

    // Register reads: store data of the store sequencer, and the element path's reads as it
    // saw them granted
    input  logic                                            st_rd_valid_i,
    input  logic                                            st_rd_ok_i,
    input  logic                                            st_rd_no_ok_i,
    input  logic                   [bv_pkg::tag_w(Cfg)-1:0] st_rd_tag_i,
    input  logic                   [   bv_lsu_pkg::EgW-1:0] st_rd_eg_i,
    input  logic                                            st_rd_take_i,
    output logic                                            st_rd_gnt_o,
    input  logic                                            el_rd_idx_valid_i,
    input  logic                                            el_rd_data_valid_i,
    input  logic                   [   bv_lsu_pkg::EgW-1:0] el_rd_eg_i,
    input  logic                   [bv_pkg::tag_w(Cfg)-1:0] el_rd_tag_i,
    input  bv_pkg::bv_sb_rd_prog_t                          el_prog_i,
    output logic                                            el_data_gnt_o,

    // Scoreboard
    output bv_pkg::bv_sb_query_t   sb_query_o,
    input  logic                   sb_ok_i,
    output bv_pkg::bv_sb_rd_prog_t sb_rd_prog_o,

    // Register file, of which stores use only the vd read slot
    output bv_pkg::bv_vrf_rd_req_t [bv_pkg::NumOperands-1:0] vrf_rd_req_o,
    input  logic                                             vrf_rd_vd_gnt_i
);

  import bv_pkg::*;

  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned SrcWb = 0;
  localparam int unsigned SrcStore = 1;
  localparam int unsigned SrcPrep = 2;
  localparam int unsigned SrcElem = 3;
  localparam int unsigned SrcElemWr = 4;
  localparam int unsigned Queriers = 5;
  localparam int unsigned Kept = 8;

  logic           [    Queriers-1:0]           req;
  logic           [    Queriers-1:0][TagW-1:0] tag;
  logic           [    Queriers-1:0]           gnt;
  logic           [    Queriers-1:0]           first_req;
  logic           [    Queriers-1:0][TagW-1:0] first_tag;
  logic           [    Queriers-1:0]           first_gnt;
  logic           [    Queriers-1:0]           run_gnt;
  bv_sb_query_t   [    Queriers-1:0]           question;
  bv_sb_query_t                                first_question;
  bv_sb_query_t                                next_q;
  bv_sb_query_t                                first_next;
  bv_sb_query_t                                run_next;
  bv_sb_query_t                                query_q;
  logic           [    Queriers-1:0]           src_q;
  bv_sb_query_t   [        Kept-1:0]           kept_q;
  logic           [        Kept-1:0]           kept_valid_q;
  logic           [$clog2(Kept)-1:0]           kept_next_q;
  logic           [        Kept-1:0]           kept_hit;
  logic                                        prep_now;
  logic                                        el_ok;
  logic                                        el_data_asked;
  logic                                        el_data_ok;
  logic                                        el_gen_now;
  bv_sb_query_t                                el_gen_question;
  logic                                        want_kept;
  logic                                        want_asked;
  logic                                        vd_ok;
  logic                                        vd_no_ok;
  bv_vrf_rd_req_t [ NumOperands-1:0]           el_rd_req;
  bv_sb_rd_prog_t                              prog_q;

  // Questions in the scoreboard's form
  always_comb begin
    question                    = '0;
    question[SrcWb].valid       = 1'b1;
    question[SrcWb].tag         = wb_tag_i;
    question[SrcWb].rd_use      = {wb_masked_i, 3'b000};
    question[SrcWb].wr_use      = 1'b1;
    question[SrcWb].eg_wr       = wb_eg_i;
    question[SrcStore].valid    = 1'b1;
    question[SrcStore].tag      = st_tag_i;
    question[SrcStore].rd_use   = {st_masked_i, 3'b100};
    question[SrcStore].eg_vd_rd = st_eg_i;
    question[SrcPrep].valid     = 1'b1;
    question[SrcPrep].tag       = prep_tag_i;
    question[SrcPrep].rd_use    = 4'b1000;
    question[SrcElem]           = el_query_i;
    question[SrcElem].valid     = 1'b1;
    question[SrcElemWr].valid   = 1'b1;
    question[SrcElemWr].tag     = el_wr_tag_i;
    question[SrcElemWr].rd_use  = {el_wr_v0_i, 3'b000};
    question[SrcElemWr].wr_use  = 1'b1;
    question[SrcElemWr].eg_wr   = el_wr_eg_i;
  end

  always_comb begin
    first_question          = '0;
    first_question.valid    = 1'b1;
    first_question.tag      = st_first_tag_i;
    first_question.rd_use   = {st_first_masked_i, 3'b100};
    first_question.eg_vd_rd = st_first_eg_i;
  end

  // Answers of this cycle
  assign wb_gnt_o = src_q[SrcWb];
  assign st_gnt_o = src_q[SrcStore];
  assign el_wr_gnt_o = src_q[SrcElemWr];
  assign prep_now = src_q[SrcPrep] && prep_req_i && (query_q == question[SrcPrep]);
  assign prep_ok_o = prep_now && sb_ok_i;
  // Kept answers are matched against the store data question before its abort, kill and go
  // terms, so the read request below depends on registers only. When the element path presents
  // a store data question, it is this same question.
  for (genvar k = 0; k < Kept; k++) begin : g_kept
    assign kept_hit[k] = kept_valid_q[k] && (kept_q[k] == el_want_i);
  end

  assign want_kept  = el_want_i.valid && (kept_hit != '0);
  assign want_asked = src_q[SrcElem] && (query_q == el_want_i);
  assign el_data_ok = want_kept || (want_asked && sb_ok_i);

  // The element path presents its store data question only after commit's late abort, and then
  // it equals el_want_i. Its answers are therefore matched in both forms, from registers, and
  // whether the store data question is presented picks one.
  always_comb begin
    el_gen_question       = el_gen_query_i;
    el_gen_question.valid = 1'b1;
  end

  assign el_gen_now = src_q[SrcElem] && el_gen_query_i.valid && (query_q == el_gen_question);
  assign el_data_asked = el_query_i.rd_use[OpndVd];
  assign el_ok = el_data_asked ? el_data_ok : (el_gen_now && sb_ok_i);
  assign el_gen_gnt_o = el_gen_now;
  assign el_data_ok_o = el_data_ok;

  // Register reads of the element path. The store data read goes out when its question is kept
  // or was asked in the cycle before, and the index read when it was asked. An abort or kill of
  // this cycle does not withdraw them, and the element path leaves such a grant unused.
  always_comb begin
    el_rd_req                = '0;
    el_rd_req[OpndVd].valid  = el_data_ok;
    el_rd_req[OpndVd].tag    = el_want_i.tag;
    el_rd_req[OpndVd].eg     = el_want_i.eg_vd_rd;
    el_rd_req[OpndVs2].valid = src_q[SrcElem] && query_q.rd_use[OpndVs2] && sb_ok_i;
    el_rd_req[OpndVs2].tag   = query_q.tag;
    el_rd_req[OpndVs2].eg    = query_q.eg_vs2;
  end

  // The element path and the store sequencer never read at once, so a register term picks the
  // owner of the vd slot and the answer reaches only the valid bits
  always_comb begin
    vrf_rd_req_o = el_rd_req;
    if (!el_want_i.valid) begin
      vrf_rd_req_o[OpndVd] = '{
          valid: st_rd_valid_i,
          tag: st_rd_tag_i,
          eg: st_rd_eg_i,
          wt: 1'b0
      };
    end
    vrf_rd_req_o[OpndVd].valid = vd_no_ok || (sb_ok_i && vd_ok);
  end

  // The vd request is formed for both values of the scoreboard answer, which arrives late, and
  // the answer is its last term on the way to the bank arbiter
  assign vd_ok = el_want_i.valid ? (want_kept || want_asked) : st_rd_ok_i;
  assign vd_no_ok = el_want_i.valid ? want_kept : st_rd_no_ok_i;

  assign st_rd_gnt_o = vrf_rd_vd_gnt_i && !el_want_i.valid;
  assign el_data_gnt_o = vrf_rd_vd_gnt_i && el_want_i.valid;

  // Read progress of the store and element paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
    end else begin
      prog_q <= el_prog_i;
      if (st_rd_take_i) begin
        prog_q.valid   <= 1'b1;
        prog_q.tag     <= st_rd_tag_i;
        prog_q.opnd    <= OpndVd;
        prog_q.next_eg <= st_rd_eg_i + 1'b1;
      end
    end
  end

  assign sb_rd_prog_o = prog_q;

  // Next cycle's question, oldest first. A question answered ok in this cycle is not asked
  // again. A starting store replaces the question of the store in work, and since the start
  // hangs on the store data read's grant, which comes late from the bank arbiter, we arbitrate
  // both ways and let the start pick.
  assign req[SrcWb] = wb_req_i;
  assign req[SrcStore] = st_req_i;
  assign req[SrcPrep] = prep_req_i && !prep_ok_o;
  assign req[SrcElem] = el_req_i && !el_ok;
  assign req[SrcElemWr] = el_wr_req_i;
  assign tag[SrcWb] = wb_tag_i;
  assign tag[SrcStore] = st_tag_i;
  assign tag[SrcPrep] = prep_tag_i;
  assign tag[SrcElem] = el_query_i.tag;
  assign tag[SrcElemWr] = el_wr_tag_i;

  bv_age_arb #(
      .N   (Queriers),
      .TagW(TagW)
  ) u_arb (
      .req_i (req),
      .tag_i (tag),
      .head_i(head_tag_i),
      .gnt_o (run_gnt)
  );

  always_comb begin
    first_req           = req;
    first_req[SrcStore] = 1'b1;
    first_tag           = tag;
    first_tag[SrcStore] = st_first_tag_i;
  end

  bv_age_arb #(
      .N   (Queriers),
      .TagW(TagW)
  ) u_first_arb (
      .req_i (first_req),
      .tag_i (first_tag),
      .head_i(head_tag_i),
      .gnt_o (first_gnt)
  );

  always_comb begin
    run_next   = '0;
    first_next = '0;
    for (int i = 0; i < Queriers; i++) begin
      if (run_gnt[i]) begin
        run_next = question[i];
      end
      if (first_gnt[i]) begin
        first_next = (i == SrcStore) ? first_question : question[i];
      end
    end
  end

  assign gnt    = st_start_i ? first_gnt : run_gnt;
  assign next_q = st_start_i ? first_next : run_next;

  // An ok stays true for a tag until the tag is killed or retires, because only older tags
  // can block it and they only move on. A new ok answer replaces the oldest kept one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q      <= '0;
      src_q        <= '0;
      kept_q       <= '0;
      kept_valid_q <= '0;
      kept_next_q  <= '0;
    end else begin
      query_q <= next_q;
      src_q   <= gnt;
      if ((kill_i != '0) || abort_i || retire_i) begin
        kept_valid_q <= '0;
      end else if (el_data_asked && want_asked && sb_ok_i && !want_kept
                   && query_q.rd_use[OpndVd]) begin
        kept_q[kept_next_q]       <= query_q;
        kept_valid_q[kept_next_q] <= 1'b1;
        kept_next_q               <= kept_next_q + 1'b1;
      end
    end
  end

  assign sb_query_o = query_q;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(src_q));
  a_kept_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(kept_hit));
  a_asked_with_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_q.valid == (src_q != '0));
  a_data_question_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    el_req_i && el_query_i.rd_use[OpndVd] |-> question[SrcElem] == el_want_i);
  a_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(el_want_i.valid && st_rd_valid_i));
  a_el_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    el_rd_data_valid_i |-> el_rd_req[OpndVd].valid && (el_rd_req[OpndVd].tag == el_rd_tag_i)
    && (el_rd_req[OpndVd].eg == el_rd_eg_i));
  a_el_index_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    el_rd_idx_valid_i |-> el_rd_req[OpndVs2].valid && (el_rd_req[OpndVs2].tag == el_rd_tag_i)
    && (el_rd_req[OpndVs2].eg == el_rd_eg_i));
  a_kept_data_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (kept_hit != '0) |-> el_want_i.rd_use[OpndVd]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
