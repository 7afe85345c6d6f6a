// Clock, cycle watchdog and vector file reading of the FP lane testbenches

logic            clk;
longint unsigned cycle;
int unsigned     passed;
int unsigned     failed;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

// Watchdog, with MaxCycles set by the testbench
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > 64'(MaxCycles)) begin
    $display("watchdog: no progress after %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end
end

// A missing file fails the test, since its vectors come from a generator run before it
function automatic int open_vectors(string path, string generator);
  int fd;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $display("cannot open %s; run %s first", path, generator);
    $display("0 passed, 1 failed");
    $fatal(1, "no vectors");
  end
  return fd;
endfunction

// True for a whole vector line and false for a blank one. Any other line is fatal, because a
// line that ends early gets no short count from $sscanf in this simulator.
function automatic bit vector_line(string text, int count, int fields, int line);
  bit blank;
  blank = 1'b1;
  foreach (text[i]) begin
    if (!(text[i] inside {" ", "\t", "\n", "\r"})) begin
      blank = 1'b0;
    end
  end
  if (!blank && (count != fields)) begin
    $fatal(1, "malformed vector line %0d", line);
  end
  return !blank;
endfunction
