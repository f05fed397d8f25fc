// Two-entry register slice: registered ready, valid and data at full rate
module smo_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             push;
  logic             pop;
  logic             main_load;
  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_load;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;

  assign push      = in_valid && in_ready_q;
  assign pop       = main_valid_q && out_ready;

  // The main register refills whenever it empties or is taken. The skid
  // register catches the word that arrives while the main one is stalled.
  assign main_load = !main_valid_q || pop;
  assign skid_load = !main_load && push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= skid_valid_q || push;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (main_load || skid_load) begin
      skid_valid_q <= skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  // Ready stays low through reset and rises one cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= !(skid_load || (skid_valid_q && !main_load));
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
