// Unit testbench of the ALU lane against an element-by-element model
module tb_alu;

  import bv_pkg::*;

  localparam int unsigned RandomPerOp = 600;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic signed [127:0] wide_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  mask;
    logic        vxsat;
    string       name;
  } expect_t;

  logic          clk;
  logic          rst_n;
  bv_lane_ctl_t  ctl;
  bv_lane_ctl_t  ctl_next;
  bv_lane_opnd_t opnd;
  bv_lane_res_t  res;

  int unsigned   passed;
  int unsigned   failed;
  int unsigned   cycles;
  expect_t       pending  [$];

  bv_alu_lane dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ctl_i     (ctl),
      .ctl_next_i(ctl_next),
      .opnd_i    (opnd),
      .res_o     (res)
  );

  // The lane decodes its control a cycle ahead, as the sequencer presents the next head step
  bv_lane_opnd_t opnd_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl.valid <= 1'b0;
    end else begin
      ctl  <= ctl_next;
      opnd <= opnd_next;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("watchdog: test hung");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Model helpers
  function automatic logic [63:0] field(logic [63:0] word, int idx, int width);
    logic [63:0] mask;
    mask = (width == 64) ? '1 : ((64'd1 << width) - 1);
    return (word >> (idx * width)) & mask;
  endfunction

  function automatic wide_t sx(logic [63:0] value, int width);
    wide_t v;
    v = wide_t'(value);
    if (value[width-1]) v = v - (wide_t'(1) <<< width);
    return v;
  endfunction

  function automatic wide_t zx(logic [63:0] value, int width);
    return wide_t'(field(value, 0, width));
  endfunction

  function automatic wide_t round_shift(wide_t v, int d, logic [1:0] vxrm);
    logic  r;
    wide_t low;
    if (d == 0) return v;
    low = v & ((wide_t'(1) <<< (d - 1)) - 1);
    unique case (vxrm)
      2'd0: r = v[d-1];
      2'd1: r = v[d-1] & ((low != 0) | v[d]);
      2'd2: r = 1'b0;
      default: r = !v[d] & ((v & ((wide_t'(1) <<< d) - 1)) != 0);
    endcase
    return (v >>> d) + wide_t'(r);
  endfunction

  function automatic wide_t clamp(wide_t v, wide_t lo, wide_t hi, ref logic sat);
    if (v > hi) begin
      sat = 1'b1;
      return hi;
    end
    if (v < lo) begin
      sat = 1'b1;
      return lo;
    end
    return v;
  endfunction

  function automatic expect_t model(bv_lane_ctl_t c, bv_lane_opnd_t o);
    expect_t exp_res;
    bv_alu_op_e op;
    int sew;
    int w;
    int n;
    logic [63:0] d;
    logic [31:0] narrow;
    op = c.op.alu;
    sew = 8 << c.sew;
    exp_res.data = '0;
    exp_res.mask = '0;
    exp_res.vxsat = 1'b0;
    exp_res.name = op.name();
    d = '0;
    narrow = '0;
    w = sew;
    if (op inside {AluWaddu, AluWadd, AluWsubu, AluWsub, AluNsrl, AluNsra, AluNclipu, AluNclip})
      w = 2 * sew;
    n = 64 / w;
    for (int i = 0; i < n; i++) begin
      logic [63:0] nb;  // narrow or same-width vs1 element
      wide_t ua, ub, sa, sb, r;
      logic sat;
      logic active;
      int   sh;
      wide_t umax, smax, smin;
      sat = 1'b0;
      active = o.active[i];
      nb = c.use_scalar ? field(c.scalar, 0, sew) : field(o.vs1, i, sew);
      ua = zx(field(o.vs2, i, w), w);
      sa = sx(field(o.vs2, i, w), w);
      ub = zx(nb, sew);
      sb = sx(nb, sew);
      umax = (wide_t'(1) <<< w) - 1;
      smax = (wide_t'(1) <<< (w - 1)) - 1;
      smin = -(wide_t'(1) <<< (w - 1));
      sh = int'(nb) & (w - 1);
      r = 0;
      unique case (op)
        AluAdd: r = ua + ub;
        AluSub: r = ua - ub;
        AluRsub: r = ub - ua;
        AluAnd: r = ua & ub;
        AluOr: r = ua | ub;
        AluXor: r = ua ^ ub;
        AluSll: r = ua <<< sh;
        AluSrl: r = ua >>> sh;
        AluSra: r = sa >>> sh;
        AluMinu: r = (ua < ub) ? ua : ub;
        AluMaxu: r = (ua > ub) ? ua : ub;
        AluMin: r = (sa < sb) ? sa : sb;
        AluMax: r = (sa > sb) ? sa : sb;
        AluMerge: r = o.v0[i] ? ub : ua;
        AluMv: r = ub;
        AluAdc: r = ua + ub + wide_t'(o.v0[i]);
        AluSbc: r = ua - ub - wide_t'(o.v0[i]);
        AluMadc: exp_res.mask[i] = ((ua + ub + wide_t'(o.v0[i])) >>> w) != 0;
        AluMsbc: exp_res.mask[i] = (ua - ub - wide_t'(o.v0[i])) < 0;
        AluMseq: exp_res.mask[i] = ua == ub;
        AluMsne: exp_res.mask[i] = ua != ub;
        AluMsltu: exp_res.mask[i] = ua < ub;
        AluMslt: exp_res.mask[i] = sa < sb;
        AluMsleu: exp_res.mask[i] = ua <= ub;
        AluMsle: exp_res.mask[i] = sa <= sb;
        AluMsgtu: exp_res.mask[i] = ua > ub;
        AluMsgt: exp_res.mask[i] = sa > sb;
        AluZext: r = zx(field(o.vs2, i, sew >> c.ext), sew >> c.ext);
        AluSext: r = sx(field(o.vs2, i, sew >> c.ext), sew >> c.ext);
        AluWaddu, AluWadd, AluWsubu, AluWsub: begin
          wide_t a2, b2;
          logic sgn;
          sgn = op inside {AluWadd, AluWsub};
          b2  = sgn ? sb : ub;
          if (c.vs2_wide) a2 = sgn ? sa : ua;
          else a2 = sgn ? sx(field(o.vs2, i, sew), sew) : zx(field(o.vs2, i, sew), sew);
          r = (op inside {AluWaddu, AluWadd}) ? a2 + b2 : a2 - b2;
        end
        AluNsrl, AluNsra, AluNclipu, AluNclip: begin
          wide_t v;
          sh = int'(ub) & (w - 1);
          if (op == AluNsrl) v = ua >>> sh;
          else if (op == AluNsra) v = sa >>> sh;
          else if (op == AluNclipu) begin
            v = round_shift(ua, sh, c.vxrm);
            v = clamp(v, 0, (wide_t'(1) <<< sew) - 1, sat);
          end else begin
            v = round_shift(sa, sh, c.vxrm);
            v = clamp(v, -(wide_t'(1) <<< (sew - 1)), (wide_t'(1) <<< (sew - 1)) - 1, sat);
          end
          narrow[i*sew+:32] = 32'(v & ((wide_t'(1) <<< sew) - 1));
        end
        AluAaddu: r = round_shift(ua + ub, 1, c.vxrm);
        AluAadd: r = round_shift(sa + sb, 1, c.vxrm);
        AluAsubu: r = round_shift(ua - ub, 1, c.vxrm);
        AluAsub: r = round_shift(sa - sb, 1, c.vxrm);
        AluSaddu: r = clamp(ua + ub, 0, umax, sat);
        AluSadd: r = clamp(sa + sb, smin, smax, sat);
        AluSsubu: r = clamp(ua - ub, 0, umax, sat);
        AluSsub: r = clamp(sa - sb, smin, smax, sat);
        AluSsrl: r = round_shift(ua, sh, c.vxrm);
        AluSsra: r = round_shift(sa, sh, c.vxrm);
        default: r = 0;
      endcase
      if (sat && active) exp_res.vxsat = 1'b1;
      d = d | ((64'(r) & ((w == 64) ? 64'hffff_ffff_ffff_ffff : ((64'd1 << w) - 1))) << (i * w));
    end
    if (op inside {AluNsrl, AluNsra, AluNclipu, AluNclip}) d = {narrow, narrow};
    if (op inside {AluMadc, AluMsbc, AluMseq, AluMsne, AluMsltu, AluMslt, AluMsleu, AluMsle,
                   AluMsgtu, AluMsgt})
      d = '0;
    exp_res.data = d;
    return exp_res;
  endfunction

  // Stimulus helpers
  function automatic logic [63:0] corner_word(int sew);
    logic [63:0] word;
    word = '0;
    for (int i = 0; i < 64 / sew; i++) begin
      logic [63:0] value;
      int pick;
      pick = $urandom_range(0, 9);
      unique case (pick)
        0: value = '0;
        1: value = 64'd1;
        2: value = '1;
        3: value = 64'd1 << (sew - 1);
        4: value = (64'd1 << (sew - 1)) - 1;
        5: value = {$urandom(), $urandom()} & 64'h7;
        default: value = {$urandom(), $urandom()};
      endcase
      word = word | (field(value, 0, sew) << (i * sew));
    end
    return word;
  endfunction

  function automatic bv_lane_ctl_t make_ctl(bv_alu_op_e op, int sew_code, logic [1:0] vxrm);
    bv_lane_ctl_t c;
    c = '0;
    c.valid = 1'b1;
    c.op.alu = op;
    c.sew = 2'(sew_code);
    c.vxrm = vxrm;
    c.use_scalar = ($urandom_range(0, 3) == 0);
    c.scalar = corner_word(64);
    c.dst_wide = op inside {AluWaddu, AluWadd, AluWsubu, AluWsub};
    c.vs2_wide = (c.dst_wide && $urandom_range(0, 1) == 1) ||
        (op inside {AluNsrl, AluNsra, AluNclipu, AluNclip});
    if (op inside {AluZext, AluSext}) c.ext = 2'($urandom_range(1, sew_code));
    c.tag = 4'($urandom());
    return c;
  endfunction

  task automatic drive(bv_lane_ctl_t c, bv_lane_opnd_t o);
    ctl_next  <= c;
    opnd_next <= o;
    @(posedge clk);
  endtask

  // Compare every result against the queue of expected values
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && res.valid) begin
        expect_t exp_res;
        if (pending.size() == 0) begin
          $display("FAIL: result without a request");
          failed++;
        end else begin
          exp_res = pending.pop_front();
          if (res.data !== exp_res.data || res.mask !== exp_res.mask ||
            res.vxsat !== exp_res.vxsat || res.fflags !== '0) begin
            failed++;
            if (failed < 20) begin
              $display("FAIL %s: data %h mask %b vxsat %b, expected %h %b %b", exp_res.name,
                       res.data, res.mask, res.vxsat, exp_res.data, exp_res.mask, exp_res.vxsat);
            end
          end else begin
            passed++;
          end
        end
      end
    end
  end

  // Request stream, pipelined back to back with random bubbles
  // Requests sent per op, SEW and vxrm
  int unsigned hits[int][4][4];

  task automatic send(bv_lane_ctl_t c, bv_lane_opnd_t o);
    hits[int'(c.op.alu)][c.sew][c.vxrm]++;
    pending.push_back(model(c, o));
    drive(c, o);
    if ($urandom_range(0, 7) == 0) begin
      bv_lane_ctl_t idle;
      // An idle cycle presents an unrelated step, which the lane decodes and then drops
      idle = make_ctl(bv_alu_op_e'($urandom_range(0, int'(AluNclip))), $urandom_range(0, 2),
                      2'($urandom()));
      idle.valid = 1'b0;
      drive(idle, o);
    end
  endtask

  task automatic send_random(bv_alu_op_e op);
    bv_lane_ctl_t c;
    bv_lane_opnd_t o;
    int sew_code;
    int max_sew;
    max_sew = (op inside {AluWaddu, AluWadd, AluWsubu, AluWsub, AluNsrl, AluNsra, AluNclipu,
                          AluNclip}) ? 2 : 3;
    sew_code = $urandom_range(0, max_sew);
    if (op inside {AluZext, AluSext}) sew_code = $urandom_range(1, 3);
    c = make_ctl(op, sew_code, 2'($urandom()));
    o.vs1 = corner_word(8 << sew_code);
    o.vs2 =
        corner_word(($urandom_range(0, 1) == 1 && sew_code < 3) ? 16 << sew_code : 8 << sew_code);
    o.vd = {$urandom(), $urandom()};
    o.active = 8'($urandom());
    o.v0 = 8'($urandom());
    send(c, o);
  endtask

  // Known answers: the model is checked against hand-worked values too
  task automatic check_model(string what, bv_alu_op_e op, int sew_code, logic [1:0] vxrm,
                             logic [63:0] vs2, logic [63:0] vs1, logic [63:0] want, logic want_sat);
    bv_lane_ctl_t c;
    bv_lane_opnd_t o;
    expect_t exp_res;
    c = make_ctl(op, sew_code, vxrm);
    c.use_scalar = 1'b0;
    c.vs2_wide = op inside {AluNsrl, AluNsra, AluNclipu, AluNclip};
    o = '0;
    o.vs1 = vs1;
    o.vs2 = vs2;
    o.active = '1;
    exp_res = model(c, o);
    if (exp_res.data !== want || exp_res.vxsat !== want_sat) begin
      $display("FAIL model %s: %h %b, worked %h %b", what, exp_res.data, exp_res.vxsat, want,
               want_sat);
      failed++;
    end
    send(c, o);
  endtask

  // Reset in mid-traffic drops every result in flight; a request in the first cycle after
  // reset is taken
  task automatic reset_in_traffic();
    for (int n = 0; n < 5; n++) send_random(bv_alu_op_e'($urandom_range(0, int'(AluNclip))));
    rst_n <= 1'b0;
    pending.delete();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < 5; n++) send_random(bv_alu_op_e'($urandom_range(0, int'(AluNclip))));
  endtask

  initial begin
    ctl = '0;
    ctl_next = '0;
    opnd = '0;
    opnd_next = '0;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    cycles = 0;
    void'($urandom(32'h5eed_a170));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed corners, worked by hand
    check_model("vaaddu e8 rnu 255+255", AluAaddu, 0, 2'd0, '1, '1, '1, 1'b0);
    check_model("vaadd e8 rnu 127+1", AluAadd, 0, 2'd0, 64'h7f, 64'h01, 64'h40, 1'b0);
    check_model("vasubu e8 rdn 0-1", AluAsubu, 0, 2'd2, 64'h00, 64'h01, 64'hff, 1'b0);
    check_model("vsaddu e8 saturate", AluSaddu, 0, 2'd0, 64'hf0, 64'h20, 64'hff, 1'b1);
    check_model("vsadd e16 saturate", AluSadd, 1, 2'd0, 64'h7fff, 64'h0001, 64'h7fff, 1'b1);
    check_model("vssub e32 negative", AluSsub, 2, 2'd0, 64'h8000_0000, 64'h1, 64'h8000_0000, 1'b1);
    check_model("vssubu e64 zero", AluSsubu, 3, 2'd0, 64'h5, 64'h6, 64'h0, 1'b1);
    check_model("vssrl e8 rne tie even", AluSsrl, 0, 2'd1, 64'h0a, 64'h02, 64'h02, 1'b0);
    check_model("vssrl e8 rne tie odd", AluSsrl, 0, 2'd1, 64'h06, 64'h02, 64'h02, 1'b0);
    check_model("vssrl e8 rod", AluSsrl, 0, 2'd3, 64'h09, 64'h02, 64'h03, 1'b0);
    check_model("vssra e16 rnu", AluSsra, 1, 2'd0, 64'hfffb, 64'h01, 64'hfffe, 1'b0);
    check_model("vnclipu e8 clip", AluNclipu, 0, 2'd0, 64'h0200, 64'h00, 64'h0000_00ff_0000_00ff,
                1'b1);
    check_model("vnclip e32 clip low", AluNclip, 2, 2'd0, 64'h8000_0000_0000_0000, 64'h0,
                64'h8000_0000_8000_0000, 1'b1);
    check_model("vnclip e32 rnu", AluNclip, 2, 2'd0, 64'h0000_0000_0000_0003, 64'h1,
                64'h0000_0002_0000_0002, 1'b0);
    check_model("vnclip e16 rne", AluNclip, 1, 2'd1, 64'h0000_0005_0000_0003, 64'h0001_0001,
                64'h0002_0002_0002_0002, 1'b0);

    // Every op, every SEW, random vxrm and operands
    for (int k = 0; k <= int'(AluNclip); k++) begin
      for (int n = 0; n < RandomPerOp; n++) send_random(bv_alu_op_e'(k));
    end

    for (int n = 0; n < 20; n++) reset_in_traffic();

    // Every op met every legal SEW, and every vxrm mode where rounding applies
    for (int k = 0; k <= int'(AluNclip); k++) begin
      bv_alu_op_e op;
      int lo_sew;
      int hi_sew;
      logic rounds;
      op = bv_alu_op_e'(k);
      lo_sew = (op inside {AluZext, AluSext}) ? 1 : 0;
      hi_sew = (op inside {AluWaddu, AluWadd, AluWsubu, AluWsub, AluNsrl, AluNsra, AluNclipu,
                           AluNclip}) ? 2 : 3;
      rounds = op inside {AluAaddu, AluAadd, AluAsubu, AluAsub, AluSsrl, AluSsra, AluNclipu,
                          AluNclip};
      for (int sew_code = lo_sew; sew_code <= hi_sew; sew_code++) begin
        for (int mode = 0; mode < (rounds ? 4 : 1); mode++) begin
          int unsigned count;
          count = 0;
          if (hits.exists(k)) begin
            if (rounds) count = hits[k][sew_code][mode];
            else for (int m = 0; m < 4; m++) count += hits[k][sew_code][m];
          end
          if (count == 0) begin
            $display("FAIL coverage: %s at SEW %0d vxrm %0d never sent", op.name(), 8 << sew_code,
                     mode);
            failed++;
          end
        end
      end
    end

    // Drain
    ctl_next.valid <= 1'b0;
    repeat (5) @(posedge clk);
    if (pending.size() != 0) begin
      $display("FAIL: %0d results missing", pending.size());
      failed += pending.size();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_alu failed");
    $finish(0);
  end

endmodule
