// Gather and compress datapath of the permute unit.
// vrgather loads the indices of one destination EG, then sweeps every source EG of vs2 and
// fills each destination element whose index falls in that EG through a byte crossbar; the EG
// is written after the last source EG. vcompress packs the selected elements of each source EG
// with a prefix count and appends them to a two-EG window, writing every EG that fills up.
module bv_perm_gather
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input bv_perm_op_e                op_i,
    input logic        [         1:0] sew_i,
    input logic                       vm_i,
    input logic        [  UopVlW-1:0] vl_i,
    input logic        [  UopVlW-1:0] vstart_i,
    input logic        [   ElemW-1:0] vlmax_i,
    input logic        [    LogW-1:0] elem_log_i,
    input logic        [        63:0] scalar_i,
    input logic        [Cfg.Vlen-1:0] v0_i,

    // Step with its operands
    input logic                         step_valid_i,
    input logic                         step_first_i,  // first step of the instruction
    input logic                         step_index_i,  // loads indices from vs1
    input logic                         step_flush_i,  // writes the partial compress EG
    input logic                         step_last_i,   // last source EG of this destination
    input logic [            StepW-1:0] step_dest_i,
    input logic [            StepW-1:0] step_src_i,    // source EG, or index EG for a load
    input logic [bv_pkg::dlen(Cfg)-1:0] vs1_i,
    input logic [bv_pkg::dlen(Cfg)-1:0] vs2_i,

    // Result EG
    output logic                           push_o,
    output logic [              StepW-1:0] push_dest_o,
    output logic [  bv_pkg::dlen(Cfg)-1:0] push_data_o,
    output logic [bv_pkg::dlen(Cfg)/8-1:0] push_be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned HalfEntries = Dlen / 16;
  localparam int unsigned IndexW = 11;
  localparam int unsigned FillW = $clog2(MaxElems) + 1;

  logic is_compress;
  logic is_scalar_index;
  logic is_ei16;

  assign is_compress     = (op_i == PrmCompress);
  assign is_scalar_index = (op_i == PrmRgatherVx);
  assign is_ei16         = (op_i == PrmRgatherei16);

  int unsigned elem_count;
  int unsigned dest_base;

  assign elem_count = 32'd1 << elem_log_i;
  assign dest_base  = 32'(step_dest_i) << elem_log_i;

  // Index of one element at SEW from an EG
  function automatic logic [63:0] elem_at(logic [Dlen-1:0] eg, int unsigned k, logic [1:0] sew);
    case (sew)
      2'd0: return 64'(eg[(k&(Dlen/8-1))*8+:8]);
      2'd1: return 64'(eg[(k&(Dlen/16-1))*16+:16]);
      2'd2: return 64'(eg[(k&(Dlen/32-1))*32+:32]);
      default: return eg[(k&(Dlen/64-1))*64+:64];
    endcase
  endfunction

  // Index registers of the destination EG in progress
  logic [MaxElems-1:0][IndexW-1:0] index_q;
  logic [MaxElems-1:0]             index_ok_q;

  logic [MaxElems-1:0][IndexW-1:0] index_next;
  logic [MaxElems-1:0]             index_ok_next;
  logic [MaxElems-1:0]             index_load;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      logic [63:0] value;
      int unsigned position;
      position = dest_base + k;
      if (is_ei16) begin
        value         = 64'(vs1_i[(position&(HalfEntries-1))*16+:16]);
        index_load[k] = (position >> (DlenLog2 - 4)) == 32'(step_src_i);
      end else begin
        value         = elem_at(vs1_i, k, sew_i);
        index_load[k] = 1'b1;
      end
      index_next[k]    = IndexW'(value);
      index_ok_next[k] = (value < 64'(vlmax_i));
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
          index_q[k] <= index_next[k];
        end
      end
    end
  end

  // Byte crossbar from the source EG
  logic [MaxElems-1:0][IndexW-1:0] index;
  logic [MaxElems-1:0]             hit;
  logic [    Dlen-1:0]             picked;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      if (is_scalar_index) begin
        index[k] = IndexW'(scalar_i);
        hit[k]   = (scalar_i < 64'(vlmax_i)) && ((scalar_i >> elem_log_i) == 64'(step_src_i));
      end else begin
        index[k] = index_q[k];
        hit[k]   = index_ok_q[k] && ((32'(index_q[k]) >> elem_log_i) == 32'(step_src_i));
      end
    end
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      int unsigned k;
      int unsigned source_byte;
      k = b >> sew_i;
      source_byte = ((32'(index[k]) & (elem_count - 1)) << sew_i) + (b & ((32'd1 << sew_i) - 1));
      picked[b*8+:8] = vs2_i[(source_byte&(DlenBytes-1))*8+:8];
    end
  end

  // Gather buffer, cleared by the first source EG of each destination
  logic [Dlen-1:0] gather_q;
  logic [Dlen-1:0] gather_next;
  logic            first_src;

  assign first_src = is_scalar_index || (step_src_i == '0);

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      if (hit[b>>sew_i]) begin
        gather_next[b*8+:8] = picked[b*8+:8];
      end else begin
        gather_next[b*8+:8] = first_src ? 8'h00 : gather_q[b*8+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i && !step_index_i && !is_compress) begin
      gather_q <= gather_next;
    end
  end

  // Body and mask of the destination EG
  logic [DlenBytes-1:0] gather_be;
  logic [ Cfg.Vlen-1:0] v0_window;

  always_comb begin
    v0_window = v0_i >> dest_base;
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      int unsigned k;
      k = b >> sew_i;
      gather_be[b] = ((dest_base + k) >= 32'(vstart_i)) && ((dest_base + k) < 32'(vl_i))
          && (vm_i || v0_window[k]);
    end
  end

  // Compress: selected elements and their packed positions
  int unsigned                           src_base;
  logic        [    Dlen-1:0]            select_window;
  logic        [MaxElems-1:0]            select;
  logic        [MaxElems-1:0][FillW-1:0] position;
  logic        [   FillW-1:0]            selected;
  logic        [    Dlen-1:0]            packed_data;

  always_comb begin
    src_base      = 32'(step_src_i) << elem_log_i;
    select_window = vs1_i >> (src_base & (Dlen - 1));
    for (int unsigned k = 0; k < MaxElems; k++) begin
      select[k] = select_window[k] && (k < elem_count) && ((src_base + k) < 32'(vl_i));
    end

    // Log-step prefix count of the selected elements
    for (int unsigned k = 0; k < MaxElems; k++) begin
      position[k] = FillW'(select[k]);
    end
    for (int unsigned s = 1; s < MaxElems; s = s * 2) begin
      for (int unsigned k = MaxElems - 1; k >= s; k--) begin
        position[k] = position[k] + position[k-s];
      end
    end
    selected = position[MaxElems-1];

    packed_data = '0;
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      int unsigned slot;
      slot = b >> sew_i;
      for (int unsigned k = 0; k < MaxElems; k++) begin
        if (select[k] && (32'(position[k]) == slot + 1) && (k < elem_count)) begin
          packed_data[b*8+:8] = vs2_i[(((k<<sew_i)+(b&((32'd1<<sew_i)-1)))&(DlenBytes-1))*8+:8];
        end
      end
    end
  end

  // Compress window: fill_q elements wait in window_q for the next destination EG
  logic        [  Dlen-1:0] window_q;
  logic        [ FillW-1:0] fill_q;
  logic        [ FillW-1:0] fill;
  logic        [       4:0] write_q;
  logic        [       4:0] write;
  logic        [2*Dlen-1:0] merged;
  int unsigned              fill_total;

  logic        [  Dlen-1:0] window_kept;

  always_comb begin
    for (int unsigned b = 0; b < DlenBytes; b++) begin
      window_kept[b*8+:8] = ((b >> sew_i) < 32'(fill)) ? window_q[b*8+:8] : 8'h00;
    end
  end

  assign fill = step_first_i ? '0 : fill_q;
  assign write = step_first_i ? '0 : write_q;
  assign merged     = {{Dlen{1'b0}}, window_kept}
      | ({{Dlen{1'b0}}, packed_data} << ((32'(fill) << sew_i) * 8));
  assign fill_total = 32'(fill) + 32'(selected);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      write_q <= '0;
    end else if (step_valid_i && is_compress) begin
      if (step_flush_i) begin
        fill_q  <= '0;
        write_q <= write;
      end else if (fill_total >= elem_count) begin
        fill_q  <= FillW'(fill_total - elem_count);
        write_q <= write + 1'b1;
      end else begin
        fill_q  <= FillW'(fill_total);
        write_q <= write;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i && is_compress && !step_flush_i) begin
      window_q <= (fill_total >= elem_count) ? merged[2*Dlen-1:Dlen] : merged[Dlen-1:0];
    end
  end

  // Result selection
  always_comb begin
    push_o      = 1'b0;
    push_dest_o = step_dest_i;
    push_data_o = gather_next;
    push_be_o   = gather_be;
    if (is_compress) begin
      push_dest_o = write;
      if (step_flush_i) begin
        push_o      = step_valid_i && (fill != '0);
        push_data_o = window_kept;
        for (int unsigned b = 0; b < DlenBytes; b++) begin
          push_be_o[b] = (b >> sew_i) < 32'(fill);
        end
      end else begin
        push_o      = step_valid_i && (fill_total >= elem_count);
        push_data_o = merged[Dlen-1:0];
        push_be_o   = '1;
      end
    end else begin
      push_o = step_valid_i && !step_index_i && step_last_i;
    end
  end

endmodule
