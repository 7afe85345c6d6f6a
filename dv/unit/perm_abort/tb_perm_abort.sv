// Permute unit aborted before its first step, as a test of its own
module tb_perm_abort;

  tb_perm u_tb ();

endmodule
