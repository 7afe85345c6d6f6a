// Bank read arbiter: one read per bank and cycle, for all lanes.
// Each bank reads the EG of its oldest requesting tag, and every other request for that EG shares
// the read. The winning word goes to the bank's read address register, so the data follows in the
// next cycle.
module bv_vrf_rdarb
  import bv_pkg::*;
#(
    parameter  bv_cfg_t     Cfg      = BvDefaultCfg,
    parameter  type         rd_req_t = bv_vrf_rd_req_t,
    parameter  int unsigned NumReq   = NumUnits * NumOperands,
    localparam int unsigned Words    = num_egs(Cfg) / NumBanks,
    localparam int unsigned AddrW    = $clog2(Words),
    localparam int unsigned TagW     = tag_w(Cfg)
) (
    input  rd_req_t [  NumReq-1:0]           req_i,
    input  logic    [  NumReq-1:0][     1:0] bank_i,
    input  logic    [    TagW-1:0]           head_tag_i,
    output logic    [  NumReq-1:0]           gnt_o,
    output logic    [NumBanks-1:0]           bank_rd_en_o,
    output logic    [NumBanks-1:0][AddrW-1:0] bank_rd_addr_o
);

  localparam int unsigned EgW = $bits(req_i[0].eg);

  logic [  NumReq-1:0][TagW-1:0] req_tag;
  logic [NumBanks-1:0][ EgW-1:0] win_eg;
  logic [NumBanks-1:0][NumReq-1:0] bank_win;

  for (genvar r = 0; r < NumReq; r++) begin : g_tag
    assign req_tag[r] = req_i[r].tag[TagW-1:0];
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumReq-1:0] bank_req;

    for (genvar r = 0; r < NumReq; r++) begin : g_bank_req
      assign bank_req[r] = req_i[r].valid && (bank_i[r] == 2'(b));
    end

    bv_age_arb #(
        .N   (NumReq),
        .TagW(TagW)
    ) u_arb (
        .req_i (bank_req),
        .tag_i (req_tag),
        .head_i(head_tag_i),
        .gnt_o (bank_win[b])
    );

    always_comb begin
      win_eg[b] = '0;
      for (int r = 0; r < NumReq; r++) begin
        if (bank_win[b][r]) begin
          win_eg[b] = req_i[r].eg;
        end
      end
    end

    assign bank_rd_en_o[b]   = (bank_req != '0);
    assign bank_rd_addr_o[b] = AddrW'(win_eg[b] >> 2);
  end

  // Shared reads of the winning EG
  for (genvar r = 0; r < NumReq; r++) begin : g_gnt
    assign gnt_o[r] = req_i[r].valid && bank_rd_en_o[bank_i[r]] && (win_eg[bank_i[r]] == req_i[r].eg);
  end

`ifndef SYNTHESIS
  // Every bank with a request reads, and its winner is among the requests it serves
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      assert (!bank_rd_en_o[b] || ((bank_win[b] & gnt_o) == bank_win[b]));
    end
  end
`endif

endmodule
