// Gather and compress datapath of the permute unit.
// vrgather loads the indices of one destination EG, then sweeps every source EG of vs2 and
// fills each destination element whose index falls in that EG through a byte crossbar, and the
// EG is written after the last source EG. vcompress packs the selected bytes of each source EG
// with a log-step compress network and appends them to a two-EG window, writing every EG that
// fills up. A register after the crossbar and the compress network splits each step into two
// cycles, so every result leaves a cycle after its step.
module bv_perm_gather
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input bv_perm_op_e                           op_i,
    input logic        [                    1:0] sew_i,
    input logic                                  vm_i,
    input logic        [             UopVlW-1:0] vl_i,
    input logic        [             UopVlW-1:0] vstart_i,
    input logic        [              ElemW-1:0] vlmax_i,
    input logic        [               LogW-1:0] elem_log_i,
    input logic        [                   63:0] scalar_i,
    input logic        [bv_pkg::dlen(Cfg)/8-1:0] v0_elems_i,  // v0 bits of the destination EG

    // Step with its operands
    input logic                          step_valid_i,
    input logic                          step_first_i,  // first step of the instruction
    input logic                          step_index_i,  // loads indices from vs1
    input logic                          step_flush_i,  // writes the partial compress EG
    input logic                          step_last_i,   // last source EG of this destination
    input logic [             StepW-1:0] step_dest_i,
    input logic [             StepW-1:0] step_src_i,    // source EG, or index EG for a load
    input logic [ bv_pkg::dlen(Cfg)-1:0] vs1_i,
    input logic [ bv_pkg::dlen(Cfg)-1:0] vs2_i,
    input logic [bv_pkg::tag_w(Cfg)-1:0] step_tag_i,
    input logic [            RegEgW-1:0] dest_base_i,   // physical EG of the destination's EG 0

    // Result EG, a cycle after its step
    output logic                           push_o,
    output logic [ bv_pkg::tag_w(Cfg)-1:0] push_tag_o,
    output logic [             RegEgW-1:0] push_eg_o,
    output logic [  bv_pkg::dlen(Cfg)-1:0] push_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] push_be_o,
    output logic                           busy_o        // a step is in the second cycle
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned HalfEntries = Dlen / 16;
  localparam int unsigned IndexW = 11;
  localparam int unsigned ByteW = $clog2(DlenBytes);
  localparam int unsigned FillW = ByteW + 1;
  localparam int unsigned TagW = bv_pkg::tag_w(Cfg);

  logic is_compress;
  logic is_scalar_index;
  logic is_ei16;

  assign is_compress     = (op_i == PrmCompress);
  assign is_scalar_index = (op_i == PrmRgatherVx);
  assign is_ei16         = (op_i == PrmRgatherei16);

  logic [MaxElems-1:0] in_count;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      in_count[k] = (k >> elem_log_i) == 0;
    end
  end

  // Index of one element at SEW from an EG
  function automatic logic [63:0] elem_at(logic [Dlen-1:0] eg, int unsigned k, logic [1:0] sew);
    case (sew)
      2'd0: return 64'(eg[(k&(Dlen/8-1))*8+:8]);
      2'd1: return 64'(eg[(k&(Dlen/16-1))*16+:16]);
      2'd2: return 64'(eg[(k&(Dlen/32-1))*32+:32]);
      default: return eg[(k&(Dlen/64-1))*64+:64];
    endcase
  endfunction

  // Split index: the source EG it falls in and the element inside that EG
  function automatic logic [StepW-1:0] index_eg(logic [IndexW-1:0] index, logic [LogW-1:0] log);
    return StepW'(index >> log);
  endfunction

  function automatic logic [ByteW-1:0] index_elem(logic [IndexW-1:0] index, logic [LogW-1:0] log);
    return ByteW'(index & ((IndexW'(1) << log) - 1'b1));
  endfunction

  // Index registers of the destination EG in progress, kept split
  logic [MaxElems-1:0][ StepW-1:0] index_eg_q;
  logic [MaxElems-1:0][ ByteW-1:0] index_elem_q;
  logic [MaxElems-1:0]             index_ok_q;

  logic [MaxElems-1:0][IndexW-1:0] index_next;
  logic [MaxElems-1:0]             index_ok_next;
  logic [MaxElems-1:0]             index_load;

  // Position of the destination EG inside its 16-bit index EG, in quarters of the index EG
  logic [         1:0]             index_quarter;

  assign index_quarter = 2'((32'(step_dest_i) << elem_log_i) >> $clog2(HalfEntries / 4));

  always_comb begin
    logic [HalfEntries-1:0][15:0] halves;
    halves = vs1_i;
    for (int unsigned k = 0; k < MaxElems; k++) begin
      logic [63:0] value;
      if (is_ei16) begin
        case (index_quarter)
          2'd0: value = 64'(halves[k%HalfEntries]);
          2'd1: value = 64'(halves[(k+HalfEntries/4)%HalfEntries]);
          2'd2: value = 64'(halves[(k+HalfEntries/2)%HalfEntries]);
          default: value = 64'(halves[(k+3*HalfEntries/4)%HalfEntries]);
        endcase
        // At SEW 8 half of the destination elements take their indices from each index EG
        index_load[k] = !in_count[HalfEntries] ||
            ((k >> $clog2(HalfEntries)) == (32'(step_src_i) & 1));
      end else begin
        value         = elem_at(vs1_i, k, sew_i);
        index_load[k] = 1'b1;
      end
      index_next[k]    = IndexW'(value);
      index_ok_next[k] = (value[63:IndexW] == '0) && (ElemW'(value[IndexW-1:0]) < vlmax_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_ok_q <= '0;
    end else if (step_valid_i && step_index_i) begin
      for (int k = 0; k < MaxElems; k++) begin
        if (index_load[k]) begin
          index_ok_q[k] <= index_ok_next[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i && step_index_i) begin
      for (int k = 0; k < MaxElems; k++) begin
        if (index_load[k]) begin
          index_eg_q[k]   <= index_eg(index_next[k], elem_log_i);
          index_elem_q[k] <= index_elem(index_next[k], elem_log_i);
        end
      end
    end
  end

  // Hit per destination element and source byte per destination byte
  logic [ MaxElems-1:0]            hit;
  logic [ MaxElems-1:0][ByteW-1:0] pick_elem;
  logic [DlenBytes-1:0]            byte_hit;
  logic [DlenBytes-1:0][ByteW-1:0] byte_sel;
  logic [DlenBytes-1:0][      7:0] source_bytes;
  logic [     Dlen-1:0]            picked;
  logic                            scalar_ok;

  assign scalar_ok    = (scalar_i[63:IndexW] == '0) && (ElemW'(scalar_i[IndexW-1:0]) < vlmax_i);
  assign source_bytes = vs2_i;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      if (is_scalar_index) begin
        hit[k] = scalar_ok && (index_eg(IndexW'(scalar_i), elem_log_i) == step_src_i);
        pick_elem[k] = index_elem(IndexW'(scalar_i), elem_log_i);
      end else begin
        hit[k] = index_ok_q[k] && (index_eg_q[k] == step_src_i);
        pick_elem[k] = index_elem_q[k];
      end
    end
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      case (sew_i)
        2'd0: begin
          byte_hit[b] = hit[b];
          byte_sel[b] = pick_elem[b];
        end
        2'd1: begin
          byte_hit[b] = hit[b/2];
          byte_sel[b] = ByteW'({pick_elem[b/2], 1'(b)});
        end
        2'd2: begin
          byte_hit[b] = hit[b/4];
          byte_sel[b] = ByteW'({pick_elem[b/4], 2'(b)});
        end
        default: begin
          byte_hit[b] = hit[b/8];
          byte_sel[b] = ByteW'({pick_elem[b/8], 3'(b)});
        end
      endcase
      picked[b*8+:8] = source_bytes[byte_sel[b]];
    end
  end

  logic first_src;

  assign first_src = is_scalar_index || (step_src_i == '0);

  // Body and mask of the destination EG
  logic [ MaxElems-1:0] dest_active;
  logic [DlenBytes-1:0] gather_be;

  assign dest_active = in_count & MaxElems'(elems_below(
      ElemW'(vl_i), step_dest_i, elem_log_i
  )) & ~MaxElems'(elems_below(
      ElemW'(vstart_i), step_dest_i, elem_log_i
  )) & (v0_elems_i | {MaxElems{vm_i}});

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      gather_be[b] = dest_active[b>>sew_i];
    end
  end

  // Compress: mask bits of the source EG, from the aligned window of the mask EG in vs1
  logic [MaxElems-1:0] select_window;
  logic [MaxElems-1:0] select;

  always_comb begin
    logic [  Dlen/MaxElems-1:0][  MaxElems-1:0] chunk8;
    logic [2*Dlen/MaxElems-1:0][MaxElems/2-1:0] chunk16;
    logic [4*Dlen/MaxElems-1:0][MaxElems/4-1:0] chunk32;
    logic [8*Dlen/MaxElems-1:0][MaxElems/8-1:0] chunk64;
    chunk8  = vs1_i;
    chunk16 = vs1_i;
    chunk32 = vs1_i;
    chunk64 = vs1_i;
    case (sew_i)
      2'd0: select_window = MaxElems'(chunk8[$clog2(Dlen/MaxElems)'(step_src_i)]);
      2'd1: select_window = MaxElems'(chunk16[$clog2(2*Dlen/MaxElems)'(step_src_i)]);
      2'd2: select_window = MaxElems'(chunk32[$clog2(4*Dlen/MaxElems)'(step_src_i)]);
      default: select_window = MaxElems'(chunk64[$clog2(8*Dlen/MaxElems)'(step_src_i)]);
    endcase
  end

  assign select = select_window & in_count & MaxElems'(elems_below(
      ElemW'(vl_i), step_src_i, elem_log_i
  ));

  // Selected bytes of the source EG
  logic [DlenBytes-1:0] keep;

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      keep[b] = select[b>>sew_i];
    end
  end

  // Step register. A gather step is cut after its crossbar and a compress step after its mask
  // select, where one EG of data and a flag per byte are all that is left of the two source EGs.
  logic                 stage_valid_q;
  logic                 stage_compress_q;
  logic                 stage_first_q;
  logic                 stage_flush_q;
  logic                 stage_push_q;
  logic                 stage_first_src_q;
  logic [     TagW-1:0] stage_tag_q;
  logic [   RegEgW-1:0] stage_base_q;
  logic [    StepW-1:0] stage_dest_q;
  logic [     Dlen-1:0] stage_data_q;  // picked bytes, or the compress source
  logic [DlenBytes-1:0] stage_hit_q;  // bytes picked, or bytes kept
  logic [DlenBytes-1:0] stage_be_q;
  logic                 stage_gather;

  assign stage_gather = step_valid_i && !step_index_i && !is_compress;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= 1'b0;
      stage_compress_q <= 1'b0;
      stage_flush_q    <= 1'b0;
      stage_push_q     <= 1'b0;
    end else begin
      stage_valid_q    <= stage_gather || (step_valid_i && is_compress);
      stage_compress_q <= is_compress;
      stage_flush_q    <= step_flush_i;
      stage_push_q     <= stage_gather && step_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      stage_first_q     <= step_first_i;
      stage_first_src_q <= first_src;
      stage_tag_q       <= step_tag_i;
      stage_base_q      <= dest_base_i;
      stage_dest_q      <= step_dest_i;
      stage_data_q      <= is_compress ? vs2_i : picked;
      stage_hit_q       <= is_compress ? keep : byte_hit;
      stage_be_q        <= gather_be;
    end
  end

  // Each selected byte moves down by the number of dropped bytes below it. The moves are made
  // by 1, 2, 4, 8 and 16 bytes in turn, which never lets two kept bytes meet.
  logic [DlenBytes-1:0][FillW-1:0] dropped;
  logic [    FillW-1:0]            kept_bytes;
  logic [     Dlen-1:0]            packed_data;

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      dropped[b] = FillW'(!stage_hit_q[b]);
    end

    // Log-step prefix count of the dropped bytes
    for (int unsigned s = 1; s < DlenBytes; s = s * 2) begin
      for (int unsigned b = DlenBytes - 1; b >= s; b--) begin
        dropped[b] = dropped[b] + dropped[b-s];
      end
    end
    kept_bytes = FillW'(DlenBytes) - dropped[DlenBytes-1];
  end

  always_comb begin
    logic [DlenBytes-1:0]            valid;
    logic [DlenBytes-1:0][ByteW-1:0] shift;
    logic [DlenBytes-1:0][      7:0] data;
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      valid[b] = stage_hit_q[b];
      shift[b] = ByteW'(dropped[b]);
      data[b]  = stage_data_q[b*8+:8];
    end
    for (int unsigned s = 0; s < ByteW; s++) begin
      for (int unsigned b = 0; b < DlenBytes; b++) begin
        if (((b + (1 << s)) < DlenBytes) && valid[b+(1<<s)] && shift[b+(1<<s)][s]) begin
          valid[b] = 1'b1;
          shift[b] = shift[b+(1<<s)];
          data[b]  = data[b+(1<<s)];
        end else if (!(valid[b] && !shift[b][s])) begin
          valid[b] = 1'b0;
        end
      end
    end
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      packed_data[b*8+:8] = valid[b] ? data[b] : 8'h00;
    end
  end

  // Gather buffer, cleared by the first source EG of each destination
  logic [Dlen-1:0] gather_q;
  logic [Dlen-1:0] gather_next;

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      if (stage_hit_q[b]) begin
        gather_next[b*8+:8] = stage_data_q[b*8+:8];
      end else begin
        gather_next[b*8+:8] = stage_first_src_q ? 8'h00 : gather_q[b*8+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && !stage_compress_q) begin
      gather_q <= gather_next;
    end
  end

  // Compress window: fill_q bytes wait in window_q for the next destination EG
  logic [     Dlen-1:0] window_q;
  logic [    FillW-1:0] fill_q;
  logic [    FillW-1:0] fill;
  logic [          4:0] write_q;
  logic [          4:0] write;
  logic [   2*Dlen-1:0] merged;
  logic [      FillW:0] fill_total;
  logic                 fill_full;
  logic [     Dlen-1:0] window_kept;
  logic [DlenBytes-1:0] window_be;

  assign fill  = stage_first_q ? '0 : fill_q;
  assign write = stage_first_q ? '0 : write_q;

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      window_be[b] = FillW'(b) < fill;
      window_kept[b*8+:8] = window_be[b] ? window_q[b*8+:8] : 8'h00;
    end
  end

  assign merged = {{Dlen{1'b0}}, window_kept} | ({{Dlen{1'b0}}, packed_data} << {fill, 3'b000});
  assign fill_total = (FillW + 1)'(fill) + (FillW + 1)'(kept_bytes);
  assign fill_full = fill_total >= (FillW + 1)'(DlenBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      write_q <= '0;
    end else if (stage_valid_q && stage_compress_q) begin
      if (stage_flush_q) begin
        fill_q  <= '0;
        write_q <= write;
      end else if (fill_full) begin
        fill_q  <= FillW'(fill_total - (FillW + 1)'(DlenBytes));
        write_q <= write + 1'b1;
      end else begin
        fill_q  <= FillW'(fill_total);
        write_q <= write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && stage_compress_q && !stage_flush_q) begin
      window_q <= fill_full ? merged[2*Dlen-1:Dlen] : merged[Dlen-1:0];
    end
  end

  // Result selection
  always_comb begin
    push_o      = stage_push_q;
    push_tag_o  = stage_tag_q;
    push_eg_o   = stage_base_q + RegEgW'(stage_dest_q);
    push_data_o = gather_next;
    push_be_o   = stage_be_q;
    if (stage_compress_q) begin
      push_eg_o = stage_base_q + RegEgW'(write);
      if (stage_flush_q) begin
        push_o      = stage_valid_q && (fill != '0);
        push_data_o = window_kept;
        push_be_o   = window_be;
      end else begin
        push_o      = stage_valid_q && fill_full;
        push_data_o = merged[Dlen-1:0];
        push_be_o   = '1;
      end
    end
  end

  assign busy_o = stage_valid_q;

`ifndef SYNTHESIS
  a_fill_below_eg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q < FillW'(DlenBytes));
`endif

endmodule
