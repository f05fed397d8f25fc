// Assertions for smo_fifo and smo_skid, attached by the bind statements below
module smo_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter bit HAS_COUNT = 1'b1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  // Longest wait for the head word after the FIFO holds one (RAM read path)
  localparam int HEAD_LATENCY = 3;

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] model_q     [$];
  logic             in_stall_q;
  logic             out_stall_q;
  logic [WIDTH-1:0] in_data_q;
  logic [WIDTH-1:0] out_data_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Nothing moves in reset. The check looks one edge later so that the
  // asynchronous reset has surely landed, also from power-up.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end

  // Valid and data hold until taken, on both sides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stall_q  <= 1'b0;
      out_stall_q <= 1'b0;
    end else begin
      in_stall_q  <= in_valid && !in_ready;
      out_stall_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q  <= in_data;
    out_data_q <= out_data;
  end

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stall_q |-> in_valid && in_data === in_data_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stall_q |-> out_valid && out_data === out_data_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end

  // Shadow queue: the FIFO hands out exactly what it took, in order. A plain
  // always block, because its checks bump the failure count that every
  // checker instance shares, and an always_ff may not share a variable.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (HAS_COUNT) begin
        a_count_model :
        assert (32'(count) == model_q.size())
        else begin
          smo_chk_pkg::failed();
          $error("smo_fifo_chk: count %0d, holding %0d", count, model_q.size());
        end
      end
      if (pop) begin
        a_no_underflow :
        assert (model_q.size() != 0)
        else begin
          smo_chk_pkg::failed();
          $error("smo_fifo_chk: pop with no word inside");
        end
        if (model_q.size() != 0) begin
          a_order :
          assert (out_data === model_q[0])
          else begin
            smo_chk_pkg::failed();
            $error("smo_fifo_chk: out_data %h, expected %h", out_data, model_q[0]);
          end
          void'(model_q.pop_front());
        end
      end
      if (push) begin
        a_no_overflow :
        assert (model_q.size() < DEPTH)
        else begin
          smo_chk_pkg::failed();
          $error("smo_fifo_chk: push into a full FIFO");
        end
        model_q.push_back(in_data);
      end
    end
  end

  if (HAS_COUNT) begin : g_count
    a_ready_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count != COUNT_WIDTH'(DEPTH))
    else begin
      smo_chk_pkg::failed();
      $error("smo_fifo: assertion failed");
    end
    a_head_shows :
    assert property (@(posedge clk) disable iff (!rst_n)
        count != '0 |-> ##[0:HEAD_LATENCY] out_valid)
    else begin
      smo_chk_pkg::failed();
      $error("smo_fifo: assertion failed");
    end
  end

  // Properties also proved formally (dv/formal/fifo). The flop FIFO and the
  // register slice offer a held word at once, the RAM FIFO within a cycle.
  localparam int OFFER_LATENCY = (HAS_COUNT && WIDTH * DEPTH > 4096) ? 1 : 0;
  localparam int HELD_WIDTH = $clog2(DEPTH + 1);

  logic                  up_q;
  logic [HELD_WIDTH-1:0] held_q;
  logic                  track_busy_q;
  logic [HELD_WIDTH-1:0] track_ahead_q;
  logic [     WIDTH-1:0] track_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q   <= 1'b0;
      held_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (push != pop) begin
        held_q <= push ? held_q + 1'b1 : held_q - 1'b1;
      end
    end
  end

  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= HELD_WIDTH'(DEPTH))
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held_q != HELD_WIDTH'(DEPTH))
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_q |-> in_ready == (held_q != HELD_WIDTH'(DEPTH)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_held_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q != '0 |-> ##[0:OFFER_LATENCY] out_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end

  if (HAS_COUNT) begin : g_count_held
    a_count_held :
    assert property (@(posedge clk) disable iff (!rst_n) count == held_q)
    else begin
      smo_chk_pkg::failed();
      $error("smo_fifo: assertion failed");
    end
  end

  // Tracked word: the next word pushed while none is tracked. It must leave
  // after exactly the words that were ahead of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q  <= 1'b0;
      track_ahead_q <= '0;
    end else if (track_busy_q && pop) begin
      if (track_ahead_q == '0) begin
        track_busy_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end else if (!track_busy_q && push) begin
      track_busy_q  <= 1'b1;
      track_ahead_q <= held_q - HELD_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!track_busy_q && push) begin
      track_data_q <= in_data;
    end
  end

  a_track_inside :
  assert property (@(posedge clk) disable iff (!rst_n) track_busy_q |-> track_ahead_q < held_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end
  a_track_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_busy_q && pop && track_ahead_q == '0 |-> out_data === track_data_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_fifo: assertion failed");
  end

endmodule

bind smo_fifo smo_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind smo_skid smo_fifo_chk #(
    .WIDTH    (WIDTH),
    .DEPTH    (2),
    .HAS_COUNT(1'b0)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    ('0)
);
