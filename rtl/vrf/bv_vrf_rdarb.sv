// Bank read arbiter: one read per bank and cycle, for all lanes.
// Each bank reads the EG of its oldest requesting tag, ties to the lower requester, and every other
// request for that EG shares the read. The winning word goes to the bank's read address register,
// so the data follows in the next cycle.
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
    input  rd_req_t [  NumReq-1:0]            req_i,
    input  logic    [  NumReq-1:0][      1:0] bank_i,
    input  logic    [    TagW-1:0]            head_tag_i,
    output logic    [  NumReq-1:0]            gnt_o,
    output logic    [NumBanks-1:0]            bank_rd_en_o,
    output logic    [NumBanks-1:0][AddrW-1:0] bank_rd_addr_o
);

  logic [NumReq-1:0][  TagW-1:0] req_tag;
  logic [NumReq-1:0]             wrapped;
  logic [NumReq-1:0][NumReq-1:0] tag_lt;
  logic [NumReq-1:0][NumReq-1:0] same_eg;
  logic [NumReq-1:0][NumReq-1:0] rival;
  logic [NumReq-1:0][NumReq-1:0] beats;
  logic [NumReq-1:0]             win;

  // Tag compares do not depend on the head, so they run beside the compare with the head. A tag
  // below the head has wrapped and is younger than every tag at or above it.
  for (genvar i = 0; i < NumReq; i++) begin : g_tag
    assign req_tag[i] = req_i[i].tag[TagW-1:0];
    assign wrapped[i] = (req_tag[i] < head_tag_i);
  end

  for (genvar i = 0; i < NumReq; i++) begin : g_pair
    for (genvar j = 0; j < NumReq; j++) begin : g_other
      assign tag_lt[j][i]  = (req_tag[j] < req_tag[i]);
      assign same_eg[j][i] = (req_i[j].eg == req_i[i].eg);
      assign rival[j][i]   = req_i[j].valid && (bank_i[j] == bank_i[i]);
      if (j < i) begin : g_lower
        assign beats[j][i] = ((wrapped[j] == wrapped[i]) ? tag_lt[j][i] : wrapped[i]) ||
            (req_tag[j] == req_tag[i]);
      end else begin : g_upper
        assign beats[j][i] = (wrapped[j] == wrapped[i]) ? tag_lt[j][i] : wrapped[i];
      end
    end
  end

  // Winner of each bank, and the requests that share its read
  always_comb begin
    for (int i = 0; i < NumReq; i++) begin
      win[i] = req_i[i].valid;
      for (int j = 0; j < NumReq; j++) begin
        if ((j != i) && rival[j][i] && beats[j][i]) begin
          win[i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < NumReq; i++) begin
      gnt_o[i] = 1'b0;
      for (int j = 0; j < NumReq; j++) begin
        if (win[j] && same_eg[j][i]) begin
          gnt_o[i] = req_i[i].valid;
        end
      end
    end
  end

  // A bank reads whenever it has a request, so its enable need not wait for the winner
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_comb begin
      bank_rd_en_o[b]   = 1'b0;
      bank_rd_addr_o[b] = '0;
      for (int i = 0; i < NumReq; i++) begin
        if (req_i[i].valid && (bank_i[i] == 2'(b))) begin
          bank_rd_en_o[b] = 1'b1;
        end
        if (win[i] && (bank_i[i] == 2'(b))) begin
          bank_rd_addr_o[b] = bank_rd_addr_o[b] | AddrW'(req_i[i].eg >> 2);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // One winner per bank, and a bank with a request reads
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      automatic int   winners = 0;
      automatic logic asked = 1'b0;
      for (int i = 0; i < NumReq; i++) begin
        if (req_i[i].valid && (bank_i[i] == 2'(b))) begin
          asked = 1'b1;
        end
        if (win[i] && (bank_i[i] == 2'(b))) begin
          winners++;
        end
      end
      assert (winners == (asked ? 1 : 0));
    end
  end
`endif

endmodule
