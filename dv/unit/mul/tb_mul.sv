// Unit testbench of the multiplier lane against an element-by-element model
module tb_mul;

  import bv_pkg::*;

  localparam int unsigned Latency = 3;
  localparam int unsigned RandomPerOp = 800;
  localparam int unsigned DivideByNine = 400;
  localparam int unsigned WatchdogCycles = 200000;
  localparam logic [63:0] TieMultiples[8] = '{1, 3, -1, -3, 5, -5, 7, 2};

  typedef logic signed [255:0] big_t;

  typedef struct {
    logic [63:0] data;
    logic        vxsat;
    string       name;
  } expect_t;

  logic                 clk;
  logic                 rst_n;
  bv_lane_ctl_t         ctl;
  bv_lane_opnd_t        opnd;
  bv_lane_res_t         res;

  int unsigned          passed;
  int unsigned          failed;
  int unsigned          cycles;
  expect_t              pending   [$];
  logic          [63:0] last_data;

  bv_mul_lane dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctl_i (ctl),
      .opnd_i(opnd),
      .res_o (res)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned issued[$];

  // Cycle count, watchdog and the cycle at which each request is taken
  always @(posedge clk) begin
    if (rst_n && ctl.valid) issued.push_back(cycles);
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

  function automatic big_t extend(logic [63:0] value, int width, logic sign);
    big_t v;
    v = big_t'(field(value, 0, width));
    if (sign && value[width-1]) v = v - (big_t'(1) <<< width);
    return v;
  endfunction

  function automatic big_t low_bits(big_t v, int width);
    return v & ((big_t'(1) <<< width) - 1);
  endfunction

  function automatic expect_t model(bv_lane_ctl_t c, bv_lane_opnd_t o);
    expect_t exp_res;
    bv_mdu_op_e op;
    int sew;
    int w;
    logic wide;
    logic [63:0] d;
    op = c.op.mdu;
    sew = 8 << c.sew;
    wide = op inside {MduWmul, MduWmulu, MduWmulsu, MduWmaccu, MduWmacc, MduWmaccsu, MduWmaccus};
    w = wide ? 2 * sew : sew;
    d = '0;
    exp_res.vxsat = 1'b0;
    exp_res.name = op.name();
    for (int i = 0; i < 64 / w; i++) begin
      logic [63:0] b1;
      logic [63:0] b2;
      logic [63:0] bd;
      big_t r;
      logic s1;
      logic s2;
      b1 = c.use_scalar ? field(c.scalar, 0, sew) : field(o.vs1, i, sew);
      b2 = field(o.vs2, i, sew);
      bd = field(o.vd, i, w);
      s1 = !(op inside {MduMulhu, MduMulhsu, MduWmulu, MduWmulsu, MduWmaccu, MduWmaccus});
      s2 = !(op inside {MduMulhu, MduWmulu, MduWmaccu, MduWmaccsu});
      unique case (op)
        MduMul, MduWmul, MduWmulu, MduWmulsu: r = extend(b1, sew, s1) * extend(b2, sew, s2);
        MduMulh, MduMulhu, MduMulhsu: r = (extend(b1, sew, s1) * extend(b2, sew, s2)) >>> sew;
        MduMacc: r = extend(bd, sew, 1'b0) + extend(b1, sew, 1'b1) * extend(b2, sew, 1'b1);
        MduNmsac: r = extend(bd, sew, 1'b0) - extend(b1, sew, 1'b1) * extend(b2, sew, 1'b1);
        MduMadd: r = extend(b1, sew, 1'b1) * extend(bd, sew, 1'b1) + extend(b2, sew, 1'b0);
        MduNmsub: r = extend(b2, sew, 1'b0) - extend(b1, sew, 1'b1) * extend(bd, sew, 1'b1);
        MduWmaccu, MduWmacc, MduWmaccsu, MduWmaccus:
        r = extend(bd, w, 1'b0) + extend(b1, sew, s1) * extend(b2, sew, s2);
        MduSmul: begin
          big_t p;
          big_t low;
          logic round;
          int   shift;
          shift = sew - 1;
          p = extend(b1, sew, 1'b1) * extend(b2, sew, 1'b1);
          low = low_bits(p, shift);
          unique case (c.vxrm)
            2'd0: round = p[shift-1];
            2'd1: round = p[shift-1] & ((low_bits(p, shift - 1) != 0) | p[shift]);
            2'd2: round = 1'b0;
            default: round = !p[shift] & (low != 0);
          endcase
          r = (p >>> shift) + big_t'(round);
          if (r > (big_t'(1) <<< (sew - 1)) - 1) begin
            r = (big_t'(1) <<< (sew - 1)) - 1;
            if (o.active[i]) exp_res.vxsat = 1'b1;
          end
        end
        default: r = 0;
      endcase
      d = d | (64'(low_bits(r, w)) << (i * w));
    end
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
        default: value = {$urandom(), $urandom()};
      endcase
      word = word | (field(value, 0, sew) << (i * sew));
    end
    return word;
  endfunction

  function automatic bv_lane_ctl_t make_ctl(bv_mdu_op_e op, int sew_code, logic [1:0] vxrm);
    bv_lane_ctl_t c;
    c = '0;
    c.valid = 1'b1;
    c.op.mdu = op;
    c.sew = 2'(sew_code);
    c.vxrm = vxrm;
    c.use_scalar = ($urandom_range(0, 3) == 0);
    c.scalar = corner_word(64);
    c.dst_wide = op inside {MduWmul, MduWmulu, MduWmulsu, MduWmaccu, MduWmacc, MduWmaccsu,
                            MduWmaccus};
    c.tag = 4'($urandom());
    return c;
  endfunction

  // Requests sent per op, SEW and vxrm
  int unsigned hits[int][4][4];

  task automatic send(bv_lane_ctl_t c, bv_lane_opnd_t o);
    expect_t exp_res;
    hits[int'(c.op.mdu)][c.sew][c.vxrm]++;
    exp_res = model(c, o);
    pending.push_back(exp_res);
    ctl  <= c;
    opnd <= o;
    @(posedge clk);
    if ($urandom_range(0, 7) == 0) begin
      ctl.valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic send_random(bv_mdu_op_e op);
    bv_lane_ctl_t c;
    bv_lane_opnd_t o;
    int sew_code;
    sew_code = $urandom_range(0, 3);
    if (op inside {MduWmul, MduWmulu, MduWmulsu, MduWmaccu, MduWmacc, MduWmaccsu, MduWmaccus})
      sew_code = $urandom_range(0, 2);
    c = make_ctl(op, sew_code, 2'($urandom()));
    o.vs1 = corner_word(8 << sew_code);
    o.vs2 = corner_word(8 << sew_code);
    o.vd = corner_word(8 << sew_code);
    o.active = 8'($urandom());
    o.v0 = 8'($urandom());
    send(c, o);
  endtask

  // Results arrive in order, exactly Latency cycles after their request
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && res.valid) begin
        expect_t exp_res;
        int unsigned due;
        last_data = res.data;
        due = (issued.size() != 0) ? issued.pop_front() + Latency : 0;
        if (pending.size() == 0) begin
          $display("FAIL: result without a request");
          failed++;
        end else begin
          exp_res = pending.pop_front();
          if (res.data !== exp_res.data || res.vxsat !== exp_res.vxsat || res.mask !== '0 ||
              res.fflags !== '0 || cycles != due) begin
            failed++;
            if (failed < 20) begin
              $display("FAIL %s: data %h vxsat %b at %0d, expected %h %b at %0d", exp_res.name,
                       res.data, res.vxsat, cycles, exp_res.data, exp_res.vxsat, due);
            end
          end else begin
            passed++;
          end
        end
      end
    end
  end

  task automatic drain();
    ctl.valid <= 1'b0;
    repeat (Latency + 2) @(posedge clk);
  endtask

  // vsmul corners: -1 * -1 saturates, and rounding in every vxrm mode
  task automatic directed_smul();
    for (int sew_code = 0; sew_code < 4; sew_code++) begin
      for (int mode = 0; mode < 4; mode++) begin
        bv_lane_ctl_t c;
        bv_lane_opnd_t o;
        int sew;
        sew = 8 << sew_code;
        c = make_ctl(MduSmul, sew_code, 2'(mode));
        c.use_scalar = 1'b0;
        o = '0;
        o.active = '1;
        for (int i = 0; i < 64 / sew; i++) begin
          o.vs1 = o.vs1 | ((64'd1 << (sew - 1)) << (i * sew));
          o.vs2 = o.vs2 | ((64'd1 << (sew - 1)) << (i * sew));
        end
        send(c, o);
        // Exact ties: small multiples of 2^(sew-2) put a lone one on the rounding bit
        o.vs1 = '0;
        o.vs2 = '0;
        for (int i = 0; i < 64 / sew; i++) begin
          logic [63:0] multiple;
          multiple = TieMultiples[i];
          o.vs1 = o.vs1 | ((64'd1 << (sew - 2)) << (i * sew));
          o.vs2 = o.vs2 | (field(multiple, 0, sew) << (i * sew));
        end
        o.active = 8'($urandom());
        send(c, o);
        // Near ties
        o.vs1 = corner_word(sew) | 64'd3 << (sew - 3);
        o.vs2 = {$urandom(), $urandom()} | 64'd5;
        o.active = 8'($urandom());
        send(c, o);
      end
    end
    // Saturation only from an active element
    begin
      bv_lane_ctl_t  c;
      bv_lane_opnd_t o;
      c = make_ctl(MduSmul, 0, 2'd0);
      c.use_scalar = 1'b0;
      o = '0;
      o.vs1 = 64'h80;
      o.vs2 = 64'h80;
      o.active = 8'hfe;
      send(c, o);
    end
  endtask

  // Divide by 9 from vmulh at SEW 32: multiply by 0x38e38e39, shift right 33, add 1 if negative
  task automatic divide_by_nine();
    int unsigned checked;
    checked = 0;
    drain();
    for (int n = 0; n < DivideByNine; n++) begin
      bv_lane_ctl_t c;
      bv_lane_opnd_t o;
      logic signed [31:0] x[2];
      c = make_ctl(MduMulh, 2, 2'd0);
      c.use_scalar = 1'b1;
      c.scalar = 64'h38e3_8e39;
      o = '0;
      o.active = '1;
      x[0] = (n == 0) ? 32'sh8000_0000 : $urandom();
      x[1] = (n == 0) ? 32'sh7fff_ffff : $urandom();
      o.vs2 = {x[1], x[0]};
      send(c, o);
      drain();
      for (int i = 0; i < 2; i++) begin
        logic signed [31:0] q;
        q = $signed(last_data[i*32+:32]) >>> 1;
        if (q < 0) q = q + 1;
        if (q !== x[i] / 9) begin
          failed++;
          $display("FAIL divide by 9: %0d gives %0d", x[i], q);
        end else begin
          checked++;
        end
      end
    end
    passed += checked;
  endtask

  // Reset in mid-traffic drops every result in flight; a request in the first cycle after
  // reset is taken
  task automatic reset_in_traffic();
    for (int n = 0; n < 4; n++) send_random(bv_mdu_op_e'($urandom_range(0, int'(MduSmul))));
    rst_n <= 1'b0;
    @(posedge clk);
    pending.delete();
    issued.delete();
    @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < 4; n++) send_random(bv_mdu_op_e'($urandom_range(0, int'(MduSmul))));
  endtask

  initial begin
    ctl = '0;
    opnd = '0;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    cycles = 0;
    void'($urandom(32'h0001_3579));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    directed_smul();

    // Every op, every SEW, back to back
    for (int k = 0; k <= int'(MduSmul); k++) begin
      for (int n = 0; n < RandomPerOp; n++) send_random(bv_mdu_op_e'(k));
    end
    drain();

    divide_by_nine();

    for (int n = 0; n < 20; n++) reset_in_traffic();

    // Every op met every legal SEW, and vsmul every vxrm mode
    for (int k = 0; k <= int'(MduSmul); k++) begin
      bv_mdu_op_e op;
      int hi_sew;
      op = bv_mdu_op_e'(k);
      hi_sew = (op inside {MduWmul, MduWmulu, MduWmulsu, MduWmaccu, MduWmacc, MduWmaccsu,
                           MduWmaccus}) ? 2 : 3;
      for (int sew_code = 0; sew_code <= hi_sew; sew_code++) begin
        for (int mode = 0; mode < ((op == MduSmul) ? 4 : 1); mode++) begin
          int unsigned count;
          count = 0;
          if (hits.exists(k)) begin
            if (op == MduSmul) count = hits[k][sew_code][mode];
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

    drain();
    if (pending.size() != 0) begin
      $display("FAIL: %0d results missing", pending.size());
      failed += pending.size();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mul failed");
    $finish(0);
  end

endmodule
