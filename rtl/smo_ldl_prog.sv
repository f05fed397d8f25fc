// Operation sequence of one PRB's factorization, inverse and per-layer scalars. The generator walks the phases
// of doc/ldl.rst in a fixed order and hands out one group at a time: up to four independent lane operations of
// one phase, or one reciprocal. The issue logic in smo_ldl checks the scoreboard and takes the group.
module smo_ldl_prog
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic       [SMO_LAYER_CNT_W-1:0] layers,
    input  logic                             advance,
    output ldl_group_t                       group_q,
    output logic                             busy_q
);

  typedef logic signed [5:0] coord_t;

  ldl_phase_e       phase_q;
  logic       [3:0] col_q;
  coord_t           x_q;
  coord_t           y_q;

  coord_t           last;
  assign last = coord_t'(layers) - 6'sd1;

  function automatic logic is_recip_phase(input ldl_phase_e phase);
    return phase inside {LDL_PH_RCP, LDL_PH_RCPA, LDL_PH_RCPCL};
  endfunction

  // Loop bounds of a phase. The column-dependent bounds are kept in a register for the current phase, and
  // the bounds that follow x or the layer count are picked by mode, so that the four chained steps of a group
  // only compare and increment.
  typedef enum logic [1:0] {
    BOUND_CONST  = 2'd0,
    BOUND_X      = 2'd1,
    BOUND_X_NEXT = 2'd2,
    BOUND_X_PREV = 2'd3
  } y_mode_e;

  typedef enum logic [1:0] {
    LIMIT_CONST     = 2'd0,
    LIMIT_LAST      = 2'd1,
    LIMIT_LAST_PREV = 2'd2
  } limit_mode_e;

  typedef struct packed {
    logic        recip;
    coord_t      x_lo;
    coord_t      x_hi;
    limit_mode_e x_hi_mode;
    coord_t      y_lo;
    y_mode_e     y_lo_mode;
    coord_t      y_hi;
    y_mode_e     y_hi_mode;
    limit_mode_e y_hi_limit;
  } bounds_t;

  function automatic bounds_t phase_bounds(input ldl_phase_e phase, input logic [3:0] col);
    coord_t  column;
    bounds_t bounds;
    column = coord_t'(col);
    bounds = '{
        recip: is_recip_phase(phase),
        x_lo: 6'sd0,
        x_hi: 6'sd0,
        x_hi_mode: LIMIT_CONST,
        y_lo: 6'sd0,
        y_lo_mode: BOUND_CONST,
        y_hi: 6'sd0,
        y_hi_mode: BOUND_CONST,
        y_hi_limit: LIMIT_LAST
    };
    unique case (phase)
      LDL_PH_RCP: begin
        bounds.y_lo = column;
        bounds.y_hi = column;
        bounds.y_hi_limit = LIMIT_CONST;
      end
      LDL_PH_BACC: begin
        bounds.x_hi = column - 6'sd2;
        bounds.y_lo_mode = BOUND_X;
        bounds.y_hi = column - 6'sd2;
        bounds.y_hi_limit = LIMIT_CONST;
      end
      LDL_PH_NROW: bounds.y_lo = column + 6'sd1;
      LDL_PH_PCOMP: begin
        bounds.y_hi = column - 6'sd1;
        bounds.y_hi_limit = LIMIT_CONST;
      end
      LDL_PH_UPD: begin
        bounds.x_lo = column + 6'sd1;
        bounds.x_hi_mode = LIMIT_LAST;
        bounds.y_lo_mode = BOUND_X;
      end
      LDL_PH_ZUPD: begin
        bounds.x_hi = column - 6'sd1;
        bounds.y_lo = column + 6'sd1;
      end
      LDL_PH_MUP: begin
        bounds.x_hi_mode = LIMIT_LAST_PREV;
        bounds.y_lo_mode = BOUND_X_NEXT;
      end
      LDL_PH_MLO: begin
        bounds.x_lo = 6'sd1;
        bounds.x_hi_mode = LIMIT_LAST;
        bounds.y_hi_mode = BOUND_X_PREV;
      end
      LDL_PH_DONE: bounds.x_hi = -6'sd1;
      default: ;
    endcase
    return bounds;
  endfunction

  function automatic coord_t limit_of(input limit_mode_e mode, input coord_t value);
    unique case (mode)
      LIMIT_LAST: return last;
      LIMIT_LAST_PREV: return last - 6'sd1;
      default: return value;
    endcase
  endfunction

  function automatic coord_t y_lo_of(input y_mode_e mode, input coord_t value, input coord_t x);
    unique case (mode)
      BOUND_X: return x;
      BOUND_X_NEXT: return x + 6'sd1;
      default: return value;
    endcase
  endfunction

  function automatic coord_t y_hi_of(input y_mode_e mode, input limit_mode_e limit,
                                     input coord_t value, input coord_t x);
    if (mode == BOUND_X_PREV) return x - 6'sd1;
    return limit_of(limit, value);
  endfunction


  // Entry of B, or of P where B has no accumulation (last column)
  function automatic ldl_addr_t b_addr(input logic [3:0] row, input coord_t col);
    return ldl_tri_addr((col == last) ? LDL_BANK_P : LDL_BANK_B, row, 4'(col));
  endfunction

  function automatic ldl_lane_op_t lane_op(input ldl_phase_e phase, input logic [3:0] col,
                                           input coord_t x, input coord_t y);
    ldl_lane_op_t op;
    logic [3:0] row;
    logic [3:0] other;
    logic [3:0] k;
    row = 4'(x);
    other = 4'(y);
    k = col - 4'd1;
    op = '0;
    op.valid = 1'b1;
    op.c = ldl_const_addr(LDL_CONST_ZERO);
    op.a = ldl_const_addr(LDL_CONST_ZERO);
    unique case (phase)
      LDL_PH_BACC: begin
        op.dst = ldl_tri_addr(LDL_BANK_B, row, other);
        op.c = (other + 4'd1 == k) ? ldl_tri_addr(LDL_BANK_P, row, other) :
            ldl_tri_addr(LDL_BANK_B, row, other);
        op.a_shared = 1'b1;
        op.b = ldl_tri_addr(LDL_BANK_N, other, k);
        op.conj_b = 1'b1;
      end
      LDL_PH_NROW: begin
        op.dst = ldl_tri_addr(LDL_BANK_N, col, other);
        op.a_shared = 1'b1;
        op.b = ldl_tri_addr(LDL_BANK_S, col, other);
        op.subtract = 1'b1;
      end
      LDL_PH_PCOMP: begin
        op.dst = ldl_tri_addr(LDL_BANK_P, other, col);
        op.a_shared = 1'b1;
        op.b = ldl_tri_addr(LDL_BANK_N, other, col);
      end
      LDL_PH_UPD: begin
        op.dst = ldl_tri_addr(LDL_BANK_S, row, other);
        op.c = op.dst;
        op.a_shared = 1'b1;
        op.conj_a = 1'b1;
        op.b = ldl_tri_addr(LDL_BANK_N, col, other);
      end
      LDL_PH_ZUPD: begin
        op.dst = ldl_tri_addr(LDL_BANK_N, row, other);
        op.c = op.dst;
        op.a_shared = 1'b1;
        op.b = ldl_tri_addr(LDL_BANK_N, col, other);
      end
      LDL_PH_K: begin
        op.dst = ldl_scalar_addr(LDL_SC_K, other);
        op.a_shared = 1'b1;
        op.b = ldl_const_addr(LDL_CONST_CQ + 6'(other));
      end
      LDL_PH_U: begin
        op.dst = ldl_scalar_addr(LDL_SC_U, other);
        op.c = ldl_const_addr(LDL_CONST_ONE);
        op.a_shared = 1'b1;
        op.b = ldl_scalar_addr(LDL_SC_GAIN, other);
        op.subtract = 1'b1;
      end
      LDL_PH_LAM: begin
        op.dst = ldl_scalar_addr(LDL_SC_LAM, other);
        op.a   = ldl_scalar_addr(LDL_SC_K, other);
        op.b   = ldl_scalar_addr(LDL_SC_RGAIN, other);
      end
      LDL_PH_SNR: begin
        op.dst = ldl_scalar_addr(LDL_SC_SINR, other);
        op.a   = ldl_scalar_addr(LDL_SC_U, other);
        op.b   = ldl_scalar_addr(LDL_SC_RGAIN, other);
      end
      LDL_PH_T: begin
        op.dst = ldl_scalar_addr(LDL_SC_T, other);
        op.a   = ldl_scalar_addr(LDL_SC_LAM, other);
        op.b   = ldl_scalar_addr(LDL_SC_U, other);
      end
      LDL_PH_T2: begin
        op.dst = ldl_scalar_addr(LDL_SC_T2, other);
        op.a   = ldl_scalar_addr(LDL_SC_T, other);
        op.b   = ldl_const_addr(LDL_CONST_EQ + 6'(other));
      end
      LDL_PH_MUP: begin
        op.dst = ldl_tri_addr(LDL_BANK_N, row, other);
        op.a_shared = 1'b1;
        op.b = b_addr(4'(x), y);
      end
      LDL_PH_MLO: begin
        op.dst = ldl_tri_addr(LDL_BANK_P, other, row);
        op.a_shared = 1'b1;
        op.b = b_addr(4'(y), x);
        op.conj_b = 1'b1;
      end
      LDL_PH_MDG: begin
        op.dst = b_addr(4'(y), y);
        op.a   = ldl_scalar_addr(LDL_SC_GAIN, other);
        op.b   = ldl_scalar_addr(LDL_SC_LAM, other);
      end
      default: op.valid = 1'b0;
    endcase
    return op;
  endfunction

  // Operand that is the same for every operation of a row. Products commute bit for bit in binary32, so the
  // phases whose row operand was b take it as a.
  function automatic ldl_addr_t shared_addr(input ldl_phase_e phase, input logic [3:0] col,
                                            input logic [3:0] row);
    unique case (phase)
      LDL_PH_BACC: return ldl_tri_addr(LDL_BANK_P, row, col - 4'd1);
      LDL_PH_NROW, LDL_PH_PCOMP: return ldl_tri_addr(LDL_BANK_P, col, col);
      LDL_PH_UPD: return ldl_tri_addr(LDL_BANK_S, col, row);
      LDL_PH_ZUPD: return ldl_tri_addr(LDL_BANK_N, row, col);
      LDL_PH_K: return ldl_const_addr(LDL_CONST_SCALE);
      LDL_PH_U: return ldl_const_addr(LDL_CONST_ONE);
      LDL_PH_MUP, LDL_PH_MLO: return ldl_scalar_addr(LDL_SC_LAM, row);
      default: return ldl_const_addr(LDL_CONST_ZERO);
    endcase
  endfunction

  function automatic ldl_recip_op_t recip_op(input ldl_phase_e phase, input logic [3:0] col,
                                             input coord_t y);
    ldl_recip_op_t op;
    logic [3:0] layer;
    layer = 4'(y);
    op = '0;
    op.valid = 1'b1;
    op.aux = ldl_const_addr(LDL_CONST_ZERO);
    op.side = ldl_const_addr(LDL_CONST_ZERO);
    unique case (phase)
      LDL_PH_RCP: begin
        op.pre   = LDL_PRE_FLOOR;
        op.src   = ldl_tri_addr(LDL_BANK_S, col, col);
        op.aux   = ldl_scalar_addr(LDL_SC_DIAG, col);
        op.dst   = ldl_tri_addr(LDL_BANK_P, col, col);
        op.layer = col[2:0];
      end
      LDL_PH_RCPA: begin
        op.src = ldl_scalar_addr(LDL_SC_DIAG, layer);
        op.dst = ldl_scalar_addr(LDL_SC_RDIAG, layer);
      end
      LDL_PH_RCPCL: begin
        op.pre   = LDL_PRE_CLAMP;
        op.src   = b_addr(4'(y), y);
        op.aux   = ldl_scalar_addr(LDL_SC_RDIAG, layer);
        op.dst   = ldl_scalar_addr(LDL_SC_RGAIN, layer);
        op.side  = ldl_scalar_addr(LDL_SC_GAIN, layer);
        op.layer = layer[2:0];
      end
      default: op.valid = 1'b0;
    endcase
    return op;
  endfunction

  // Next phase and column
  function automatic logic [8:0] next_phase(input ldl_phase_e phase, input logic [3:0] col);
    ldl_phase_e phase_next;
    logic [3:0] col_next;
    col_next = col;
    unique case (phase)
      LDL_PH_RCP: phase_next = (col == 4'd0) ? LDL_PH_RCPA : LDL_PH_BACC;
      LDL_PH_RCPA: phase_next = LDL_PH_BACC;
      LDL_PH_BACC: phase_next = (col == 4'(layers)) ? LDL_PH_RCPCL : LDL_PH_NROW;
      LDL_PH_NROW: phase_next = LDL_PH_PCOMP;
      LDL_PH_PCOMP: phase_next = LDL_PH_UPD;
      LDL_PH_UPD: phase_next = LDL_PH_ZUPD;
      LDL_PH_ZUPD: begin
        col_next   = col + 4'd1;
        phase_next = (col_next == 4'(layers)) ? LDL_PH_BACC : LDL_PH_RCP;
      end
      // U reads every layer's clamped gain, which is written together with its cap test, so the c_Q reads
      // of K (zero for an erased layer) come after the last test has landed
      LDL_PH_RCPCL: phase_next = LDL_PH_U;
      LDL_PH_U: phase_next = LDL_PH_K;
      LDL_PH_K: phase_next = LDL_PH_LAM;
      LDL_PH_LAM: phase_next = LDL_PH_SNR;
      LDL_PH_SNR: phase_next = LDL_PH_T;
      LDL_PH_T: phase_next = LDL_PH_T2;
      LDL_PH_T2: phase_next = LDL_PH_MUP;
      LDL_PH_MUP: phase_next = LDL_PH_MLO;
      LDL_PH_MLO: phase_next = LDL_PH_MDG;
      default: phase_next = LDL_PH_DONE;
    endcase
    return {phase_next, col_next};
  endfunction

  // Group generation
  ldl_group_t       group_d;
  ldl_phase_e       phase_d;
  logic       [3:0] col_d;
  coord_t           x_d;
  coord_t           y_d;
  bounds_t          bounds_q;
  bounds_t          bounds_d;

  // Lane positions. A group takes up to four steps of the current row, and each operation goes to the lane
  // given by its column modulo 4, which is the lane whose bank holds its destination. The bounds of the next
  // row are formed beside, so a row that ends the phase moves to the next phase in the same cycle.
  coord_t           step_y      [LDL_LANES];
  logic             step_in     [LDL_LANES];
  coord_t           x_limit;
  coord_t           row_hi;
  coord_t           next_row_lo;
  coord_t           next_row_hi;

  always_comb begin
    x_limit = limit_of(bounds_q.x_hi_mode, bounds_q.x_hi);
    row_hi = y_hi_of(bounds_q.y_hi_mode, bounds_q.y_hi_limit, bounds_q.y_hi, x_q);
    next_row_lo = y_lo_of(bounds_q.y_lo_mode, bounds_q.y_lo, x_q + 6'sd1);
    next_row_hi = y_hi_of(bounds_q.y_hi_mode, bounds_q.y_hi_limit, bounds_q.y_hi, x_q + 6'sd1);
    for (int step = 0; step < LDL_LANES; step++) begin
      step_y[step]  = y_q + coord_t'(step);
      step_in[step] = (x_q <= x_limit) && (step_y[step] <= row_hi);
    end
    step_in[0] = step_in[0] && (x_q >= bounds_q.x_lo) &&
        (y_q >= y_lo_of(bounds_q.y_lo_mode, bounds_q.y_lo, x_q));
  end

  always_comb begin
    logic in_phase;
    logic [2:0] taken;
    logic [8:0] phase_col;
    ldl_phase_e phase_next;
    logic [3:0] col_next;
    bounds_t bounds_next;
    int unsigned slots;
    coord_t y_after;

    group_d = '0;
    group_d.valid = (phase_q != LDL_PH_DONE);
    group_d.shared = ldl_const_addr(LDL_CONST_ZERO);
    slots = bounds_q.recip ? 1 : LDL_LANES;

    in_phase = step_in[0];
    taken = 0;
    for (int unsigned step = 0; step < LDL_LANES; step++) begin
      if (step < slots && in_phase && step_in[step]) begin
        if (bounds_q.recip) begin
          group_d.recip = recip_op(phase_q, col_q, step_y[step]);
        end else begin
          group_d.lane[step_y[step][1:0]] = lane_op(phase_q, col_q, x_q, step_y[step]);
        end
        taken = 3'(step + 1);
      end else begin
        in_phase = 1'b0;
      end
    end
    if (!bounds_q.recip && step_in[0]) group_d.shared = shared_addr(phase_q, col_q, 4'(x_q));

    // The next phase depends on registers only, so it is ready in parallel with the lane positions above
    phase_col = next_phase(phase_q, col_q);
    phase_next = ldl_phase_e'(phase_col[8:4]);
    col_next = phase_col[3:0];
    bounds_next = phase_bounds(phase_next, col_next);

    y_after = y_q + coord_t'(taken);
    phase_d = phase_q;
    col_d = col_q;
    bounds_d = bounds_q;
    x_d = x_q;
    y_d = y_after;
    in_phase = step_in[0];
    if (in_phase && y_after > row_hi) begin
      x_d = x_q + 6'sd1;
      y_d = next_row_lo;
      in_phase = (x_q + 6'sd1 <= x_limit) && (next_row_lo <= next_row_hi);
    end
    if (!in_phase && phase_q != LDL_PH_DONE) begin
      phase_d = phase_next;
      col_d = col_next;
      bounds_d = bounds_next;
      x_d = bounds_next.x_lo;
      y_d = y_lo_of(bounds_next.y_lo_mode, bounds_next.y_lo, bounds_next.x_lo);
    end
  end

  // State
  logic load_group;
  assign load_group = !group_q.valid || advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= LDL_PH_DONE;
      bounds_q <= phase_bounds(LDL_PH_DONE, 4'd0);
      col_q <= '0;
      x_q <= '0;
      y_q <= '0;
      group_q <= '0;
      busy_q <= 1'b0;
    end else if (start) begin
      phase_q <= LDL_PH_RCP;
      bounds_q <= phase_bounds(LDL_PH_RCP, 4'd0);
      col_q <= '0;
      x_q <= '0;
      y_q <= '0;
      group_q <= '0;
      busy_q <= 1'b1;
    end else if (load_group) begin
      phase_q <= phase_d;
      bounds_q <= bounds_d;
      col_q <= col_d;
      x_q <= x_d;
      y_q <= y_d;
      group_q <= group_d;
      if (phase_q == LDL_PH_DONE && !group_q.valid) begin
        busy_q <= 1'b0;
      end
    end
  end

endmodule
