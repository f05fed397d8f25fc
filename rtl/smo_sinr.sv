// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_sinr
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic jobq_sinr_cfg_valid,
    output logic jobq_sinr_cfg_ready,
    input  smo_rpt_cfg_t jobq_sinr_cfg,
    input  logic ldl_sinr_stat_valid,
    output logic ldl_sinr_stat_ready,
    input  smo_layer_stat_t ldl_sinr_stat,
    input  logic demap_sinr_evm_valid,
    output logic demap_sinr_evm_ready,
    input  smo_evm_t demap_sinr_evm,
    output logic sinr_ldl_req_valid,
    input  logic sinr_ldl_req_ready,
    output smo_ldl_pkg::smo_scalar_req_t sinr_ldl_req,
    input  logic ldl_sinr_rsp_valid,
    input  smo_ldl_pkg::smo_scalar_rsp_t ldl_sinr_rsp,
    output logic sinr_wr_rpt_valid,
    input  logic sinr_wr_rpt_ready,
    output smo_rpt_wr_t sinr_wr_rpt
);

  assign jobq_sinr_cfg_ready = '0;
  assign ldl_sinr_stat_ready = '0;
  assign demap_sinr_evm_ready = '0;
  assign sinr_ldl_req_valid = '0;
  assign sinr_ldl_req = '0;
  assign sinr_wr_rpt_valid = '0;
  assign sinr_wr_rpt = '0;

endmodule
