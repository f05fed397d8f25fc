// Burst writer of smo_wr_dma: turns staged runs, report beats and completion entries into AW and
// W entries. A run is read from staging one word a beat and shifted to its memory alignment, so
// each 64-byte beat combines the word just read with the one before it. A run that crosses a 4 KiB
// boundary is sent as two bursts, each with its own response tag. Bursts that come whole from
// smo_wr_dma_tp (grid bursts, intermediate-area bursts, TP LLR bursts and phase-1 pieces) are
// passed through beat by beat and take turns with the runs.
module smo_wr_dma_out
  import smo_pkg::*;
  import smo_wr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tok_valid,
    output logic tok_ready,
    input wr_tok_t tok,
    input logic ctx_valid,
    output logic ctx_ready,
    // The writer takes the slot from the token and the word counts per UE
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_ctx_t ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic stage_rd_en,
    output logic [STAGE_ADDR_W-1:0] stage_rd_addr,
    input smo_beat_t stage_rd_data,
    output stage_ptr_t free_ptr,
    input logic sinr_wr_rpt_valid,
    output logic sinr_wr_rpt_ready,
    input smo_rpt_wr_t sinr_wr_rpt,
    input logic jobq_wr_cpl_valid,
    output logic jobq_wr_cpl_ready,
    input smo_cpl_wr_t jobq_wr_cpl,
    input logic xb_valid,
    output logic xb_ready,
    input wr_xb_t xb,
    output logic aw_push,
    input logic aw_room,
    output smo_addr_t aw_addr,
    output logic [SMO_AXI_LEN_W-1:0] aw_len,
    output logic tag_push,
    input logic tag_room,
    output logic tag_cpl,
    output smo_slot_t tag_slot,
    output logic tag_idft,
    output logic [TAG_BEATS_W-1:0] tag_beats_m1,
    output logic w_push,
    input logic w_room,
    output smo_beat_t w_data,
    output smo_strb_t w_strb,
    output logic w_last,
    output logic llr_eoj_valid,
    output smo_slot_t llr_eoj_slot,
    output smo_status_e llr_eoj_status,
    output logic rpt_done_valid,
    output smo_slot_t rpt_done_slot,
    output logic llr_bytes_valid,
    output smo_slot_t llr_bytes_slot,
    output logic [RUN_BYTES_W-1:0] llr_bytes
);

  localparam int unsigned UES = SMO_GROUP_UES;
  localparam int unsigned BYTES = SMO_BEAT_BYTES;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned UE_W = 4;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_SCAN,
    OUT_GEOM,
    OUT_BEATS,
    OUT_NEXT,
    OUT_GRID
  } out_state_e;

  out_state_e state_q;
  // End-of-job fields of a held token are not needed once it is a symbol token
  /* verilator lint_off UNUSEDSIGNAL */
  wr_tok_t tok_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [UE_W-1:0] ue_q;
  logic [UES-1:0][SYM_OFFSET_W-1:0] sym_offset_q;
  stage_ptr_t free_ptr_q;

  // Run geometry
  smo_addr_t run_addr_q;
  logic [RUN_BYTES_W-1:0] run_bytes_q;
  logic [RUN_WORDS_W-1:0] run_words_q;
  stage_ptr_t run_word_q;
  logic [BEAT_W-1:0] beats_q;
  logic [BEAT_W-1:0] part_beats_q;
  logic [BEAT_W-1:0] beat_q;
  smo_strb_t first_strb_q;
  smo_strb_t last_strb_q;
  logic [5:0] align_q;

  // Item order: a completion entry, then a report item, then a grid burst or an
  // LLR token, which take turns when both wait
  logic single_room;
  logic cpl_go;
  logic rpt_done_go;
  logic rpt_go;
  logic tok_want;
  logic tok_take;
  logic grid_valid;
  logic grid_turn;
  logic grid_start_ready;
  logic grid_fire;
  logic grid_start;

  assign single_room = aw_room && tag_room && w_room;
  assign cpl_go = state_q == OUT_IDLE && jobq_wr_cpl_valid && single_room;
  assign rpt_done_go = state_q == OUT_IDLE && !jobq_wr_cpl_valid && sinr_wr_rpt_valid
      && sinr_wr_rpt.done;
  assign rpt_go = state_q == OUT_IDLE && !jobq_wr_cpl_valid && sinr_wr_rpt_valid
      && !sinr_wr_rpt.done && single_room;
  assign tok_want = state_q == OUT_IDLE && !jobq_wr_cpl_valid && !sinr_wr_rpt_valid && tok_valid
      && (tok.eoj || ctx_valid);
  assign tok_take = tok_want && !(grid_valid && grid_turn);
  assign jobq_wr_cpl_ready = cpl_go;
  assign sinr_wr_rpt_ready = rpt_done_go || rpt_go;
  assign tok_ready = tok_take;

  assign llr_eoj_valid = tok_take && tok.eoj;
  assign llr_eoj_slot = tok.slot;
  assign llr_eoj_status = tok.eoj_status;
  assign rpt_done_valid = rpt_done_go;
  assign rpt_done_slot = sinr_wr_rpt.slot;

  // Whole bursts. Ready does not look at the beat itself: in OUT_IDLE the beat
  // on the port is a first beat, which smo_wr_dma_tp keeps by holding a source
  // until its last beat.
  assign grid_valid = xb_valid;
  assign grid_start_ready = state_q == OUT_IDLE && !jobq_wr_cpl_valid
      && !sinr_wr_rpt_valid && single_room && (grid_turn || !tok_want);
  assign xb_ready = grid_start_ready || (state_q == OUT_GRID && w_room);
  assign grid_fire = grid_valid && xb_ready;
  assign grid_start = grid_fire && state_q == OUT_IDLE;

  // Whole bursts and LLR tokens take turns when both wait
  logic grid_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_turn_q <= 1'b0;
    end else if (grid_start || tok_take) begin
      grid_turn_q <= tok_take;
    end
  end

  assign grid_turn = grid_turn_q;

  // UE scan
  // The stride of the scanned UE is read from the context when the symbol ends
  /* verilator lint_off UNUSEDSIGNAL */
  wr_ue_run_t scan_ue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic scan_end;
  logic scan_emit;
  logic scan_skip;

  assign scan_ue = ctx.ue[ue_q[2:0]];
  assign scan_end = ue_q == UE_W'(UES);
  assign scan_emit = state_q == OUT_SCAN && !scan_end && scan_ue.valid && tok_q.run_mask[ue_q[2:0]];
  assign scan_skip = state_q == OUT_SCAN && !scan_end && scan_ue.valid
      && !tok_q.run_mask[ue_q[2:0]];

  // Beat issue and the one beat in flight from the staging read
  logic beat_issue;
  logic beat_read;
  logic beat_first_part;
  logic beat_second_part;
  logic beat_last;
  logic inflight_q;
  logic inflight_read_q;
  smo_strb_t inflight_strb_q;
  logic inflight_last_q;
  logic [5:0] inflight_align_q;
  smo_beat_t prev_word_q;
  logic [STAGE_ADDR_W-1:0] stage_rd_addr_q;

  assign beat_first_part = beat_q == '0;
  assign beat_second_part = beat_q == part_beats_q && part_beats_q != beats_q;
  assign beat_issue = state_q == OUT_BEATS && w_room
      && (!(beat_first_part || beat_second_part) || (aw_room && tag_room));
  assign beat_read = beat_issue && beat_q < BEAT_W'(run_words_q);
  assign beat_last = beat_q == beats_q - 1'b1;

  assign stage_rd_en = beat_read;
  assign stage_rd_addr = stage_rd_addr_q;

  // Free pointer: words read, and words of runs that are skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
    end else if (beat_read) begin
      free_ptr_q <= free_ptr_q + 1'b1;
    end else if (scan_skip) begin
      free_ptr_q <= free_ptr_q + stage_ptr_t'(scan_ue.words);
    end
  end

  assign free_ptr = free_ptr_q;

  // State machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OUT_IDLE;
      ue_q <= '0;
    end else begin
      unique case (state_q)
        OUT_IDLE: begin
          if (tok_take && !tok.eoj) begin
            state_q <= (tok.words == '0) ? OUT_NEXT : OUT_SCAN;
            ue_q <= '0;
          end else if (grid_start && !xb.last) begin
            state_q <= OUT_GRID;
          end
        end
        OUT_SCAN: begin
          if (scan_end) begin
            state_q <= OUT_NEXT;
          end else if (scan_emit) begin
            state_q <= OUT_GEOM;
          end else begin
            ue_q <= ue_q + 1'b1;
          end
        end
        OUT_GEOM: begin
          state_q <= OUT_BEATS;
        end
        OUT_BEATS: begin
          if (beat_issue && beat_last) begin
            state_q <= OUT_SCAN;
            ue_q <= ue_q + 1'b1;
          end
        end
        OUT_NEXT: begin
          state_q <= OUT_IDLE;
        end
        OUT_GRID: begin
          if (grid_fire && xb.last) begin
            state_q <= OUT_IDLE;
          end
        end
        default: begin
          state_q <= OUT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (tok_take) begin
      tok_q <= tok;
    end
  end

  // Symbol offsets advance by the stride after each staged symbol and clear at the PRB end
  assign ctx_ready = state_q == OUT_NEXT && tok_q.last_prb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_offset_q <= '0;
    end else if (state_q == OUT_NEXT) begin
      for (int u = 0; u < UES; u++) begin
        sym_offset_q[u] <= tok_q.last_prb ? '0
            : sym_offset_q[u] + SYM_OFFSET_W'(ctx.ue[u].sym_stride);
      end
    end
  end

  // Run address, then its beats, 4 KiB split and edge strobes
  always_ff @(posedge clk) begin
    if (scan_emit) begin
      run_addr_q  <= scan_ue.run_addr + smo_addr_t'(sym_offset_q[ue_q[2:0]]);
      run_bytes_q <= scan_ue.run_bytes;
      run_words_q <= scan_ue.words;
      run_word_q  <= tok_q.base + stage_ptr_t'(scan_ue.word_base);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == OUT_GEOM) begin
      logic [RUN_BYTES_W:0] span;
      logic [BEAT_W-1:0] beats;
      logic [6:0] to_boundary;
      logic [6:0] last_end;
      span = (RUN_BYTES_W + 1)'(run_addr_q[5:0]) + (RUN_BYTES_W + 1)'(run_bytes_q);
      beats = BEAT_W'((span + 11'd63) >> 6);
      to_boundary = 7'd64 - 7'(run_addr_q[11:6]);
      last_end = 7'(span - ((RUN_BYTES_W + 1)'(beats - 1'b1) << 6));
      beats_q <= beats;
      part_beats_q <= (7'(beats) > to_boundary) ? BEAT_W'(to_boundary) : beats;
      align_q <= run_addr_q[5:0];
      first_strb_q <= '1 << run_addr_q[5:0];
      last_strb_q <= '1 >> (7'd64 - last_end);
      beat_q <= '0;
    end else if (beat_issue) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // The staging read address is run_word_q + beat_q, kept in a register of
  // its own so that no adder drives the twelve macro address pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_rd_addr_q <= '0;
    end else if (state_q == OUT_GEOM) begin
      stage_rd_addr_q <= STAGE_ADDR_W'(run_word_q);
    end else if (beat_issue) begin
      stage_rd_addr_q <= STAGE_ADDR_W'(run_word_q + stage_ptr_t'(beat_q) + 1'b1);
    end
  end

  // AW entries of the run's bursts
  always_comb begin
    aw_push = 1'b0;
    aw_addr = run_addr_q;
    aw_len = SMO_AXI_LEN_W'(part_beats_q - 1'b1);
    tag_push = 1'b0;
    tag_cpl = 1'b0;
    tag_slot = tok_q.slot;
    tag_idft = 1'b0;
    tag_beats_m1 = '0;
    if (cpl_go) begin
      aw_push  = 1'b1;
      aw_addr  = jobq_wr_cpl.addr;
      aw_len   = '0;
      tag_push = 1'b1;
      tag_cpl  = 1'b1;
    end else if (rpt_go) begin
      aw_push  = 1'b1;
      aw_addr  = sinr_wr_rpt.addr;
      aw_len   = '0;
      tag_push = 1'b1;
      tag_slot = sinr_wr_rpt.slot;
    end else if (grid_start) begin
      aw_push = 1'b1;
      aw_addr = xb.addr;
      aw_len = xb.len;
      tag_push = 1'b1;
      tag_slot = xb.slot;
      tag_idft = xb.idft;
      tag_beats_m1 = TAG_BEATS_W'(xb.len);
    end else if (beat_issue && beat_first_part) begin
      aw_push  = 1'b1;
      tag_push = 1'b1;
    end else if (beat_issue && beat_second_part) begin
      aw_push  = 1'b1;
      aw_addr  = {run_addr_q[SMO_AXI_ADDR_W-1:12] + 1'b1, 12'd0};
      aw_len   = SMO_AXI_LEN_W'(BEAT_W'(beats_q - part_beats_q - 1'b1));
      tag_push = 1'b1;
    end
  end

  // Byte counts: a run's length, or the LLR bytes of a whole-burst beat. Such a
  // beat is counted a cycle after its handshake to keep the ready path out of
  // the slot byte adders. It never meets a run's count, because OUT_GEOM follows
  // OUT_SCAN and a whole-burst beat is taken only in OUT_IDLE or OUT_GRID.
  logic run_count;
  logic grid_count;
  logic grid_count_q;
  smo_slot_t grid_count_slot_q;
  logic [6:0] grid_count_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_count_q <= 1'b0;
    end else begin
      grid_count_q <= grid_fire && xb.bytes != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_fire) begin
      grid_count_slot_q  <= xb.slot;
      grid_count_bytes_q <= xb.bytes;
    end
  end

  assign grid_count = grid_count_q;
  assign run_count = state_q == OUT_GEOM;
  assign llr_bytes_valid = run_count || grid_count;
  assign llr_bytes_slot = grid_count ? grid_count_slot_q : tok_q.slot;
  assign llr_bytes = grid_count ? RUN_BYTES_W'(grid_count_bytes_q) : run_bytes_q;

  // Beat in flight: strobes and last flag travel with the staging read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= beat_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_issue) begin
      smo_strb_t strb;
      strb = '1;
      if (beat_first_part) begin
        strb = strb & first_strb_q;
      end
      if (beat_last) begin
        strb = strb & last_strb_q;
      end
      inflight_strb_q  <= strb;
      inflight_last_q  <= beat_last || beat_q == part_beats_q - 1'b1;
      inflight_read_q  <= beat_read;
      inflight_align_q <= align_q;
    end
  end

  smo_beat_t current_word;
  smo_beat_t run_beat;

  assign current_word = inflight_read_q ? stage_rd_data : '0;
  assign run_beat = smo_beat_t'({current_word, prev_word_q} >> (8 * (BYTES - int'(inflight_align_q))));

  always_ff @(posedge clk) begin
    if (inflight_q) begin
      prev_word_q <= current_word;
    end
  end

  // W entries
  always_comb begin
    w_push = inflight_q || cpl_go || rpt_go || grid_fire;
    w_data = inflight_align_q == '0 ? current_word : run_beat;
    w_strb = inflight_strb_q;
    w_last = inflight_last_q;
    if (cpl_go) begin
      w_data = smo_beat_t'(jobq_wr_cpl.entry);
      w_strb = '1;
      w_last = 1'b1;
    end else if (rpt_go) begin
      w_data = sinr_wr_rpt.data;
      w_strb = sinr_wr_rpt.strb;
      w_last = 1'b1;
    end else if (grid_fire) begin
      w_data = xb.data;
      w_strb = xb.strb;
      w_last = xb.last;
    end
  end

endmodule
