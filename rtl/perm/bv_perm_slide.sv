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
    input  logic        [           Cfg.Vlen-1:0] v0_i,
    output logic        [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic        [bv_pkg::dlen(Cfg)/8-1:0] be_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned Vlen = Cfg.Vlen;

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
  int unsigned shift_bytes;
  logic [2*Dlen-1:0] pair;
  logic [Dlen-1:0] up_window;
  logic [Dlen-1:0] down_window;
  logic [Dlen-1:0] shifted;

  assign shift_bytes = (32'(offset_i) & ((32'd1 << elem_log_i) - 1)) << sew_i;
  assign pair        = {src_new_i, src_prev_i};
  assign up_window   = Dlen'(pair >> (Dlen - shift_bytes * 8));
  assign down_window = Dlen'(pair >> (shift_bytes * 8));

  always_comb begin
    if (is_up) begin
      shifted = up_window;
    end else if (is_down) begin
      shifted = down_window;
    end else begin
      shifted = src_new_i;
    end
  end

  // Per-element conditions
  int unsigned                elem_base;
  int unsigned                elem_count;
  logic        [MaxElems-1:0] write_elem;
  logic        [MaxElems-1:0] zero_elem;
  logic        [MaxElems-1:0] scalar_elem;
  logic        [    Vlen-1:0] v0_window;

  always_comb begin
    elem_base  = 32'(step_i) << elem_log_i;
    elem_count = 32'd1 << elem_log_i;
    v0_window  = v0_i >> elem_base;
    for (int unsigned k = 0; k < MaxElems; k++) begin
      write_elem[k]  = (k < elem_count) && ((elem_base + k) >= 32'(vstart_i));
      zero_elem[k]   = 1'b0;
      scalar_elem[k] = 1'b0;
      if (!is_copy) begin
        write_elem[k] = write_elem[k] && ((elem_base + k) < 32'(vl_i)) && (vm_i || v0_window[k]);
      end
      if (is_up && !is_one) begin
        write_elem[k] = write_elem[k] && ((elem_base + k) >= 32'(offset_i));
      end
      if (is_down) begin
        zero_elem[k] = (elem_base + k + 32'(offset_i)) >= 32'(vlmax_i);
      end
      if (op_i == PrmSlide1up) begin
        scalar_elem[k] = (elem_base + k) == 0;
      end else if (op_i == PrmSlide1down) begin
        scalar_elem[k] = (elem_base + k + 1) == 32'(vl_i);
      end else if (is_scalar_move) begin
        scalar_elem[k] = (elem_base + k) == 0;
        write_elem[k]  = write_elem[k] && scalar_elem[k];
      end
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
      logic [$clog2(MaxElems)-1:0] elem;
      elem = $clog2(MaxElems)'(b >> sew_i);
      if (scalar_elem[elem]) begin
        data_o[b*8+:8] = scalar_rep[b*8+:8];
      end else if (zero_elem[elem]) begin
        data_o[b*8+:8] = 8'h00;
      end
      be_o[b] = write_elem[elem];
    end
  end

endmodule
