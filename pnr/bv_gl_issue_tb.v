// Routed bv_issue netlist from X through reset in Icarus, with idle control inputs and X data
`timescale 1ns / 10ps
module bv_gl_issue_tb;

  localparam integer ResetCycles = 4;
  localparam integer IdleCycles = 16;
  localparam integer CmTagFree = 115;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;
  reg  [178:0] issue_req = {179{1'bx}};
  reg  [115:0] cm2iss = 116'b0;
  wire         issue_ready;
  wire         disp_valid;
  wire [268:0] disp_uop;
  wire [210:0] iss2cm;
  integer      errors = 0;
  integer      cycle;

  bv_issue dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .issue_valid_i(1'b0),
      .issue_ready_o(issue_ready),
      .issue_req_i  (issue_req),
      .abort_i      (1'b0),
      .disp_valid_o (disp_valid),
      .disp_uop_o   (disp_uop),
      .unit_ready_i (6'b111111),
      .iss2cm_o     (iss2cm),
      .cm2iss_i     (cm2iss)
  );

  always #1.25 clk = !clk;

  // Control outputs must be known in every cycle from the first edge in reset onwards
  task check_control;
    begin
      if (^{issue_ready, disp_valid} === 1'bx) begin
        $display("gl: cycle %0d reset %b issue_ready %b disp_valid %b", cycle, rst_n, issue_ready,
                 disp_valid);
        errors = errors + 1;
      end
    end
  endtask

  // A free tag and ready units let any unknown dispatch state reach disp_valid
  initial begin
    cm2iss[CmTagFree] = 1'b1;
    for (cycle = 0; cycle < ResetCycles + IdleCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == ResetCycles) rst_n = 1'b1;
      check_control;
    end
    $display("gl: %0d unknown data output bits after reset", count_x({disp_uop, iss2cm}));
    if (errors == 0) $display("gl: bv_issue control outputs known through and after reset");
    else $display("gl: bv_issue FAILED, %0d cycles with unknown control outputs", errors);
    $finish;
  end

  function integer count_x;
    input [479:0] value;
    integer i;
    begin
      count_x = 0;
      for (i = 0; i < 480; i = i + 1) if (value[i] === 1'bx || value[i] === 1'bz) count_x = count_x + 1;
    end
  endfunction

endmodule
