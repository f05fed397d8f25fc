// Proof harness for the read fences of smo_idft: the solver picks one beat of the address space, and the
// harness keeps its own record of the job's intermediate writes to it and of their acknowledgements
module smo_idft_formal
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_tp_sizes_pkg::*;
  import smo_idft_pkg::*;
#(
    // Size index of N = 6 (M1 = 12, M2 = 6), the only size the proof's packages hold
    parameter logic [SMO_TP_SIZE_IDX_W-1:0] SIZE = 6'd5,
    // Scratch area whose intermediate half crosses 4 KiB after four beats
    parameter logic [SMO_AXI_ADDR_W-1:0] AREA = SMO_AXI_ADDR_W'('hd80)
) (
    input logic clk,
    input logic rst_n,

    input logic             [SMO_AXI_ADDR_W-7:0] track_pick,
    input logic                                  seq_idft_go_valid,
    input smo_tp_go_t                            seq_idft_go,
    input logic                                  jobq_idft_cmd_valid,
    input smo_tp_cmd_t                           jobq_idft_cmd,
    input logic                                  sinr_idft_scal_valid,
    input smo_tp_scal_t                          sinr_idft_scal,
    input logic                                  hand_over,
    input logic                                  seq_idft_sample_ready,
    input logic                                  seq_idft_done_ready,
    input logic                                  p1_rise,
    input logic             [  SMO_TP_ACK_W-1:0] ack_next,
    input logic                                  p1_other,
    input logic             [  SMO_TP_ACK_W-1:0] ack_other,
    input logic                                  wr_idft_beat_ready,
    input logic                                  rd_idft_req_ready,
    input logic                                  rd_idft_beat_valid,
    input smo_scr_rd_beat_t                      rd_idft_beat,
    input logic                                  tile_idft_idle,
    input smo_word8_t                            tile_idft_rd_data,
    input smo_cacc_t        [ SMO_CMAC_ROWS-1:0] res_row_sum,
    input smo_cint16_t      [ SMO_CMAC_COLS-1:0] res_white
);

  localparam int unsigned BEAT_W = SMO_AXI_ADDR_W - 6;
  localparam int unsigned PENDING_W = 12;

  // Unit under proof
  logic idft_jobq_cmd_ready;
  logic idft_sinr_scal_ready;
  logic idft_seq_go_ready;
  logic idft_seq_op_valid;
  logic seq_idft_op_ready;
  smo_cmac_op_t idft_seq_op;
  smo_cmac_res_t cmac_idft_res;
  logic idft_seq_busy;
  logic idft_seq_sample_valid;
  smo_dm_in_t idft_seq_sample;
  logic idft_seq_done_valid;
  smo_slot_t idft_seq_done;
  logic [SMO_SLOTS-1:0] wr_idft_p1_done;
  logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats;
  logic idft_wr_beat_valid;
  smo_grid_beat_t idft_wr_beat;
  logic idft_rd_req_valid;
  smo_scr_rd_req_t idft_rd_req;
  logic idft_rd_beat_ready;
  logic idft_tile_own;
  logic idft_tile_rd_en;
  logic [SMO_IDFT_TILE_ADDR_W-1:0] idft_tile_rd_addr;
  logic idft_tile_wr_en;
  logic [SMO_IDFT_TILE_ADDR_W-1:0] idft_tile_wr_addr;
  smo_word8_t idft_tile_wr_data;

  smo_idft u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .jobq_idft_cmd_valid  (jobq_idft_cmd_valid),
      .idft_jobq_cmd_ready  (idft_jobq_cmd_ready),
      .jobq_idft_cmd        (jobq_idft_cmd),
      .sinr_idft_scal_valid (sinr_idft_scal_valid),
      .idft_sinr_scal_ready (idft_sinr_scal_ready),
      .sinr_idft_scal       (sinr_idft_scal),
      .seq_idft_go_valid    (seq_idft_go_valid),
      .idft_seq_go_ready    (idft_seq_go_ready),
      .seq_idft_go          (seq_idft_go),
      .idft_seq_op_valid    (idft_seq_op_valid),
      .seq_idft_op_ready    (seq_idft_op_ready),
      .idft_seq_op          (idft_seq_op),
      .cmac_idft_res        (cmac_idft_res),
      .idft_seq_busy        (idft_seq_busy),
      .idft_seq_sample_valid(idft_seq_sample_valid),
      .seq_idft_sample_ready(seq_idft_sample_ready),
      .idft_seq_sample      (idft_seq_sample),
      .idft_seq_done_valid  (idft_seq_done_valid),
      .seq_idft_done_ready  (seq_idft_done_ready),
      .idft_seq_done        (idft_seq_done),
      .wr_idft_p1_done      (wr_idft_p1_done),
      .wr_idft_ack_beats    (wr_idft_ack_beats),
      .idft_wr_beat_valid   (idft_wr_beat_valid),
      .wr_idft_beat_ready   (wr_idft_beat_ready),
      .idft_wr_beat         (idft_wr_beat),
      .idft_rd_req_valid    (idft_rd_req_valid),
      .rd_idft_req_ready    (rd_idft_req_ready),
      .idft_rd_req          (idft_rd_req),
      .rd_idft_beat_valid   (rd_idft_beat_valid),
      .idft_rd_beat_ready   (idft_rd_beat_ready),
      .rd_idft_beat         (rd_idft_beat),
      .idft_tile_own        (idft_tile_own),
      .tile_idft_idle       (tile_idft_idle),
      .idft_tile_rd_en      (idft_tile_rd_en),
      .idft_tile_rd_addr    (idft_tile_rd_addr),
      .tile_idft_rd_data    (tile_idft_rd_data),
      .idft_tile_wr_en      (idft_tile_wr_en),
      .idft_tile_wr_addr    (idft_tile_wr_addr),
      .idft_tile_wr_data    (idft_tile_wr_data)
  );

  logic started_q = 1'b0;
  logic go_take;
  logic done_take;
  logic wr_take;
  logic rd_take;
  logic beat_take;

  assign go_take   = seq_idft_go_valid && idft_seq_go_ready;
  assign done_take = idft_seq_done_valid && seq_idft_done_ready;
  assign wr_take   = idft_wr_beat_valid && wr_idft_beat_ready;
  assign rd_take   = idft_rd_req_valid && rd_idft_req_ready;
  assign beat_take = rd_idft_beat_valid && idft_rd_beat_ready;

  // Job of the unit, from its go to its done
  logic job_q;
  smo_slot_t job_slot_q;
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= 1'b0;
      job_slot_q <= '0;
      held_q <= 1'b0;
    end else begin
      if (go_take) begin
        job_q <= 1'b1;
        job_slot_q <= seq_idft_go.slot;
      end else if (done_take) begin
        job_q <= 1'b0;
      end
      if (done_take) begin
        held_q <= 1'b0;
      end else if (job_q && hand_over) begin
        held_q <= 1'b1;
      end
    end
  end

  // The sequencer hands the array over once after go and keeps it ready until done
  assign seq_idft_op_ready = held_q;

  // Array results at the array's own latencies, with the tag of the operation and free data
  typedef struct packed {
    logic valid;
    smo_cmac_mode_e mode;
    logic last;
    logic [SMO_IDFT_TAG_W-1:0] tag;
  } stage_t;

  stage_t stage_q[1:SMO_CMAC_SUM_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= SMO_CMAC_SUM_LAT; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      stage_q[1].valid <= idft_seq_op_valid && seq_idft_op_ready;
      stage_q[1].mode  <= idft_seq_op.mode;
      stage_q[1].last  <= idft_seq_op.last;
      stage_q[1].tag   <= idft_seq_op.tag[SMO_IDFT_TAG_W-1:0];
      for (int s = 2; s <= SMO_CMAC_SUM_LAT; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  always_comb begin
    cmac_idft_res = '0;
    cmac_idft_res.valid = stage_q[SMO_CMAC_SUM_LAT].valid && stage_q[SMO_CMAC_SUM_LAT].last &&
        stage_q[SMO_CMAC_SUM_LAT].mode == SMO_CMAC_APPLY;
    cmac_idft_res.tag = SMO_CMAC_TAG_W'(stage_q[SMO_CMAC_SUM_LAT].tag);
    cmac_idft_res.row_sum = res_row_sum;
    cmac_idft_res.white_valid = stage_q[SMO_CMAC_WHITE_LAT].valid &&
        stage_q[SMO_CMAC_WHITE_LAT].mode == SMO_CMAC_WHITEN;
    cmac_idft_res.white_tag = SMO_CMAC_TAG_W'(stage_q[SMO_CMAC_WHITE_LAT].tag);
    cmac_idft_res.white = res_white;
  end

  // Our record of the job's intermediate writes: the beats taken, where the burst goes on, and the count
  // that must be acknowledged before the tracked beat may be read
  logic [BEAT_W-1:0] track_q;
  logic [SMO_TP_ACK_W-1:0] sent_q;
  logic [BEAT_W-1:0] wr_next_q;
  logic [BEAT_W-1:0] wr_beat;
  logic written_q;
  logic [SMO_TP_ACK_W-1:0] need_q;
  logic [SMO_TP_ACK_W-1:0] ack_q;
  logic p1_q;

  assign wr_beat = idft_wr_beat.first ? idft_wr_beat.addr[SMO_AXI_ADDR_W-1:6] : wr_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= track_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      wr_next_q <= '0;
      written_q <= 1'b0;
      need_q <= '0;
      ack_q <= '0;
      p1_q <= 1'b0;
    end else if (go_take) begin
      sent_q <= '0;
      written_q <= 1'b0;
      need_q <= '0;
      ack_q <= '0;
      p1_q <= p1_rise;
    end else begin
      ack_q <= ack_next;
      p1_q  <= p1_q || p1_rise;
      if (wr_take) begin
        sent_q <= sent_q + 1'b1;
        wr_next_q <= wr_beat + 1'b1;
        if (wr_beat == track_q) begin
          written_q <= 1'b1;
          need_q <= sent_q + 1'b1;
        end
      end
    end
  end

  // The write DMA's levels for the job's slot are ours, those of the other slot are free
  always_comb begin
    wr_idft_p1_done   = '0;
    wr_idft_ack_beats = '0;
    for (int s = 0; s < SMO_SLOTS; s++) begin
      wr_idft_p1_done[s]   = smo_slot_t'(s) == job_slot_q ? p1_q : p1_other;
      wr_idft_ack_beats[s] = smo_slot_t'(s) == job_slot_q ? ack_q : ack_other;
    end
  end

  // Scratch beats of the job's slot come only for beats requested
  logic [PENDING_W-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q +
          (rd_take && !idft_rd_req.empty ? PENDING_W'(idft_rd_req.beats_m1) + 1'b1 : '0) -
          PENDING_W'(beat_take && rd_idft_beat.slot == job_slot_q);
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_n);
    end else begin
      m_reset_once : assume (rst_n);
    end
    if (rst_n) begin
      // The job starts at once and is not cancelled, so that the depth goes to its reads
      m_start_now :
      assume (seq_idft_go_valid && !seq_idft_go.cancel && jobq_idft_cmd_valid && sinr_idft_scal_valid);
      m_array_now : assume (hand_over && tile_idft_idle);
      m_cmd_size : assume (jobq_idft_cmd.size == SIZE);
      m_cmd_symbols : assume (jobq_idft_cmd.n_symbols == 4'd1);
      m_cmd_slot : assume (jobq_idft_cmd.slot == job_slot_q);
      m_cmd_area : assume (jobq_idft_cmd.area == AREA);
      m_scal_slot : assume (sinr_idft_scal.slot == job_slot_q);
      // The first job of its slot after reset flips the tag to 1
      m_scal_tag : assume (sinr_idft_scal.job_tag == 1'b1);
      // Acknowledgements rise, and only for beats the unit has sent
      m_ack_rise : assume (ack_next >= ack_q);
      m_ack_sent : assume (ack_next <= sent_q);
      m_beat_requested :
      assume (!rd_idft_beat_valid || rd_idft_beat.slot != job_slot_q || pending_q != '0);
      m_pending_room : assume (pending_q < PENDING_W'(1024));
    end
  end

  // Properties
  logic [BEAT_W-1:0] rd_offset;
  logic rd_tracked;
  assign rd_offset = track_q - idft_rd_req.addr[SMO_AXI_ADDR_W-1:6];
  assign rd_tracked = idft_rd_req_valid && !idft_rd_req.empty &&
      rd_offset < BEAT_W'(idft_rd_req.beats_m1) + 1'b1;

  always_comb begin
    if (rst_n) begin
      a_read_own_slot : assert (!idft_rd_req_valid || idft_rd_req.slot == job_slot_q);
      a_read_after_p1 : assert (!idft_rd_req_valid || idft_rd_req.empty || p1_q);
      a_read_after_ack : assert (!rd_tracked || !written_q || ack_q >= need_q);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      c_pass1_read : cover (rd_take && !idft_rd_req.empty && !u_dut.pass2_q);
      c_intermediate_write : cover (wr_take && wr_beat == track_q);
      c_pass2_read_acked : cover (rd_take && rd_tracked && written_q && ack_q == need_q);
    end
  end

endmodule
