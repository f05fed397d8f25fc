// Scalar service types between smo_sinr and smo_ldl
package smo_ldl_pkg;
  import smo_pkg::*;

  typedef struct packed {
    logic [2:0] op;
    logic [3:0] tag;
    smo_fp32_t  a;
    smo_fp32_t  b;
  } smo_scalar_req_t;

  typedef struct packed {
    logic [3:0] tag;
    smo_fp32_t  result;
  } smo_scalar_rsp_t;

endpackage
