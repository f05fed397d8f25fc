// Whitening factors of a job, from the reciprocal square root of each port's noise variance. Each variance is
// clamped, converted to binary32 and split into f * 4^k, and the enabled ports' k are counted into cumulative
// bins. The lower median of k sets a floor, ports below it are raised to it, and then f goes to the shared
// reciprocal unit in cycles the program leaves free and the results are scaled against the smallest k left. A
// precoding job has no whitening. It gets the reciprocal of its alpha instead, and a whitening item of zeros.
module smo_ldl_whiten
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic jobq_ldl_cfg_valid,
    output logic jobq_ldl_cfg_ready,
    // SSOR settings and the grid fields are for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_job_cfg_t jobq_ldl_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ldl_seq_whiten_valid,
    input logic ldl_seq_whiten_ready,
    output smo_whiten_t ldl_seq_whiten,
    input logic prog_whiten_recip_busy,
    output logic whiten_recip_issue,
    output logic whiten_recip_rsqrt,
    output logic [SMO_PORT_W-1:0] whiten_recip_port,
    output logic [31:0] whiten_recip_operand,
    input logic recip_whiten_done,
    input logic [SMO_PORT_W-1:0] recip_whiten_port,
    input logic [30:0] recip_whiten_result,
    output logic [SMO_SLOTS-1:0][31:0] whiten_prog_scale_q,
    output logic [SMO_SLOTS-1:0] whiten_prog_precode_q,
    output logic [SMO_SLOTS-1:0] whiten_prog_ceiling_ready_q,
    output logic [SMO_SLOTS-1:0][31:0] whiten_prog_alpha_q,
    output logic [SMO_SLOTS-1:0][31:0] whiten_prog_ceiling_q
);

  localparam bit PREC = PRECODER;

  localparam logic [31:0] VAR_MAX = 32'hFFFF_FF00;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;
  localparam int unsigned K_BINS = 16;

  typedef enum logic [3:0] {
    WHITEN_IDLE,
    WHITEN_CONVERT,
    WHITEN_MEDIAN,
    WHITEN_FLOOR,
    WHITEN_ISSUE,
    WHITEN_WAIT,
    WHITEN_SEND,
    WHITEN_ALPHA,
    WHITEN_ALPHA_WAIT
  } whiten_e;

  whiten_e                                     whiten_q;
  smo_slot_t                                   cfg_slot_q;
  logic      [ SMO_PORTS-1:0]                  cfg_mask_q;
  logic      [ SMO_PORTS-1:0][  SMO_VAR_W-1:0] cfg_var_q;
  logic      [  SMO_PORT_W:0]                  whiten_port_q;
  logic      [  SMO_PORT_W:0]                  whiten_done_q;
  logic      [ SMO_PORTS-1:0][            3:0] port_k_q;
  logic      [ SMO_PORTS-1:0][           31:0] port_f_q;
  logic      [           3:0]                  kmin_q;
  logic      [    K_BINS-1:0][   SMO_PORT_W:0] bin_count_q;
  logic      [           3:0]                  kref_q;
  logic                                        any_port_q;
  logic      [ SMO_PORTS-1:0][SMO_WHITE_W-1:0] wp_q;

  // Current port: clamp, convert, split into f * 4^k
  logic      [          31:0]                  port_var;
  logic      [          45:0]                  port_norm;
  logic      [          30:0]                  port_fp;
  logic      [           3:0]                  port_k;
  logic      [          31:0]                  port_f;

  logic      [          31:0]                  port_var_q;
  logic      [SMO_PORT_W-1:0]                  convert_port_q;

  always_comb begin
    port_var = cfg_var_q[whiten_port_q[SMO_PORT_W-1:0]];
    if (port_var == 32'd0) port_var = 32'd1;
    if (port_var > VAR_MAX) port_var = VAR_MAX;
  end

  logic convert_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_var_q <= '0;
      convert_port_q <= '0;
      convert_valid_q <= 1'b0;
    end else begin
      port_var_q <= port_var;
      convert_port_q <= whiten_port_q[SMO_PORT_W-1:0];
      convert_valid_q <= (whiten_q == WHITEN_CONVERT) && !whiten_port_q[SMO_PORT_W];
    end
  end

  always_comb begin
    port_norm = ldl_normalize40({port_var_q, 8'd0});
    port_fp = 31'(ldl_round_fp(1'b0, port_norm[39:0], port_norm[45:40], 11'sd158));
    port_k = 4'((port_fp[30:23] - 8'd127) >> 1);
    port_f = {1'b0, port_fp[30:23] - {3'd0, port_k, 1'b0}, port_fp[22:0]};
  end

  // Lower median of the enabled ports' k: the number of bins that hold fewer than half of the ports. The floor
  // lies LDL_NOISE_FLOOR_STEPS powers of four below it.
  logic [SMO_PORT_W:0] half_count;
  logic [         3:0] median_k;
  logic [         3:0] floor_k;

  always_comb begin
    half_count = (bin_count_q[K_BINS-1] + 1'b1) >> 1;
    median_k   = '0;
    for (int bin = 0; bin < K_BINS; bin++) median_k += 4'(bin_count_q[bin] < half_count);
  end

  assign floor_k = (kref_q > 4'(LDL_NOISE_FLOOR_STEPS)) ? kref_q - 4'(LDL_NOISE_FLOOR_STEPS) : '0;

  assign jobq_ldl_cfg_ready = (whiten_q == WHITEN_IDLE);
  logic cfg_precode;
  logic alpha_issue;

  assign cfg_precode = PREC && (jobq_ldl_cfg.job_type == SMO_JOB_PRECODE);
  assign alpha_issue = PREC && (whiten_q == WHITEN_ALPHA) && !prog_whiten_recip_busy;
  assign whiten_recip_issue = ((whiten_q == WHITEN_ISSUE) && !prog_whiten_recip_busy) || alpha_issue;
  assign whiten_recip_rsqrt = !alpha_issue;
  assign whiten_recip_port = whiten_port_q[SMO_PORT_W-1:0];
  assign whiten_recip_operand = alpha_issue ? whiten_prog_alpha_q[cfg_slot_q] :
      port_f_q[whiten_port_q[SMO_PORT_W-1:0]];

  // LLR scale of the configured job as binary32: llr_scale / 256
  logic [45:0] scale_norm;
  assign scale_norm = ldl_normalize40({jobq_ldl_cfg.llr_scale, 24'd0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whiten_q <= WHITEN_IDLE;
      cfg_slot_q <= '0;
      cfg_mask_q <= '0;
      cfg_var_q <= '0;
      whiten_port_q <= '0;
      kmin_q <= '0;
      any_port_q <= 1'b0;
      bin_count_q <= '0;
      kref_q <= '0;
      whiten_prog_scale_q <= '0;
    end else begin
      unique case (whiten_q)
        WHITEN_IDLE: begin
          if (jobq_ldl_cfg_valid) begin
            cfg_slot_q <= jobq_ldl_cfg.slot;
            cfg_mask_q <= jobq_ldl_cfg.port_mask;
            cfg_var_q <= jobq_ldl_cfg.noise_var;
            whiten_prog_scale_q[jobq_ldl_cfg.slot] <= ldl_round_fp(
                1'b0, scale_norm[39:0], scale_norm[45:40], 11'sd134
            );
            whiten_port_q <= '0;
            kmin_q <= 4'hF;
            any_port_q <= 1'b0;
            bin_count_q <= '0;
            whiten_q <= WHITEN_CONVERT;
            if (cfg_precode) begin
              kmin_q   <= '0;
              whiten_q <= WHITEN_ALPHA;
            end
          end
        end
        WHITEN_CONVERT: begin
          // The selected variance is registered first (port_var_q), so conversion trails selection by a cycle
          if (convert_valid_q) begin
            port_k_q[convert_port_q] <= port_k;
            port_f_q[convert_port_q] <= port_f;
            if (cfg_mask_q[convert_port_q]) begin
              any_port_q <= 1'b1;
              if (port_k < kmin_q) kmin_q <= port_k;
              for (int bin = 0; bin < K_BINS; bin++) begin
                if (port_k <= 4'(bin)) bin_count_q[bin] <= bin_count_q[bin] + 1'b1;
              end
            end
          end
          whiten_port_q <= whiten_port_q + 1'b1;
          if (whiten_port_q == (SMO_PORT_W + 1)'(SMO_PORTS)) begin
            whiten_port_q <= '0;
            whiten_q <= WHITEN_MEDIAN;
          end
        end
        WHITEN_MEDIAN: begin
          kref_q   <= median_k;
          whiten_q <= WHITEN_FLOOR;
        end
        WHITEN_FLOOR: begin
          for (int port = 0; port < SMO_PORTS; port++) begin
            if (port_k_q[port] < floor_k) begin
              port_k_q[port] <= floor_k;
              port_f_q[port] <= FP_ONE;
            end
          end
          if (!any_port_q) kmin_q <= '0;
          else if (kmin_q < floor_k) kmin_q <= floor_k;
          whiten_q <= WHITEN_ISSUE;
        end
        WHITEN_ISSUE: begin
          if (whiten_recip_issue) begin
            whiten_port_q <= whiten_port_q + 1'b1;
            if (whiten_port_q == (SMO_PORT_W + 1)'(SMO_PORTS - 1)) begin
              whiten_q <= WHITEN_WAIT;
            end
          end
        end
        WHITEN_WAIT: begin
          if (whiten_done_q == (SMO_PORT_W + 1)'(SMO_PORTS)) whiten_q <= WHITEN_SEND;
        end
        WHITEN_SEND: begin
          if (ldl_seq_whiten_ready) whiten_q <= WHITEN_IDLE;
        end
        WHITEN_ALPHA: begin
          if (alpha_issue) whiten_q <= WHITEN_ALPHA_WAIT;
        end
        WHITEN_ALPHA_WAIT: begin
          if (recip_whiten_done) whiten_q <= WHITEN_SEND;
        end
        default: whiten_q <= WHITEN_IDLE;
      endcase
    end
  end

  // Alpha of a precoding job and its reciprocal, the upper clamp of a_i. A PRB of the slot waits for the
  // reciprocal, because smo_seq may send its Gram entries before it takes the whitening item.
  if (PREC) begin : g_alpha
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        whiten_prog_precode_q <= '0;
        whiten_prog_ceiling_ready_q <= '0;
        whiten_prog_alpha_q <= '0;
        whiten_prog_ceiling_q <= '0;
      end else begin
        if (whiten_q == WHITEN_IDLE && jobq_ldl_cfg_valid) begin
          whiten_prog_precode_q[jobq_ldl_cfg.slot] <= cfg_precode;
          whiten_prog_ceiling_ready_q[jobq_ldl_cfg.slot] <= 1'b0;
          whiten_prog_alpha_q[jobq_ldl_cfg.slot] <= jobq_ldl_cfg.alpha;
        end
        if (whiten_q == WHITEN_ALPHA_WAIT && recip_whiten_done) begin
          whiten_prog_ceiling_ready_q[cfg_slot_q] <= 1'b1;
          whiten_prog_ceiling_q[cfg_slot_q] <= {1'b0, recip_whiten_result};
        end
      end
    end
  end else begin : g_no_alpha
    assign whiten_prog_precode_q = '0;
    assign whiten_prog_ceiling_ready_q = '0;
    assign whiten_prog_alpha_q = '0;
    assign whiten_prog_ceiling_q = '0;
  end

  assign ldl_seq_whiten_valid = (whiten_q == WHITEN_SEND);
  assign ldl_seq_whiten = '{slot: cfg_slot_q, kmin: kmin_q, wp: wp_q};

  // Whitening factor from the reciprocal square root: round_half_up(r * 2^(15 - s)), s = k - kmin
  logic [25:0] wp_root;
  logic [ 5:0] wp_shift;
  logic [25:0] wp_value;

  always_comb begin
    wp_root = {3'b001, recip_whiten_result[22:0]};
    wp_shift = 6'd8 + 6'(port_k_q[recip_whiten_port] - kmin_q) + 6'(8'd127 - recip_whiten_result[30:23]);
    wp_value = (wp_root + (26'd1 << (wp_shift - 6'd1))) >> wp_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q <= '0;
      whiten_done_q <= '0;
    end else begin
      if (whiten_q == WHITEN_CONVERT) whiten_done_q <= '0;
      if (whiten_q == WHITEN_IDLE && jobq_ldl_cfg_valid && cfg_precode) wp_q <= '0;
      if (recip_whiten_done && whiten_q != WHITEN_ALPHA_WAIT) begin
        whiten_done_q <= whiten_done_q + 1'b1;
        if (!cfg_mask_q[recip_whiten_port]) begin
          wp_q[recip_whiten_port] <= '0;
        end else begin
          wp_q[recip_whiten_port] <= (wp_value > 26'(LDL_WP_MAX)) ? LDL_WP_MAX : wp_value[15:0];
        end
      end
    end
  end

endmodule
