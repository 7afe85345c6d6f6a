// Testbench classes of the top level
package bv_tb_pkg;
  import bv_pkg::*;

  `include "bv_tb_asm.svh"
  `include "bv_tb_mem.svh"
  `include "bv_tb_fred.svh"
  `include "bv_tb_ref.svh"
  `include "bv_tb_prog.svh"
  `include "bv_tb_xlat.svh"
  `include "bv_tb_axi.svh"
  `include "bv_tb_env.svh"
  `include "bv_tb_tests.svh"
endpackage
