// Single-port RAM, synthesis view

module mdo_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire ram_en,
    input wire ram_we,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  localparam MACRO_WIDTH = 1024;
  localparam MACRO_ADDR_W = 17;

  // The timing model has one shape, so the unused high bits are tied low.
  wire [MACRO_ADDR_W-1:0] macro_addr = ram_addr;
  wire [MACRO_WIDTH-1:0] macro_wdata = ram_wdata;
  wire [MACRO_WIDTH-1:0] macro_rdata;

  mdo_ram_macro u_macro (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(macro_addr),
      .ram_wdata(macro_wdata),
      .ram_rdata(macro_rdata)
  );

  assign ram_rdata = macro_rdata[WIDTH-1:0];

endmodule
