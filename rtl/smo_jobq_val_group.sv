// Group table checks of the validation pass.
// Stage 1 checks the four entries of a beat against the per-group rules and
// looks up the layer counts of their UEs, stage 2 adds up the layers of each
// group and the PRBs of each UE and follows the PRB run of each TP UE. Rule 12
// compares those PRB sums with the UE table once the pass is over.
module smo_jobq_val_group
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic val_group_clear,
    input logic val_group_beat,
    input smo_rd_ctl_beat_t val_group_data,
    input logic [4:0] val_group_index,
    input logic val_group_last,
    input logic [6:0] val_group_n_groups,
    input logic [7:0] val_group_n_ues,
    input logic [SMO_MAX_UES-1:0][SMO_LAYER_CNT_W-1:0] val_group_ue_layers,
    input logic [SMO_MAX_UES-1:0] val_group_ue_tp,
    input logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] val_group_ue_prb_total,
    output logic group_val_valid,
    output logic group_val_last,
    output logic group_val_err,
    output logic group_val_fail,
    output logic [7:0] group_val_rule,
    output logic group_val_totals_fail,
    output logic [16:0] group_val_end
);

  localparam int unsigned LANES = SMO_BEAT_BYTES / SMO_GROUP_BYTES;

  // Group table checks, stage 1: per-group rules and UE lookups
  smo_group_t [LANES-1:0]                                         grp_lane;
  logic       [LANES-1:0]                                         grp_present;
  logic       [LANES-1:0][             16:0]                      grp_end;
  logic       [LANES-1:0]                                         grp_fail;
  logic       [LANES-1:0][              7:0]                      grp_rule;
  logic       [LANES-1:0][  SMO_MAX_UES-1:0]                      grp_listed;
  logic       [LANES-1:0][SMO_GROUP_UES-1:0][SMO_LAYER_CNT_W-1:0] grp_layers;
  logic       [     16:0]                                         grp_last_end;
  logic       [     16:0]                                         grp_end_q;

  always_comb begin
    grp_last_end = grp_end_q;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [16:0] previous_end;
      logic [SMO_GROUP_UES-1:0] listed_entry;
      grp_lane[lane] = smo_group_t'(val_group_data.data[lane*128+:128]);
      grp_present[lane] = ({val_group_index, 2'(lane)} < val_group_n_groups);
      grp_end[lane] = 17'(grp_lane[lane].first_prb) + 17'(grp_lane[lane].prb_count);
      previous_end = (lane == 0) ? grp_end_q : grp_end[(lane+LANES-1)%LANES];
      if (grp_present[lane]) begin
        grp_last_end = grp_end[lane];
      end
      for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
        listed_entry[entry] = 8'(entry) < grp_lane[lane].n_ue;
      end
      grp_fail[lane] = 1'b1;
      grp_rule[lane] = SMO_RULE_NONE;
      if (grp_lane[lane].prb_count == 16'd0) begin
        grp_rule[lane] = SMO_RULE_GROUP_NO_PRB;
      end else if (grp_lane[lane].n_ue == 8'd0 || grp_lane[lane].n_ue > 8'(SMO_GROUP_UES)) begin
        grp_rule[lane] = SMO_RULE_GROUP_UE_COUNT;
      end else if (17'(grp_lane[lane].first_prb) < previous_end) begin
        grp_rule[lane] = SMO_RULE_GROUP_ORDER;
      end else if (grp_end[lane] > 17'(SMO_MAX_PRB)) begin
        grp_rule[lane] = SMO_RULE_PRB_RANGE;
      end else begin
        grp_fail[lane] = 1'b0;
        for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
          if (listed_entry[entry] && grp_lane[lane].ue[entry] >= val_group_n_ues) begin
            grp_fail[lane] = 1'b1;
            grp_rule[lane] = SMO_RULE_UE_INDEX;
          end
        end
        if (!grp_fail[lane]) begin
          for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
            for (int other = entry + 1; other < SMO_GROUP_UES; other++) begin
              if (listed_entry[other] && grp_lane[lane].ue[entry] == grp_lane[lane].ue[other]) begin
                grp_fail[lane] = 1'b1;
                grp_rule[lane] = SMO_RULE_UE_REPEATED;
              end
            end
          end
        end
      end
      for (int ue = 0; ue < SMO_MAX_UES; ue++) begin
        grp_listed[lane][ue] = 1'b0;
        for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
          if (listed_entry[entry] && grp_lane[lane].ue[entry] == 8'(ue)) begin
            grp_listed[lane][ue] = 1'b1;
          end
        end
      end
      for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
        grp_layers[lane][entry] = listed_entry[entry] ?
            val_group_ue_layers[grp_lane[lane].ue[entry][SMO_UE_W-1:0]] : '0;
      end
    end
  end

  logic                                                     g1_valid_q;
  logic                                                     g1_last_q;
  logic                                                     g1_err_q;
  logic [LANES-1:0]                                         g1_present_q;
  logic [LANES-1:0]                                         g1_fail_q;
  logic [LANES-1:0][              7:0]                      g1_rule_q;
  logic [LANES-1:0][  SMO_MAX_UES-1:0]                      g1_listed_q;
  logic [LANES-1:0][SMO_GROUP_UES-1:0][SMO_LAYER_CNT_W-1:0] g1_layers_q;
  logic [LANES-1:0][    SMO_PRB_W-1:0]                      g1_count_q;
  logic [LANES-1:0][      SMO_PRB_W:0]                      g1_first_q;
  logic [LANES-1:0][      SMO_PRB_W:0]                      g1_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q   <= 1'b0;
      g1_last_q    <= 1'b0;
      g1_err_q     <= 1'b0;
      g1_present_q <= '0;
      g1_fail_q    <= '0;
      g1_rule_q    <= '0;
      g1_listed_q  <= '0;
      g1_layers_q  <= '0;
      g1_count_q   <= '0;
      g1_first_q   <= '0;
      g1_end_q     <= '0;
    end else begin
      g1_valid_q <= val_group_beat;
      if (val_group_beat) begin
        g1_last_q    <= val_group_last;
        g1_err_q     <= val_group_data.err;
        g1_present_q <= grp_present;
        g1_fail_q    <= grp_fail & grp_present;
        g1_rule_q    <= grp_rule;
        g1_listed_q  <= grp_listed;
        g1_layers_q  <= grp_layers;
        for (int lane = 0; lane < LANES; lane++) begin
          g1_count_q[lane] <= grp_lane[lane].prb_count[SMO_PRB_W-1:0];
          // Any PRB past 1023 breaks rule 6 as well, so the low bits are enough for rule 25
          g1_first_q[lane] <= grp_lane[lane].first_prb[SMO_PRB_W:0];
          g1_end_q[lane]   <= grp_end[lane][SMO_PRB_W:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_end_q <= '0;
    end else if (val_group_clear) begin
      grp_end_q <= '0;
    end else if (val_group_beat && !val_group_data.err) begin
      grp_end_q <= grp_last_end;
    end
  end

  // Group table checks, stage 2: layer sums and per-UE PRB totals
  logic [      LANES-1:0]              g2_layers_fail;
  logic                                g2_fail;
  logic [            7:0]              g2_rule;
  logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] prb_sum_q;
  logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] prb_sum_next;
  logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] run_end_q;
  logic [SMO_MAX_UES-1:0][SMO_PRB_W:0] run_end_next;
  logic [SMO_MAX_UES-1:0]              run_open_q;
  logic [SMO_MAX_UES-1:0]              run_open_next;
  logic                                run_fail;

  always_comb begin
    g2_fail = 1'b0;
    g2_rule = SMO_RULE_NONE;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SMO_LAYER_CNT_W+2:0] layer_sum;
      layer_sum = '0;
      for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
        layer_sum = layer_sum + (SMO_LAYER_CNT_W + 3)'(g1_layers_q[lane][entry]);
      end
      g2_layers_fail[lane] = g1_present_q[lane] && layer_sum > (SMO_LAYER_CNT_W + 3)'(SMO_LAYERS);
    end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (g1_fail_q[lane]) begin
        g2_fail = 1'b1;
        g2_rule = g1_rule_q[lane];
      end else if (g2_layers_fail[lane]) begin
        g2_fail = 1'b1;
        g2_rule = SMO_RULE_GROUP_LAYERS;
      end
    end
    for (int ue = 0; ue < SMO_MAX_UES; ue++) begin
      prb_sum_next[ue] = prb_sum_q[ue];
      for (int lane = 0; lane < LANES; lane++) begin
        if (g1_present_q[lane] && g1_listed_q[lane][ue]) begin
          prb_sum_next[ue] = prb_sum_next[ue] + (SMO_PRB_W + 1)'(g1_count_q[lane]);
        end
      end
    end

    // Rule 25: a TP UE's next group starts where its last one ended
    run_fail = 1'b0;
    for (int ue = 0; ue < SMO_MAX_UES; ue++) begin
      run_end_next[ue]  = run_end_q[ue];
      run_open_next[ue] = run_open_q[ue];
      for (int lane = 0; lane < LANES; lane++) begin
        if (val_group_ue_tp[ue] && g1_present_q[lane] && g1_listed_q[lane][ue]) begin
          if (run_open_next[ue] && g1_first_q[lane] != run_end_next[ue]) begin
            run_fail = 1'b1;
          end
          run_end_next[ue]  = g1_end_q[lane];
          run_open_next[ue] = 1'b1;
        end
      end
    end
    if (run_fail && !g2_fail) begin
      g2_fail = 1'b1;
      g2_rule = SMO_RULE_TP_RUN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_sum_q  <= '0;
      run_end_q  <= '0;
      run_open_q <= '0;
    end else if (val_group_clear) begin
      prb_sum_q  <= '0;
      run_end_q  <= '0;
      run_open_q <= '0;
    end else if (g1_valid_q && !g1_err_q) begin
      prb_sum_q  <= prb_sum_next;
      run_end_q  <= run_end_next;
      run_open_q <= run_open_next;
    end
  end

  // Rule 12: a UE's PRB total against the groups that list it
  logic totals_fail;

  always_comb begin
    totals_fail = 1'b0;
    for (int ue = 0; ue < SMO_MAX_UES; ue++) begin
      if (8'(ue) < val_group_n_ues && val_group_ue_prb_total[ue] != prb_sum_q[ue]) begin
        totals_fail = 1'b1;
      end
    end
  end

  assign group_val_valid       = g1_valid_q;
  assign group_val_last        = g1_last_q;
  assign group_val_err         = g1_err_q;
  assign group_val_fail        = g2_fail;
  assign group_val_rule        = g2_rule;
  assign group_val_totals_fail = totals_fail;
  assign group_val_end         = grp_end_q;

  // Only the error flag and the data of a beat are used here
  logic unused_group;

  assign unused_group = ^{val_group_data.slot, val_group_data.kind, val_group_data.last};

endmodule
