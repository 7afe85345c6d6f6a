// bv_fma_lane against SoftFloat vectors, one operation per cycle with random bubbles
module tb_fma;

  import bv_pkg::*;

  localparam int unsigned Latency = 5;
  localparam int unsigned MaxCycles = 2_000_000;

  typedef struct {
    int unsigned op;
    int unsigned sew;
    int unsigned dst_wide;
    int unsigned vs2_wide;
    int unsigned use_scalar;
    int unsigned frm;
    logic [63:0] scalar;
    logic [63:0] vs1;
    logic [63:0] vs2;
    logic [63:0] vd;
    logic [7:0]  active;
    logic [7:0]  v0;
    logic [63:0] data;
    logic [63:0] care;
    logic [7:0]  mask;
    logic [7:0]  mask_care;
    logic [4:0]  flags;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint unsigned cycle;
  } pending_t;

  `include "bv_vector_tb.svh"

  logic          rst_n;
  bv_lane_ctl_t  ctl;
  bv_lane_opnd_t opnd;
  bv_lane_res_t  res;

  vector_t       vectors [$];
  pending_t      pending [$];
  int unsigned   checked;

  bv_fma_lane dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctl_i (ctl),
      .opnd_i(opnd),
      .res_o (res)
  );

  function automatic void load_vectors(string path);
    int      fd;
    int      count;
    string   text;
    vector_t v;
    fd = open_vectors(path, "dv/unit/fma/bv_gen_fma_vectors.py");
    for (int line = 1; $fgets(text, fd) != 0; line++) begin
      count = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          v.op,
          v.sew,
          v.dst_wide,
          v.vs2_wide,
          v.use_scalar,
          v.frm,
          v.scalar,
          v.vs1,
          v.vs2,
          v.vd,
          v.active,
          v.v0,
          v.data,
          v.care,
          v.mask,
          v.mask_care,
          v.flags
      );
      if (vector_line(text, count, 17, line)) begin
        vectors.push_back(v);
      end
    end
    $fclose(fd);
  endfunction

  task automatic drive(int index);
    vector_t v;
    v = vectors[index];
    ctl            <= '0;
    ctl.valid      <= 1'b1;
    ctl.tag        <= 4'(index);
    ctl.op.raw     <= 7'(v.op);
    ctl.sew        <= 2'(v.sew);
    ctl.dst_wide   <= v.dst_wide[0];
    ctl.vs2_wide   <= v.vs2_wide[0];
    ctl.use_scalar <= v.use_scalar[0];
    ctl.scalar     <= v.scalar;
    ctl.frm        <= 3'(v.frm);
    opnd.vs1       <= v.vs1;
    opnd.vs2       <= v.vs2;
    opnd.vd        <= v.vd;
    opnd.active    <= v.active;
    opnd.v0        <= v.v0;
  endtask

  // Checker
  always @(posedge clk) begin
    if (rst_n && res.valid) begin
      pending_t p;
      vector_t  v;
      if (pending.size() == 0) begin
        failed <= failed + 1;
        $display("unexpected result at cycle %0d", cycle);
      end else begin
        p = pending.pop_front();
        v = vectors[p.index];
        checked <= checked + 1;
        if ((cycle - p.cycle != Latency) || ((res.data & v.care) != (v.data & v.care)) ||
            ((res.mask & v.mask_care) != (v.mask & v.mask_care)) || (res.fflags != v.flags)) begin
          failed <= failed + 1;
          if (failed < 20) begin
            $display(
                "FAIL vector %0d op %0d sew %0d wide %0d/%0d frm %0d: vs1 %h vs2 %h vd %h sc %h act %h",
                p.index, v.op, v.sew, v.dst_wide, v.vs2_wide, v.frm, v.vs1, v.vs2, v.vd, v.scalar,
                v.active);
            $display("     got data %h mask %h flags %h latency %0d", res.data & v.care,
                     res.mask & v.mask_care, res.fflags, cycle - p.cycle);
            $display("     exp data %h mask %h flags %h", v.data & v.care, v.mask & v.mask_care,
                     v.flags);
          end
        end else begin
          passed <= passed + 1;
        end
      end
    end
  end

  // Reset in mid-traffic: the operations in flight are dropped, and the next one is presented
  // in the first cycle after reset ends. Their vectors are issued again afterwards.
  task automatic apply_reset();
    int dropped;
    ctl.valid <= 1'b0;
    rst_n     <= 1'b0;
    // Results checked at this edge left before the reset
    #1;
    dropped = pending.size();
    pending.delete();
    repeat (3) begin
      @(posedge clk);
      if (res.valid) begin
        $display("result while in reset");
        failed++;
      end
    end
    rst_n <= 1'b1;
    $display("reset with %0d operations in flight", dropped);
    reissue = dropped;
  endtask

  int reset_at;
  int reissue;

  initial begin
    string path;
    int    next;
    void'($urandom(32'd17));
    cycle   = 0;
    passed  = 0;
    failed  = 0;
    checked = 0;
    ctl     = '0;
    opnd    = '0;
    rst_n   = 1'b0;
    path    = "build/fpu/fma_vectors.txt";
    void'($value$plusargs("vectors=%s", path));
    load_vectors(path);
    reset_at = vectors.size() / 2;
    reissue  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    next = 0;
    while (next < vectors.size()) begin
      if (next == reset_at) begin
        apply_reset();
        reset_at = -1;
        next -= reissue;
        drive(next);
        pending.push_back('{index: next, cycle: cycle + 1});
        next++;
        @(posedge clk);
        continue;
      end
      if ($urandom_range(0, 9) == 0) begin
        ctl.valid <= 1'b0;
      end else begin
        // The lane samples the operation at the next edge
        drive(next);
        pending.push_back('{index: next, cycle: cycle + 1});
        next++;
      end
      @(posedge clk);
    end
    ctl.valid <= 1'b0;
    repeat (Latency + 3) @(posedge clk);

    if (checked != vectors.size()) begin
      $display("%0d of %0d results came back", checked, vectors.size());
      failed = failed + 1;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bv_fma_lane mismatches");
    end
    $finish;
  end

endmodule
