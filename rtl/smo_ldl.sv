// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_ldl
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic jobq_ldl_cfg_valid,
    output logic jobq_ldl_cfg_ready,
    input  smo_job_cfg_t jobq_ldl_cfg,
    output logic ldl_seq_whiten_valid,
    input  logic ldl_seq_whiten_ready,
    output smo_whiten_t ldl_seq_whiten,
    input  logic seq_ldl_gram_valid,
    output logic seq_ldl_gram_ready,
    input  smo_gram_t seq_ldl_gram,
    output logic ldl_seq_minv_valid,
    input  logic ldl_seq_minv_ready,
    output smo_minv_row_t ldl_seq_minv,
    output logic ldl_sinr_stat_valid,
    input  logic ldl_sinr_stat_ready,
    output smo_layer_stat_t ldl_sinr_stat,
    input  logic sinr_ldl_req_valid,
    output logic sinr_ldl_req_ready,
    input  smo_ldl_pkg::smo_scalar_req_t sinr_ldl_req,
    output logic ldl_sinr_rsp_valid,
    output smo_ldl_pkg::smo_scalar_rsp_t ldl_sinr_rsp
);

  assign jobq_ldl_cfg_ready = '0;
  assign ldl_seq_whiten_valid = '0;
  assign ldl_seq_whiten = '0;
  assign seq_ldl_gram_ready = '0;
  assign ldl_seq_minv_valid = '0;
  assign ldl_seq_minv = '0;
  assign ldl_sinr_stat_valid = '0;
  assign ldl_sinr_stat = '0;
  assign sinr_ldl_req_ready = '0;
  assign ldl_sinr_rsp_valid = '0;
  assign ldl_sinr_rsp = '0;

endmodule
