// Local reset stage behind the block's synchronizer: asserts at once, releases one clock edge after its input
module smo_rst_stage (
    input  logic clk,
    input  logic rst_n,
    output logic rst_stage_n
);

  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  assign rst_stage_n = release_q;

endmodule
