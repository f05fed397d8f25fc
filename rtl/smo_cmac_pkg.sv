// Array operation and result types between smo_seq and smo_cmac
package smo_cmac_pkg;
  import smo_pkg::*;

  typedef struct packed {
    logic valid;
    logic [3:0] mode;
  } smo_cmac_op_t;

  typedef struct packed {
    logic valid;
    smo_cacc_t [SMO_LAYERS-1:0] row_sum;
  } smo_cmac_res_t;

endpackage
