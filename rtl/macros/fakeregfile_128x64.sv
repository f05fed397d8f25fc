// Simulation model of the ASAP7 fakeregfile_128x64 macro, one read and one write port
module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [6:0] raddr_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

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
