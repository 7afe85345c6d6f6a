// bv_fdiv_lane against SoftFloat vectors, with idle gaps and killed operations
module tb_fdiv;

  import bv_pkg::*;

  localparam int unsigned MaxOpCycles = 70;
  localparam int unsigned MaxCycles = 1_000_000;

  typedef struct {
    int unsigned op;
    int unsigned sew;
    int unsigned use_scalar;
    int unsigned frm;
    logic [63:0] scalar;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [7:0]  active;
    logic [63:0] data;
    logic [63:0] care;
    logic [4:0]  flags;
  } vector_t;

  `include "bv_vector_tb.svh"

  logic          rst_n;
  bv_lane_ctl_t  ctl;
  bv_lane_opnd_t opnd;
  logic          ready;
  logic          kill;
  bv_lane_res_t  res;

  vector_t       vectors[$];
  int unsigned   killed;
  int unsigned   stray;

  bv_fdiv_lane dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .ctl_i  (ctl),
      .opnd_i (opnd),
      .ready_o(ready),
      .kill_i (kill),
      .res_o  (res)
  );

  function automatic void load_vectors(string path);
    int      fd;
    int      count;
    string   text;
    vector_t v;
    fd = open_vectors(path, "dv/unit/fdiv/bv_gen_fdiv_vectors.py");
    for (int line = 1; $fgets(text, fd) != 0; line++) begin
      count = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h",
          v.op,
          v.sew,
          v.use_scalar,
          v.frm,
          v.scalar,
          v.vs1,
          v.vs2,
          v.active,
          v.data,
          v.care,
          v.flags
      );
      if (vector_line(text, count, 11, line)) begin
        vectors.push_back(v);
      end
    end
    $fclose(fd);
  endfunction

  // Presents vector index until it is taken
  task automatic issue(int index);
    vector_t v;
    v = vectors[index];
    ctl            <= '0;
    ctl.valid      <= 1'b1;
    ctl.op.raw     <= 7'(v.op);
    ctl.sew        <= 2'(v.sew);
    ctl.use_scalar <= v.use_scalar[0];
    ctl.scalar     <= v.scalar;
    ctl.frm        <= 3'(v.frm);
    opnd           <= '0;
    opnd.vs1       <= v.vs1;
    opnd.vs2       <= v.vs2;
    opnd.active    <= v.active;
    @(posedge clk);
    while (!ready) @(posedge clk);
    ctl.valid <= 1'b0;
  endtask

  // Presents vector index in the cycle of a kill, which drops it: the lane stays ready and
  // nothing comes back
  task automatic issue_killed(int index);
    vector_t v;
    v = vectors[index];
    while (!ready) @(posedge clk);
    ctl            <= '0;
    ctl.valid      <= 1'b1;
    ctl.op.raw     <= 7'(v.op);
    ctl.sew        <= 2'(v.sew);
    ctl.use_scalar <= v.use_scalar[0];
    ctl.scalar     <= v.scalar;
    ctl.frm        <= 3'(v.frm);
    opnd           <= '0;
    opnd.vs1       <= v.vs1;
    opnd.vs2       <= v.vs2;
    opnd.active    <= v.active;
    kill           <= 1'b1;
    @(posedge clk);
    ctl.valid <= 1'b0;
    kill      <= 1'b0;
    @(posedge clk);
    #1;
    if (!ready) begin
      $display("vector %0d: lane not ready after a kill in its issue cycle", index);
      failed++;
    end
    repeat (MaxOpCycles) begin
      @(posedge clk);
      if (res.valid) stray++;
    end
    killed++;
  endtask

  // Waits for the result; returns 0 when the operation was killed instead
  task automatic finish(int index, bit do_kill, int kill_after);
    vector_t v;
    int      waited;
    v = vectors[index];
    waited = 0;
    while (!res.valid) begin
      if (do_kill && waited == kill_after) begin
        kill <= 1'b1;
        @(posedge clk);
        kill <= 1'b0;
        // Nothing may come back for a killed operation
        repeat (MaxOpCycles) begin
          @(posedge clk);
          if (res.valid) stray++;
        end
        killed++;
        return;
      end
      @(posedge clk);
      waited++;
      if (waited > MaxOpCycles) begin
        $display("vector %0d: no result after %0d cycles", index, waited);
        failed++;
        return;
      end
    end
    if (((res.data & v.care) != (v.data & v.care)) || (res.fflags != v.flags)) begin
      failed++;
      if (failed < 20) begin
        $display("FAIL vector %0d op %0d sew %0d frm %0d: vs1 %h vs2 %h sc %h act %h", index, v.op,
                 v.sew, v.frm, v.vs1, v.vs2, v.scalar, v.active);
        $display("     got %h flags %h", res.data & v.care, res.fflags);
        $display("     exp %h flags %h", v.data & v.care, v.flags);
      end
    end else begin
      passed++;
    end
    @(posedge clk);
  endtask

  initial begin
    string path;
    void'($urandom(32'd23));
    cycle  = 0;
    passed = 0;
    failed = 0;
    killed = 0;
    stray  = 0;
    ctl    = '0;
    opnd   = '0;
    kill   = 1'b0;
    rst_n  = 1'b0;
    path   = "build/fpu/fdiv_vectors.txt";
    void'($value$plusargs("vectors=%s", path));
    load_vectors(path);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int i = 0; i < vectors.size(); i++) begin
      // Reset part way through one operation; it is presented again from the first cycle after
      if (i == vectors.size() / 2) begin
        issue(i);
        repeat ($urandom_range(1, 20)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) begin
          @(posedge clk);
          #1;
          if (res.valid || ready) begin
            $display("result or ready while in reset");
            failed++;
          end
        end
        rst_n <= 1'b1;
        $display("reset during operation %0d", i);
      end
      // One operation in forty is presented with a kill, and one in twenty is killed part way,
      // and then each is issued again
      if ($urandom_range(0, 39) == 0) begin
        issue_killed(i);
      end
      if ($urandom_range(0, 19) == 0) begin
        issue(i);
        finish(i, 1'b1, $urandom_range(0, 40));
      end
      issue(i);
      finish(i, 1'b0, 0);
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end

    if (stray != 0) begin
      $display("%0d results came back for killed operations", stray);
      failed++;
    end
    $display("%0d operations killed in flight", killed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bv_fdiv_lane mismatches");
    end
    $finish;
  end

endmodule
