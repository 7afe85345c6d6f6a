// Permute datapath for one destination EG: slides, scalar moves and whole-register copies.
module bv_perm_slide
  import bv_pkg::*;
  import bv_perm_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input  bv_perm_op_e                           op_i,
    input  logic        [                    1:0] sew_i,
    input  logic                                  vm_i,
    input  logic        [             UopVlW-1:0] vl_i,
    input  logic        [             UopVlW-1:0] vstart_i,
    input  logic        [              ElemW-1:0] vlmax_i,
    input  logic        [              ElemW-1:0] offset_i,    // clipped slide amount
    input  logic        [               LogW-1:0] elem_log_i,
    input  logic        [              StepW-1:0] step_i,
    input  logic        [                   63:0] scalar_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] src_new_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] src_prev_i,
    input  logic        [bv_pkg::dlen(Cfg)/8-1:0] v0_elems_i,  // v0 bits of this EG
    output logic        [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic        [bv_pkg::dlen(Cfg)/8-1:0] be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned ByteW = $clog2(DlenBytes);

  logic is_up;
  logic is_down;
  logic is_one;
  logic is_copy;
  logic is_scalar_move;

  assign is_up = (op_i == PrmSlideup) || (op_i == PrmSlide1up);
  assign is_down = (op_i == PrmSlidedown) || (op_i == PrmSlide1down);
  assign is_one = (op_i == PrmSlide1up) || (op_i == PrmSlide1down);
  assign is_copy = (op_i == PrmMvNr);
  assign is_scalar_move = (op_i == PrmMvSX) || (op_i == PrmFmvSF);

  // Byte shift of the two source EGs
  logic [ ByteW-1:0] shift_bytes;
  logic [   ByteW:0] pair_shift;
  logic [2*Dlen-1:0] pair;
  logic [  Dlen-1:0] shifted;

  assign shift_bytes = ByteW'((32'(offset_i) & ((32'd1 << elem_log_i) - 1)) << sew_i);
  assign pair = {src_new_i, src_prev_i};
  assign pair_shift  = is_up ? (ByteW + 1)'(DlenBytes) - (ByteW + 1)'(shift_bytes)
      : (ByteW + 1)'(shift_bytes);

  always_comb begin
    if (is_up || is_down) begin
      shifted = Dlen'(pair >> {pair_shift, 3'b000});
    end else begin
      shifted = src_new_i;
    end
  end

  // Per-element conditions
  logic [MaxElems-1:0] in_count;
  logic [MaxElems-1:0] below_vl;
  logic [MaxElems-1:0] write_elem;
  logic [MaxElems-1:0] zero_elem;
  logic [MaxElems-1:0] scalar_elem;

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      in_count[k] = (k >> elem_log_i) == 0;
    end
    below_vl   = MaxElems'(elems_below(ElemW'(vl_i), step_i, elem_log_i));
    write_elem = in_count & ~MaxElems'(elems_below(ElemW'(vstart_i), step_i, elem_log_i));
    if (!is_copy) begin
      write_elem = write_elem & below_vl & (v0_elems_i | {MaxElems{vm_i}});
    end
    if (is_up && !is_one) begin
      write_elem = write_elem & ~MaxElems'(elems_below(offset_i, step_i, elem_log_i));
    end
    zero_elem = '0;
    if (is_down) begin
      zero_elem = ~MaxElems'(elems_below(vlmax_i - offset_i, step_i, elem_log_i));
    end
    scalar_elem = '0;
    if ((op_i == PrmSlide1up) || is_scalar_move) begin
      scalar_elem[0] = (step_i == '0);
    end else if (op_i == PrmSlide1down) begin
      scalar_elem = below_vl & ~MaxElems'(elems_below(ElemW'(vl_i) - 1'b1, step_i, elem_log_i));
    end
    if (is_scalar_move) begin
      write_elem = write_elem & scalar_elem;
    end
  end

  // Element merge at SEW
  logic [Dlen-1:0] scalar_rep;

  always_comb begin
    case (sew_i)
      2'd0:    scalar_rep = {(Dlen / 8) {scalar_i[7:0]}};
      2'd1:    scalar_rep = {(Dlen / 16) {scalar_i[15:0]}};
      2'd2:    scalar_rep = {(Dlen / 32) {scalar_i[31:0]}};
      default: scalar_rep = {(Dlen / 64) {scalar_i}};
    endcase
  end

  always_comb begin
    data_o = shifted;
    be_o   = '0;
    for (int b = 0; b < DlenBytes; b++) begin
      if (scalar_elem[b>>sew_i]) begin
        data_o[b*8+:8] = scalar_rep[b*8+:8];
      end else if (zero_elem[b>>sew_i]) begin
        data_o[b*8+:8] = 8'h00;
      end
      be_o[b] = write_elem[b>>sew_i];
    end
  end

endmodule
