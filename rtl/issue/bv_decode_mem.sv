// Memory instruction decode: access shape, register groups, vl and legality
module bv_decode_mem
  import bv_pkg::*;
  import bv_ctrl_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    // The rs1 field is the scalar base address
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [31:7] insn_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            load_i,
    input  logic            store_i,
    input  logic     [ 1:0] vsew_i,
    input  logic     [ 2:0] vlmul_i,
    input  logic     [ 9:0] vl_i,
    output logic            bad_o,
    output logic            whole_o,
    output logic            mask_o,
    output logic            fof_o,
    output logic            indexed_o,
    output logic            segment_o,
    output bv_umop_e        umop_o,
    output logic     [ 1:0] eew_o,
    output logic     [ 4:0] vd_regs_o,
    output logic     [ 4:0] idx_regs_o,
    output logic     [ 9:0] vl_o
);

  // Unit-stride lumop/sumop
  localparam logic [4:0] LumopNormal = 5'b00000;
  localparam logic [4:0] LumopWhole = 5'b01000;
  localparam logic [4:0] LumopMask = 5'b01011;
  localparam logic [4:0] LumopFof = 5'b10000;

  // Fields
  logic [4:0] rd_field;
  logic [2:0] funct3;
  logic [4:0] vs2_field;
  logic       vm;
  logic [1:0] mop;
  logic       mew;
  logic [2:0] nf;

  assign rd_field = insn_i[11:7];
  assign funct3 = insn_i[14:12];
  assign vs2_field = insn_i[24:20];
  assign vm = insn_i[25];
  assign mop = insn_i[27:26];
  assign mew = insn_i[28];
  assign nf = insn_i[31:29];

  // Current vtype
  int sew_log;
  int lmul_log;

  assign sew_log  = 32'(vsew_i) + 3;
  assign lmul_log = vlmul_i[2] ? 32'(vlmul_i) - 8 : 32'(vlmul_i);

  always_comb begin
    int width_eew;
    int data_eew;
    int data_emul;
    int idx_emul;
    logic [4:0] field_regs;
    logic [6:0] total_regs;
    logic bad;

    unique case (funct3)
      3'b101:  width_eew = 4;
      3'b110:  width_eew = 5;
      3'b111:  width_eew = 6;
      default: width_eew = 3;
    endcase
    eew_o = 2'(width_eew - 3);
    indexed_o = mop[0];
    whole_o = (mop == 2'b00) && (vs2_field == LumopWhole);
    mask_o = (mop == 2'b00) && (vs2_field == LumopMask);
    fof_o = (mop == 2'b00) && (vs2_field == LumopFof) && load_i;
    segment_o = (nf != '0) && !whole_o;
    data_eew = indexed_o ? sew_log : width_eew;
    data_emul = lmul_log + data_eew - sew_log;
    idx_emul = lmul_log + width_eew - sew_log;
    field_regs = group_regs(data_emul);
    idx_regs_o = group_regs(idx_emul);
    total_regs = 7'(field_regs) * (7'(nf) + 7'd1);
    bad = mew;

    if (whole_o) begin
      umop_o = UmopWhole;
      vd_regs_o = 5'(nf) + 5'd1;
      bad = bad || !vm || !((nf == 3'd0) || (nf == 3'd1) || (nf == 3'd3) || (nf == 3'd7)) ||
          (store_i && (funct3 != 3'b000)) || misaligned(rd_field, vd_regs_o);
      vl_o = 10'((int'(vd_regs_o) * Cfg.Vlen) >> width_eew);
    end else if (mask_o) begin
      umop_o = UmopMask;
      vd_regs_o = 5'd1;
      bad = bad || !vm || (nf != '0) || (funct3 != 3'b000);
      vl_o = (vl_i + 10'd7) >> 3;
    end else begin
      umop_o = fof_o ? UmopFof : UmopNormal;
      vd_regs_o = 5'(total_regs);
      vl_o = vl_i;
      if (mop == 2'b00) begin
        bad = bad || !((vs2_field == LumopNormal) || (vs2_field == LumopFof && load_i));
      end
      bad = bad || (data_emul < -3) || (data_emul > 3) || (total_regs > 7'd8) ||
          ((7'(rd_field) + total_regs) > 7'd32) || misaligned(rd_field, field_regs);
      if (indexed_o) begin
        bad = bad || (idx_emul < -3) || (idx_emul > 3) || misaligned(vs2_field, idx_regs_o);
        if (load_i) begin
          if (segment_o) begin
            bad = bad || overlaps(rd_field, vd_regs_o, vs2_field, idx_regs_o);
          end else begin
            bad = bad || overlap_bad(rd_field, vd_regs_o, data_eew, vs2_field, idx_regs_o,
                                     width_eew, idx_emul);
          end
        end
      end
      if (load_i && !vm && (rd_field == 5'd0)) begin
        bad = 1'b1;
      end
    end
    bad_o = bad;
  end

`ifndef SYNTHESIS
  // A legal access names at most eight registers, all inside the register file
  always_comb begin
    a_group_fits :
    assert final (bad_o || ((vd_regs_o <= 5'd8) && ((6'(rd_field) + 6'(vd_regs_o)) <= 6'd32)));
  end
`endif

endmodule
