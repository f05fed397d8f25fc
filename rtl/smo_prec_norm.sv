// Normalization of one precoding PRB at a time. Each layer norm is rounded to binary32 and sent to
// smo_ldl's scalar service as an RSQRT request, tagged with its layer, and each result is split into
// the factor q and the shift t. Zero norms and layers at or above n_layers get q = 0 and t = 0
// without a request. The answer leaves once every request of the item has its response.
module smo_prec_norm
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            seq_prec_norm_valid,
    output logic            seq_prec_norm_ready,
    input  smo_prec_norm_t  seq_prec_norm,
    output logic            prec_seq_scale_valid,
    input  logic            prec_seq_scale_ready,
    output smo_prec_scale_t prec_seq_scale,
    output logic            prec_ldl_req_valid,
    input  logic            prec_ldl_req_ready,
    output smo_scalar_req_t prec_ldl_req,
    input  logic            ldl_prec_rsp_valid,
    input  smo_scalar_rsp_t ldl_prec_rsp
);

  localparam int unsigned LZC_W = $clog2(SMO_NORM_W + 1);
  localparam int unsigned FP_BIAS = 127;
  localparam logic [SMO_PREC_Q_W:0] Q_MAX = (SMO_PREC_Q_W + 1)'(32767);

  typedef enum logic [1:0] {
    NORM_IDLE,
    NORM_RUN,
    NORM_OUT
  } norm_state_e;

  norm_state_e state_q;
  smo_slot_t slot_q;
  logic [SMO_PRB_W-1:0] prb_q;
  logic [SMO_LAYER_CNT_W-1:0] n_layers_q;
  logic [SMO_LAYERS-1:0][SMO_NORM_W-1:0] norm_q;
  logic [SMO_LAYER_CNT_W-1:0] layer_q;
  logic [SMO_LAYERS-1:0] waiting_q;
  logic [SMO_LAYERS-1:0][SMO_PREC_Q_W-1:0] q_q;
  logic [SMO_LAYERS-1:0][SMO_PREC_T_W-1:0] t_q;

  logic take_item;
  logic take_scale;
  logic step;
  logic step_request;
  logic run_done;

  assign take_item = seq_prec_norm_valid && seq_prec_norm_ready;
  assign take_scale = prec_seq_scale_valid && prec_seq_scale_ready;
  assign seq_prec_norm_ready = state_q == NORM_IDLE;
  assign prec_seq_scale_valid = state_q == NORM_OUT;

  // Conversion stage
  logic conv_valid_q;
  logic [SMO_LAYER_W-1:0] conv_layer_q;
  logic [SMO_NORM_W-1:0] conv_mant_q;
  logic [7:0] conv_exp_q;
  logic conv_take;

  // Request register
  logic req_valid_q;
  smo_scalar_req_t req_q;

  function automatic logic [LZC_W-1:0] leading_zeros(input logic [SMO_NORM_W-1:0] value);
    logic [LZC_W-1:0] count;
    count = LZC_W'(SMO_NORM_W);
    for (int unsigned bit_index = 0; bit_index < SMO_NORM_W; bit_index++) begin
      if (value[bit_index]) count = LZC_W'(SMO_NORM_W - 1 - bit_index);
    end
    return count;
  endfunction

  logic [SMO_NORM_W-1:0] step_norm;
  logic [LZC_W-1:0] step_zeros;

  assign step_norm = norm_q[0];
  assign step_zeros = leading_zeros(step_norm);
  assign step = state_q == NORM_RUN && layer_q < SMO_LAYER_CNT_W'(SMO_LAYERS)
      && (!conv_valid_q || conv_take);
  assign step_request = step && layer_q < n_layers_q && step_norm != '0;
  assign conv_take = conv_valid_q && (!req_valid_q || prec_ldl_req_ready);
  assign run_done = state_q == NORM_RUN && layer_q == SMO_LAYER_CNT_W'(SMO_LAYERS) && !conv_valid_q
      && !req_valid_q && waiting_q == '0;

  // Item state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NORM_IDLE;
    end else if (take_item) begin
      state_q <= NORM_RUN;
    end else if (run_done) begin
      state_q <= NORM_OUT;
    end else if (take_scale) begin
      state_q <= NORM_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      prb_q <= '0;
      n_layers_q <= '0;
    end else if (take_item) begin
      slot_q <= seq_prec_norm.slot;
      prb_q <= seq_prec_norm.prb;
      n_layers_q <= seq_prec_norm.n_layers;
    end
  end

  // Norms shift down by one layer a step, so the converter reads only entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_q <= '0;
    end else if (take_item) begin
      norm_q <= seq_prec_norm.norm;
    end else if (step) begin
      norm_q <= {SMO_NORM_W'(0), norm_q[SMO_LAYERS-1:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_q <= '0;
    end else if (take_item) begin
      layer_q <= '0;
    end else if (step) begin
      layer_q <= layer_q + 1'b1;
    end
  end

  // Leading zeros removed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_valid_q <= 1'b0;
    end else if (step_request) begin
      conv_valid_q <= 1'b1;
    end else if (conv_take) begin
      conv_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_layer_q <= '0;
      conv_mant_q  <= '0;
      conv_exp_q   <= '0;
    end else if (step_request) begin
      conv_layer_q <= layer_q[SMO_LAYER_W-1:0];
      conv_mant_q  <= step_norm << step_zeros;
      conv_exp_q   <= 8'(FP_BIAS + SMO_NORM_W - 1) - 8'(step_zeros);
    end
  end

  // Rounding to 24 bits, nearest even
  logic [23:0] conv_kept;
  logic conv_round_up;
  logic [24:0] conv_rounded;
  smo_fp32_t conv_fp;

  assign conv_kept = conv_mant_q[SMO_NORM_W-1-:24];
  assign conv_round_up = conv_mant_q[SMO_NORM_W-25]
      && (conv_mant_q[SMO_NORM_W-24] || conv_mant_q[SMO_NORM_W-26:0] != '0);
  assign conv_rounded = {1'b0, conv_kept} + 25'(conv_round_up);
  assign conv_fp = conv_rounded[24] ? {1'b0, conv_exp_q + 8'd1, 23'd0}
                                    : {1'b0, conv_exp_q, conv_rounded[22:0]};

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (conv_take) begin
      req_valid_q <= 1'b1;
    end else if (prec_ldl_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (conv_take) begin
      req_q <= '{op: SMO_SCALAR_RSQRT, tag: {1'b0, conv_layer_q}, a: conv_fp, b: '0};
    end
  end

  assign prec_ldl_req_valid = req_valid_q;
  assign prec_ldl_req = req_q;

  // Responses
  logic [SMO_LAYER_W-1:0] rsp_layer;
  logic [7:0] rsp_exp;
  logic [SMO_PREC_Q_W:0] rsp_q_raw;
  logic [SMO_PREC_Q_W-1:0] rsp_q;
  logic [7:0] rsp_t;

  assign rsp_layer = ldl_prec_rsp.tag[SMO_LAYER_W-1:0];
  assign rsp_exp = ldl_prec_rsp.result[30:23];
  assign rsp_q_raw = (SMO_PREC_Q_W + 1)'((25'({1'b1, ldl_prec_rsp.result[22:0]}) + 25'd256) >> 9);
  assign rsp_q = rsp_q_raw > Q_MAX ? Q_MAX[SMO_PREC_Q_W-1:0] : rsp_q_raw[SMO_PREC_Q_W-1:0];
  assign rsp_t = 8'(FP_BIAS - 1) - rsp_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned layer = 0; layer < SMO_LAYERS; layer++) begin
        if (conv_take && conv_layer_q == SMO_LAYER_W'(layer)) begin
          waiting_q[layer] <= 1'b1;
        end else if (ldl_prec_rsp_valid && rsp_layer == SMO_LAYER_W'(layer)) begin
          waiting_q[layer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_q <= '0;
      t_q <= '0;
    end else if (take_item) begin
      q_q <= '0;
      t_q <= '0;
    end else if (ldl_prec_rsp_valid) begin
      q_q[rsp_layer] <= rsp_q;
      t_q[rsp_layer] <= rsp_t[SMO_PREC_T_W-1:0];
    end
  end

  assign prec_seq_scale = '{slot: slot_q, prb: prb_q, q: q_q, t: t_q};

  /* verilator lint_off UNUSEDSIGNAL */
  // The tag's top bit is always clear, the sign of a result is never set, t never exceeds 18, and the
  // hidden bit of the rounded significand is implied
  logic unused_signals;
  assign unused_signals = ^{ldl_prec_rsp.tag, ldl_prec_rsp.result[31], rsp_t, conv_rounded[23]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
