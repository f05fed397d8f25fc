// Classes of the top-level testbench
package smo_tb_pkg;
  import smo_pkg::*;
  import smo_model_dpi::*;

  `include "smo_tb_base.svh"
  `include "smo_tb_job.svh"
  `include "smo_tb_axi_mem.svh"
  `include "smo_tb_axil_drv.svh"
  // After the register driver: Verilator no longer finds the built-in semaphore once a class with a
  // covergroup has been read
  `include "smo_tb_cover.svh"
  `include "smo_tb_scoreboard.svh"
  `include "smo_tb_env.svh"
  `include "smo_tb_tests.svh"
  `include "smo_tb_cover_tests.svh"
endpackage
