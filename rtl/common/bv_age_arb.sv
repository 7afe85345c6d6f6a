// Oldest-first arbiter: grants the valid requester whose tag is nearest the window head
module bv_age_arb #(
  parameter int unsigned N    = 4,
  parameter int unsigned TagW = 4
) (
  input  logic [N-1:0]           req_i,
  input  logic [N-1:0][TagW-1:0] tag_i,
  input  logic [TagW-1:0]        head_i,
  output logic [N-1:0]           gnt_o
);

  logic [N-1:0][TagW-1:0] age;

  for (genvar i = 0; i < N; i++) begin : g_age
    assign age[i] = tag_i[i] - head_i;
  end

  // Requester i wins if no valid requester is older, ties to the lower index
  always_comb begin
    for (int i = 0; i < N; i++) begin
      gnt_o[i] = req_i[i];
      for (int j = 0; j < N; j++) begin
        if (j != i && req_i[j]) begin
          if ((age[j] < age[i]) || ((age[j] == age[i]) && (j < i))) begin
            gnt_o[i] = 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert ($onehot0(gnt_o));
    assert ((req_i == '0) || (gnt_o != '0));
  end
`endif

endmodule
