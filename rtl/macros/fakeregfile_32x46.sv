// Simulation model of the ASAP7 fakeregfile_32x46 macro, one read and one write port
module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [4:0] raddr_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  // An unknown enable or address spoils the whole array, so that X on the
  // controls shows up as wrong read data instead of passing unseen.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem <= '{default: 'x};
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
