// Descriptor rules of the validation pass
module smo_jobq_val_desc
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    parameter bit TP = 1'b0
) (
    input smo_desc_t desc_val_desc,
    output logic desc_val_rule_fail,
    output logic [7:0] desc_val_rule,
    output logic desc_val_unsupported,
    output logic desc_val_precode,
    output logic desc_val_tp,
    output logic desc_val_multi_symbol
);

  localparam bit PREC = PRECODER;
  localparam logic [7:0] ALPHA_EXP_MIN = 8'd127;
  localparam logic [7:0] ALPHA_EXP_MAX = 8'd190;

  logic                   precode;
  logic                   tp_job;
  logic                   alpha_bad;
  logic [SMO_SYMBOLS-1:0] symbols;

  // Alpha must lie in [1, 2^64): sign clear, exponent field 127 to 190. The range
  // also keeps out zero, subnormals, infinities and NaNs.
  assign precode = desc_val_desc.mode.job_type == SMO_JOB_PRECODE;
  assign tp_job = desc_val_desc.mode.job_type == SMO_JOB_TP;
  assign alpha_bad = desc_val_desc.noise_base[31] || desc_val_desc.noise_base[30:23] < ALPHA_EXP_MIN ||
      desc_val_desc.noise_base[30:23] > ALPHA_EXP_MAX;
  assign symbols = desc_val_desc.symbol_mask[SMO_SYMBOLS-1:0];

  // First failing rule in the documented order
  always_comb begin
    desc_val_rule_fail = 1'b1;
    desc_val_rule = SMO_RULE_NONE;
    if (desc_val_desc.n_groups == 8'd0 || desc_val_desc.n_groups > 8'(SMO_MAX_GROUPS)) begin
      desc_val_rule = SMO_RULE_GROUP_COUNT;
    end else if (desc_val_desc.n_ues == 8'd0 || desc_val_desc.n_ues > 8'(SMO_MAX_UES)) begin
      desc_val_rule = SMO_RULE_UE_COUNT;
    end else if (desc_val_desc.mode.ssor && desc_val_desc.omega == 8'd0) begin
      desc_val_rule = SMO_RULE_OMEGA;
    end else if (desc_val_desc.mode.ssor &&
                 (desc_val_desc.mode.sweeps == 3'd0 || desc_val_desc.mode.sweeps > 3'd4)) begin
      desc_val_rule = SMO_RULE_SWEEPS;
    end else if (symbols == '0) begin
      desc_val_rule = SMO_RULE_NO_SYMBOL;
    end else if (desc_val_desc.mode.job_type == 2'd3 || (tp_job && !TP)) begin
      desc_val_rule = SMO_RULE_JOB_TYPE;
    end else if (PREC && precode && alpha_bad) begin
      desc_val_rule = SMO_RULE_ALPHA;
    end else if (PREC && precode && desc_val_desc.mode.ssor) begin
      desc_val_rule = SMO_RULE_PRECODE_SSOR;
    end else begin
      desc_val_rule_fail = 1'b0;
    end
  end

  // Without the precoder a precoding job stops after the descriptor rules
  assign desc_val_unsupported = !PREC && precode;
  assign desc_val_precode = PREC && precode;
  assign desc_val_tp = TP && tp_job;
  assign desc_val_multi_symbol = PREC && (symbols & (symbols - 1'b1)) != '0;

  // Addresses and the fields of later steps are not checked here
  logic unused_desc;

  assign unused_desc = ^{desc_val_desc.iq_base, desc_val_desc.chan_base, desc_val_desc.noise_base,
                         desc_val_desc.group_base, desc_val_desc.ue_base, desc_val_desc.report_base,
                         desc_val_desc.iq_stride, desc_val_desc.port_mask, desc_val_desc.symbol_mask,
                         desc_val_desc.mode, desc_val_desc.llr_scale};

endmodule
