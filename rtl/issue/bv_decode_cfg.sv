// vset* and vector CSR instructions: new vtype and vl, CSR read value and write value
module bv_decode_cfg
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input  logic      [31:7] insn_i,
    input  logic      [63:0] rs1_i,
    input  logic      [63:0] rs2_i,
    input  bv_vtype_t        vtype_i,
    input  logic      [ 9:0] vl_i,
    input  logic      [ 9:0] vstart_i,
    input  logic      [ 1:0] vxrm_i,
    input  logic             vxsat_i,
    input  logic      [63:0] buserr_syn_i,
    output logic             cfg_bad_o,
    output bv_vtype_t        cfg_vtype_o,
    output logic      [ 9:0] cfg_vl_o,
    output logic             csr_bad_o,
    output logic             csr_write_o,
    output logic      [63:0] csr_old_o,
    output logic      [ 9:0] csr_new_o,
    output logic             csr_waits_o
);

  localparam logic [63:0] Vlenb = 64'(Cfg.Vlen / 8);

  // VLMAX for a vtype, 0 when the vtype is unsupported
  function automatic logic [10:0] vlmax_of(logic [1:0] vsew, logic [2:0] vlmul);
    logic [10:0] per_reg;
    logic [10:0] vlmax;
    per_reg = 11'(Cfg.Vlen >> 3) >> vsew;
    unique case (vlmul)
      3'b000:  vlmax = per_reg;
      3'b001:  vlmax = per_reg << 1;
      3'b010:  vlmax = per_reg << 2;
      3'b011:  vlmax = per_reg << 3;
      3'b101:  vlmax = per_reg >> 3;
      3'b110:  vlmax = per_reg >> 2;
      3'b111:  vlmax = per_reg >> 1;
      default: vlmax = '0;
    endcase
    return vlmax;
  endfunction

  logic      [ 4:0] rd_field;
  logic      [ 2:0] funct3;
  logic      [ 4:0] rs1_field;
  logic      [11:0] csr_addr;
  logic             cfg_bad;
  bv_vtype_t        cfg_vtype;
  logic      [ 9:0] cfg_vl;
  logic             csr_bad;
  logic             csr_write;
  logic      [63:0] csr_old;
  logic      [ 9:0] csr_new;
  logic             csr_waits;

  assign rd_field = insn_i[11:7];
  assign funct3 = insn_i[14:12];
  assign rs1_field = insn_i[19:15];
  assign csr_addr = insn_i[31:20];

  // vset* family

  always_comb begin
    logic [63:0] vtype_raw;
    logic        reserved_bits;
    logic        unsupported;
    logic [10:0] vlmax;
    logic [63:0] avl;
    logic        keep_vl;
    logic        max_vl;

    cfg_bad = 1'b0;
    avl = rs1_i;
    keep_vl = 1'b0;
    max_vl = 1'b0;
    if (!insn_i[31]) begin
      vtype_raw = 64'(insn_i[30:20]);
      keep_vl = (rs1_field == '0) && (rd_field == '0);
      max_vl = (rs1_field == '0) && (rd_field != '0);
    end else if (insn_i[30]) begin
      vtype_raw = 64'(insn_i[29:20]);
      avl = 64'(rs1_field);
    end else begin
      vtype_raw = rs2_i;
      keep_vl = (rs1_field == '0) && (rd_field == '0);
      max_vl = (rs1_field == '0) && (rd_field != '0);
      cfg_bad = (insn_i[29:25] != '0);
    end
    reserved_bits = (vtype_raw[63:8] != '0);
    unsupported = vtype_raw[5] || (vtype_raw[2:0] == 3'b100) ||
        ((vtype_raw[2:0] == 3'b101) && (vtype_raw[4:3] > 2'd0)) ||
        ((vtype_raw[2:0] == 3'b110) && (vtype_raw[4:3] > 2'd1)) ||
        ((vtype_raw[2:0] == 3'b111) && (vtype_raw[4:3] > 2'd2));
    vlmax = vlmax_of(vtype_raw[4:3], vtype_raw[2:0]);

    if (reserved_bits || unsupported) begin
      cfg_vtype = '{vill: 1'b1, default: '0};
      cfg_vl = '0;
    end else begin
      cfg_vtype.vill  = 1'b0;
      cfg_vtype.vma   = vtype_raw[7];
      cfg_vtype.vta   = vtype_raw[6];
      cfg_vtype.vsew  = vtype_raw[5:3];
      cfg_vtype.vlmul = vtype_raw[2:0];
      if (keep_vl) begin
        cfg_vl = ({1'b0, vl_i} > vlmax) ? 10'(vlmax) : vl_i;
      end else if (max_vl || (avl > 64'(vlmax))) begin
        cfg_vl = 10'(vlmax);
      end else begin
        cfg_vl = 10'(avl);
      end
    end
  end

  // CSR instructions

  always_comb begin
    logic [9:0] src;
    logic       read_only;
    src = funct3[2] ? 10'(rs1_field) : rs1_i[9:0];
    csr_write = (funct3[1:0] == 2'b01) || (rs1_field != '0);
    csr_bad = 1'b0;
    read_only = 1'b0;
    csr_old = '0;
    unique case (csr_addr)
      CsrVstart: csr_old = 64'(vstart_i);
      CsrVxsat: csr_old = 64'(vxsat_i);
      CsrVxrm: csr_old = 64'(vxrm_i);
      CsrVcsr: csr_old = 64'({vxrm_i, vxsat_i});
      CsrVl: begin
        csr_old   = 64'(vl_i);
        read_only = 1'b1;
      end
      CsrVtype: begin
        csr_old = vtype_i.vill ? {1'b1, 63'd0} :
            64'({vtype_i.vma, vtype_i.vta, vtype_i.vsew, vtype_i.vlmul});
        read_only = 1'b1;
      end
      CsrVlenb: begin
        csr_old   = Vlenb;
        read_only = 1'b1;
      end
      CsrVbuserr: csr_old = buserr_syn_i;
      default: csr_bad = 1'b1;
    endcase
    csr_bad = csr_bad || (read_only && csr_write);
    unique case (funct3[1:0])
      2'b10:   csr_new = csr_old[9:0] | src;
      2'b11:   csr_new = csr_old[9:0] & ~src;
      default: csr_new = src;
    endcase
    // vxsat, vcsr and the syndrome change as older work completes or commits
    csr_waits = (csr_addr == CsrVxsat) || (csr_addr == CsrVcsr) || (csr_addr == CsrVbuserr);
  end

  assign cfg_bad_o = cfg_bad;
  assign cfg_vtype_o = cfg_vtype;
  assign cfg_vl_o = cfg_vl;
  assign csr_bad_o = csr_bad;
  assign csr_write_o = csr_write;
  assign csr_old_o = csr_old;
  assign csr_new_o = csr_new;
  assign csr_waits_o = csr_waits;

endmodule
