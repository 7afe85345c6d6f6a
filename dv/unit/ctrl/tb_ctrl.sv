// Issue/decode and commit/trap testbench at the default and the reduced configuration
module tb_ctrl;

  import bv_pkg::*;

  bit          finished[2];
  int unsigned passed  [2];
  int unsigned failed  [2];

  bv_ctrl_env #(
      .Cfg(BvDefaultCfg)
  ) u_default (
      .finished_o(finished[0]),
      .passed_o  (passed[0]),
      .failed_o  (failed[0])
  );

  bv_ctrl_env #(
      .Cfg(BvReducedCfg)
  ) u_reduced (
      .finished_o(finished[1]),
      .passed_o  (passed[1]),
      .failed_o  (failed[1])
  );

  initial begin
    bv_ctrl_ref_pkg::build();
    wait (finished[0] && finished[1]);
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0) $fatal(1);
    $finish;
  end

endmodule
