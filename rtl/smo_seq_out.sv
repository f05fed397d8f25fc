// Output stage of smo_seq: turns the array's row sums into LLR-domain items
// for smo_demap, two layers a cycle, and holds the write commands. An RE's
// eight sums are held and sent as four items; markers become one item each.
// The issuing side reserves FIFO space before the operation enters the
// array, so a result never finds the FIFO full. The end-of-job item of a
// precoding job waits at the head until smo_prec reports the job's grid written.
module smo_seq_out
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // array results
    input  logic                                               res_valid,
    input  smo_cmac_tag_t                                      res_tag,
    input  smo_cacc_t        [                 SMO_LAYERS-1:0] res_row_sum,
    input  smo_seq_out_ctx_t [                            1:0] out_ctx,
    // space reservation
    input  logic             [                            2:0] reserve_items,
    output logic             [$clog2(SMO_SEQ_OUT_DEPTH+1)-1:0] free_items,
    // write command
    input  logic                                               wr_cmd_load,
    input  smo_prb_cmd_t                                       wr_cmd_data,
    output logic                                               wr_cmd_free,
    output logic                                               seq_demap_valid,
    input  logic                                               seq_demap_ready,
    output smo_dm_in_t                                         seq_demap,
    output logic                                               seq_wr_cmd_valid,
    input  logic                                               seq_wr_cmd_ready,
    output smo_prb_cmd_t                                       seq_wr_cmd,
    // precoding end-of-job pulses from smo_prec
    input  logic                                               eoj_done,
    output logic                                               out_idle
);

  localparam int unsigned COUNT_W = $clog2(SMO_SEQ_OUT_DEPTH + 1);
  localparam int unsigned ITEM_W = $bits(smo_dm_in_t);
  localparam int unsigned FIFO_W = ITEM_W + 1 + int'(PRECODER);
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned LAST_RE = SMO_RE_PER_PRB - 1;
  localparam logic signed [SMO_SEQ_SHIFT_W-1:0] SHIFT_TO_ZERO = SMO_SEQ_SHIFT_W'(SMO_ACC_W);
  localparam logic signed [SMO_SEQ_SHIFT_W-1:0] SHIFT_TO_SAT = -SMO_SEQ_SHIFT_W'(SMO_X_W);

  typedef struct packed {
    smo_seq_tag_t                    tag;
    logic [1:0]                      item;
    smo_cacc_t [1:0]                 acc;
    logic [1:0][SMO_SEQ_SHIFT_W-1:0] shift;
  } stage_t;

  smo_cacc_t        [SMO_LAYERS-1:0] hold_sum_q;
  smo_seq_tag_t                      hold_tag_q;
  logic                              hold_valid_q;
  logic             [           1:0] hold_item_q;
  smo_seq_tag_t                      res_fields;
  stage_t                            stage_q;
  logic                              stage_valid_q;
  smo_seq_out_ctx_t                  stage_ctx;
  smo_dm_in_t                        item;
  logic                              item_first;
  logic                              push;
  logic                              fifo_in_ready;
  logic                              fifo_out_valid;
  logic             [    FIFO_W-1:0] fifo_in_data;
  logic             [    FIFO_W-1:0] fifo_out_data;
  logic             [   COUNT_W-1:0] fifo_count;
  logic             [   COUNT_W-1:0] reserved_q;
  logic                              head_first;
  logic                              head_hold;
  logic                              item_hold;
  logic             [     COUNT_W:0] eoj_done_q;
  logic                              pop;
  logic             [           1:0] cmd_credit_q;
  logic                              cmd_valid_q;
  smo_prb_cmd_t                      cmd_q;
  logic                              cmd_sent;
  logic                              hold_last;

  function automatic logic signed [SMO_X_W-1:0] sat_x(input logic signed [WIDE_W-1:0] v);
    localparam logic signed [WIDE_W-1:0] LIMIT = (WIDE_W'(1) <<< (SMO_X_W - 1)) - 1;
    if (v > LIMIT) return SMO_X_W'(LIMIT);
    if (v < -LIMIT) return SMO_X_W'(-LIMIT);
    return v[SMO_X_W-1:0];
  endfunction

  // x = sat18(rnd(acc, S)) for S >= 0, sat18(acc * 2^-S) below
  function automatic logic signed [SMO_X_W-1:0] to_x(input logic signed [SMO_ACC_W-1:0] acc,
                                                     input logic signed [SMO_SEQ_SHIFT_W-1:0] s);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'(acc);
    if (s > SHIFT_TO_ZERO) begin
      return '0;
    end else if (s > 0) begin
      wide = wide >>> (s - 1);
      wide = wide + WIDE_W'(1);
      return sat_x(wide >>> 1);
    end else if (s > SHIFT_TO_SAT) begin
      return sat_x(wide <<< (-s));
    end
    return sat_x(
        acc == '0 ? '0 : (acc[SMO_ACC_W-1] ? -(WIDE_W'(1) <<< SMO_X_W) : (WIDE_W'(1) <<< SMO_X_W))
    );
  endfunction

  assign res_fields = smo_seq_tag_t'(res_tag);

  // Held result, one item a cycle
  assign hold_last = hold_tag_q.kind != SMO_SEQ_TAG_RE || hold_item_q == 2'(SMO_SEQ_ITEMS_PER_RE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_item_q  <= '0;
    end else if (res_valid) begin
      hold_valid_q <= 1'b1;
      hold_item_q  <= '0;
    end else if (hold_valid_q) begin
      hold_valid_q <= !hold_last;
      hold_item_q  <= hold_item_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      hold_sum_q <= res_row_sum;
      hold_tag_q <= res_fields;
    end
  end

  // Lane select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= hold_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid_q) begin
      stage_q.tag  <= hold_tag_q;
      stage_q.item <= hold_item_q;
      for (int n = 0; n < 2; n++) begin
        stage_q.acc[n] <= hold_sum_q[2*hold_item_q+n];
        stage_q.shift[n] <= out_ctx[hold_tag_q.ctx].shift_base[2*hold_item_q+n] +
                            SMO_SEQ_SHIFT_W'(hold_tag_q.ey);
      end
    end
  end

  // Item
  assign stage_ctx = out_ctx[stage_q.tag.ctx];

  always_comb begin
    item = '0;
    item_first = 1'b0;
    item.slot = stage_q.tag.slot;
    item.prb = stage_q.tag.prb;
    item.data_symbol = stage_q.tag.data_symbol;
    item.re = stage_q.tag.re;
    unique case (stage_q.tag.kind)
      SMO_SEQ_TAG_EOJ: begin
        item.eoj = 1'b1;
        item.eoj_status = stage_q.tag.eoj_status;
      end
      SMO_SEQ_TAG_P1_END: begin
        item.p1_end = 1'b1;
      end
      SMO_SEQ_TAG_CLOSE: begin
        item.last_re = 1'b1;
        item.last_symbol = 1'b1;
        item.last_prb = 1'b1;
      end
      default: begin
        item.last_re = stage_q.item == 2'(SMO_SEQ_ITEMS_PER_RE - 1);
        item.last_symbol = item.last_re && stage_q.tag.re == SMO_RE_W'(LAST_RE);
        item.last_prb = item.last_symbol && stage_q.tag.last_symbol;
        item_first = stage_q.tag.first_seg && stage_q.item == '0;
        for (int n = 0; n < 2; n++) begin
          int unsigned layer;
          layer = 2 * int'(stage_q.item) + n;
          item.lane[n].valid = layer < int'(stage_ctx.n_layers);
          item.lane[n].tp = item.lane[n].valid && stage_ctx.layer[layer].tp;
          item.lane[n].layer = SMO_LAYER_W'(layer);
          item.lane[n].report_idx = stage_ctx.layer[layer].report_idx;
          item.lane[n].mod = stage_ctx.layer[layer].mod;
          if (!stage_ctx.erased[layer] && layer < int'(stage_ctx.n_layers)) begin
            item.lane[n].beta = stage_ctx.beta[layer];
            item.lane[n].x_re = to_x(stage_q.acc[n].re, stage_q.shift[n]);
            item.lane[n].x_im = to_x(stage_q.acc[n].im, stage_q.shift[n]);
          end
        end
      end
    endcase
  end

  assign push = stage_valid_q;

  // Item FIFO
  smo_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(SMO_SEQ_OUT_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(pop),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // The first item of a PRB waits for its write command
  assign head_first = fifo_out_data[ITEM_W];
  assign seq_demap = smo_dm_in_t'(fifo_out_data[ITEM_W-1:0]);
  assign seq_demap_valid = fifo_out_valid && (!head_first || cmd_credit_q != '0) &&
      (!head_hold || eoj_done_q != '0);
  assign pop = seq_demap_valid && seq_demap_ready;

  // Grid-written pulses of smo_prec, one for each precoding end-of-job item in order
  if (PRECODER) begin : g_eoj_done
    assign item_hold = stage_q.tag.prec && stage_q.tag.kind == SMO_SEQ_TAG_EOJ;
    assign fifo_in_data = {item_hold, item_first, item};
    assign head_hold = fifo_out_data[FIFO_W-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eoj_done_q <= '0;
      end else if (eoj_done != (pop && head_hold)) begin
        eoj_done_q <= eoj_done ? eoj_done_q + 1'b1 : eoj_done_q - 1'b1;
      end
    end
  end else begin : g_no_eoj_done
    assign item_hold = 1'b0;
    assign fifo_in_data = {item_first, item};
    assign head_hold = 1'b0;
    assign eoj_done_q = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // the uplink build has no precoding jobs
    logic unused_eoj_done;
    assign unused_eoj_done = ^{eoj_done, item_hold};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Space reservation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (reserve_items != '0 || push) begin
      reserved_q <= reserved_q + COUNT_W'(reserve_items) - COUNT_W'(push);
    end
  end

  assign free_items = COUNT_W'(SMO_SEQ_OUT_DEPTH) - fifo_count - reserved_q;

  // Write command
  assign cmd_sent   = cmd_valid_q && seq_wr_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (wr_cmd_load || cmd_sent) begin
      cmd_valid_q <= wr_cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cmd_load) begin
      cmd_q <= wr_cmd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_credit_q <= '0;
    end else if (cmd_sent != (pop && head_first)) begin
      cmd_credit_q <= cmd_sent ? cmd_credit_q + 1'b1 : cmd_credit_q - 1'b1;
    end
  end

  assign wr_cmd_free = !cmd_valid_q;
  assign seq_wr_cmd_valid = cmd_valid_q;
  assign seq_wr_cmd = cmd_q;
  assign out_idle = !hold_valid_q && !stage_valid_q && !fifo_out_valid && reserved_q == '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // the FIFO is never offered an item it has no room for
  logic unused_ready;
  assign unused_ready = ^{fifo_in_ready, stage_ctx.slot, stage_ctx.prb, stage_ctx.shift_base};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
