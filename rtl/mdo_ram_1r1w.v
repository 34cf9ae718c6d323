// Two-port RAM wrapper, one read and one write port

module mdo_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input wire clk,
    input wire ram_rd_en,
    input wire [ADDR_W-1:0] ram_rd_addr,
    output wire [WIDTH-1:0] ram_rd_data,
    input wire ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr,
    input wire [WIDTH-1:0] ram_wr_data
);

  // Behavioural model. A synthesis build replaces this body with the
  // technology macro of the same shape; contents start undefined.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // A read of the word written in the same cycle returns an unknown value,
  // because the macro does not define it; users forward around it.
  always @(posedge clk) begin
    if (ram_wr_en) begin
      mem[ram_wr_addr] <= ram_wr_data;
    end
    if (ram_rd_en) begin
      if (ram_wr_en && (ram_wr_addr == ram_rd_addr)) begin
        rd_data_q <= {WIDTH{1'bx}};
      end else begin
        rd_data_q <= mem[ram_rd_addr];
      end
    end
  end

  assign ram_rd_data = rd_data_q;

endmodule
