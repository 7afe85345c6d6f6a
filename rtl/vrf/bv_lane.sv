// One 64-bit lane: its slice of the register file banks and its ALU, multiplier, divider, FMA and
// FP divide datapaths. Control comes from the unit sequencers and is the same in every lane.
module bv_lane
  import bv_pkg::*;
#(
    parameter  bv_cfg_t     Cfg    = BvDefaultCfg,
    parameter  type         ctl_t  = bv_lane_ctl_t,
    parameter  type         opnd_t = bv_lane_opnd_t,
    parameter  type         res_t  = bv_lane_res_t,
    localparam int unsigned Words  = num_egs(Cfg) / NumBanks,
    localparam int unsigned AddrW  = $clog2(Words)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Register file slice
    input  logic  [NumBanks-1:0]            bank_rd_en_i,
    input  logic  [NumBanks-1:0][AddrW-1:0] bank_rd_addr_i,
    output logic  [NumBanks-1:0][     63:0] bank_rd_data_o,
    input  logic  [NumBanks-1:0]            bank_wr_en_i,
    input  logic  [NumBanks-1:0][AddrW-1:0] bank_wr_addr_i,
    input  logic  [NumBanks-1:0][      7:0] bank_wr_be_i,
    input  logic  [NumBanks-1:0][     63:0] bank_wr_data_i,
    // Integer ALU
    input  ctl_t                            alu_ctl_i,
    input  ctl_t                            alu_ctl_next_i,
    input  opnd_t                           alu_opnd_i,
    output res_t                            alu_res_o,
    // Multiplier
    input  ctl_t                            mul_ctl_i,
    input  opnd_t                           mul_opnd_i,
    output res_t                            mul_res_o,
    // Integer divider
    input  ctl_t                            div_ctl_i,
    input  opnd_t                           div_opnd_i,
    input  logic                            div_kill_i,
    output logic                            div_ready_o,
    output res_t                            div_res_o,
    // Fused multiply-add
    input  ctl_t                            fma_ctl_i,
    input  opnd_t                           fma_opnd_i,
    output res_t                            fma_res_o,
    // FP divide and square root
    input  ctl_t                            fdiv_ctl_i,
    input  opnd_t                           fdiv_opnd_i,
    input  logic                            fdiv_kill_i,
    output logic                            fdiv_ready_o,
    output res_t                            fdiv_res_o
);

  // Banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    bv_ram_1r1w #(
        .Words(Words),
        .Width(64)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (bank_rd_en_i[b]),
        .rd_addr_i(bank_rd_addr_i[b]),
        .rd_data_o(bank_rd_data_o[b]),
        .wr_en_i  (bank_wr_en_i[b]),
        .wr_addr_i(bank_wr_addr_i[b]),
        .wr_be_i  (bank_wr_be_i[b]),
        .wr_data_i(bank_wr_data_i[b])
    );
  end

  // Datapaths
  bv_alu_lane #(
      .ctl_t (ctl_t),
      .opnd_t(opnd_t),
      .res_t (res_t)
  ) u_alu_lane (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctl_i     (alu_ctl_i),
      .ctl_next_i(alu_ctl_next_i),
      .opnd_i    (alu_opnd_i),
      .res_o     (alu_res_o)
  );

  bv_mul_lane #(
      .ctl_t (ctl_t),
      .opnd_t(opnd_t),
      .res_t (res_t)
  ) u_mul_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl_i (mul_ctl_i),
      .opnd_i(mul_opnd_i),
      .res_o (mul_res_o)
  );

  bv_div_lane #(
      .ctl_t (ctl_t),
      .opnd_t(opnd_t),
      .res_t (res_t)
  ) u_div_lane (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ctl_i  (div_ctl_i),
      .opnd_i (div_opnd_i),
      .ready_o(div_ready_o),
      .kill_i (div_kill_i),
      .res_o  (div_res_o)
  );

  bv_fma_lane #(
      .ctl_t (ctl_t),
      .opnd_t(opnd_t),
      .res_t (res_t)
  ) u_fma_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl_i (fma_ctl_i),
      .opnd_i(fma_opnd_i),
      .res_o (fma_res_o)
  );

  bv_fdiv_lane #(
      .ctl_t (ctl_t),
      .opnd_t(opnd_t),
      .res_t (res_t)
  ) u_fdiv_lane (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ctl_i  (fdiv_ctl_i),
      .opnd_i (fdiv_opnd_i),
      .ready_o(fdiv_ready_o),
      .kill_i (fdiv_kill_i),
      .res_o  (fdiv_res_o)
  );

`ifndef SYNTHESIS
  a_div_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_ctl_i.valid |-> div_ready_o);
  a_fdiv_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_ctl_i.valid |-> fdiv_ready_o);
`endif

endmodule
