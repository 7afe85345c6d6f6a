// Committed vtype, vl, vstart, vxrm and vxsat, and the bus-error syndrome CSR
module bv_commit_csr
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
  import bv_mem_pkg::*;
#(
    parameter bv_cfg_t Cfg      = BvDefaultCfg,
    parameter type     info_t   = bv_cm_info_t,
    parameter type     buserr_t = bv_buserr_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             commit_i,
    input  logic             fault_i,
    // Commit reads the vector-state fields of the candidate entry
    // verilator lint_off UNUSEDSIGNAL
    input  info_t            cand_info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             cand_trim_i,
    input  logic      [ 9:0] cand_stop_i,
    input  logic             cand_vxsat_i,
    input  logic             retire_vxsat_i,
    input  buserr_t          buserr_i,
    output bv_vtype_t        vtype_o,
    output logic      [ 9:0] vl_o,
    output logic      [ 9:0] vstart_o,
    output logic      [ 1:0] vxrm_o,
    output logic             vxsat_o,
    output logic      [63:0] syndrome_o
);

  bv_vtype_t        vtype_q;
  logic      [ 9:0] vl_q;
  logic      [ 9:0] vstart_q;
  logic      [ 1:0] vxrm_q;
  logic             vxsat_q;
  logic      [63:0] syndrome_q;
  logic             clear_syndrome;

  // Committed copies and accrued vxsat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtype_q <= '{vill: 1'b1, default: '0};
      vl_q <= '0;
      vstart_q <= '0;
      vxrm_q <= '0;
      vxsat_q <= 1'b0;
    end else begin
      if (retire_vxsat_i) begin
        vxsat_q <= 1'b1;
      end
      if (fault_i) begin
        vstart_q <= cand_stop_i;
        if (cand_vxsat_i) begin
          vxsat_q <= 1'b1;
        end
      end
      if (commit_i) begin
        if (cand_info_i.set_vtype) begin
          vtype_q <= cand_info_i.new_vtype;
        end
        if (cand_info_i.set_vl) begin
          vl_q <= cand_info_i.new_vl;
        end
        if (cand_info_i.fof && cand_trim_i) begin
          vl_q <= cand_stop_i;
        end
        if (cand_info_i.set_vxrm) begin
          vxrm_q <= cand_info_i.new_vxrm;
        end
        if (cand_info_i.set_vxsat) begin
          vxsat_q <= cand_info_i.new_vxsat;
        end
        if (cand_info_i.set_vstart) begin
          vstart_q <= cand_info_i.new_vstart;
        end else if (!cand_info_i.keep_vstart) begin
          vstart_q <= '0;
        end
      end
    end
  end

  // Bus-error syndrome; an error in the cycle a CSR write clears it is latched
  assign clear_syndrome = commit_i && cand_info_i.clr_buserr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
    end else if (buserr_i.valid && (!syndrome_q[SynValidBit] || clear_syndrome)) begin
      syndrome_q <= '0;
      syndrome_q[SynValidBit] <= 1'b1;
      syndrome_q[SynWriteBit] <= buserr_i.write;
      syndrome_q[SynRespLsb+:2] <= buserr_i.resp;
      syndrome_q[SynAddrW-1:0] <= buserr_i.addr[SynAddrW-1:0];
    end else if (clear_syndrome) begin
      syndrome_q <= '0;
    end
  end

  assign vtype_o = vtype_q;
  assign vl_o = vl_q;
  assign vstart_o = vstart_q;
  assign vxrm_o = vxrm_q;
  assign vxsat_o = vxsat_q;
  assign syndrome_o = syndrome_q;

`ifndef SYNTHESIS
  a_commit_or_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && fault_i));
  a_vstart_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(vstart_q) < Cfg.Vlen);
`endif

endmodule
