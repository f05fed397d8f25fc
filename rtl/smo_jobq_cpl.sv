// Job slot tracking and completion entries of the job queue.
// Each of the two slots follows its job from the descriptor fetch through
// validation and the datapath to its completion. Completions are written in
// ring order (the slots alternate), one at a time, and a slot is released when
// the entry's write response is back. After a failed completion write the
// block is halted and finished jobs are released without an entry.
module smo_jobq_cpl
  import smo_pkg::*;
  import smo_jobq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 regs_halted,
    input  logic                                 regs_cpl_full,
    input  smo_addr_t                            regs_cpl_base,
    input  logic          [      JOBQ_PTR_W-1:0] regs_cpl_tail,
    input  logic          [      JOBQ_PTR_W-1:0] regs_desc_head,
    input  logic                                 val_fetch,
    input  smo_slot_t                            val_fetch_slot,
    input  logic                                 desc_issue,
    input  smo_slot_t                            desc_issue_slot,
    input  logic                                 val_done,
    input  smo_slot_t                            val_done_slot,
    input  logic                                 val_done_datapath,
    input  smo_status_e                          val_done_status,
    input  logic          [                 7:0] val_done_detail,
    input  smo_jobq_job_t [       SMO_SLOTS-1:0] val_job,
    input  logic                                 gen_start,
    input  smo_slot_t                            gen_start_slot,
    input  logic                                 gen_eoj,
    input  smo_slot_t                            gen_eoj_slot,
    input  smo_status_e                          gen_eoj_status,
    input  logic                                 wr_jobq_done_valid,
    input  smo_job_done_t                        wr_jobq_done,
    output logic                                 jobq_wr_cpl_valid,
    input  logic                                 jobq_wr_cpl_ready,
    output smo_cpl_wr_t                          jobq_wr_cpl,
    input  logic                                 wr_jobq_cpl_resp_valid,
    input  logic                                 wr_jobq_cpl_resp,
    output logic          [       SMO_SLOTS-1:0] cpl_slot_held,
    output logic          [       SMO_SLOTS-1:0] cpl_gen_ready,
    output logic          [       SMO_SLOTS-1:0] cpl_slot_datapath,
    output smo_slot_t                            cpl_oldest_slot,
    output logic                                 cpl_advance,
    output smo_status_e                          cpl_status,
    output logic          [                 7:0] cpl_detail,
    output logic          [SMO_DESC_INDEX_W-1:0] cpl_desc_index,
    output logic                                 cpl_fatal,
    output logic          [                 1:0] cpl_jobs_held,
    output logic                                 cpl_busy
);

  typedef enum logic [1:0] {
    SLOT_VAL,
    SLOT_GEN_WAIT,
    SLOT_DATAPATH,
    SLOT_FINAL
  } slot_phase_e;

  typedef enum logic [1:0] {
    CPL_IDLE,
    CPL_REQ,
    CPL_RESP
  } cpl_state_e;

  // Per-slot job records
  logic        [SMO_SLOTS-1:0]                       held_q;
  slot_phase_e [SMO_SLOTS-1:0]                       phase_q;
  smo_status_e [SMO_SLOTS-1:0]                       status_q;
  logic        [SMO_SLOTS-1:0][                 7:0] detail_q;
  logic        [SMO_SLOTS-1:0][                31:0] llr_bytes_q;
  logic        [SMO_SLOTS-1:0][      SMO_REPORT_W:0] report_count_q;
  logic        [SMO_SLOTS-1:0][SMO_DESC_INDEX_W-1:0] desc_index_q;
  logic        [SMO_SLOTS-1:0][                31:0] elapsed_q;
  logic        [SMO_SLOTS-1:0]                       fetch_error_q;
  cpl_state_e                                        state_q;
  smo_slot_t                                         ptr_q;
  logic                                              release_slot;

  // Cycles since each slot's DESC request. A count starts at 2, so that in the cycle
  // the entry is loaded it already includes the cycle in which the request goes valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else begin
      for (int slot = 0; slot < SMO_SLOTS; slot++) begin
        if (desc_issue && desc_issue_slot == smo_slot_t'(slot)) begin
          elapsed_q[slot] <= 32'd2;
        end else if (held_q[slot]) begin
          elapsed_q[slot] <= elapsed_q[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      phase_q        <= {SMO_SLOTS{SLOT_VAL}};
      status_q       <= {SMO_SLOTS{SMO_ST_OK}};
      detail_q       <= '0;
      llr_bytes_q    <= '0;
      report_count_q <= '0;
      desc_index_q   <= '0;
      fetch_error_q  <= '0;
    end else begin
      for (int slot = 0; slot < SMO_SLOTS; slot++) begin
        smo_status_e done_status;
        done_status = fetch_error_q[slot] ? SMO_ST_FETCH_ERROR : wr_jobq_done.status;
        if (val_fetch && val_fetch_slot == smo_slot_t'(slot)) begin
          held_q[slot]        <= 1'b1;
          phase_q[slot]       <= SLOT_VAL;
          desc_index_q[slot]  <= regs_desc_head;
          fetch_error_q[slot] <= 1'b0;
        end
        if (val_done && val_done_slot == smo_slot_t'(slot)) begin
          phase_q[slot]        <= val_done_datapath ? SLOT_GEN_WAIT : SLOT_FINAL;
          status_q[slot]       <= val_done_status;
          detail_q[slot]       <= val_done_detail;
          llr_bytes_q[slot]    <= '0;
          report_count_q[slot] <= '0;
        end
        if (gen_start && gen_start_slot == smo_slot_t'(slot)) begin
          phase_q[slot]        <= SLOT_DATAPATH;
          report_count_q[slot] <= val_job[slot].report_count;
        end
        if (gen_eoj && gen_eoj_slot == smo_slot_t'(slot)) begin
          fetch_error_q[slot] <= gen_eoj_status == SMO_ST_FETCH_ERROR;
        end
        // A table read error outranks the data errors the datapath reports. Only
        // OK, READ_ERROR and WRITE_ERROR jobs write reports, so others count none.
        if (wr_jobq_done_valid && wr_jobq_done.slot == smo_slot_t'(slot) && phase_q[slot] == SLOT_DATAPATH) begin
          phase_q[slot]     <= SLOT_FINAL;
          status_q[slot]    <= done_status;
          detail_q[slot]    <= '0;
          llr_bytes_q[slot] <= wr_jobq_done.llr_bytes;
          if (done_status != SMO_ST_OK && done_status != SMO_ST_READ_ERROR &&
              done_status != SMO_ST_WRITE_ERROR) begin
            report_count_q[slot] <= '0;
          end
        end
        if (release_slot && ptr_q == smo_slot_t'(slot)) begin
          held_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Completion writer
  logic        cpl_valid_q;
  smo_cpl_wr_t cpl_q;
  smo_cpl_wr_t cpl_next;
  logic        head_final;

  assign head_final = held_q[ptr_q] && phase_q[ptr_q] == SLOT_FINAL;

  always_comb begin
    cpl_next = '0;
    cpl_next.addr = regs_cpl_base + (SMO_AXI_ADDR_W'(regs_cpl_tail[JOBQ_RING_W-1:0]) << 6);
    cpl_next.entry.status = status_q[ptr_q];
    cpl_next.entry.detail = detail_q[ptr_q];
    cpl_next.entry.desc_index = 16'(desc_index_q[ptr_q]);
    cpl_next.entry.cycles = elapsed_q[ptr_q];
    cpl_next.entry.llr_bytes = llr_bytes_q[ptr_q];
    cpl_next.entry.report_count = 32'(report_count_q[ptr_q]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CPL_IDLE;
      ptr_q       <= '0;
      cpl_valid_q <= 1'b0;
      cpl_q       <= '0;
    end else begin
      unique case (state_q)
        CPL_IDLE: begin
          if (head_final && regs_halted) begin
            ptr_q <= ptr_q + 1'b1;
          end else if (head_final && !regs_cpl_full) begin
            cpl_valid_q <= 1'b1;
            cpl_q       <= cpl_next;
            state_q     <= CPL_REQ;
          end
        end
        CPL_REQ: begin
          if (jobq_wr_cpl_ready) begin
            cpl_valid_q <= 1'b0;
            state_q     <= CPL_RESP;
          end
        end
        CPL_RESP: begin
          if (wr_jobq_cpl_resp_valid) begin
            ptr_q   <= ptr_q + 1'b1;
            state_q <= CPL_IDLE;
          end
        end
        default: state_q <= CPL_IDLE;
      endcase
    end
  end

  assign release_slot = (state_q == CPL_IDLE && head_final && regs_halted) ||
      (state_q == CPL_RESP && wr_jobq_cpl_resp_valid);

  assign jobq_wr_cpl_valid = cpl_valid_q;
  assign jobq_wr_cpl = cpl_q;
  assign cpl_advance = state_q == CPL_RESP && wr_jobq_cpl_resp_valid && !wr_jobq_cpl_resp;
  assign cpl_fatal = state_q == CPL_RESP && wr_jobq_cpl_resp_valid && wr_jobq_cpl_resp;
  assign cpl_status = cpl_q.entry.status;
  assign cpl_detail = cpl_q.entry.detail;
  assign cpl_desc_index = cpl_q.entry.desc_index[SMO_DESC_INDEX_W-1:0];
  assign cpl_busy = state_q != CPL_IDLE;
  assign cpl_oldest_slot = ptr_q;
  assign cpl_jobs_held = 2'(held_q[0]) + 2'(held_q[1]);

  // The entry address needs only the tail index
  logic unused_tail_wrap;

  assign unused_tail_wrap = regs_cpl_tail[JOBQ_RING_W];

  for (genvar slot = 0; slot < SMO_SLOTS; slot++) begin : g_slot
    assign cpl_slot_held[slot] = held_q[slot];
    assign cpl_gen_ready[slot] = held_q[slot] && phase_q[slot] == SLOT_GEN_WAIT;
    assign cpl_slot_datapath[slot] = held_q[slot] && phase_q[slot] == SLOT_DATAPATH;
  end

endmodule
