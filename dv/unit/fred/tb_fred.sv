// bv_fred_add and bv_fred_widen against SoftFloat vectors, one pair per cycle
module tb_fred;

  import bv_fred_pkg::*;

  localparam int unsigned MaxCycles = 1_000_000;
  localparam int unsigned KindAdd = 0;
  localparam int unsigned KindWiden = 1;

  typedef struct {
    int unsigned kind;
    int unsigned op;
    int unsigned dbl;
    int unsigned frm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] res;
    logic [4:0]  flags;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint unsigned cycle;
  } pending_t;

  `include "bv_vector_tb.svh"

  logic               rst_n;
  logic               valid;
  bv_fred_op_e        op;
  logic               dbl;
  logic        [ 2:0] frm;
  logic        [63:0] a;
  logic        [63:0] b;
  logic               res_valid;
  logic        [63:0] res;
  logic        [ 4:0] res_flags;
  logic        [31:0] single;
  logic        [63:0] double;
  logic               widen_invalid;

  vector_t            vectors       [$];
  int unsigned        add_index     [$];
  pending_t           pending       [$];
  int unsigned        checked;
  int unsigned        issued;
  int unsigned        back_to_back;

  bv_fred_add dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .op_i    (op),
      .dbl_i   (dbl),
      .frm_i   (frm),
      .a_i     (a),
      .b_i     (b),
      .valid_o (res_valid),
      .res_o   (res),
      .fflags_o(res_flags)
  );

  bv_fred_widen u_widen (
      .single_i (single),
      .double_o (double),
      .invalid_o(widen_invalid)
  );

  function automatic void load_vectors(string path);
    int      fd;
    int      count;
    string   text;
    vector_t v;
    fd = open_vectors(path, "dv/unit/fred/bv_gen_fred_vectors.py");
    for (int line = 1; $fgets(text, fd) != 0; line++) begin
      count = $sscanf(text, "%h %h %h %h %h %h %h %h", v.kind, v.op, v.dbl, v.frm, v.a, v.b, v.res,
                      v.flags);
      if (vector_line(text, count, 8, line)) begin
        vectors.push_back(v);
      end
    end
    $fclose(fd);
  endfunction

  // Widening is combinational
  task automatic check_widen();
    foreach (vectors[i]) begin
      if (vectors[i].kind == KindWiden) begin
        single = vectors[i].a[31:0];
        #1;
        if ((double !== vectors[i].res) || (widen_invalid !== vectors[i].flags[4]) ||
            (vectors[i].flags[3:0] != '0)) begin
          failed++;
          $display("FAIL widen %h: got %h invalid %b, expected %h flags %h", single, double,
                   widen_invalid, vectors[i].res, vectors[i].flags);
        end else begin
          passed++;
        end
      end else begin
        add_index.push_back(i);
      end
    end
  endtask

  task automatic drive(int index);
    vector_t v;
    v = vectors[index];
    valid <= 1'b1;
    op    <= bv_fred_op_e'(v.op);
    dbl   <= v.dbl[0];
    frm   <= 3'(v.frm);
    a     <= v.a;
    b     <= v.b;
    pending.push_back('{index: index, cycle: cycle + 1});
    issued++;
  endtask

  // Checker
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      pending_t p;
      vector_t  v;
      if (pending.size() == 0) begin
        failed <= failed + 1;
        $display("unexpected result at cycle %0d", cycle);
      end else begin
        p = pending.pop_front();
        v = vectors[p.index];
        checked <= checked + 1;
        if ((cycle - p.cycle != FredLatency) || (res !== v.res) || (res_flags !== v.flags)) begin
          failed <= failed + 1;
          if (failed < 20) begin
            $display("FAIL vector %0d op %0d dbl %0d frm %0d: a %h b %h", p.index, v.op, v.dbl,
                     v.frm, v.a, v.b);
            $display("     got %h flags %h latency %0d", res, res_flags, cycle - p.cycle);
            $display("     exp %h flags %h", v.res, v.flags);
          end
        end else begin
          passed <= passed + 1;
        end
      end
    end
  end

  // Results count cycles in which a pair was accepted back to back
  always @(posedge clk) begin
    if (rst_n && valid && dut.valid_o) begin
      back_to_back <= back_to_back + 1;
    end
  end

  // Reset in mid-traffic: pairs in flight are dropped and issued again, the first of them in the
  // first cycle after reset ends
  task automatic apply_reset(output int dropped);
    valid <= 1'b0;
    rst_n <= 1'b0;
    #1;
    dropped = pending.size();
    pending.delete();
    repeat (3) begin
      @(posedge clk);
      if (res_valid || (res_flags != '0)) begin
        $display("result while in reset");
        failed++;
      end
    end
    rst_n <= 1'b1;
    $display("reset with %0d pairs in flight", dropped);
  endtask

  initial begin
    string path;
    int    next;
    int    reset_at;
    int    dropped;
    void'($urandom(32'd23));
    cycle        = 0;
    passed       = 0;
    failed       = 0;
    checked      = 0;
    issued       = 0;
    back_to_back = 0;
    valid        = 1'b0;
    op           = FredAdd;
    dbl          = 1'b0;
    frm          = '0;
    a            = '0;
    b            = '0;
    single       = '0;
    rst_n        = 1'b0;
    path         = "build/fpu/fred_vectors.txt";
    void'($value$plusargs("vectors=%s", path));
    load_vectors(path);
    check_widen();
    $display("%0d widening vectors checked", vectors.size() - add_index.size());

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // First half back to back, then reset, then the rest with random bubbles
    reset_at = add_index.size() / 2;
    next = 0;
    while (next < add_index.size()) begin
      if (next == reset_at) begin
        apply_reset(dropped);
        reset_at = -1;
        next -= dropped;
        issued -= dropped;
        drive(add_index[next]);
        next++;
        @(posedge clk);
        continue;
      end
      if ((reset_at < 0) && ($urandom_range(0, 7) == 0)) begin
        valid <= 1'b0;
      end else begin
        drive(add_index[next]);
        next++;
      end
      @(posedge clk);
    end
    valid <= 1'b0;
    repeat (FredLatency + 3) @(posedge clk);

    if (checked != issued) begin
      $display("%0d of %0d results came back", checked, issued);
      failed = failed + 1;
    end
    if (back_to_back < add_index.size() / 4) begin
      $display("only %0d cycles with a pair in and a result out", back_to_back);
      failed = failed + 1;
    end
    $display("%0d adder vectors checked, %0d cycles streaming", checked, back_to_back);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bv_fred_add mismatches");
    end
    $finish;
  end

endmodule
