// UE walk of the validation pass.
// Once the UE table has passed, we visit the UEs in order, nine cycles each.
// Eight steps form prb_total * bytes_per_re / 2 one multiplier bit a step and
// the report modulation of each layer, and the ninth writes the UE record that
// the PRB command generator reads. For a TP UE the same steps form the size of
// its scratch area, L * half_beats in 128-byte units, and the areas are laid
// out one after the other in UE order.
module smo_jobq_val_walk
  import smo_pkg::*;
  import smo_jobq_pkg::*;
  import smo_tp_sizes_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic val_walk_start,
    input smo_slot_t val_walk_slot,
    input logic [7:0] val_walk_n_ues,
    input logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] val_walk_prb_total,
    input logic [SMO_MAX_UES-1:0][JOBQ_BPR_W-1:0] val_walk_bpr,
    input smo_mod_e [SMO_MAX_UES-1:0][SMO_LAYERS-1:0] val_walk_mod,
    input logic [SMO_MAX_UES-1:0][SMO_LAYER_CNT_W-1:0] val_walk_layers,
    input logic [SMO_MAX_UES-1:0][SMO_REPORT_W-1:0] val_walk_report_base,
    input logic [SMO_MAX_UES-1:0][JOBQ_BASE_W-1:0] val_walk_llr_base,
    input logic [SMO_MAX_UES-1:0] val_walk_tp,
    input logic [SMO_MAX_UES-1:0] val_walk_bpsk,
    input logic [SMO_MAX_UES-1:0][SMO_TP_SIZE_IDX_W-1:0] val_walk_size,
    input logic [SMO_SYM_W-1:0] val_walk_symbols,
    output logic walk_val_active,
    output smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] walk_val_report_mod,
    output logic walk_ue_wr_en,
    output logic [JOBQ_UE_ADDR_W-1:0] walk_ue_wr_addr,
    output smo_jobq_ue_rec_t walk_ue_wr_data
);

  // The next UE's fields are loaded on the last step of the one before, so the
  // 32-way selection stays off the adder path.
  logic                             walk_active_q;
  logic     [         SMO_UE_W-1:0] walk_ue_q;
  logic     [                  3:0] walk_step_q;
  logic     [    JOBQ_STRIDE_W-1:0] walk_acc_q;
  logic     [    JOBQ_STRIDE_W-1:0] walk_addend_q;
  logic     [                  5:0] walk_multiplier_q;
  logic     [       JOBQ_BPR_W-1:0] walk_bpr_q;
  smo_mod_e [       SMO_LAYERS-1:0] walk_mod_q;
  logic     [  SMO_LAYER_CNT_W-1:0] walk_layers_q;
  logic     [     SMO_REPORT_W-1:0] walk_report_base_q;
  logic     [      JOBQ_BASE_W-1:0] walk_llr_base_q;
  logic                             walk_tp_q;
  logic                             walk_bpsk_q;
  logic     [SMO_TP_SIZE_IDX_W-1:0] walk_size_q;
  logic     [                  8:0] walk_half_beats_q;
  logic     [      JOBQ_AREA_W-1:0] walk_area_q;
  logic                             walk_last_ue;
  logic                             walk_load;
  logic     [         SMO_UE_W-1:0] walk_next_ue;
  logic     [                  2:0] walk_layer;

  assign walk_layer   = walk_step_q[2:0];
  assign walk_last_ue = 8'(walk_ue_q) == val_walk_n_ues - 8'd1;
  assign walk_load    = val_walk_start || (walk_active_q && walk_step_q == 4'd8);
  assign walk_next_ue = walk_ue_q + 1'b1;

  // Fields of the UE to load
  logic                             load_tp;
  logic                             load_bpsk;
  logic     [SMO_TP_SIZE_IDX_W-1:0] load_size;
  logic     [                  8:0] load_half_beats;
  logic     [        SMO_PRB_W-1:0] load_prb_total;
  logic     [       JOBQ_BPR_W-1:0] load_bpr;
  smo_mod_e [       SMO_LAYERS-1:0] load_mod;
  logic     [  SMO_LAYER_CNT_W-1:0] load_layers;
  logic     [     SMO_REPORT_W-1:0] load_report_base;
  logic     [      JOBQ_BASE_W-1:0] load_llr_base;
  logic     [                  8:0] first_half_beats;
  logic     [                  8:0] next_half_beats;

  // The start follows the control read's ready late in the cycle, so UE 0 and
  // the next UE are each selected and looked up ahead of it, and the start
  // only picks between them.
  assign first_half_beats = smo_tp_size_at(val_walk_size[0]).half_beats;
  assign next_half_beats  = smo_tp_size_at(val_walk_size[walk_next_ue]).half_beats;

  always_comb begin
    if (val_walk_start) begin
      load_tp          = val_walk_tp[0];
      load_bpsk        = val_walk_bpsk[0];
      load_size        = val_walk_size[0];
      load_half_beats  = first_half_beats;
      load_prb_total   = val_walk_prb_total[0][SMO_PRB_W-1:0];
      load_bpr         = val_walk_bpr[0];
      load_mod         = val_walk_mod[0];
      load_layers      = val_walk_layers[0];
      load_report_base = val_walk_report_base[0];
      load_llr_base    = val_walk_llr_base[0];
    end else begin
      load_tp          = val_walk_tp[walk_next_ue];
      load_bpsk        = val_walk_bpsk[walk_next_ue];
      load_size        = val_walk_size[walk_next_ue];
      load_half_beats  = next_half_beats;
      load_prb_total   = val_walk_prb_total[walk_next_ue][SMO_PRB_W-1:0];
      load_bpr         = val_walk_bpr[walk_next_ue];
      load_mod         = val_walk_mod[walk_next_ue];
      load_layers      = val_walk_layers[walk_next_ue];
      load_report_base = val_walk_report_base[walk_next_ue];
      load_llr_base    = val_walk_llr_base[walk_next_ue];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_addend_q      <= '0;
      walk_multiplier_q  <= '0;
      walk_bpr_q         <= '0;
      walk_mod_q         <= '0;
      walk_layers_q      <= '0;
      walk_report_base_q <= '0;
      walk_llr_base_q    <= '0;
      walk_tp_q          <= 1'b0;
      walk_bpsk_q        <= 1'b0;
      walk_size_q        <= '0;
      walk_half_beats_q  <= '0;
    end else if (walk_load) begin
      if (load_tp) begin
        walk_addend_q     <= JOBQ_STRIDE_W'(load_half_beats);
        walk_multiplier_q <= 6'(val_walk_symbols);
      end else begin
        walk_addend_q     <= JOBQ_STRIDE_W'(load_prb_total);
        walk_multiplier_q <= load_bpr[JOBQ_BPR_W-1:1];
      end
      walk_tp_q          <= load_tp;
      walk_bpsk_q        <= load_bpsk;
      walk_size_q        <= load_size;
      walk_half_beats_q  <= load_half_beats;
      walk_bpr_q         <= load_bpr;
      walk_mod_q         <= load_mod;
      walk_layers_q      <= load_layers;
      walk_report_base_q <= load_report_base;
      walk_llr_base_q    <= load_llr_base;
    end else if (walk_active_q) begin
      walk_addend_q     <= walk_addend_q << 1;
      walk_multiplier_q <= walk_multiplier_q >> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_ue_q     <= '0;
      walk_step_q   <= '0;
      walk_acc_q    <= '0;
    end else if (val_walk_start) begin
      walk_active_q <= 1'b1;
      walk_ue_q     <= '0;
      walk_step_q   <= '0;
      walk_acc_q    <= '0;
    end else if (walk_active_q) begin
      if (walk_step_q == 4'd8) begin
        walk_step_q <= '0;
        walk_acc_q  <= '0;
        walk_ue_q   <= walk_ue_q + 1'b1;
        if (walk_last_ue) begin
          walk_active_q <= 1'b0;
        end
      end else begin
        walk_step_q <= walk_step_q + 1'b1;
        // Product prb_total * bytes_per_re / 2, one bit of the multiplier a step
        if (walk_multiplier_q[0]) begin
          walk_acc_q <= walk_acc_q + walk_addend_q;
        end
      end
    end
  end

  // Start of the next TP UE's area
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_area_q <= '0;
    end else if (val_walk_start) begin
      walk_area_q <= '0;
    end else if (walk_active_q && walk_step_q == 4'd8 && walk_tp_q) begin
      walk_area_q <= walk_area_q + JOBQ_AREA_W'(walk_acc_q);
    end
  end

  // UE record write, stride = 12 * prb_total * bytes_per_re = 24 * product. A TP
  // UE writes no LLR in phase 1, and its stride is H, the bytes of one symbol.
  assign walk_ue_wr_en   = walk_active_q && walk_step_q == 4'd8;
  assign walk_ue_wr_addr = {val_walk_slot, walk_ue_q};
  always_comb begin
    walk_ue_wr_data              = '0;
    walk_ue_wr_data.llr_base     = walk_llr_base_q;
    walk_ue_wr_data.sym_stride   = (walk_acc_q << 4) + (walk_acc_q << 3);
    walk_ue_wr_data.bytes_per_re = walk_bpr_q;
    walk_ue_wr_data.tp           = walk_tp_q;
    walk_ue_wr_data.bpsk         = walk_bpsk_q;
    walk_ue_wr_data.tp_size      = walk_size_q;
    walk_ue_wr_data.area         = walk_area_q;
    if (walk_tp_q) begin
      walk_ue_wr_data.sym_stride   = JOBQ_STRIDE_W'(walk_half_beats_q) << 6;
      walk_ue_wr_data.bytes_per_re = '0;
    end
    walk_ue_wr_data.report_base = walk_report_base_q;
    walk_ue_wr_data.n_layers    = walk_layers_q;
    walk_ue_wr_data.mod         = walk_mod_q;
  end

  // Report modulation table of the slot
  smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] report_mod_q;
  logic [SMO_REPORT_W-1:0] walk_report_index;

  assign walk_report_index = walk_report_base_q + SMO_REPORT_W'(walk_layer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_mod_q <= '0;
    end else if (walk_active_q && walk_step_q < 4'd8 && 4'(walk_layer) < walk_layers_q) begin
      report_mod_q[val_walk_slot][walk_report_index] <= walk_mod_q[walk_layer];
    end
  end

  assign walk_val_active     = walk_active_q;
  assign walk_val_report_mod = report_mod_q;

  // The walk reads only the PRB count bits of a UE's total
  logic unused_walk;

  assign unused_walk = ^{val_walk_prb_total};

endmodule
