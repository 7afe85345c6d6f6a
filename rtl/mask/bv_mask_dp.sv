// Mask unit datapath for one EG step, combinational from the captured operands and a registered
// copy of v0.
module bv_mask_dp
  import bv_pkg::*;
#(
    parameter bv_cfg_t Cfg = BvDefaultCfg
) (
    input  logic                                  clk_i,
    input  bv_mask_op_e                           op_i,
    input  logic        [                    1:0] sew_i,
    input  logic                                  vm_i,
    input  logic        [                    9:0] vl_i,
    input  logic        [                    9:0] vstart_i,
    input  logic        [                    3:0] elem_log_i,
    input  logic        [                    4:0] step_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] vs1_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] vs2_i,
    input  logic        [  bv_pkg::dlen(Cfg)-1:0] vd_i,
    input  logic        [           Cfg.Vlen-1:0] v0_i,
    input  logic        [                   10:0] count_i,
    input  logic                                  found_i,
    input  logic        [                   10:0] first_i,
    output logic        [  bv_pkg::dlen(Cfg)-1:0] data_o,
    output logic        [bv_pkg::dlen(Cfg)/8-1:0] be_o,
    output logic        [                   10:0] count_o,
    output logic                                  found_o,
    output logic        [                   10:0] first_o
);

  localparam int unsigned Dlen = bv_pkg::dlen(Cfg);
  localparam int unsigned DlenBytes = Dlen / 8;
  localparam int unsigned DlenLog2 = $clog2(Dlen);
  localparam int unsigned MaxElems = Dlen / 8;
  localparam int unsigned Vlen = Cfg.Vlen;
  localparam int unsigned CountW = 11;
  localparam int unsigned IndexW = $clog2(Dlen) + 1;
  localparam int unsigned PrefixW = $clog2(MaxElems) + 1;
  localparam int unsigned ElemLogMax = $clog2(MaxElems);

  // Population count by a balanced adder tree
  function automatic logic [IndexW-1:0] popcount(logic [Dlen-1:0] bits);
    logic [Dlen-1:0][IndexW-1:0] sum;
    for (int k = 0; k < Dlen; k++) begin
      sum[k] = IndexW'(bits[k]);
    end
    for (int width = Dlen / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        sum[k] = sum[2*k] + sum[2*k+1];
      end
    end
    return sum[0];
  endfunction

  // Shared step positions
  logic [CountW-1:0] bit_base;
  int unsigned elem_base;
  int unsigned elem_count;
  int unsigned vstart;
  int unsigned vl;
  logic [Dlen-1:0] body;
  logic [Dlen-1:0] v0_bits;
  logic [Dlen-1:0] active;
  logic [MaxElems-1:0] elem_body;
  logic [MaxElems-1:0] elem_v0;
  logic [MaxElems-1:0] elem_active;
  logic [MaxElems-1:0] elem_src;
  logic [MaxElems-1:0] src_window;

  // v0 as it was a cycle ago, which keeps the register file's v0 port off the step's path. A
  // masked step's answer came at least two cycles before the step returns, and the scoreboard
  // answers a masked read only once the shadow holds v0 in the cycle after the answer, so the
  // copy is never older than the step needs. Younger writers of v0 wait for the step's tag.
  logic [Vlen-1:0] v0_q;

  always_ff @(posedge clk_i) begin
    v0_q <= v0_i;
  end

  assign vstart     = 32'(vstart_i);
  assign vl         = 32'(vl_i);
  assign bit_base   = CountW'(32'(step_i) << DlenLog2);
  assign elem_base  = 32'(step_i) << elem_log_i;
  assign elem_count = 32'd1 << elem_log_i;

  always_comb begin
    v0_bits = '0;
    for (int c = 0; c < Vlen / Dlen; c++) begin
      if (32'(step_i) == c) begin
        v0_bits = v0_q[c*Dlen+:Dlen];
      end
    end
  end

  // Body and active bits of a mask EG
  // Bit k of the EG is bit_base + k with k below Dlen, so each bound splits into a compare of the
  // step with the bound's upper bits and a thermometer of its lower bits. This avoids an adder and
  // a comparator per bit.
  logic past_start;
  logic at_start;
  logic before_end;
  logic at_end;
  logic [DlenLog2-1:0] start_bit;
  logic [DlenLog2-1:0] end_bit;

  assign past_start = 32'(step_i) > (vstart >> DlenLog2);
  assign at_start   = 32'(step_i) == (vstart >> DlenLog2);
  assign before_end = 32'(step_i) < (vl >> DlenLog2);
  assign at_end     = 32'(step_i) == (vl >> DlenLog2);
  assign start_bit  = DlenLog2'(vstart);
  assign end_bit    = DlenLog2'(vl);

  always_comb begin
    for (int unsigned k = 0; k < Dlen; k++) begin
      body[k] = (past_start || (at_start && (k >= 32'(start_bit))))
          && (before_end || (at_end && (k < 32'(end_bit))));
    end
    active = body & (vm_i ? '1 : v0_bits);
  end

  // Body and active elements of an SEW EG, split the same way at elem_log
  logic elem_past_start;
  logic elem_at_start;
  logic elem_before_end;
  logic elem_at_end;
  int unsigned elem_start;
  int unsigned elem_end;

  assign elem_past_start = 32'(step_i) > (vstart >> elem_log_i);
  assign elem_at_start   = 32'(step_i) == (vstart >> elem_log_i);
  assign elem_before_end = 32'(step_i) < (vl >> elem_log_i);
  assign elem_at_end     = 32'(step_i) == (vl >> elem_log_i);
  assign elem_start      = vstart & (elem_count - 1);
  assign elem_end        = vl & (elem_count - 1);

  // The element windows of v0 and vs2 are cut once per element size, from the step alone, and
  // elem_log only selects among them. A shift by elem_base would put a second barrel shifter
  // behind the first.
  always_comb begin
    elem_v0    = '0;
    src_window = '0;
    for (int unsigned l = 0; l <= ElemLogMax; l++) begin
      if (32'(elem_log_i) == l) begin
        elem_v0    = MaxElems'(v0_q >> (32'(step_i) << l));
        src_window = MaxElems'(vs2_i >> ((32'(step_i) << l) & (Dlen - 1)));
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MaxElems; k++) begin
      elem_body[k] = (k < elem_count)
          && (elem_past_start || (elem_at_start && (k >= elem_start)))
          && (elem_before_end || (elem_at_end && (k < elem_end)));
    end
    elem_active = elem_body & (vm_i ? '1 : elem_v0);
    elem_src    = src_window & elem_active;
  end

  // Mask logic
  logic [Dlen-1:0] logic_bits;

  always_comb begin
    case (op_i)
      MskAnd:  logic_bits = vs2_i & vs1_i;
      MskNand: logic_bits = ~(vs2_i & vs1_i);
      MskAndn: logic_bits = vs2_i & ~vs1_i;
      MskXor:  logic_bits = vs2_i ^ vs1_i;
      MskOr:   logic_bits = vs2_i | vs1_i;
      MskNor:  logic_bits = ~(vs2_i | vs1_i);
      MskOrn:  logic_bits = vs2_i | ~vs1_i;
      default: logic_bits = ~(vs2_i ^ vs1_i);
    endcase
  end

  // Set-before-first family: a log-step prefix OR over the active source bits
  logic [Dlen-1:0] set_src;
  logic [Dlen-1:0] seen_incl;
  logic [Dlen-1:0] seen_before;
  logic [Dlen-1:0] set_bits;

  always_comb begin
    set_src   = vs2_i & active;
    seen_incl = set_src;
    for (int s = 1; s < Dlen; s = s * 2) begin
      seen_incl = seen_incl | (seen_incl << s);
    end
    seen_before = (seen_incl << 1) | (found_i ? '1 : '0);
    case (op_i)
      MskSbf:  set_bits = ~(seen_before | set_src);
      MskSif:  set_bits = ~seen_before;
      default: set_bits = ~seen_before & set_src;
    endcase
  end

  // First set bit of the EG, by a tree that merges pairs of halves. A half takes the index of its
  // lower part when that part has a set bit, else the index of its upper part with one more bit
  // set. This keeps the search to one level per index bit, where encoding the one-hot of the
  // prefix OR above would put an OR tree behind the prefix levels.
  logic [Dlen-1:0] half_any;
  logic [Dlen-1:0][IndexW-2:0] half_index;
  logic [IndexW-2:0] lowest;
  logic any_set;

  always_comb begin
    half_any   = set_src;
    half_index = '0;
    for (int b = 0; b < IndexW - 1; b++) begin
      for (int k = 0; k < (Dlen >> (b + 1)); k++) begin
        if (half_any[2*k]) begin
          half_index[k] = half_index[2*k];
        end else begin
          half_index[k]    = half_index[2*k+1];
          half_index[k][b] = 1'b1;
        end
        half_any[k] = half_any[2*k] || half_any[2*k+1];
      end
    end
    lowest  = half_index[0];
    any_set = half_any[0];
  end

  // Element values: running count for viota, index for vid, by a log-step prefix sum
  logic [MaxElems-1:0][PrefixW-1:0] prefix;
  logic [MaxElems-1:0][CountW-1:0] elem_value;
  logic [CountW-1:0] elem_total;

  always_comb begin
    for (int k = 0; k < MaxElems; k++) begin
      prefix[k] = PrefixW'(elem_src[k]);
    end
    for (int s = 1; s < MaxElems; s = s * 2) begin
      for (int k = MaxElems - 1; k >= s; k--) begin
        prefix[k] = prefix[k] + prefix[k-s];
      end
    end
    elem_total = CountW'(prefix[MaxElems-1]);
    for (int k = 0; k < MaxElems; k++) begin
      if (op_i == MskId) begin
        elem_value[k] = CountW'(elem_base + 32'(k));
      end else begin
        elem_value[k] = count_i + ((k == 0) ? '0 : CountW'(prefix[k-1]));
      end
    end
  end

  // Pack the element values at SEW
  logic [Dlen-1:0] elem_data;
  logic [DlenBytes-1:0] elem_be;

  always_comb begin
    elem_data = '0;
    elem_be   = '0;
    case (sew_i)
      2'd0: begin
        for (int k = 0; k < MaxElems; k++) begin
          elem_data[k*8+:8] = 8'(elem_value[k]);
          elem_be[k]        = elem_active[k];
        end
      end
      2'd1: begin
        for (int k = 0; k < MaxElems / 2; k++) begin
          elem_data[k*16+:16] = 16'(elem_value[k]);
          elem_be[k*2+:2]     = {2{elem_active[k]}};
        end
      end
      2'd2: begin
        for (int k = 0; k < MaxElems / 4; k++) begin
          elem_data[k*32+:32] = 32'(elem_value[k]);
          elem_be[k*4+:4]     = {4{elem_active[k]}};
        end
      end
      default: begin
        for (int k = 0; k < MaxElems / 8; k++) begin
          elem_data[k*64+:64] = 64'(elem_value[k]);
          elem_be[k*8+:8]     = {8{elem_active[k]}};
        end
      end
    endcase
  end

  // Result selection
  logic [DlenBytes-1:0] body_be;

  always_comb begin
    for (int b = 0; b < DlenBytes; b++) begin
      body_be[b] = |body[b*8+:8];
    end
  end

  always_comb begin
    data_o  = '0;
    be_o    = '0;
    count_o = count_i;
    found_o = found_i;
    first_o = first_i;
    case (op_i)
      MskCpop: begin
        count_o = count_i + CountW'(popcount(set_src));
      end
      MskFirst: begin
        found_o = found_i || any_set;
        if (!found_i && any_set) begin
          first_o = bit_base | CountW'(lowest);
        end
      end
      MskSbf, MskSif, MskSof: begin
        data_o  = (set_bits & active) | (vd_i & ~active);
        be_o    = body_be;
        found_o = found_i || any_set;
      end
      MskIota, MskId: begin
        data_o  = elem_data;
        be_o    = elem_be;
        count_o = count_i + elem_total;
      end
      default: begin
        data_o = (logic_bits & body) | (vd_i & ~body);
        be_o   = body_be;
      end
    endcase
  end

endmodule
