// Classes of the top-level testbench
package smo_tb_pkg;
  import smo_pkg::*;
  import smo_model_dpi::*;

  // Bytes per data symbol of a TP size in the model, against which the testbench checks its own table
  import "DPI-C" function longint smo_tp_symbol_bytes(int prbs);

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
  `include "smo_tb_tp_tests.svh"
  `include "smo_tb_tp_stress_tests.svh"
  `include "smo_tb_tp_plan_tests.svh"
  `include "smo_tb_recovery_tests.svh"
  `include "smo_tb_probe_tests.svh"
  `include "smo_tb_reset_tests.svh"
endpackage
