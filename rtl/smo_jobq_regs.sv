// Register file of the job queue behind the AXI4-Lite port.
// AW and W are each held in a one-entry register and the write commits when
// both are present and the B channel is free; reads take one cycle. The block
// owns the descriptor and completion ring pointers, the interrupt causes,
// the error log and the performance counters.
module smo_jobq_regs
  import smo_pkg::*;
  import smo_jobq_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    parameter logic [7:0] RELEASE_MINOR = JOBQ_RELEASE_MINOR,
    parameter logic [7:0] RELEASE_PATCH = JOBQ_RELEASE_PATCH
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               s_axil_awvalid,
    output logic                               s_axil_awready,
    input  logic        [ SMO_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                               s_axil_wvalid,
    output logic                               s_axil_wready,
    input  logic        [ SMO_AXIL_DATA_W-1:0] s_axil_wdata,
    output logic                               s_axil_bvalid,
    input  logic                               s_axil_bready,
    output logic        [                 1:0] s_axil_bresp,
    input  logic                               s_axil_arvalid,
    output logic                               s_axil_arready,
    input  logic        [ SMO_AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                               s_axil_rvalid,
    input  logic                               s_axil_rready,
    output logic        [ SMO_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic        [                 1:0] s_axil_rresp,
    output logic                               irq,
    output logic                               regs_enable,
    output logic                               regs_halted,
    output smo_addr_t                          regs_desc_base,
    output logic        [      JOBQ_PTR_W-1:0] regs_desc_head,
    output logic                               regs_desc_pending,
    output smo_addr_t                          regs_cpl_base,
    output logic        [      JOBQ_PTR_W-1:0] regs_cpl_tail,
    output logic                               regs_cpl_full,
    input  logic                               core_desc_advance,
    input  logic                               core_cpl_advance,
    input  smo_status_e                        core_cpl_status,
    input  logic        [                 7:0] core_cpl_detail,
    input  logic        [SMO_DESC_INDEX_W-1:0] core_cpl_desc_index,
    input  logic                               core_fatal,
    input  logic                               core_idle,
    input  logic        [                 1:0] core_jobs_held,
    input  logic                               seq_jobq_array_busy
);

  localparam int unsigned WORD_W = SMO_AXIL_ADDR_W - 2;
  localparam logic [3:0] SIZE_MAX = 4'(SMO_RING_LOG2_MAX);

  // Ring pointer helpers: pointers are {wrap, index} with the wrap bit at
  // position size, as software writes them
  function automatic logic [JOBQ_PTR_W-1:0] ring_join(
      input logic wrap, input logic [JOBQ_RING_W-1:0] index, input logic [3:0] size);
    logic [JOBQ_PTR_W-1:0] value;
    value = {1'b0, index};
    value = value | (JOBQ_PTR_W'(wrap) << size);
    return value;
  endfunction

  function automatic logic [JOBQ_PTR_W-1:0] ring_mask(input logic [3:0] size);
    return JOBQ_PTR_W'((JOBQ_PTR_W + 1)'(2) << size) - 1'b1;
  endfunction

  function automatic logic [JOBQ_PTR_W:0] ring_entries(input logic [3:0] size);
    return (JOBQ_PTR_W + 1)'(1) << size;
  endfunction

  function automatic logic index_fits(input logic [JOBQ_RING_W-1:0] index, input logic [3:0] size);
    return (index >> size) == '0;
  endfunction

  // Register state
  logic                            ready_en_q;
  logic                            enable_q;
  logic                            halted_q;
  logic [               31:6]      desc_base_lo_q;
  logic [               15:0]      desc_base_hi_q;
  logic [                3:0]      desc_size_q;
  logic [    JOBQ_RING_W-1:0]      desc_tail_index_q;
  logic                            desc_tail_wrap_q;
  logic [    JOBQ_RING_W-1:0]      desc_head_index_q;
  logic                            desc_head_wrap_q;
  logic [               31:6]      cpl_base_lo_q;
  logic [               15:0]      cpl_base_hi_q;
  logic [                3:0]      cpl_size_q;
  logic [    JOBQ_RING_W-1:0]      cpl_tail_index_q;
  logic                            cpl_tail_wrap_q;
  logic [    JOBQ_RING_W-1:0]      cpl_head_index_q;
  logic                            cpl_head_wrap_q;
  logic [      SMO_IRQ_W-1:0]      irq_status_q;
  logic [      SMO_IRQ_W-1:0]      irq_enable_q;
  logic [               31:0]      err_log_q;
  logic [               31:0]      perf_busy_q;
  logic [               31:0]      perf_array_q;

  // Write channel holding registers
  logic                            aw_valid_q;
  logic [SMO_AXIL_ADDR_W-1:0]      aw_addr_q;
  logic                            w_valid_q;
  logic [SMO_AXIL_DATA_W-1:0]      w_data_q;
  logic [                1:0]      b_count_q;
  logic [                1:0][1:0] b_resp_q;
  logic                            r_valid_q;
  logic [SMO_AXIL_DATA_W-1:0]      r_data_q;
  logic [                1:0]      r_resp_q;
  logic                            wr_fire;
  logic                            rd_fire;

  // Two write responses can wait, so a write commits without looking at bready
  assign wr_fire        = aw_valid_q && w_valid_q && b_count_q != 2'd2;
  assign rd_fire        = s_axil_arvalid && s_axil_arready;
  assign s_axil_awready = ready_en_q && (!aw_valid_q || wr_fire);
  assign s_axil_wready  = ready_en_q && (!w_valid_q || wr_fire);
  assign s_axil_arready = ready_en_q && (!r_valid_q || s_axil_rready);
  assign s_axil_bvalid  = b_count_q != 2'd0;
  assign s_axil_bresp   = b_resp_q[0];
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  // Ready outputs stay low for the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= s_axil_awaddr;
    end else if (wr_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      w_valid_q <= 1'b1;
      w_data_q  <= s_axil_wdata;
    end else if (wr_fire) begin
      w_valid_q <= 1'b0;
    end
  end

  // Write decode
  logic [WORD_W-1:0] wr_word;
  logic              wr_mapped;
  logic              ring_writable;
  logic              wr_ctrl;
  logic              wr_desc_base_lo;
  logic              wr_desc_base_hi;
  logic              wr_desc_size;
  logic              wr_desc_tail;
  logic              wr_cpl_base_lo;
  logic              wr_cpl_base_hi;
  logic              wr_cpl_size;
  logic              wr_cpl_head;
  logic              wr_irq_enable;
  logic              wr_irq_clear;
  logic              wr_err_log;
  logic              wr_perf_ctrl;

  assign wr_word       = aw_addr_q[SMO_AXIL_ADDR_W-1:2];
  assign ring_writable = !enable_q && core_idle;

  function automatic logic word_is(input logic [WORD_W-1:0] word,
                                   input logic [SMO_AXIL_ADDR_W-1:0] offset);
    return {word, 2'b00} == offset;
  endfunction

  always_comb begin
    wr_mapped = 1'b0;
    unique case (1'b1)
      word_is(
          wr_word, SMO_REG_ID
      ), word_is(
          wr_word, SMO_REG_BUILD
      ), word_is(
          wr_word, SMO_REG_CTRL
      ), word_is(
          wr_word, SMO_REG_STATUS
      ), word_is(
          wr_word, SMO_REG_DESC_BASE_LO
      ), word_is(
          wr_word, SMO_REG_DESC_BASE_HI
      ), word_is(
          wr_word, SMO_REG_DESC_SIZE
      ), word_is(
          wr_word, SMO_REG_DESC_TAIL
      ), word_is(
          wr_word, SMO_REG_DESC_HEAD
      ), word_is(
          wr_word, SMO_REG_CPL_BASE_LO
      ), word_is(
          wr_word, SMO_REG_CPL_BASE_HI
      ), word_is(
          wr_word, SMO_REG_CPL_SIZE
      ), word_is(
          wr_word, SMO_REG_CPL_TAIL
      ), word_is(
          wr_word, SMO_REG_CPL_HEAD
      ), word_is(
          wr_word, SMO_REG_IRQ_STATUS
      ), word_is(
          wr_word, SMO_REG_IRQ_ENABLE
      ), word_is(
          wr_word, SMO_REG_IRQ_CLEAR
      ), word_is(
          wr_word, SMO_REG_ERR_LOG
      ), word_is(
          wr_word, SMO_REG_PERF_BUSY
      ), word_is(
          wr_word, SMO_REG_PERF_ARRAY
      ), word_is(
          wr_word, SMO_REG_PERF_CTRL
      ):
      wr_mapped = 1'b1;
      default: wr_mapped = 1'b0;
    endcase
  end

  assign wr_ctrl         = wr_fire && word_is(wr_word, SMO_REG_CTRL);
  assign wr_desc_base_lo = wr_fire && word_is(wr_word, SMO_REG_DESC_BASE_LO) && ring_writable;
  assign wr_desc_base_hi = wr_fire && word_is(wr_word, SMO_REG_DESC_BASE_HI) && ring_writable;
  assign wr_desc_size    = wr_fire && word_is(wr_word, SMO_REG_DESC_SIZE) && ring_writable;
  assign wr_desc_tail    = wr_fire && word_is(wr_word, SMO_REG_DESC_TAIL);
  assign wr_cpl_base_lo  = wr_fire && word_is(wr_word, SMO_REG_CPL_BASE_LO) && ring_writable;
  assign wr_cpl_base_hi  = wr_fire && word_is(wr_word, SMO_REG_CPL_BASE_HI) && ring_writable;
  assign wr_cpl_size     = wr_fire && word_is(wr_word, SMO_REG_CPL_SIZE) && ring_writable;
  assign wr_cpl_head     = wr_fire && word_is(wr_word, SMO_REG_CPL_HEAD);
  assign wr_irq_enable   = wr_fire && word_is(wr_word, SMO_REG_IRQ_ENABLE);
  assign wr_irq_clear    = wr_fire && word_is(wr_word, SMO_REG_IRQ_CLEAR);
  assign wr_err_log      = wr_fire && word_is(wr_word, SMO_REG_ERR_LOG);
  assign wr_perf_ctrl    = wr_fire && word_is(wr_word, SMO_REG_PERF_CTRL);

  // Doorbell and completion head checks
  logic [JOBQ_PTR_W-1:0] desc_head_ptr;
  logic [JOBQ_PTR_W-1:0] desc_tail_ptr;
  logic [JOBQ_PTR_W-1:0] desc_new_tail_ptr;
  logic [JOBQ_PTR_W-1:0] desc_mask;
  logic [JOBQ_PTR_W-1:0] desc_occupancy;
  logic [JOBQ_PTR_W-1:0] desc_new_occupancy;
  logic                  doorbell_ok;
  logic [JOBQ_PTR_W-1:0] cpl_head_ptr;
  logic [JOBQ_PTR_W-1:0] cpl_tail_ptr;
  logic [JOBQ_PTR_W-1:0] cpl_new_head_ptr;
  logic [JOBQ_PTR_W-1:0] cpl_mask;
  logic [JOBQ_PTR_W-1:0] cpl_occupancy;
  logic [JOBQ_PTR_W-1:0] cpl_head_step;
  logic                  cpl_head_ok;
  logic                  ring_error;

  assign desc_head_ptr = ring_join(desc_head_wrap_q, desc_head_index_q, desc_size_q);
  assign desc_tail_ptr = ring_join(desc_tail_wrap_q, desc_tail_index_q, desc_size_q);
  assign desc_new_tail_ptr = ring_join(w_data_q[16], w_data_q[JOBQ_RING_W-1:0], desc_size_q);
  assign desc_mask = ring_mask(desc_size_q);
  assign desc_occupancy = (desc_tail_ptr - desc_head_ptr) & desc_mask;
  assign desc_new_occupancy = (desc_new_tail_ptr - desc_head_ptr) & desc_mask;
  assign doorbell_ok = index_fits(
      w_data_q[JOBQ_RING_W-1:0], desc_size_q
  ) && (desc_new_occupancy >= desc_occupancy) &&
      ((JOBQ_PTR_W + 1)'(desc_new_occupancy) <= ring_entries(
      desc_size_q
  ));

  assign cpl_head_ptr = ring_join(cpl_head_wrap_q, cpl_head_index_q, cpl_size_q);
  assign cpl_tail_ptr = ring_join(cpl_tail_wrap_q, cpl_tail_index_q, cpl_size_q);
  assign cpl_new_head_ptr = ring_join(w_data_q[16], w_data_q[JOBQ_RING_W-1:0], cpl_size_q);
  assign cpl_mask = ring_mask(cpl_size_q);
  assign cpl_occupancy = (cpl_tail_ptr - cpl_head_ptr) & cpl_mask;
  assign cpl_head_step = (cpl_new_head_ptr - cpl_head_ptr) & cpl_mask;
  assign cpl_head_ok = index_fits(
      w_data_q[JOBQ_RING_W-1:0], cpl_size_q
  ) && (cpl_head_step <= cpl_occupancy);

  assign ring_error = (wr_desc_tail && !doorbell_ok) || (wr_cpl_head && !cpl_head_ok);

  // Control and base registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (wr_ctrl) begin
      enable_q <= w_data_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (core_fatal) begin
      halted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_base_lo_q <= '0;
      desc_base_hi_q <= '0;
      cpl_base_lo_q  <= '0;
      cpl_base_hi_q  <= '0;
      desc_size_q    <= '0;
      cpl_size_q     <= '0;
    end else begin
      if (wr_desc_base_lo) begin
        desc_base_lo_q <= w_data_q[31:6];
      end
      if (wr_desc_base_hi) begin
        desc_base_hi_q <= w_data_q[15:0];
      end
      if (wr_cpl_base_lo) begin
        cpl_base_lo_q <= w_data_q[31:6];
      end
      if (wr_cpl_base_hi) begin
        cpl_base_hi_q <= w_data_q[15:0];
      end
      if (wr_desc_size) begin
        desc_size_q <= (w_data_q[3:0] > SIZE_MAX) ? SIZE_MAX : w_data_q[3:0];
      end
      if (wr_cpl_size) begin
        cpl_size_q <= (w_data_q[3:0] > SIZE_MAX) ? SIZE_MAX : w_data_q[3:0];
      end
    end
  end

  // Descriptor ring pointers
  logic [JOBQ_PTR_W:0] desc_head_next_index;

  assign desc_head_next_index = {2'b00, desc_head_index_q} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_tail_index_q <= '0;
      desc_tail_wrap_q  <= 1'b0;
      desc_head_index_q <= '0;
      desc_head_wrap_q  <= 1'b0;
    end else if (wr_desc_size) begin
      desc_tail_index_q <= '0;
      desc_tail_wrap_q  <= 1'b0;
      desc_head_index_q <= '0;
      desc_head_wrap_q  <= 1'b0;
    end else begin
      if (wr_desc_tail && doorbell_ok) begin
        desc_tail_index_q <= w_data_q[JOBQ_RING_W-1:0];
        desc_tail_wrap_q  <= w_data_q[16];
      end
      if (core_desc_advance) begin
        if (desc_head_next_index == ring_entries(desc_size_q)) begin
          desc_head_index_q <= '0;
          desc_head_wrap_q  <= !desc_head_wrap_q;
        end else begin
          desc_head_index_q <= desc_head_next_index[JOBQ_RING_W-1:0];
        end
      end
    end
  end

  // Completion ring pointers
  logic [JOBQ_PTR_W:0] cpl_tail_next_index;

  assign cpl_tail_next_index = {2'b00, cpl_tail_index_q} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_tail_index_q <= '0;
      cpl_tail_wrap_q  <= 1'b0;
      cpl_head_index_q <= '0;
      cpl_head_wrap_q  <= 1'b0;
    end else if (wr_cpl_size) begin
      cpl_tail_index_q <= '0;
      cpl_tail_wrap_q  <= 1'b0;
      cpl_head_index_q <= '0;
      cpl_head_wrap_q  <= 1'b0;
    end else begin
      if (wr_cpl_head && cpl_head_ok) begin
        cpl_head_index_q <= w_data_q[JOBQ_RING_W-1:0];
        cpl_head_wrap_q  <= w_data_q[16];
      end
      if (core_cpl_advance) begin
        if (cpl_tail_next_index == ring_entries(cpl_size_q)) begin
          cpl_tail_index_q <= '0;
          cpl_tail_wrap_q  <= !cpl_tail_wrap_q;
        end else begin
          cpl_tail_index_q <= cpl_tail_next_index[JOBQ_RING_W-1:0];
        end
      end
    end
  end

  // Interrupt causes: a cause raised in the same cycle as its clear stays set
  logic [SMO_IRQ_W-1:0] irq_set;
  logic [SMO_IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[SMO_IRQ_DONE] = core_cpl_advance;
    irq_set[SMO_IRQ_JOB_ERROR] = core_cpl_advance && (core_cpl_status != SMO_ST_OK);
    irq_set[SMO_IRQ_RING_ERROR] = ring_error;
    irq_set[SMO_IRQ_FATAL] = core_fatal;
    irq_clear = wr_irq_clear ? w_data_q[SMO_IRQ_W-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_irq_enable) begin
      irq_enable_q <= w_data_q[SMO_IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Error log: a job recorded in the cycle of a clearing write stays recorded
  logic        err_record;
  logic [31:0] err_entry;

  assign err_record = core_cpl_advance && (core_cpl_status != SMO_ST_OK) && (!err_log_q[31] || wr_err_log);
  assign err_entry = {1'b1, 2'b00, core_cpl_desc_index, core_cpl_detail, core_cpl_status};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_log_q <= '0;
    end else if (err_record) begin
      err_log_q <= err_entry;
    end else if (wr_err_log) begin
      err_log_q <= '0;
    end
  end

  // Performance counters, cleared by PERF_CTRL bit 0 ahead of counting
  logic        perf_clear;
  logic        array_busy_q;
  logic [31:0] perf_array;

  assign perf_clear = wr_perf_ctrl && w_data_q[0];

  // The array's busy flag comes through smo_seq's grant in the same cycle,
  // so we register it before the count and add it back in perf_array. A read
  // then returns the count of every cycle before it, as without the register,
  // and a busy cycle that meets a clear is still dropped.
  assign perf_array = perf_array_q + 32'(array_busy_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_busy_q <= 1'b0;
    end else begin
      array_busy_q <= seq_jobq_array_busy && !perf_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_busy_q  <= '0;
      perf_array_q <= '0;
    end else if (perf_clear) begin
      perf_busy_q  <= '0;
      perf_array_q <= '0;
    end else begin
      if (core_jobs_held != 2'd0) begin
        perf_busy_q <= perf_busy_q + 1'b1;
      end
      perf_array_q <= perf_array;
    end
  end

  // Write responses, oldest in entry 0
  logic       b_pop;
  logic [1:0] b_resp_new;

  assign b_pop      = s_axil_bvalid && s_axil_bready;
  assign b_resp_new = wr_mapped ? SMO_AXI_RESP_OKAY : SMO_AXI_RESP_SLVERR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q <= '0;
      b_resp_q  <= '0;
    end else begin
      b_count_q <= b_count_q + 2'(wr_fire) - 2'(b_pop);
      if (b_pop) begin
        b_resp_q[0] <= b_resp_q[1];
      end
      if (wr_fire) begin
        b_resp_q[b_count_q-2'(b_pop)] <= b_resp_new;
      end
    end
  end

  // Read data
  logic [         WORD_W-1:0] rd_word;
  logic [SMO_AXIL_DATA_W-1:0] rd_value;
  logic                       rd_mapped;
  logic [SMO_AXIL_DATA_W-1:0] build_value;

  assign rd_word = s_axil_araddr[SMO_AXIL_ADDR_W-1:2];
  assign build_value = {RELEASE_PATCH, JOBQ_RELEASE_MAJOR, RELEASE_MINOR, 7'd0, PRECODER};

  always_comb begin
    rd_value  = '0;
    rd_mapped = 1'b1;
    unique case (1'b1)
      word_is(rd_word, SMO_REG_ID): rd_value = SMO_ID_VALUE;
      word_is(rd_word, SMO_REG_BUILD): rd_value = build_value;
      word_is(rd_word, SMO_REG_CTRL): rd_value = {31'd0, enable_q};
      word_is(rd_word, SMO_REG_STATUS): rd_value = {28'd0, core_jobs_held, halted_q, core_idle};
      word_is(rd_word, SMO_REG_DESC_BASE_LO): rd_value = {desc_base_lo_q, 6'd0};
      word_is(rd_word, SMO_REG_DESC_BASE_HI): rd_value = {16'd0, desc_base_hi_q};
      word_is(rd_word, SMO_REG_DESC_SIZE): rd_value = {28'd0, desc_size_q};
      word_is(
          rd_word, SMO_REG_DESC_TAIL
      ):
      rd_value = {15'd0, desc_tail_wrap_q, 4'd0, desc_tail_index_q};
      word_is(
          rd_word, SMO_REG_DESC_HEAD
      ):
      rd_value = {15'd0, desc_head_wrap_q, 4'd0, desc_head_index_q};
      word_is(rd_word, SMO_REG_CPL_BASE_LO): rd_value = {cpl_base_lo_q, 6'd0};
      word_is(rd_word, SMO_REG_CPL_BASE_HI): rd_value = {16'd0, cpl_base_hi_q};
      word_is(rd_word, SMO_REG_CPL_SIZE): rd_value = {28'd0, cpl_size_q};
      word_is(
          rd_word, SMO_REG_CPL_TAIL
      ):
      rd_value = {15'd0, cpl_tail_wrap_q, 4'd0, cpl_tail_index_q};
      word_is(
          rd_word, SMO_REG_CPL_HEAD
      ):
      rd_value = {15'd0, cpl_head_wrap_q, 4'd0, cpl_head_index_q};
      word_is(rd_word, SMO_REG_IRQ_STATUS): rd_value = {28'd0, irq_status_q};
      word_is(rd_word, SMO_REG_IRQ_ENABLE): rd_value = {28'd0, irq_enable_q};
      word_is(rd_word, SMO_REG_IRQ_CLEAR): rd_value = '0;
      word_is(rd_word, SMO_REG_ERR_LOG): rd_value = err_log_q;
      word_is(rd_word, SMO_REG_PERF_BUSY): rd_value = perf_busy_q;
      word_is(rd_word, SMO_REG_PERF_ARRAY): rd_value = perf_array;
      word_is(rd_word, SMO_REG_PERF_CTRL): rd_value = '0;
      default: rd_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= SMO_AXI_RESP_OKAY;
    end else if (rd_fire) begin
      r_valid_q <= 1'b1;
      r_data_q  <= rd_value;
      r_resp_q  <= rd_mapped ? SMO_AXI_RESP_OKAY : SMO_AXI_RESP_SLVERR;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  // Byte lanes within a register are not decoded
  logic unused_byte_address;

  assign unused_byte_address = ^{s_axil_araddr[1:0], aw_addr_q[1:0]};

  // Core view
  logic [JOBQ_PTR_W:0] cpl_entries;

  assign cpl_entries       = ring_entries(cpl_size_q);
  assign regs_enable       = enable_q;
  assign regs_halted       = halted_q;
  assign regs_desc_base    = {desc_base_hi_q, desc_base_lo_q, 6'd0};
  assign regs_desc_head    = {desc_head_wrap_q, desc_head_index_q};
  assign regs_desc_pending = desc_occupancy != '0;
  assign regs_cpl_base     = {cpl_base_hi_q, cpl_base_lo_q, 6'd0};
  assign regs_cpl_tail     = {cpl_tail_wrap_q, cpl_tail_index_q};
  assign regs_cpl_full     = (JOBQ_PTR_W + 1)'(cpl_occupancy) == cpl_entries;

endmodule
