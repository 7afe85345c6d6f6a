// Read error reports of unit-stride loads. The memory interface names each errored beat of a
// live burst a cycle after it arrives. We find its load, look for the first active element with
// a byte in that beat, form its address in the next cycle and report it to commit, which answers precise or imprecise a cycle
// later. The answer is kept per queue entry until the writeback engine reaches the beat, so the
// report never waits for write permission. A later failing beat of the same load is reported
// only if it lies below the one reported before, because beats of different bursts can arrive
// out of order.
module bv_lsu_rd_err #(
    parameter bv_pkg::bv_cfg_t Cfg          = bv_pkg::BvDefaultCfg,
    parameter type             ld_err_t     = bv_pkg::bv_ld_err_t,
    parameter type             ld_err_ans_t = bv_pkg::bv_ld_err_ans_t
) (
    input logic clk_i,
    input logic rst_ni,

    input bv_lsu_pkg::bv_lsu_entry_t [Cfg.PtqDepth-1:0] entries_i,
    input logic                      [Cfg.PtqDepth-1:0] entry_valid_i,
    input logic                      [  Cfg.Window-1:0] kill_i,
    input logic                      [    Cfg.Vlen-1:0] v0_i,

    // Errored beat from the memory interface
    input logic                            err_valid_i,
    input logic [  bv_pkg::tag_w(Cfg)-1:0] err_tag_i,
    input logic [bv_mem_pkg::MemBeatW-1:0] err_beat_i,
    input logic [                     1:0] err_resp_i,

    // Report and answer
    output ld_err_t     ld_err_o,
    input  ld_err_ans_t ld_err_ans_i,

    // A report is on its way or waits for its answer
    output logic busy_o,

    // Precise answers per entry, with the first active byte of the failing beat
    output logic [Cfg.PtqDepth-1:0]                        cut_valid_o,
    output logic [Cfg.PtqDepth-1:0][bv_lsu_pkg::ByteW-1:0] cut_byte_o
);

  import bv_lsu_pkg::*;

  localparam int unsigned Depth = Cfg.PtqDepth;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned BeatBytes = bv_pkg::dlen(Cfg) / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);

  typedef logic [IdxW-1:0] idx_t;

  // Entries are read field by field
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t                              e;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup stage
  logic          [      Depth-1:0]            match;
  logic                                       find_valid;
  idx_t                                       find_idx;
  logic                                       look_q;
  idx_t                                       look_idx_q;
  logic          [       TagW-1:0]            look_tag_q;
  logic          [      BeatW-1:0]            look_beat_q;
  logic          [            1:0]            look_resp_q;

  // Search stage
  logic          [      ByteW-1:0]            beat_byte;
  logic          [2*BeatBytes-1:0]            beat_be;
  logic          [  BeatBytes-1:0]            beat_active;
  logic          [  BeatShift-1:0]            first_pos;
  logic                                       found;
  logic          [      ByteW-1:0]            err_byte;
  logic                                       live;
  logic                                       lower;
  logic                                       report;

  // Report stage
  /* verilator lint_off UNUSEDSIGNAL */
  bv_lsu_entry_t                              f;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       fnd_q;
  idx_t                                       fnd_idx_q;
  logic          [       TagW-1:0]            fnd_tag_q;
  logic          [      BeatW-1:0]            fnd_beat_q;
  logic          [            1:0]            fnd_resp_q;
  logic          [      ByteW-1:0]            fnd_byte_q;
  logic          [           63:0]            beat_va;
  logic                                       beat_page;
  logic                                       send;

  // Report, answer and the table
  ld_err_t                                    report_q;
  idx_t                                       report_idx_q;
  logic          [      ByteW-1:0]            report_byte_q;
  logic                                       ans_wait_q;
  logic                                       ans_done_q;
  idx_t                                       ans_idx_q;
  logic          [      ByteW-1:0]            ans_byte_q;
  logic          [       TagW-1:0]            ans_tag_q;
  logic          [      Depth-1:0]            seen_q;
  logic          [      Depth-1:0][BeatW-1:0] seen_beat_q;
  logic          [      Depth-1:0]            cut_q;
  logic          [      Depth-1:0][ByteW-1:0] cut_byte_q;

  // Lookup of the load by its tag
  always_comb begin
    find_valid = 1'b0;
    find_idx   = '0;
    for (int i = 0; i < Depth; i++) begin
      match[i] = entry_valid_i[i] && !entries_i[i].store && !entries_i[i].elem &&
          (entries_i[i].tag == err_tag_i);
      if (match[i]) begin
        find_valid = 1'b1;
        find_idx   = idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q      <= 1'b0;
      look_idx_q  <= '0;
      look_tag_q  <= '0;
      look_beat_q <= '0;
      look_resp_q <= '0;
    end else begin
      look_q <= err_valid_i && find_valid;
      if (err_valid_i) begin
        look_idx_q  <= find_idx;
        look_tag_q  <= err_tag_i;
        look_beat_q <= BeatW'(err_beat_i);
        look_resp_q <= err_resp_i;
      end
    end
  end

  // First active element with a byte in the beat. The beat spans register groups beat - 1 and
  // beat of the load.
  assign e = entries_i[look_idx_q];
  assign beat_byte = ByteW'(look_beat_q) << BeatShift;
  assign beat_be = {
    BeatBytes'(eg_byte_enable(
        512'(v0_i), look_beat_q, e.rs, e.lim.rlim, e.eew, e.masked, BeatShift
    )),
    BeatBytes'(eg_byte_enable(
        512'(v0_i), look_beat_q - 1'b1, e.rs, e.lim.rlim, e.eew, e.masked, BeatShift
    ))
  };
  assign beat_active = BeatBytes'(beat_be >> (BeatBytes - int'(e.base[BeatShift-1:0])));

  always_comb begin
    first_pos = '0;
    found     = 1'b0;
    for (int i = BeatBytes - 1; i >= 0; i--) begin
      if (beat_active[i]) begin
        first_pos = BeatShift'(i);
        found     = 1'b1;
      end
    end
  end

  assign err_byte = beat_byte - ByteW'(e.base[BeatShift-1:0]) + ByteW'(first_pos);
  // The entry may have been killed or reused since the lookup
  assign live = look_q && entry_valid_i[look_idx_q] && (e.tag == look_tag_q) && !kill_i[look_tag_q];
  assign lower = !seen_q[look_idx_q] || (look_beat_q < seen_beat_q[look_idx_q]);
  assign report = live && found && lower;

  // The found element is registered before its address is formed, to keep the search and the
  // 64-bit adds in separate cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fnd_q      <= 1'b0;
      fnd_idx_q  <= '0;
      fnd_tag_q  <= '0;
      fnd_beat_q <= '0;
      fnd_resp_q <= '0;
      fnd_byte_q <= '0;
    end else begin
      fnd_q <= report;
      if (report) begin
        fnd_idx_q  <= look_idx_q;
        fnd_tag_q  <= look_tag_q;
        fnd_beat_q <= look_beat_q;
        fnd_resp_q <= look_resp_q;
        fnd_byte_q <= err_byte;
      end
    end
  end

  // The beat's physical page is the second one when the beat starts past the first page
  assign f = entries_i[fnd_idx_q];
  assign beat_va = {f.base[63:BeatShift], BeatShift'(0)} + (64'(fnd_beat_q) << BeatShift);
  assign beat_page = f.two_pages && (beat_va[63:12] != f.base[63:12]);
  assign send = fnd_q && entry_valid_i[fnd_idx_q] && (f.tag == fnd_tag_q) && !kill_i[fnd_tag_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q      <= '0;
      report_idx_q  <= '0;
      report_byte_q <= '0;
      ans_wait_q    <= 1'b0;
      ans_done_q    <= 1'b0;
      ans_idx_q     <= '0;
      ans_byte_q    <= '0;
      ans_tag_q     <= '0;
    end else begin
      report_q.valid <= send;
      if (send) begin
        report_q.tag  <= fnd_tag_q;
        report_q.elem <= 10'(fnd_byte_q >> f.eew);
        report_q.tval <= f.base + 64'(fnd_byte_q);
        report_q.resp <= fnd_resp_q;
        report_q.addr <= {8'(0), f.ppn[beat_page], beat_va[11:0]};
        report_idx_q  <= fnd_idx_q;
        report_byte_q <= fnd_byte_q;
      end
      ans_wait_q <= report_q.valid;
      ans_done_q <= ans_wait_q;
      ans_idx_q  <= report_idx_q;
      ans_byte_q <= report_byte_q;
      ans_tag_q  <= report_q.tag;
    end
  end

  // Reported beats and precise answers of each entry, cleared while the entry is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= '0;
      seen_beat_q <= '0;
      cut_q       <= '0;
      cut_byte_q  <= '0;
    end else begin
      if (report) begin
        seen_q[look_idx_q]      <= 1'b1;
        seen_beat_q[look_idx_q] <= look_beat_q;
      end
      if (ans_wait_q && ld_err_ans_i.precise && entry_valid_i[ans_idx_q] &&
          (entries_i[ans_idx_q].tag == ans_tag_q)) begin
        cut_q[ans_idx_q]      <= 1'b1;
        cut_byte_q[ans_idx_q] <= ans_byte_q;
      end
      for (int i = 0; i < Depth; i++) begin
        if (!entry_valid_i[i]) begin
          seen_q[i] <= 1'b0;
          cut_q[i]  <= 1'b0;
        end
      end
    end
  end

  assign ld_err_o    = report_q;
  assign busy_o      = err_valid_i || look_q || fnd_q || report_q.valid || ans_wait_q || ans_done_q;
  assign cut_valid_o = cut_q;
  assign cut_byte_o  = cut_byte_q;

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_answer_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_err_ans_i.valid |-> ans_wait_q && (ld_err_ans_i.tag == ans_tag_q));
  a_one_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_i |-> $onehot0(match));
  // A precise answer never raises the cut of an entry
  a_cut_lowers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ans_wait_q && ld_err_ans_i.precise && cut_q[ans_idx_q] |-> ans_byte_q <= cut_byte_q[ans_idx_q]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
