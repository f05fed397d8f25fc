// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_demap
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic seq_demap_valid,
    output logic seq_demap_ready,
    input  smo_dm_in_t seq_demap,
    output logic demap_wr_llr_valid,
    input  logic demap_wr_llr_ready,
    output smo_llr_t demap_wr_llr,
    output logic demap_sinr_evm_valid,
    input  logic demap_sinr_evm_ready,
    output smo_evm_t demap_sinr_evm
);

  assign seq_demap_ready = '0;
  assign demap_wr_llr_valid = '0;
  assign demap_wr_llr = '0;
  assign demap_sinr_evm_valid = '0;
  assign demap_sinr_evm = '0;

endmodule
