// Read crossbar of the register file.
// A bank read returns the stored word with the parked entry and this cycle's writes laid over it,
// oldest first, so a read of a partly written or parked EG sees every byte written before it. Each
// requester then takes its bank's data, a forwarded fixed write (old protocol), or the whole write
// of its EG in this cycle (write-through).
module bv_vrf_rdxbar
  import bv_pkg::*;
  import bv_seq_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         rd_req_t = bv_vrf_rd_req_t,
    parameter  int unsigned NumReq   = NumUnits * NumOperands,
    localparam int unsigned Dlen     = dlen(Cfg),
    localparam int unsigned Lanes    = Cfg.Lanes,
    localparam int unsigned Words    = num_egs(Cfg) / NumBanks,
    localparam int unsigned AddrW    = $clog2(Words),
    localparam int unsigned UnitW    = $clog2(NumUnits),
    localparam int unsigned EgW      = SeqEgW
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Bank reads
    input  logic    [NumBanks-1:0]                     bank_rd_en_i,
    input  logic    [NumBanks-1:0][   AddrW-1:0]       bank_rd_addr_i,
    input  logic    [   Lanes-1:0][NumBanks-1:0][63:0] bank_rd_data_i,
    // Writes of this cycle and the parked entry of each bank
    input  logic    [NumBanks-1:0]                     first_valid_i,
    input  logic    [NumBanks-1:0][     EgW-1:0]       first_eg_i,
    input  logic    [NumBanks-1:0]                     first_full_i,
    input  logic    [NumBanks-1:0][    Dlen-1:0]       first_data_i,
    input  logic    [NumBanks-1:0][  Dlen/8-1:0]       first_be_i,
    input  logic    [NumBanks-1:0]                     second_valid_i,
    input  logic    [NumBanks-1:0][     EgW-1:0]       second_eg_i,
    input  logic    [NumBanks-1:0]                     second_full_i,
    input  logic    [NumBanks-1:0][    Dlen-1:0]       second_data_i,
    input  logic    [NumBanks-1:0][  Dlen/8-1:0]       second_be_i,
    input  logic    [NumBanks-1:0]                     buf_valid_i,
    input  logic    [NumBanks-1:0][     EgW-1:0]       buf_eg_i,
    input  logic    [NumBanks-1:0][    Dlen-1:0]       buf_data_i,
    input  logic    [NumBanks-1:0][  Dlen/8-1:0]       buf_be_i,
    // Reads leaving for a bank or a forward in this cycle, one per requester
    input  logic    [  NumReq-1:0]                     sel_valid_i,
    input  logic    [  NumReq-1:0][         1:0]       sel_bank_i,
    input  logic    [  NumReq-1:0]                     fwd_i,
    input  logic    [  NumReq-1:0][   UnitW-1:0]       fwd_unit_i,
    input  logic    [NumUnits-1:0][    Dlen-1:0]       wr_data_i,
    // Write-through requests of this cycle
    input  rd_req_t [  NumReq-1:0]                     wt_req_i,
    output logic    [  NumReq-1:0]                     wt_hit_o,
    output logic    [  NumReq-1:0][    Dlen-1:0]       wt_data_o,
    output logic    [  NumReq-1:0][    Dlen-1:0]       rd_data_o
);

  logic [NumBanks-1:0][AddrW-1:0] rd_word_q;
  logic [NumBanks-1:0][ Dlen-1:0] bank_data;
  logic [  NumReq-1:0][      1:0] rd_bank_q;
  logic [  NumReq-1:0]            fwd_q;
  logic [  NumReq-1:0][UnitW-1:0] fwd_unit_q;

  // Stored word, then the parked entry, then the first and second write of this cycle. The bank
  // forwards only its port write, so the others must be laid over here.
  for (genvar b = 0; b < NumBanks; b++) begin : g_merge
    logic buf_hit;
    logic first_hit;
    logic second_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_word_q[b] <= '0;
      end else if (bank_rd_en_i[b]) begin
        rd_word_q[b] <= bank_rd_addr_i[b];
      end
    end

    assign buf_hit    = buf_valid_i[b] && (AddrW'(buf_eg_i[b] >> 2) == rd_word_q[b]);
    assign first_hit  = first_valid_i[b] && (AddrW'(first_eg_i[b] >> 2) == rd_word_q[b]);
    assign second_hit = second_valid_i[b] && (AddrW'(second_eg_i[b] >> 2) == rd_word_q[b]);

    always_comb begin
      for (int j = 0; j < Lanes; j++) begin
        bank_data[b][j*64+:64] = bank_rd_data_i[j][b];
      end
      for (int k = 0; k < Dlen / 8; k++) begin
        if (buf_hit && buf_be_i[b][k]) begin
          bank_data[b][k*8+:8] = buf_data_i[b][k*8+:8];
        end
        if (first_hit && first_be_i[b][k]) begin
          bank_data[b][k*8+:8] = first_data_i[b][k*8+:8];
        end
        if (second_hit && second_be_i[b][k]) begin
          bank_data[b][k*8+:8] = second_data_i[b][k*8+:8];
        end
      end
    end
  end

  // Bank read and forward data, a cycle after the read left
  for (genvar r = 0; r < NumReq; r++) begin : g_rd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q[r]  <= '0;
        fwd_q[r]      <= 1'b0;
        fwd_unit_q[r] <= '0;
      end else begin
        fwd_q[r] <= sel_valid_i[r] && fwd_i[r];
        if (sel_valid_i[r]) begin
          rd_bank_q[r]  <= sel_bank_i[r];
          fwd_unit_q[r] <= fwd_unit_i[r];
        end
      end
    end

    assign rd_data_o[r] = fwd_q[r] ? wr_data_i[fwd_unit_q[r]] : bank_data[rd_bank_q[r]];
  end

  // Write-through: the whole write of the EG this cycle, the later of two if both hit. An EG sits
  // in one bank only, so we compare it with every bank's writes and need not find its bank first.
  for (genvar r = 0; r < NumReq; r++) begin : g_wt
    logic [NumBanks-1:0] first_wt;
    logic [NumBanks-1:0] second_wt;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign first_wt[b] = first_valid_i[b] && first_full_i[b] &&
          (first_eg_i[b] == wt_req_i[r].eg) && !second_wt[b];
      assign second_wt[b] = second_valid_i[b] && second_full_i[b] &&
          (second_eg_i[b] == wt_req_i[r].eg);
    end

    assign wt_hit_o[r] = (first_wt != '0) || (second_wt != '0);

    always_comb begin
      wt_data_o[r] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        wt_data_o[r] = wt_data_o[r] | ({Dlen{first_wt[b]}} & first_data_i[b]) |
            ({Dlen{second_wt[b]}} & second_data_i[b]);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < NumReq; r++) begin : g_sva
    a_sel_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sel_valid_i[r]));
  end
`endif

endmodule
