// Operand mover register slice

module mdo_mover_slice (
    clk,
    rst_n,
    slice_in_valid,
    slice_in_ready,
    slice_in_data,
    slice_out_valid,
    slice_out_ready,
    slice_out_data
);

  parameter WIDTH = 32;

  input wire clk;
  input wire rst_n;
  input wire slice_in_valid;
  output wire slice_in_ready;
  input wire [WIDTH-1:0] slice_in_data;
  output wire slice_out_valid;
  input wire slice_out_ready;
  output wire [WIDTH-1:0] slice_out_data;

  reg main_valid_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] main_q;
  reg [WIDTH-1:0] skid_q;

  wire push = slice_in_valid & slice_in_ready;
  wire pop = main_valid_q & slice_out_ready;

  assign slice_in_ready  = ~skid_valid_q;
  assign slice_out_valid = main_valid_q;
  assign slice_out_data  = main_q;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!main_valid_q || pop) begin
      main_valid_q <= skid_valid_q | push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // payload
  always @(posedge clk) begin
    if (!main_valid_q || pop) begin
      main_q <= skid_valid_q ? skid_q : slice_in_data;
    end else if (push) begin
      skid_q <= slice_in_data;
    end
  end

endmodule
