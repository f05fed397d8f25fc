// Classes of the top-level testbench
package smo_tb_pkg;
  import smo_pkg::*;
  import smo_model_dpi::*;

  `include "smo_tb_base.svh"
  `include "smo_tb_job.svh"
  `include "smo_tb_axi_mem.svh"
  `include "smo_tb_axil_drv.svh"
  `include "smo_tb_scoreboard.svh"
  `include "smo_tb_env.svh"
  `include "smo_tb_tests.svh"
endpackage
