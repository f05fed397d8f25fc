// The four complex multiply-accumulate lanes with their operand registers and the tags that follow each
// operation to its result. Lane 3 also takes the scalar service's multiplies and adds in cycles where the
// waiting group leaves it free.
module smo_ldl_lanes
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter int LANE_LAT = 9
) (
    input logic clk,
    input logic rst_n,
    input logic fire,
    // The source addresses of the group are read by smo_ldl
    /* verilator lint_off UNUSEDSIGNAL */
    input ldl_lane_op_t [LDL_LANES-1:0] group_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LDL_LANES-1:0][63:0] rf_lane_c,
    input logic [LDL_LANES-1:0][63:0] rf_lane_a,
    input logic [LDL_LANES-1:0][63:0] rf_lane_b,
    input logic srv_lane_issue,
    input ldl_srv_id_t srv_lane_id,
    input logic [31:0] srv_lane_c,
    input logic [31:0] srv_lane_a,
    input logic [31:0] srv_lane_b,
    output logic [LDL_LANES-1:0][63:0] lane_z,
    output ldl_lane_tag_t [LDL_LANES-1:0] lane_done
);

  localparam logic [31:0] FP_SIGN = 32'h8000_0000;

  logic          [63:0] lane_c_q  [LDL_LANES];
  logic          [63:0] lane_a_q  [LDL_LANES];
  logic          [63:0] lane_b_q  [LDL_LANES];
  logic                 lane_sub_q[LDL_LANES];
  ldl_lane_tag_t        lane_tag_q[LDL_LANES] [LANE_LAT+1];

  for (genvar lane = 0; lane < LDL_LANES; lane++) begin : g_lane
    smo_ldl_cmac u_cmac (
        .clk(clk),
        .c(lane_c_q[lane]),
        .a(lane_a_q[lane]),
        .b(lane_b_q[lane]),
        .subtract(lane_sub_q[lane]),
        .z_s9(lane_z[lane])
    );
    assign lane_done[lane] = lane_tag_q[lane][LANE_LAT];
  end

  // The operand registers load from the group's sources every cycle the group has the lane, without waiting
  // for the scoreboard. Operands of a group that does not fire are never tagged valid.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (group_lane[lane].valid) begin
        lane_c_q[lane]   <= rf_lane_c[lane];
        lane_a_q[lane]   <= rf_lane_a[lane] ^ (group_lane[lane].conj_a ? {FP_SIGN, 32'd0} : 64'd0);
        lane_b_q[lane]   <= rf_lane_b[lane] ^ (group_lane[lane].conj_b ? {FP_SIGN, 32'd0} : 64'd0);
        lane_sub_q[lane] <= group_lane[lane].subtract;
      end else if (lane == LDL_LANES - 1 && srv_lane_issue) begin
        lane_c_q[lane]   <= {32'd0, srv_lane_c};
        lane_a_q[lane]   <= {32'd0, srv_lane_a};
        lane_b_q[lane]   <= {32'd0, srv_lane_b};
        lane_sub_q[lane] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        for (int stage = 0; stage <= LANE_LAT; stage++) begin
          lane_tag_q[lane][stage] <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        lane_tag_q[lane][0] <= '0;
        if (fire && group_lane[lane].valid) begin
          lane_tag_q[lane][0] <= '{
              valid: 1'b1,
              service: 1'b0,
              dst: group_lane[lane].dst,
              srv: '0
          };
        end else if (lane == LDL_LANES - 1 && srv_lane_issue) begin
          lane_tag_q[lane][0] <= '{valid: 1'b1, service: 1'b1, dst: '0, srv: srv_lane_id};
        end
        for (int stage = 1; stage <= LANE_LAT; stage++) begin
          lane_tag_q[lane][stage] <= lane_tag_q[lane][stage-1];
        end
      end
    end
  end

endmodule
