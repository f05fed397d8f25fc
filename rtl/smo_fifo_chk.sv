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
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid);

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
      in_stall_q |-> in_valid && in_data === in_data_q);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stall_q |-> out_valid && out_data === out_data_q);

  // Shadow queue: the FIFO hands out exactly what it took, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (HAS_COUNT) begin
        a_count_model :
        assert (32'(count) == model_q.size())
        else $error("smo_fifo_chk: count %0d, holding %0d", count, model_q.size());
      end
      if (pop) begin
        a_no_underflow :
        assert (model_q.size() != 0)
        else $error("smo_fifo_chk: pop with no word inside");
        if (model_q.size() != 0) begin
          a_order :
          assert (out_data === model_q[0])
          else $error("smo_fifo_chk: out_data %h, expected %h", out_data, model_q[0]);
          void'(model_q.pop_front());
        end
      end
      if (push) begin
        a_no_overflow :
        assert (model_q.size() < DEPTH)
        else $error("smo_fifo_chk: push into a full FIFO");
        model_q.push_back(in_data);
      end
    end
  end

  if (HAS_COUNT) begin : g_count
    a_ready_not_full :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count != COUNT_WIDTH'(DEPTH));
    a_head_shows :
    assert property (@(posedge clk) disable iff (!rst_n)
        count != '0 |-> ##[0:HEAD_LATENCY] out_valid);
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
