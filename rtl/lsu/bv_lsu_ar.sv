// Read burst generator. It cuts the beats of one load into INCR bursts of at most 16 beats that
// never cross a page, one request per cycle, and stops early when the load is aborted.
module bv_lsu_ar #(
    parameter bv_pkg::bv_cfg_t Cfg = bv_pkg::BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [$clog2(Cfg.PtqDepth)-1:0] start_idx_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] start_tag_i,
    input logic [11:0] base_i,  // page offset of the base
    input logic [bv_lsu_pkg::ByteW-1:0] r0_i,
    input logic [bv_lsu_pkg::ByteW-1:0] rlim_i,
    input logic none_i,
    input logic cross_i,
    input logic [bv_lsu_pkg::ByteW-1:0] split_i,
    input logic [1:0][bv_lsu_pkg::PpnW-1:0] ppn_i,

    input logic abort_i,  // the entry in work is aborting
    input logic kill_i,   // the entry in work is killed

    output logic                             ar_valid_o,
    input  logic                             ar_ready_i,
    output logic [                     63:0] ar_addr_o,
    output logic [bv_mem_pkg::MemBurstW-1:0] ar_len_o,
    output logic [   bv_pkg::tag_w(Cfg)-1:0] ar_tag_o,
    output logic [ bv_mem_pkg::MemBeatW-1:0] ar_beat_o,

    output logic                            busy_o,
    output logic [$clog2(Cfg.PtqDepth)-1:0] idx_o,
    output logic                            req_o,     // a burst left, ending at last_o
    output logic [   bv_lsu_pkg::BeatW-1:0] last_o,
    output logic                            done_o,    // no more bursts for the entry
    output logic                            stopped_o  // ended by an abort
);

  import bv_lsu_pkg::*;

  localparam int unsigned BeatBytes = bv_pkg::dlen(Cfg) / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  logic                                      busy_q;
  logic [$clog2(Cfg.PtqDepth)-1:0]           idx_q;
  logic [  bv_pkg::tag_w(Cfg)-1:0]           tag_q;
  logic [               BeatW-1:0]           cur_q;
  logic [               BeatW-1:0]           end_q;
  logic [               BeatW-1:0]           page_q;  // first beat of the second page
  logic                                      cross_q;
  logic [                    11:0]           beat0_q;  // page offset of beat 0
  logic [                     1:0][PpnW-1:0] ppn_q;

  logic [           BeatShift-1:0]           offset;
  logic [               ByteW-1:0]           first_byte;
  logic [               ByteW-1:0]           last_byte;
  logic [               ByteW-1:0]           page_byte;
  logic [               BeatW-1:0]           burst_end;
  logic [               BeatW-1:0]           cap;
  logic [                    11:0]           beat_va;
  logic                                      second_page;

  assign offset     = base_i[BeatShift-1:0];
  assign first_byte = ByteW'(offset) + r0_i;
  assign last_byte  = ByteW'(offset) + rlim_i - 1'b1;
  assign page_byte  = ByteW'(offset) + split_i;

  // Burst from the current beat
  always_comb begin
    cap       = cur_q + BeatW'(MaxBeats - 1);
    burst_end = end_q;
    if (cross_q && (cur_q < page_q) && (page_q - 1'b1 < burst_end)) begin
      burst_end = page_q - 1'b1;
    end
    if (cap < burst_end) begin
      burst_end = cap;
    end
  end

  assign second_page = cross_q && (cur_q >= page_q);
  assign beat_va     = beat0_q + (12'(cur_q) << BeatShift);

  assign ar_valid_o  = busy_q && !abort_i && !kill_i;
  assign ar_addr_o   = {8'(0), ppn_q[second_page], beat_va};
  assign ar_len_o    = bv_mem_pkg::MemBurstW'(burst_end - cur_q);
  assign ar_tag_o    = tag_q;
  assign ar_beat_o   = bv_mem_pkg::MemBeatW'(cur_q);

  assign busy_o      = busy_q;
  assign idx_o       = idx_q;
  assign req_o       = ar_valid_o && ar_ready_i;
  assign last_o      = burst_end;
  // An abort ends the entry whatever the ready, so the last burst's end needs no request term
  assign done_o      = busy_q && !kill_i && (abort_i || (ar_ready_i && (burst_end == end_q)));
  assign stopped_o   = busy_q && !kill_i && abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      idx_q   <= '0;
      tag_q   <= '0;
      cur_q   <= '0;
      end_q   <= '0;
      page_q  <= '0;
      cross_q <= 1'b0;
      beat0_q <= '0;
      ppn_q   <= '0;
    end else begin
      if (start_i && !none_i) begin
        busy_q  <= 1'b1;
        idx_q   <= start_idx_i;
        tag_q   <= start_tag_i;
        cur_q   <= BeatW'(first_byte >> BeatShift);
        end_q   <= BeatW'(last_byte >> BeatShift);
        page_q  <= BeatW'(page_byte >> BeatShift);
        cross_q <= cross_i;
        beat0_q <= {base_i[11:BeatShift], BeatShift'(0)};
        ppn_q   <= ppn_i;
      end else if (busy_q) begin
        if (done_o || kill_i) begin
          busy_q <= 1'b0;
        end else if (req_o) begin
          cur_q <= burst_end + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The assertions sample the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  a_len_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (burst_end >= cur_q) && (burst_end - cur_q < BeatW'(MaxBeats)));
  a_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && cross_q && (cur_q < page_q) |-> burst_end < page_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
