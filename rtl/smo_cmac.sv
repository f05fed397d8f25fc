// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_cmac
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  smo_cmac_pkg::smo_cmac_op_t seq_cmac_op,
    output smo_cmac_pkg::smo_cmac_res_t cmac_seq_res
);

  assign cmac_seq_res = '0;

endmodule
