// Routed netlist of one layout piece, started from X in Icarus
`timescale 1ns / 10ps
module bv_gl_tb;

  localparam integer ResetCycles = 4;
  localparam integer IdleCycles = 16;

  reg     clk = 1'b0;
  reg     rst_n;
  integer errors = 0;
  integer unknown = 0;
  integer cycle;
  integer i;

  task report_unknown;
    input [8*64-1:0] name;
    begin
      $display("gl: cycle %0d reset %b %0s unknown", cycle, rst_n, name);
      errors = errors + 1;
    end
  endtask

  // Ports, instance and control checks of the piece, written by pnr/bv_pnr_check.py from the
  // netlist's port list and pnr/bv_gl_pieces.tsv
  `include "bv_gl_piece.vh"

  always #1.25 clk = !clk;

  // Reset falls at time 0 as an event, so asynchronous resets act before the first edge
  initial begin
    rst_n = 1'b0;
    for (cycle = 0; cycle < ResetCycles + IdleCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == ResetCycles) rst_n = 1'b1;
      check_control;
    end
    for (i = 0; i < $bits(all_outputs); i = i + 1) begin
      if (all_outputs[i] === 1'bx || all_outputs[i] === 1'bz) unknown = unknown + 1;
    end
    $display("gl: %0d of %0d output bits unknown after reset", unknown, $bits(all_outputs));
    if (Controls == 0) $display("gl: %0s has no control output", Piece);
    else if (errors == 0) $display("gl: %0s control outputs known through and after reset", Piece);
    else $display("gl: %0s FAILED, a control output unknown in %0d checks", Piece, errors);
    $finish;
  end

endmodule
