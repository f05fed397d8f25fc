// Simulation model of the ASAP7 fakeram7_64x256 macro, one port without write mask
module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[64];

  // An unknown enable or address spoils the whole array, so that X on the
  // controls shows up as wrong read data instead of passing unseen.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      mem <= '{default: 'x};
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= 'x;
    end
  end

endmodule
