// Register-file and scoreboard stand-in for the cross-lane unit testbenches
module tb_xlane_vrf
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input int unsigned gnt_percent_i,
    input int unsigned ok_percent_i,
    input logic wr_hold_i,  // no write port grant
    input bv_sb_query_t sb_query_i,
    // release_v0 is left to fin here
    // verilator lint_off UNUSEDSIGNAL
    input bv_sb_rd_prog_t sb_rd_prog_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic sb_ok_o,
    input bv_sb_query_t sb_wr_query_i,
    output logic sb_wr_ok_o,
    input bv_vrf_rd_req_t [NumOperands-1:0] rd_req_i,
    output logic [NumOperands-1:0] rd_gnt_o,
    output logic [NumOperands-1:0][bv_pkg::dlen(Cfg)-1:0] rd_data_o,
    input bv_vrf_wr_ann_t wr_req_i,
    output logic wr_req_gnt_o,
    input bv_vrf_wr_ann_t wr_ann_i,
    output logic wr_gnt_o,
    input logic [bv_pkg::dlen(Cfg)-1:0] wr_data_i,
    input logic [bv_pkg::dlen(Cfg)/8-1:0] wr_be_i,
    output logic [Cfg.Vlen-1:0] v0_o,
    input logic track_i,  // a uop enters the unit
    input logic [3:0] track_tag_i,
    input logic [bv_pkg::num_egs(Cfg)-1:0] track_rd_i,
    input logic [bv_pkg::num_egs(Cfg)-1:0] track_wr_i,
    input logic [Cfg.Window-1:0] kill_i,
    input bv_sb_fin_t fin_i,
    input logic load_i,
    input logic [31:0][Cfg.Vlen-1:0] load_regs_i,
    output int unsigned errors_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned Epr = bv_pkg::egs_per_reg(Cfg);
  localparam int unsigned NumEgs = bv_pkg::num_egs(Cfg);

  // Indexed by the whole 7-bit EG field; accesses past NumEgs are reported as errors
  logic           [       Dlen-1:0]      mem                                        [128];

  logic           [NumOperands-1:0]      gnt_roll_q;
  logic                                  wr_roll_q;
  logic                                  ok_roll_q;
  logic           [NumOperands-1:0]      rd_pend_q;
  logic           [NumOperands-1:0][6:0] rd_eg_q;
  logic                                  wr_pend_q;
  logic           [            6:0]      wr_eg_q;
  logic                                  early_q;
  bv_vrf_wr_ann_t                        early_req_q;
  logic                                  wr_dead_q;  // the announced tag was killed
  logic           [            3:0]      wr_tag_q;
  int unsigned                           errors_q;
  logic           [           15:0]      dead_q;
  logic           [            1:0][6:0] floor_q                                    [ 16];
  logic           [           15:0]      gone_q;
  logic           [          127:0]      wr_ok_set_q                                [ 16];

  assign errors_o = errors_q;

  // Random stalls, drawn once per cycle
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumOperands; s++) begin
      gnt_roll_q[s] <= ($urandom_range(99) < gnt_percent_i);
    end
    wr_roll_q <= ($urandom_range(99) < gnt_percent_i);
    ok_roll_q <= ($urandom_range(99) < ok_percent_i);
  end

  // Hazards against older tags still in the unit, taken over whole register groups
  logic        [ 15:0] live_q;
  int unsigned         age_q      [16];
  logic        [127:0] rd_set_q   [16];
  logic        [127:0] wr_set_q   [16];
  int unsigned         next_age_q;
  logic                hazard;
  logic                wr_hazard;

  always_comb begin
    hazard = 1'b0;
    for (int t = 0; t < 16; t++) begin
      if (live_q[t] && (age_q[t] < age_q[sb_query_i.tag]) && (t != 32'(sb_query_i.tag))) begin
        if (sb_query_i.rd_use[OpndVs1] && wr_set_q[t][sb_query_i.eg_vs1]) hazard = 1'b1;
        if (sb_query_i.rd_use[OpndVs2] && wr_set_q[t][sb_query_i.eg_vs2]) hazard = 1'b1;
        if (sb_query_i.rd_use[OpndVd] && wr_set_q[t][sb_query_i.eg_vd_rd]) hazard = 1'b1;
        if (sb_query_i.rd_use[3] && (wr_set_q[t][Epr-1:0] != '0)) hazard = 1'b1;
        if (sb_query_i.wr_use && (wr_set_q[t][sb_query_i.eg_wr] || rd_set_q[t][sb_query_i.eg_wr]))
          hazard = 1'b1;
      end
    end
  end

  always_comb begin
    wr_hazard = 1'b0;
    for (int t = 0; t < 16; t++) begin
      if (live_q[t] && (age_q[t] < age_q[sb_wr_query_i.tag]) && (t != 32'(sb_wr_query_i.tag))) begin
        if (wr_set_q[t][sb_wr_query_i.eg_wr] || rd_set_q[t][sb_wr_query_i.eg_wr]) wr_hazard = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      next_age_q <= 1;
    end else begin
      for (int t = 0; t < 16; t++) begin
        if (kill_i[t] || (fin_i.valid && (32'(fin_i.tag) == t))) begin
          live_q[t] <= 1'b0;
        end
      end
      if (track_i) begin
        live_q[track_tag_i]   <= 1'b1;
        age_q[track_tag_i]    <= next_age_q;
        rd_set_q[track_tag_i] <= 128'(track_rd_i);
        wr_set_q[track_tag_i] <= 128'(track_wr_i);
        next_age_q            <= next_age_q + 1;
      end
    end
  end

  assign sb_ok_o = sb_query_i.valid && ok_roll_q && !hazard;
  assign sb_wr_ok_o = sb_wr_query_i.valid && sb_wr_query_i.wr_use && ok_roll_q && !wr_hazard;

  for (genvar s = 0; s < NumOperands; s++) begin : g_slot
    assign rd_gnt_o[s] = rd_req_i[s].valid && gnt_roll_q[s];
  end
  // The write port is granted a cycle before the announce, which is then granted already
  assign wr_req_gnt_o = wr_req_i.valid && wr_roll_q && !wr_hold_i;
  assign wr_gnt_o = wr_ann_i.valid && early_q;

  // Read data one cycle after the grant, with the write of that cycle forwarded
  always_comb begin
    for (int s = 0; s < NumOperands; s++) begin
      rd_data_o[s] = 'x;
      if (rd_pend_q[s]) begin
        rd_data_o[s] = mem[rd_eg_q[s]];
        if (wr_pend_q && (wr_eg_q == rd_eg_q[s])) begin
          for (int b = 0; b < Dlen / 8; b++) begin
            if (wr_be_i[b]) begin
              rd_data_o[s][b*8+:8] = wr_data_i[b*8+:8];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
      wr_pend_q <= 1'b0;
      early_q   <= 1'b0;
      wr_dead_q <= 1'b0;
      dead_q    <= '0;
      gone_q    <= '0;
      for (int t = 0; t < 16; t++) begin
        floor_q[t]     <= '0;
        wr_ok_set_q[t] <= '0;
      end
      errors_q <= 0;
    end else begin
      for (int s = 0; s < NumOperands; s++) begin
        rd_pend_q[s] <= rd_gnt_o[s];
        rd_eg_q[s]   <= rd_req_i[s].eg;
        if (rd_req_i[s].valid && (32'(rd_req_i[s].eg) >= NumEgs)) begin
          $display("ERROR: read of EG %0d outside the register file", rd_req_i[s].eg);
          errors_q <= errors_q + 1;
        end
      end
      // A killed tag requests and announces nothing after its kill
      for (int t = 0; t < 16; t++) begin
        if (kill_i[t]) begin
          dead_q[t] <= 1'b1;
        end else if (track_i && (32'(track_tag_i) == t)) begin
          dead_q[t] <= 1'b0;
        end
      end
      if (wr_ann_i.valid && dead_q[wr_ann_i.tag]) begin
        $display("ERROR: write announce of killed tag %0d", wr_ann_i.tag);
        errors_q <= errors_q + 1;
      end
      if (wr_req_i.valid && (dead_q[wr_req_i.tag] || kill_i[wr_req_i.tag])) begin
        $display("ERROR: write request of killed tag %0d", wr_req_i.tag);
        errors_q <= errors_q + 1;
      end

      // Every announce follows its granted request, which is never withdrawn
      early_q     <= wr_req_gnt_o;
      early_req_q <= wr_req_i;
      if (wr_ann_i.valid && !early_q) begin
        $display("ERROR: tag %0d announces EG %0d without a granted request", wr_ann_i.tag,
                 wr_ann_i.eg);
        errors_q <= errors_q + 1;
      end
      if (early_q && !(wr_ann_i.valid && (wr_ann_i.tag == early_req_q.tag)
                       && (wr_ann_i.eg == early_req_q.eg))) begin
        $display("ERROR: granted write of tag %0d EG %0d not announced", early_req_q.tag,
                 early_req_q.eg);
        errors_q <= errors_q + 1;
      end

      // A tag killed between its announce and its data writes no byte
      wr_tag_q  <= wr_ann_i.tag;
      wr_dead_q <= wr_gnt_o && kill_i[wr_ann_i.tag];
      if (wr_pend_q && (wr_dead_q || kill_i[wr_tag_q]) && (wr_be_i != '0)) begin
        $display("ERROR: write of killed tag %0d", wr_tag_q);
        errors_q <= errors_q + 1;
      end
      for (int s = 0; s < NumOperands; s++) begin
        if (rd_req_i[s].valid && dead_q[rd_req_i[s].tag]) begin
          $display("ERROR: read request of killed tag %0d", rd_req_i[s].tag);
          errors_q <= errors_q + 1;
        end
      end
      if (sb_query_i.valid && dead_q[sb_query_i.tag]) begin
        $display("ERROR: scoreboard query of killed tag %0d", sb_query_i.tag);
        errors_q <= errors_q + 1;
      end
      // No read progress once the tag is killed or finished, since its tag may be in use again
      for (int t = 0; t < 16; t++) begin
        if (kill_i[t] || (fin_i.valid && (32'(fin_i.tag) == t))) begin
          gone_q[t] <= 1'b1;
        end else if (track_i && (32'(track_tag_i) == t)) begin
          gone_q[t] <= 1'b0;
        end
      end
      if (sb_rd_prog_i.valid && gone_q[sb_rd_prog_i.tag]) begin
        $display("ERROR: read progress of tag %0d after its kill or finish", sb_rd_prog_i.tag);
        errors_q <= errors_q + 1;
      end

      // Every announced write was answered ok before
      for (int t = 0; t < 16; t++) begin
        if (track_i && (32'(track_tag_i) == t)) begin
          wr_ok_set_q[t] <= '0;
        end
      end
      if (sb_wr_ok_o) begin
        wr_ok_set_q[sb_wr_query_i.tag][sb_wr_query_i.eg_wr] <= 1'b1;
      end
      if (sb_ok_o && sb_query_i.wr_use) begin
        wr_ok_set_q[sb_query_i.tag][sb_query_i.eg_wr] <= 1'b1;
      end
      if (wr_ann_i.valid && !wr_ok_set_q[wr_ann_i.tag][wr_ann_i.eg]) begin
        $display("ERROR: tag %0d announces EG %0d without an ok write answer", wr_ann_i.tag,
                 wr_ann_i.eg);
        errors_q <= errors_q + 1;
      end

      // Read progress only climbs, and no EG below it is read again
      for (int t = 0; t < 16; t++) begin
        if (track_i && (32'(track_tag_i) == t)) begin
          floor_q[t] <= '0;
        end
      end
      if (sb_rd_prog_i.valid && (sb_rd_prog_i.opnd != OpndVd)) begin
        if (sb_rd_prog_i.next_eg < floor_q[sb_rd_prog_i.tag][sb_rd_prog_i.opnd[0]]) begin
          $display("ERROR: read progress of tag %0d went back", sb_rd_prog_i.tag);
          errors_q <= errors_q + 1;
        end
        floor_q[sb_rd_prog_i.tag][sb_rd_prog_i.opnd[0]] <= sb_rd_prog_i.next_eg;
      end
      for (int s = 0; s < 2; s++) begin
        if (rd_req_i[s].valid && (rd_req_i[s].eg < floor_q[rd_req_i[s].tag][s])) begin
          $display("ERROR: tag %0d reads EG %0d below its released progress %0d", rd_req_i[s].tag,
                   rd_req_i[s].eg, floor_q[rd_req_i[s].tag][s]);
          errors_q <= errors_q + 1;
        end
      end
      wr_pend_q <= wr_gnt_o;
      wr_eg_q   <= wr_ann_i.eg;
      if (wr_ann_i.valid && (32'(wr_ann_i.eg) >= NumEgs)) begin
        $display("ERROR: write of EG %0d outside the register file", wr_ann_i.eg);
        errors_q <= errors_q + 1;
      end
      if (!wr_pend_q && (wr_be_i != '0)) begin
        $display("ERROR: byte enables without a granted write");
        errors_q <= errors_q + 1;
      end
      if (load_i) begin
        for (int r = 0; r < 32; r++) begin
          for (int h = 0; h < Epr; h++) begin
            mem[r*Epr+h] <= load_regs_i[r][h*Dlen+:Dlen];
          end
        end
      end else if (wr_pend_q) begin
        for (int b = 0; b < Dlen / 8; b++) begin
          if (wr_be_i[b]) begin
            mem[wr_eg_q][b*8+:8] <= wr_data_i[b*8+:8];
          end
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < Epr; h++) begin
      v0_o[h*Dlen+:Dlen] = mem[h];
    end
  end

  // Architectural register access for the testbench
  function automatic logic [Cfg.Vlen-1:0] get_reg(int unsigned r);
    logic [Cfg.Vlen-1:0] v;
    for (int h = 0; h < Epr; h++) begin
      v[h*Dlen+:Dlen] = mem[r*Epr+h];
    end
    return v;
  endfunction

endmodule
