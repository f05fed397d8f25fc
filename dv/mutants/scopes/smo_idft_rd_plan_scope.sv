// Proof scope of smo_idft_rd's scratch request together with its only reader, the read DMA's planner
module smo_idft_rd_plan_scope
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                      start,
    input  logic                      pass2,
    input  smo_addr_t                 base,
    input  logic                      chain,
    input  smo_addr_t                 chain_base,
    input  logic                      fence_ok,
    output logic                      sym_next,
    input  logic      [SMO_SYM_W-1:0] symbols,
    input  logic      [          8:0] half_beats,
    input  logic      [          6:0] m2,
    input  logic      [          2:0] groups,
    input  smo_slot_t                 slot,
    input  logic                      beat_taken,
    input  logic                      stop,
    input  logic                      close,
    output logic                      busy,

    // The request's control fields are compared here, its address and length only through the planner
    output logic      req_valid,
    output logic      req_ready,
    output smo_slot_t req_slot,
    output logic      req_last,
    output logic      req_empty,

    input  logic                            jobq_rd_cmd_valid,
    output logic                            jobq_rd_cmd_ready,
    input  smo_prb_cmd_t                    jobq_rd_cmd,
    input  logic                            store_plan_free,
    input  logic         [RD_CMD_IDX_W-1:0] store_plan_idx,
    output logic                            plan_store_write,
    input  logic         [   SMO_SLOTS-1:0] top_plan_drop,
    output logic                            plan_top_take_valid,
    output smo_slot_t                       plan_top_take_slot,
    output logic                            plan_top_take_eoj,
    output logic                            plan_top_eoj_valid,
    output smo_slot_t                       plan_top_eoj_slot,
    output logic                            plan_issue_req_valid,
    input  logic                            plan_issue_req_ready,
    output smo_rd_req_t                     plan_issue_req
);

  smo_scr_rd_req_t req;

  assign req_slot  = req.slot;
  assign req_last  = req.last;
  assign req_empty = req.empty;

  smo_idft_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .pass2            (pass2),
      .base             (base),
      .chain            (chain),
      .chain_base       (chain_base),
      .fence_ok         (fence_ok),
      .sym_next         (sym_next),
      .symbols          (symbols),
      .half_beats       (half_beats),
      .m2               (m2),
      .groups           (groups),
      .slot             (slot),
      .beat_taken       (beat_taken),
      .stop             (stop),
      .close            (close),
      .busy             (busy),
      .idft_rd_req_valid(req_valid),
      .rd_idft_req_ready(req_ready),
      .idft_rd_req      (req)
  );

  smo_rd_dma_plan #(
      .PRECODER(PRECODER)
  ) u_plan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .jobq_rd_cmd_valid    (jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready    (jobq_rd_cmd_ready),
      .jobq_rd_cmd          (jobq_rd_cmd),
      .store_plan_free      (store_plan_free),
      .store_plan_idx       (store_plan_idx),
      .plan_store_write     (plan_store_write),
      .top_plan_drop        (top_plan_drop),
      .idft_rd_scr_req_valid(req_valid),
      .idft_rd_scr_req_ready(req_ready),
      .idft_rd_scr_req      (req),
      .plan_top_take_valid  (plan_top_take_valid),
      .plan_top_take_slot   (plan_top_take_slot),
      .plan_top_take_eoj    (plan_top_take_eoj),
      .plan_top_eoj_valid   (plan_top_eoj_valid),
      .plan_top_eoj_slot    (plan_top_eoj_slot),
      .plan_issue_req_valid (plan_issue_req_valid),
      .plan_issue_req_ready (plan_issue_req_ready),
      .plan_issue_req       (plan_issue_req)
  );

endmodule
