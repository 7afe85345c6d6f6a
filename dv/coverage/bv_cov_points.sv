// Cover points of the test plan, seen at the unit's ports and in the testbench's own state
module bv_cov_points
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    bv_tb_if tif
);

  typedef enum logic [3:0] {
    ClsAlu,
    ClsMul,
    ClsDiv,
    ClsFp,
    ClsMask,
    ClsPerm,
    ClsUnitStride,
    ClsWhole,
    ClsStrided,
    ClsIndexed,
    ClsSegment,
    ClsCsr,
    ClsVset,
    ClsOther
  } cls_e;

  typedef struct packed {
    cls_e       cls;
    bv_unit_e   unit;
    logic       masked;
    logic       fixed_point;
    logic       vtype_legal;
    bv_vtype_t  vtype;
    logic [1:0] csr_op;
    logic [1:0] vxrm;
  } item_t;

  localparam logic [6:0] OpcodeOpv = 7'b1010111;
  localparam logic [6:0] OpcodeLoadFp = 7'b0000111;
  localparam logic [6:0] OpcodeStoreFp = 7'b0100111;
  localparam logic [6:0] OpcodeSystem = 7'b1110011;

  // Vector type as vsetvl would set it
  function automatic logic vtype_ok(logic [63:0] raw);
    logic [2:0] sew = raw[5:3];
    logic [2:0] lmul = raw[2:0];
    return raw[63:8] == '0 && sew <= 3'd3 && lmul != 3'b100 &&
        !(lmul[2] && (4 - int'(lmul[1:0])) + int'(sew) > 3);
  endfunction

  // Class, unit and fields of one issued instruction
  function automatic item_t decode(bv_issue_req_t req);
    logic [31:0] insn = req.insn;
    logic [ 5:0] funct6 = insn[31:26];
    logic [ 2:0] funct3 = insn[14:12];
    logic [ 4:0] vs1 = insn[19:15];
    logic [63:0] raw_vtype;
    logic [ 2:0] csr_value;
    logic        integer_op;
    logic        mul_op;
    item_t       item;
    item = '{cls: ClsOther, unit: UnitNone, default: '0};
    item.masked = !insn[25];

    unique case (insn[6:0])
      OpcodeOpv: begin
        integer_op = funct3 inside {3'b000, 3'b011, 3'b100};
        mul_op = funct3 inside {3'b010, 3'b110};
        item.cls = ClsAlu;
        item.unit = UnitAlu;
        if (funct3 == 3'b111) begin
          item.cls = ClsVset;
          item.unit = UnitNone;
          item.masked = 1'b0;
          if (!insn[31]) raw_vtype = 64'(insn[30:20]);
          else if (insn[30]) raw_vtype = 64'(insn[29:20]);
          else raw_vtype = req.rs2;
          item.vtype_legal = vtype_ok(raw_vtype);
          item.vtype = bv_vtype_t'({1'b0, raw_vtype[7:0]});
        end else if (integer_op) begin
          if (funct6 inside {6'b001100, 6'b001110, 6'b001111} ||
              (funct6 == 6'b100111 && funct3 == 3'b011) ||
              (funct6 inside {6'b110000, 6'b110001} && funct3 == 3'b000)) begin
            item.cls = ClsPerm;
            item.unit = UnitPerm;
          end else if (funct6 == 6'b100111) begin
            item.cls = ClsMul;
            item.unit = UnitMdu;
          end
          item.fixed_point = funct6 inside {6'b100000, 6'b100001, 6'b100010, 6'b100011,
                                            6'b101010, 6'b101011, 6'b101110, 6'b101111} ||
              (funct6 == 6'b100111 && funct3 != 3'b011);
        end else if (mul_op) begin
          if ((funct6[5:3] == 3'b000 && funct3 == 3'b010) ||
              funct6 inside {6'b001110, 6'b001111, 6'b010111} ||
              (funct6 == 6'b010000 && (funct3 == 3'b110 || vs1 == 5'd0))) begin
            item.cls = ClsPerm;
            item.unit = UnitPerm;
          end else if (funct6 inside {6'b010000, 6'b010100} || funct6[5:3] == 3'b011) begin
            item.cls = ClsMask;
            item.unit = UnitMask;
          end else if (funct6[5:2] == 4'b1000) begin
            item.cls = ClsDiv;
            item.unit = UnitMdu;
          end else if (funct6[5:4] == 2'b10 || funct6[5:3] == 3'b111) begin
            item.cls = ClsMul;
            item.unit = UnitMdu;
          end
          item.fixed_point = funct6[5:2] == 4'b0010;
        end else begin
          item.cls = ClsFp;
          item.unit = UnitFpu;
          if (funct3 == 3'b001 && funct6 inside {6'b000001, 6'b000011, 6'b000101, 6'b000111,
                                                 6'b110001, 6'b110011}) begin
            item.unit = UnitPerm;
          end else if (funct6 inside {6'b001110, 6'b001111, 6'b010000}) begin
            item.cls = ClsPerm;
            item.unit = UnitPerm;
          end
        end
      end

      OpcodeLoadFp, OpcodeStoreFp: begin
        item.unit = UnitLsu;
        if (insn[27:26] == MopUnit && insn[24:20] == 5'b01000) item.cls = ClsWhole;
        else if (insn[31:29] != '0) item.cls = ClsSegment;
        else if (insn[27:26] == MopUnit) item.cls = ClsUnitStride;
        else if (insn[27:26] == MopStrided) item.cls = ClsStrided;
        else item.cls = ClsIndexed;
      end

      // CSR write, set or clear of vxrm, applied at commit
      OpcodeSystem: begin
        item.cls = ClsCsr;
        item.masked = 1'b0;
        csr_value = funct3[2] ? insn[17:15] : req.rs1[2:0];
        item.vxrm = insn[31:20] == CsrVcsr ? csr_value[2:1] : csr_value[1:0];
        if (insn[31:20] inside {CsrVxrm, CsrVcsr} && (funct3[1:0] == 2'b01 || vs1 != '0)) begin
          item.csr_op = funct3[1:0];
        end
      end

      default: ;
    endcase
    return item;
  endfunction

  // Port events
  wire issue_fire = tif.issue_valid && tif.issue_ready;
  wire commit_fire = tif.commit_valid && tif.commit_ready;
  wire xlat_req_fire = tif.xlat_req_valid && tif.xlat_req_ready;
  wire xlat_rsp_fire = tif.xlat_rsp_valid && tif.xlat_rsp_ready;
  wire aw_fire = tif.axi_req.aw_valid && tif.axi_rsp.aw_ready;
  wire ar_fire = tif.axi_req.ar_valid && tif.axi_rsp.ar_ready;
  wire b_fire = tif.axi_rsp.b_valid && tif.axi_req.b_ready;
  wire r_fire = tif.axi_rsp.r_valid && tif.axi_req.r_ready;

  // Instructions sent without a response, committed ones without a report, open read bursts
  item_t            unanswered     [$];
  item_t            unreported     [$];
  logic       [3:0] read_ids       [$];
  bv_vtype_t        vtype;
  logic             vtype_legal;
  logic       [1:0] vxrm;
  logic             abort_seen;
  int               xlat_open;
  int               reads_open;
  int               writes_open;

  // One-cycle events for the cover properties
  logic             issue_hit;
  cls_e             issue_cls;
  logic             exec_hit;
  bv_vtype_t        exec_vtype;
  logic             exec_masked;
  logic             abort_empty_hit;
  logic             abort_xlat_hit;
  logic             stop_hit;
  bv_unit_e         stop_unit;
  logic             vxrm_hit;
  logic       [1:0] vxrm_mode;
  logic             vxrm_sat;
  logic             read_order_hit;

  always @(posedge tif.clk) begin : track
    item_t head;
    item_t issued;
    int    closed[$];
    if (!tif.rst_n) begin
      unanswered.delete();
      unreported.delete();
      read_ids.delete();
      vtype <= '0;
      vtype_legal <= 1'b0;
      vxrm <= '0;
      abort_seen <= 1'b0;
      xlat_open <= 0;
      reads_open <= 0;
      writes_open <= 0;
      issue_hit <= 1'b0;
      issue_cls <= ClsOther;
      exec_hit <= 1'b0;
      exec_vtype <= '0;
      exec_masked <= 1'b0;
      abort_empty_hit <= 1'b0;
      abort_xlat_hit <= 1'b0;
      stop_hit <= 1'b0;
      stop_unit <= UnitNone;
      vxrm_hit <= 1'b0;
      vxrm_mode <= '0;
      vxrm_sat <= 1'b0;
      read_order_hit <= 1'b0;
    end else begin
      issue_hit <= 1'b0;
      exec_hit <= 1'b0;
      abort_empty_hit <= 1'b0;
      abort_xlat_hit <= 1'b0;
      stop_hit <= 1'b0;
      vxrm_hit <= 1'b0;
      read_order_hit <= 1'b0;

      // Completion reports in commit order
      if (tif.compl_valid && unreported.size() != 0) begin
        head = unreported.pop_front();
        if (head.fixed_point) begin
          vxrm_hit <= 1'b1;
          vxrm_mode <= head.vxrm;
          vxrm_sat <= tif.compl_rpt.vxsat;
        end
      end

      // Commit responses in program order
      if (commit_fire && unanswered.size() != 0) begin
        head = unanswered.pop_front();
        if (tif.commit_rsp.status == RspCommitted) begin
          if (head.cls == ClsVset) begin
            vtype <= head.vtype;
            vtype_legal <= head.vtype_legal;
          end else if (head.cls == ClsCsr) begin
            unique case (head.csr_op)
              2'b01:   vxrm <= head.vxrm;
              2'b10:   vxrm <= vxrm | head.vxrm;
              2'b11:   vxrm <= vxrm & ~head.vxrm;
              default: ;
            endcase
          end else if (head.cls != ClsOther && vtype_legal) begin
            exec_hit <= 1'b1;
            exec_vtype <= vtype;
            exec_masked <= head.masked;
          end
          head.vxrm = vxrm;
          unreported.push_back(head);
        end else begin
          if (tif.commit_rsp.status == RspInterrupted) begin
            stop_hit <= 1'b1;
            stop_unit <= head.unit;
          end
          unanswered.delete();
        end
      end

      // Issue
      if (issue_fire) begin
        issued = decode(tif.issue_req);
        issue_hit <= 1'b1;
        issue_cls <= issued.cls;
        unanswered.push_back(issued);
      end

      // Abort: what was unanswered at quiesce had been flushed
      abort_seen <= tif.abort_req;
      if (tif.abort_req && !abort_seen) begin
        abort_empty_hit <= unanswered.size() == 0;
        abort_xlat_hit <= xlat_open != 0;
      end
      if (tif.abort_req && tif.quiesced) unanswered.delete();

      // Translation and AXI transfers in flight
      xlat_open <= xlat_open + int'(xlat_req_fire) - int'(xlat_rsp_fire);
      writes_open <= writes_open + int'(aw_fire) - int'(b_fire);
      reads_open <= reads_open + int'(ar_fire) - int'(r_fire && tif.axi_rsp.r.last);
      if (r_fire) begin
        read_order_hit <= read_ids.size() != 0 && read_ids[0] != tif.axi_rsp.r.id;
        if (tif.axi_rsp.r.last) begin
          closed = read_ids.find_first_index(id) with (id == tif.axi_rsp.r.id);
          if (closed.size() != 0) read_ids.delete(closed[0]);
        end
      end
      if (ar_fire) read_ids.push_back(tif.axi_req.ar.id);
    end
  end

  // Cover properties

  default clocking @(posedge tif.clk);
  endclocking
  default disable iff (!tif.rst_n);

  // Instruction class issued
  c_class_alu :
  cover property (issue_hit && issue_cls == ClsAlu);
  c_class_mul :
  cover property (issue_hit && issue_cls == ClsMul);
  c_class_div :
  cover property (issue_hit && issue_cls == ClsDiv);
  c_class_fp :
  cover property (issue_hit && issue_cls == ClsFp);
  c_class_mask :
  cover property (issue_hit && issue_cls == ClsMask);
  c_class_perm :
  cover property (issue_hit && issue_cls == ClsPerm);
  c_class_unit_stride :
  cover property (issue_hit && issue_cls == ClsUnitStride);
  c_class_whole :
  cover property (issue_hit && issue_cls == ClsWhole);
  c_class_strided :
  cover property (issue_hit && issue_cls == ClsStrided);
  c_class_indexed :
  cover property (issue_hit && issue_cls == ClsIndexed);
  c_class_segment :
  cover property (issue_hit && issue_cls == ClsSegment);
  c_class_csr :
  cover property (issue_hit && issue_cls == ClsCsr);
  c_class_vset :
  cover property (issue_hit && issue_cls == ClsVset);

  // SEW x LMUL of committed vector instructions, legal pairs only
  c_sew8_mf8 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b101);
  c_sew8_mf4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b110);
  c_sew8_mf2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b111);
  c_sew8_m1 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b000);
  c_sew8_m2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b001);
  c_sew8_m4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b010);
  c_sew8_m8 :
  cover property (exec_hit && exec_vtype.vsew == 3'd0 && exec_vtype.vlmul == 3'b011);
  c_sew16_mf4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b110);
  c_sew16_mf2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b111);
  c_sew16_m1 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b000);
  c_sew16_m2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b001);
  c_sew16_m4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b010);
  c_sew16_m8 :
  cover property (exec_hit && exec_vtype.vsew == 3'd1 && exec_vtype.vlmul == 3'b011);
  c_sew32_mf2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd2 && exec_vtype.vlmul == 3'b111);
  c_sew32_m1 :
  cover property (exec_hit && exec_vtype.vsew == 3'd2 && exec_vtype.vlmul == 3'b000);
  c_sew32_m2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd2 && exec_vtype.vlmul == 3'b001);
  c_sew32_m4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd2 && exec_vtype.vlmul == 3'b010);
  c_sew32_m8 :
  cover property (exec_hit && exec_vtype.vsew == 3'd2 && exec_vtype.vlmul == 3'b011);
  c_sew64_m1 :
  cover property (exec_hit && exec_vtype.vsew == 3'd3 && exec_vtype.vlmul == 3'b000);
  c_sew64_m2 :
  cover property (exec_hit && exec_vtype.vsew == 3'd3 && exec_vtype.vlmul == 3'b001);
  c_sew64_m4 :
  cover property (exec_hit && exec_vtype.vsew == 3'd3 && exec_vtype.vlmul == 3'b010);
  c_sew64_m8 :
  cover property (exec_hit && exec_vtype.vsew == 3'd3 && exec_vtype.vlmul == 3'b011);

  // Policy: vta x vma x masked
  c_tu_mu_unmasked :
  cover property (exec_hit && !exec_vtype.vta && !exec_vtype.vma && !exec_masked);
  c_tu_mu_masked :
  cover property (exec_hit && !exec_vtype.vta && !exec_vtype.vma && exec_masked);
  c_tu_ma_unmasked :
  cover property (exec_hit && !exec_vtype.vta && exec_vtype.vma && !exec_masked);
  c_tu_ma_masked :
  cover property (exec_hit && !exec_vtype.vta && exec_vtype.vma && exec_masked);
  c_ta_mu_unmasked :
  cover property (exec_hit && exec_vtype.vta && !exec_vtype.vma && !exec_masked);
  c_ta_mu_masked :
  cover property (exec_hit && exec_vtype.vta && !exec_vtype.vma && exec_masked);
  c_ta_ma_unmasked :
  cover property (exec_hit && exec_vtype.vta && exec_vtype.vma && !exec_masked);
  c_ta_ma_masked :
  cover property (exec_hit && exec_vtype.vta && exec_vtype.vma && exec_masked);

  // Commit response status
  c_rsp_committed :
  cover property (commit_fire && tif.commit_rsp.status == RspCommitted);
  c_rsp_illegal :
  cover property (commit_fire && tif.commit_rsp.status == RspException &&
                  tif.commit_rsp.cause == CauseIllegal);
  c_rsp_load_access :
  cover property (commit_fire && tif.commit_rsp.status == RspException &&
                  tif.commit_rsp.cause == CauseLoadAccess);
  c_rsp_store_access :
  cover property (commit_fire && tif.commit_rsp.status == RspException &&
                  tif.commit_rsp.cause == CauseStoreAccess);
  c_rsp_load_page :
  cover property (commit_fire && tif.commit_rsp.status == RspException &&
                  tif.commit_rsp.cause == CauseLoadPage);
  c_rsp_store_page :
  cover property (commit_fire && tif.commit_rsp.status == RspException &&
                  tif.commit_rsp.cause == CauseStorePage);
  c_rsp_interrupted :
  cover property (commit_fire && tif.commit_rsp.status == RspInterrupted);

  // Abort timing
  c_abort_none_uncommitted :
  cover property (abort_empty_hit);
  c_abort_oldest_alu :
  cover property (stop_hit && stop_unit == UnitAlu);
  c_abort_oldest_mdu :
  cover property (stop_hit && stop_unit == UnitMdu);
  c_abort_oldest_fpu :
  cover property (stop_hit && stop_unit == UnitFpu);
  c_abort_oldest_mask :
  cover property (stop_hit && stop_unit == UnitMask);
  c_abort_oldest_perm :
  cover property (stop_hit && stop_unit == UnitPerm);
  c_abort_oldest_lsu :
  cover property (stop_hit && stop_unit == UnitLsu);
  c_abort_xlat_outstanding :
  cover property (abort_xlat_hit);

  // AXI
  c_axi_read_out_of_order :
  cover property (read_order_hit);
  c_axi_aw_stall :
  cover property (tif.axi_req.aw_valid && !tif.axi_rsp.aw_ready);
  c_axi_w_stall :
  cover property (tif.axi_req.w_valid && !tif.axi_rsp.w_ready);
  c_axi_ar_stall :
  cover property (tif.axi_req.ar_valid && !tif.axi_rsp.ar_ready);
  c_axi_slverr :
  cover property ((r_fire && tif.axi_rsp.r.resp == 2'b10) ||
                  (b_fire && tif.axi_rsp.b.resp == 2'b10));
  c_axi_decerr :
  cover property ((r_fire && tif.axi_rsp.r.resp == 2'b11) ||
                  (b_fire && tif.axi_rsp.b.resp == 2'b11));
  c_axi_writes_full :
  cover property (writes_open == int'(Cfg.MaxWrites));
  c_axi_reads_full :
  cover property (reads_open == int'(Cfg.MaxReads));

  // vxrm modes of completed fixed-point instructions, with and without saturation
  c_vxrm_rnu :
  cover property (vxrm_hit && vxrm_mode == 2'd0 && !vxrm_sat);
  c_vxrm_rnu_sat :
  cover property (vxrm_hit && vxrm_mode == 2'd0 && vxrm_sat);
  c_vxrm_rne :
  cover property (vxrm_hit && vxrm_mode == 2'd1 && !vxrm_sat);
  c_vxrm_rne_sat :
  cover property (vxrm_hit && vxrm_mode == 2'd1 && vxrm_sat);
  c_vxrm_rdn :
  cover property (vxrm_hit && vxrm_mode == 2'd2 && !vxrm_sat);
  c_vxrm_rdn_sat :
  cover property (vxrm_hit && vxrm_mode == 2'd2 && vxrm_sat);
  c_vxrm_rod :
  cover property (vxrm_hit && vxrm_mode == 2'd3 && !vxrm_sat);
  c_vxrm_rod_sat :
  cover property (vxrm_hit && vxrm_mode == 2'd3 && vxrm_sat);

endmodule
