// Sequencing of smo_ldl: the load of a PRB's Gram entries, the compute, drain and output states, and the context
// of the loading and the running PRB. A precoding PRB takes alpha and recip(alpha) of its slot, and its program
// waits until recip(alpha) is in. The column shifts of a PRB are taken from its first Gram entry and kept until
// its rows of M have left.
module smo_ldl_ctrl
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic seq_ldl_gram_valid,
    output logic seq_ldl_gram_ready,
    // The entry's value and position go to the load path
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_gram_t seq_ldl_gram,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SMO_SLOTS-1:0] whiten_prog_precode_q,
    input logic [SMO_SLOTS-1:0] whiten_prog_ceiling_ready_q,
    input logic [SMO_SLOTS-1:0][31:0] whiten_prog_alpha_q,
    input logic [SMO_SLOTS-1:0][31:0] whiten_prog_ceiling_q,
    input logic prog_busy_q,
    input logic prog_drained,
    input logic output_done,
    output logic gram_accept,
    output logic gram_first,
    output logic prog_start,
    output logic ctrl_compute,
    output logic ctrl_drain,
    output logic ctrl_output,
    output logic [SMO_LAYER_CNT_W-1:0] load_layers_q,
    output logic [31:0] load_diag_addend,
    output smo_slot_t prb_slot_q,
    output logic [SMO_PRB_W-1:0] prb_index_q,
    output logic [SMO_LAYER_CNT_W-1:0] layers_q,
    output smo_layer_ctx_t [SMO_LAYERS-1:0] layer_ctx_q,
    output ldl_col_shift_t col_shift_q,
    output logic prb_precode_q,
    output logic [31:0] prb_floor_q,
    output logic [31:0] prb_ceiling_q
);

  localparam bit PREC = PRECODER;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;

  typedef enum logic [1:0] {
    CTRL_IDLE,
    CTRL_COMPUTE,
    CTRL_DRAIN,
    CTRL_OUTPUT
  } ctrl_e;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_ACTIVE,
    LOAD_FULL
  } load_e;

  ctrl_e                           ctrl_q;
  load_e                           load_q;
  smo_slot_t                       load_slot_q;
  logic           [ SMO_PRB_W-1:0] load_prb_q;
  smo_layer_ctx_t [SMO_LAYERS-1:0] load_ctx_q;
  ldl_col_shift_t                  load_col_shift_q;
  logic                            load_precode;

  assign ctrl_compute = (ctrl_q == CTRL_COMPUTE);
  assign ctrl_drain = (ctrl_q == CTRL_DRAIN);
  assign ctrl_output = (ctrl_q == CTRL_OUTPUT);

  // The next PRB's entries are taken while the current PRB's rows go out
  assign seq_ldl_gram_ready = (load_q == LOAD_ACTIVE) ||
      (load_q == LOAD_IDLE && ctrl_q != CTRL_COMPUTE && ctrl_q != CTRL_DRAIN);
  assign gram_accept = seq_ldl_gram_valid && seq_ldl_gram_ready;
  assign gram_first = gram_accept && (load_q == LOAD_IDLE);

  // Job type and alpha of the loading PRB's slot
  assign load_precode = PREC && whiten_prog_precode_q[load_slot_q];
  assign load_diag_addend = load_precode ? whiten_prog_alpha_q[load_slot_q] : FP_ONE;

  assign prog_start = (ctrl_q == CTRL_IDLE) && (load_q != LOAD_IDLE) &&
      !(load_precode && !whiten_prog_ceiling_ready_q[load_slot_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_IDLE;
      load_q <= LOAD_IDLE;
      load_slot_q <= '0;
      load_prb_q <= '0;
      load_layers_q <= '0;
      load_ctx_q <= '0;
      load_col_shift_q <= '0;
      prb_slot_q <= '0;
      prb_index_q <= '0;
      layers_q <= '0;
      layer_ctx_q <= '0;
      col_shift_q <= '0;
      prb_precode_q <= 1'b0;
      prb_floor_q <= FP_ONE;
      prb_ceiling_q <= FP_ONE;
    end else begin
      if (gram_first) begin
        load_slot_q <= seq_ldl_gram.slot;
        load_prb_q <= seq_ldl_gram.prb;
        load_layers_q <= seq_ldl_gram.n_layers;
        load_ctx_q <= seq_ldl_gram.layer;
        load_col_shift_q <= seq_ldl_gram.col_shift;
      end
      if (prog_start) begin
        prb_slot_q <= load_slot_q;
        prb_index_q <= load_prb_q;
        layers_q <= load_layers_q;
        layer_ctx_q <= load_ctx_q;
        col_shift_q <= load_col_shift_q;
        prb_precode_q <= load_precode;
        prb_floor_q <= load_diag_addend;
        prb_ceiling_q <= load_precode ? whiten_prog_ceiling_q[load_slot_q] : FP_ONE;
      end

      unique case (load_q)
        LOAD_IDLE: if (gram_accept) load_q <= seq_ldl_gram.last ? LOAD_FULL : LOAD_ACTIVE;
        LOAD_ACTIVE: if (gram_accept && seq_ldl_gram.last) load_q <= LOAD_FULL;
        default: ;
      endcase

      unique case (ctrl_q)
        CTRL_IDLE: if (prog_start) ctrl_q <= CTRL_COMPUTE;
        CTRL_COMPUTE: if (!prog_busy_q) ctrl_q <= CTRL_DRAIN;
        CTRL_DRAIN: begin
          if (prog_drained && load_q == LOAD_FULL) begin
            ctrl_q <= CTRL_OUTPUT;
            load_q <= LOAD_IDLE;
          end
        end
        CTRL_OUTPUT: if (output_done) ctrl_q <= CTRL_IDLE;
        default: ctrl_q <= CTRL_IDLE;
      endcase
    end
  end

endmodule
