// Single-port RAM wrapper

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

  // Behavioural model. A synthesis build replaces this body with the
  // technology macro of the same shape; contents start undefined.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        rdata_q <= mem[ram_addr];
      end
    end
  end

  assign ram_rdata = rdata_q;

endmodule
