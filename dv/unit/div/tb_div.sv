// Unit testbench of the divider lane: random and corner divisions, kill in mid-operation
module tb_div;

  import bv_pkg::*;

  localparam int unsigned RandomOps = 3000;
  localparam int unsigned KillRounds = 200;
  localparam int unsigned Overhead = 4;
  localparam int unsigned WatchdogCycles = 1000000;

  logic clk;
  logic rst_n;
  logic kill;
  logic ready;
  bv_lane_ctl_t ctl;
  bv_lane_opnd_t opnd;
  bv_lane_res_t res;

  int unsigned passed;
  int unsigned failed;
  int unsigned cycles;

  bv_div_lane dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .ctl_i  (ctl),
      .opnd_i (opnd),
      .kill_i (kill),
      .ready_o(ready),
      .res_o  (res)
  );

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

  function automatic logic [63:0] field(logic [63:0] word, int idx, int width);
    logic [63:0] mask;
    mask = (width == 64) ? '1 : ((64'd1 << width) - 1);
    return (word >> (idx * width)) & mask;
  endfunction

  // RISC-V division of one element, plain SV arithmetic on 128-bit values
  function automatic logic [63:0] divide(bv_mdu_op_e op, logic [63:0] a, logic [63:0] b, int w);
    logic signed [127:0] sa, sb, q, r;
    logic [127:0] ua, ub;
    logic [63:0] mask;
    mask = (w == 64) ? '1 : ((64'd1 << w) - 1);
    ua   = 128'(a & mask);
    ub   = 128'(b & mask);
    sa   = $signed(ua);
    sb   = $signed(ub);
    if (a[w-1]) sa = sa - (128'sd1 <<< w);
    if (b[w-1]) sb = sb - (128'sd1 <<< w);
    unique case (op)
      MduDivu: return (ub == 0) ? mask : 64'(ua / ub) & mask;
      MduRemu: return (ub == 0) ? a & mask : 64'(ua % ub) & mask;
      MduDiv: begin
        if (sb == 0) return mask;
        q = sa / sb;
        return 64'(q) & mask;
      end
      default: begin
        if (sb == 0) return a & mask;
        r = sa % sb;
        return 64'(r) & mask;
      end
    endcase
  endfunction

  function automatic logic [63:0] model(bv_lane_ctl_t c, bv_lane_opnd_t o,
                                        output logic [63:0] care);
    logic [63:0] d;
    int w;
    w = 8 << c.sew;
    d = '0;
    care = '0;
    for (int i = 0; i < 64 / w; i++) begin
      logic [63:0] b;
      b = c.use_scalar ? field(c.scalar, 0, w) : field(o.vs1, i, w);
      d = d | (divide(c.op.mdu, field(o.vs2, i, w), b, w) << (i * w));
      if (o.active[i]) care = care | (field('1, 0, w) << (i * w));
    end
    return d;
  endfunction

  function automatic logic [63:0] corner_word(int w, int max_bits);
    logic [63:0] word;
    word = '0;
    for (int i = 0; i < 64 / w; i++) begin
      logic [63:0] value;
      int pick;
      pick = $urandom_range(0, 9);
      unique case (pick)
        0: value = '0;
        1: value = 64'd1;
        2: value = '1;
        3: value = 64'd1 << (w - 1);
        4: value = (64'd1 << (w - 1)) - 1;
        5: value = 64'($urandom_range(1, 9));
        default: value = {$urandom(), $urandom()} >> $urandom_range(0, 64 - max_bits);
      endcase
      word = word | (field(value, 0, w) << (i * w));
    end
    return word;
  endfunction

  function automatic void random_op(output bv_lane_ctl_t c, output bv_lane_opnd_t o);
    int sew_code;
    sew_code = $urandom_range(0, 3);
    c = '0;
    c.valid = 1'b1;
    c.op.mdu = bv_mdu_op_e'(int'(MduDivu) + $urandom_range(0, 3));
    c.sew = 2'(sew_code);
    c.use_scalar = ($urandom_range(0, 3) == 0);
    c.scalar = corner_word(64, 64);
    c.tag = 4'($urandom());
    o.vs2 = corner_word(8 << sew_code, $urandom_range(1, 64));
    o.vs1 = corner_word(8 << sew_code, $urandom_range(1, 64));
    o.vd = {$urandom(), $urandom()};
    o.active = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : '1;
    o.v0 = 8'($urandom());
  endfunction

  // Start one operation and wait for its result; the cycle count is bounded by the early out
  task automatic run_one(bv_lane_ctl_t c, bv_lane_opnd_t o, int unsigned max_cycles);
    logic [63:0] want;
    logic [63:0] care;
    int unsigned waited;
    want = model(c, o, care);
    while (!ready) @(posedge clk);
    ctl  <= c;
    opnd <= o;
    @(posedge clk);
    ctl.valid <= 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (!res.valid && ready && waited > 1) begin
        $display("FAIL %s: ready while busy", c.op.mdu.name());
        failed++;
        return;
      end
      if (waited > max_cycles) begin
        $display("FAIL %s sew %0d: no result after %0d cycles", c.op.mdu.name(), 8 << c.sew,
                 waited);
        failed++;
        return;
      end
    end while (!res.valid);
    if ((res.data & care) !== (want & care)) begin
      failed++;
      if (failed < 20) begin
        $display("FAIL %s sew %0d: %h / %h gives %h, expected %h (care %h)", c.op.mdu.name(),
                 8 << c.sew, o.vs2, c.use_scalar ? c.scalar : o.vs1, res.data, want, care);
      end
    end else begin
      passed++;
    end
    @(posedge clk);
  endtask

  // Kill after a random number of cycles, check that nothing comes out, then divide again
  task automatic kill_round();
    bv_lane_ctl_t  c;
    bv_lane_opnd_t o;
    int unsigned   delay;
    random_op(c, o);
    c.sew = 2'd3;
    o.vs2 = '1;
    o.vs1 = 64'd3;
    o.active = '1;
    while (!ready) @(posedge clk);
    ctl  <= c;
    opnd <= o;
    @(posedge clk);
    ctl.valid <= 1'b0;
    delay = $urandom_range(0, 60);
    repeat (delay) @(posedge clk);
    kill <= 1'b1;
    // A start offered with the kill is refused
    if ($urandom_range(0, 1) == 1) ctl.valid <= 1'b1;
    @(posedge clk);
    kill <= 1'b0;
    ctl.valid <= 1'b0;
    repeat (80) begin
      @(negedge clk);
      if (res.valid) begin
        $display("FAIL: result after kill (delay %0d)", delay);
        failed++;
        break;
      end
      if (!ready) begin
        $display("FAIL: busy after kill (delay %0d)", delay);
        failed++;
        break;
      end
    end
    // A start offered with a kill while idle is refused too
    kill <= 1'b1;
    ctl.valid <= 1'b1;
    @(posedge clk);
    kill <= 1'b0;
    ctl.valid <= 1'b0;
    @(negedge clk);
    if (!ready) begin
      $display("FAIL: start taken in the cycle of a kill");
      failed++;
    end
    random_op(c, o);
    run_one(c, o, 64 + Overhead);
  endtask

  // Reset while busy drops the operation; a start in the first cycle after reset is taken
  task automatic reset_in_traffic();
    bv_lane_ctl_t  c;
    bv_lane_opnd_t o;
    random_op(c, o);
    c.sew = 2'd3;
    o.vs2 = '1;
    o.vs1 = 64'd5;
    o.active = '1;
    while (!ready) @(posedge clk);
    ctl  <= c;
    opnd <= o;
    @(posedge clk);
    ctl.valid <= 1'b0;
    repeat ($urandom_range(0, 40)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    random_op(c, o);
    run_one(c, o, (8 << c.sew) + Overhead);
  endtask

  initial begin
    bv_lane_ctl_t  c;
    bv_lane_opnd_t o;
    ctl = '0;
    opnd = '0;
    kill = 1'b0;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    cycles = 0;
    void'($urandom(32'h0000_d1d0));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Divide by zero and overflow at every SEW, signed and unsigned
    for (int sew_code = 0; sew_code < 4; sew_code++) begin
      for (int k = 0; k < 4; k++) begin
        int w;
        w = 8 << sew_code;
        c = '0;
        c.valid = 1'b1;
        c.op.mdu = bv_mdu_op_e'(int'(MduDivu) + k);
        c.sew = 2'(sew_code);
        o = '0;
        o.active = '1;
        o.vs2 = {$urandom(), $urandom()};
        o.vs1 = '0;
        run_one(c, o, w + Overhead);
        o.vs2 = '0;
        for (int i = 0; i < 64 / w; i++) o.vs2 = o.vs2 | ((64'd1 << (w - 1)) << (i * w));
        o.vs1 = '1;
        run_one(c, o, w + Overhead);
      end
    end

    // Early out: small dividends at SEW 64 finish in a few cycles
    c = '0;
    c.valid = 1'b1;
    c.op.mdu = MduDivu;
    c.sew = 2'd3;
    o = '0;
    o.active = '1;
    o.vs2 = 64'd200;
    o.vs1 = 64'd7;
    run_one(c, o, 8 + Overhead);

    // Random, every op and SEW
    for (int n = 0; n < RandomOps; n++) begin
      random_op(c, o);
      run_one(c, o, (8 << c.sew) + Overhead);
    end

    // Kill in mid-operation, then a new operation
    for (int n = 0; n < KillRounds; n++) kill_round();

    for (int n = 0; n < 50; n++) reset_in_traffic();

    repeat (4) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_div failed");
    $finish(0);
  end

endmodule
