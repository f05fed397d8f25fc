// Read planner: turns PRB commands into channel, IQ tile and end-of-job
// requests in release order. The channel of each command is requested at
// once, and the IQ tiles of a command wait until the channel of the next one
// (or its end-of-job) has been requested. One request leaves per cycle.
// The end-of-job of a job with phase 2 waits while the job's scratch reads
// are planned, up to the request marked last, unless it carries an error.
module smo_rd_dma_plan
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               jobq_rd_cmd_valid,
    output logic                               jobq_rd_cmd_ready,
    // The planner reads only the addressing fields, the store keeps the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input  smo_prb_cmd_t                       jobq_rd_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               store_plan_free,
    input  logic            [RD_CMD_IDX_W-1:0] store_plan_idx,
    output logic                               plan_store_write,
    input  logic            [   SMO_SLOTS-1:0] top_plan_drop,
    input  logic                               idft_rd_scr_req_valid,
    output logic                               idft_rd_scr_req_ready,
    input  smo_scr_rd_req_t                    idft_rd_scr_req,
    output logic                               plan_top_take_valid,
    output smo_slot_t                          plan_top_take_slot,
    output logic                               plan_top_take_eoj,
    output logic                               plan_top_eoj_valid,
    output smo_slot_t                          plan_top_eoj_slot,
    output logic                               plan_issue_req_valid,
    input  logic                               plan_issue_req_ready,
    output smo_rd_req_t                        plan_issue_req
);

  localparam int unsigned IQ_STRIDE_W = 26;
  localparam bit PREC = PRECODER;

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_CHAN,
    PLAN_IQ,
    PLAN_SCR,
    PLAN_EOJ,
    PLAN_CLOSE
  } plan_state_e;

  plan_state_e                      state_q;
  logic                             out_free;
  logic                             take;
  logic                             discard;
  logic                             emit;
  smo_rd_req_t                      emit_req;

  // Command being taken
  smo_slot_t                        cur_slot_q;
  logic                             cur_eoj_q;
  logic                             cur_dropped_q;
  logic        [  RD_CMD_IDX_W-1:0] cur_idx_q;
  logic        [RD_BEAT_ADDR_W-1:0] cur_chan_addr_q;
  logic        [    RD_BEATS_W-1:0] cur_chan_beats_q;
  logic        [RD_BEAT_ADDR_W-1:0] cur_iq_addr_q;
  logic        [   IQ_STRIDE_W-1:0] cur_iq_stride_q;
  logic        [   SMO_SYMBOLS-1:0] cur_mask_q;
  logic                             cur_lsym_q;
  logic                             cur_phase2_q;
  logic                             cur_failed_q;

  // Scratch requests
  logic                             scr_hold;
  logic                             scr_close;
  logic                             scr_take;
  logic                             scr_end;

  // Command whose IQ tiles are due
  logic                             pend_valid_q;
  smo_slot_t                        pend_slot_q;
  logic        [  RD_CMD_IDX_W-1:0] pend_idx_q;
  logic        [RD_BEAT_ADDR_W-1:0] pend_addr_q;
  logic        [   IQ_STRIDE_W-1:0] pend_stride_q;
  logic        [     IQ_STRIDE_W:0] pend_low_sum;
  logic        [RD_BEAT_ADDR_W-1:0] pend_addr_step;
  logic        [   SMO_SYMBOLS-1:0] pend_mask_q;
  logic        [     SMO_SYM_W-1:0] pend_symbol_q;
  logic        [     SMO_SYM_W-1:0] pend_data_symbol_q;
  logic                             pend_lsym_q;
  logic        [    RD_BEATS_W-1:0] pend_tile_beats;

  logic                             iq_dropped;
  logic                             iq_step;
  logic                             iq_done;
  logic                             chan_dropped;
  logic                             promote;

  assign out_free = !plan_issue_req_valid || plan_issue_req_ready;

  // Command intake
  assign discard = !jobq_rd_cmd.eoj && top_plan_drop[jobq_rd_cmd.slot];
  assign jobq_rd_cmd_ready = state_q == PLAN_IDLE && (discard || store_plan_free);
  assign take = jobq_rd_cmd_valid && jobq_rd_cmd_ready && !discard;
  assign plan_store_write = take;

  assign plan_top_take_valid = take;
  assign plan_top_take_slot = jobq_rd_cmd.slot;
  assign plan_top_take_eoj = jobq_rd_cmd.eoj;

  // Request choice per state
  assign chan_dropped = top_plan_drop[cur_slot_q];
  assign iq_dropped = top_plan_drop[pend_slot_q] || pend_mask_q == '0;
  assign iq_done = iq_dropped || pend_mask_q[SMO_SYMBOLS-1:1] == '0;
  assign iq_step = state_q == PLAN_IQ && (out_free || (!iq_dropped && !pend_mask_q[0]));

  // A precoding PRB reads 6-beat layer-symbol tiles instead of 24-beat IQ tiles
  assign pend_tile_beats = pend_lsym_q ? RD_BEATS_W'(SMO_LSYM_TILE_BEATS)
                                       : RD_BEATS_W'(SMO_IQ_TILE_BEATS);

  // Scratch requests pass straight to the request register. After an early
  // end-of-job only the closing request comes, and it reads nothing.
  // The ready waits for an empty request register rather than for the issue
  // side's ready, which follows smo_jobq's control request in the same cycle.
  // The issue side loads a request that reads at most every second cycle, so
  // scratch reads go out no later than before.
  assign scr_hold = state_q == PLAN_SCR;
  assign scr_close = state_q == PLAN_CLOSE;
  assign idft_rd_scr_req_ready = (scr_hold && !plan_issue_req_valid) || scr_close;
  assign scr_take = idft_rd_scr_req_valid && idft_rd_scr_req_ready;
  assign scr_end = scr_take && idft_rd_scr_req.last;

  always_comb begin
    emit = 1'b0;
    emit_req = '0;
    emit_req.meta.slot = cur_slot_q;
    emit_req.meta.cmd_idx = cur_idx_q;
    unique case (state_q)
      PLAN_CHAN: begin
        emit = out_free;
        emit_req.meta.kind = SMO_RD_CHAN;
        emit_req.meta.silent = chan_dropped;
        emit_req.meta.retire = chan_dropped;
        emit_req.meta.beats = chan_dropped ? '0 : cur_chan_beats_q;
        emit_req.addr = cur_chan_addr_q;
      end
      PLAN_IQ: begin
        emit = out_free && (iq_dropped || pend_mask_q[0]);
        emit_req.meta.kind = SMO_RD_IQ;
        emit_req.meta.slot = pend_slot_q;
        emit_req.meta.cmd_idx = pend_idx_q;
        emit_req.meta.silent = iq_dropped;
        emit_req.meta.retire = iq_done;
        emit_req.meta.beats = iq_dropped ? '0 : pend_tile_beats;
        emit_req.meta.symbol = pend_symbol_q;
        emit_req.meta.data_symbol = pend_data_symbol_q;
        emit_req.addr = pend_addr_q;
      end
      PLAN_SCR: begin
        emit = scr_take && !idft_rd_scr_req.empty;
        emit_req.meta.kind = SMO_RD_IQ;
        emit_req.meta.scr = 1'b1;
        emit_req.meta.slot = idft_rd_scr_req.slot;
        emit_req.meta.beats = RD_BEATS_W'(idft_rd_scr_req.beats_m1) + 1'b1;
        emit_req.addr = idft_rd_scr_req.addr[SMO_AXI_ADDR_W-1:6];
      end
      PLAN_EOJ: begin
        emit = out_free;
        emit_req.meta.kind = SMO_RD_EOJ;
        emit_req.meta.retire = 1'b1;
      end
      default: begin
        emit = 1'b0;
      end
    endcase
  end

  // The command just taken becomes the pending one once the older pending
  // command has had its IQ tiles requested.
  assign promote = (state_q == PLAN_CHAN && out_free && !pend_valid_q)
      || (state_q == PLAN_IQ && iq_step && iq_done && !cur_eoj_q);

  // An end-of-job with an error status is not held for scratch reads. smo_seq
  // cancels phase 2 only once that end-of-job reaches it, so smo_idft would
  // never send the closing request that the hold waits for.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PLAN_IDLE;
    end else begin
      unique case (state_q)
        PLAN_IDLE: begin
          if (take && !jobq_rd_cmd.eoj) begin
            state_q <= PLAN_CHAN;
          end else if (take) begin
            state_q <= pend_valid_q ? PLAN_IQ :
                ((jobq_rd_cmd.phase2 && jobq_rd_cmd.eoj_status == SMO_ST_OK) ? PLAN_SCR : PLAN_EOJ);
          end
        end
        PLAN_CHAN: begin
          if (out_free) begin
            state_q <= pend_valid_q ? PLAN_IQ : PLAN_IDLE;
          end
        end
        PLAN_IQ: begin
          if (iq_step && iq_done && cur_eoj_q) begin
            state_q <= (cur_phase2_q && !cur_failed_q) ? PLAN_SCR : PLAN_EOJ;
          end else if (iq_step && iq_done) begin
            state_q <= PLAN_IDLE;
          end
        end
        PLAN_SCR: begin
          if (scr_end) begin
            state_q <= PLAN_EOJ;
          end
        end
        PLAN_EOJ: begin
          if (out_free) begin
            state_q <= (cur_phase2_q && cur_failed_q) ? PLAN_CLOSE : PLAN_IDLE;
          end
        end
        PLAN_CLOSE: begin
          if (scr_end) begin
            state_q <= PLAN_IDLE;
          end
        end
        default: state_q <= PLAN_IDLE;
      endcase
    end
  end

  // Taken command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_slot_q <= '0;
      cur_eoj_q <= 1'b0;
      cur_idx_q <= '0;
      cur_chan_addr_q <= '0;
      cur_chan_beats_q <= '0;
      cur_iq_addr_q <= '0;
      cur_iq_stride_q <= '0;
      cur_mask_q <= '0;
      cur_lsym_q <= 1'b0;
      cur_phase2_q <= 1'b0;
      cur_failed_q <= 1'b0;
    end else if (take) begin
      cur_slot_q <= jobq_rd_cmd.slot;
      cur_eoj_q <= jobq_rd_cmd.eoj;
      cur_idx_q <= store_plan_idx;
      cur_chan_addr_q <= jobq_rd_cmd.chan_addr[SMO_AXI_ADDR_W-1:6];
      cur_chan_beats_q <= RD_BEATS_W'({jobq_rd_cmd.n_layers, 1'b0});
      cur_iq_addr_q <= jobq_rd_cmd.iq_addr[SMO_AXI_ADDR_W-1:6];
      cur_iq_stride_q <= jobq_rd_cmd.iq_stride[31:6];
      cur_mask_q <= jobq_rd_cmd.symbol_mask;
      cur_lsym_q <= PREC && jobq_rd_cmd.precode;
      cur_phase2_q <= jobq_rd_cmd.phase2;
      cur_failed_q <= jobq_rd_cmd.eoj_status != SMO_ST_OK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_dropped_q <= 1'b0;
    end else if (take) begin
      cur_dropped_q <= 1'b0;
    end else if (state_q == PLAN_CHAN && out_free && chan_dropped) begin
      cur_dropped_q <= 1'b1;
    end
  end

  // Pending command and its symbol walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (promote) begin
      pend_valid_q <= !cur_dropped_q && !(state_q == PLAN_CHAN && chan_dropped);
    end else if (state_q == PLAN_EOJ && out_free) begin
      pend_valid_q <= 1'b0;
    end
  end

  // Symbol step: the stride is 26 bits, so the address bits above it only
  // take the carry, from an increment made beside the sum
  assign pend_low_sum = {1'b0, pend_addr_q[IQ_STRIDE_W-1:0]} + {1'b0, pend_stride_q};
  assign pend_addr_step[IQ_STRIDE_W-1:0] = pend_low_sum[IQ_STRIDE_W-1:0];
  assign pend_addr_step[RD_BEAT_ADDR_W-1:IQ_STRIDE_W] = pend_low_sum[IQ_STRIDE_W]
      ? pend_addr_q[RD_BEAT_ADDR_W-1:IQ_STRIDE_W] + 1'b1 : pend_addr_q[RD_BEAT_ADDR_W-1:IQ_STRIDE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_slot_q <= '0;
      pend_idx_q <= '0;
      pend_addr_q <= '0;
      pend_stride_q <= '0;
      pend_mask_q <= '0;
      pend_symbol_q <= '0;
      pend_data_symbol_q <= '0;
      pend_lsym_q <= 1'b0;
    end else if (promote) begin
      pend_slot_q <= cur_slot_q;
      pend_idx_q <= cur_idx_q;
      pend_addr_q <= cur_iq_addr_q;
      pend_stride_q <= cur_iq_stride_q;
      pend_mask_q <= cur_mask_q;
      pend_symbol_q <= '0;
      pend_data_symbol_q <= '0;
      pend_lsym_q <= cur_lsym_q;
    end else if (iq_step) begin
      pend_addr_q <= pend_addr_step;
      pend_mask_q <= pend_mask_q >> 1;
      pend_symbol_q <= pend_symbol_q + 1'b1;
      pend_data_symbol_q <= pend_data_symbol_q + SMO_SYM_W'(pend_mask_q[0]);
    end
  end

  // End-of-job marks the end of the slot's drop window
  assign plan_top_eoj_valid = state_q == PLAN_EOJ && out_free;
  assign plan_top_eoj_slot  = cur_slot_q;

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_issue_req_valid <= 1'b0;
    end else if (out_free) begin
      plan_issue_req_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && emit) begin
      plan_issue_req <= emit_req;
    end
  end

endmodule
