// Store stream rates of the LSU testbench, built with only its streaming phases
module tb_lsu_stream;

  tb_lsu u_tb ();

endmodule
