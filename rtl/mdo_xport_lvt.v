// Work request table copy pair, one read and one write per cycle

module mdo_xport_lvt (
    clk,
    rst_n,
    lvt_write,
    lvt_write_addr,
    lvt_write_data,
    lvt_read,
    lvt_read_addr,
    lvt_read_data
);

  parameter WIDTH = 32;
  parameter DEPTH = 256;
  parameter ADDR_W = 8;

  input wire clk;
  input wire rst_n;
  input wire lvt_write;
  input wire [ADDR_W-1:0] lvt_write_addr;
  input wire [WIDTH-1:0] lvt_write_data;
  input wire lvt_read;
  input wire [ADDR_W-1:0] lvt_read_addr;
  output wire [WIDTH-1:0] lvt_read_data;

  reg [DEPTH-1:0] live_q;
  reg read_copy_q;

  wire [WIDTH-1:0] copy0_rdata;
  wire [WIDTH-1:0] copy1_rdata;

  // A read takes the copy that holds the newest word, and a write in the
  // same cycle goes to the other copy, so the two never meet on one port.
  wire read_copy = live_q[lvt_read_addr];
  wire write_copy = lvt_read & !read_copy;
  wire copy0_write = lvt_write & !write_copy;
  wire copy1_write = lvt_write & write_copy;
  wire copy0_read = lvt_read & !read_copy;
  wire copy1_read = lvt_read & read_copy;

  // live value table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {DEPTH{1'b0}};
      read_copy_q <= 1'b0;
    end else begin
      if (lvt_write) begin
        live_q[lvt_write_addr] <= write_copy;
      end
      if (lvt_read) begin
        read_copy_q <= read_copy;
      end
    end
  end

  mdo_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_copy0 (
      .clk(clk),
      .ram_en(copy0_write | copy0_read),
      .ram_we(copy0_write),
      .ram_addr(copy0_write ? lvt_write_addr : lvt_read_addr),
      .ram_wdata(lvt_write_data),
      .ram_rdata(copy0_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_copy1 (
      .clk(clk),
      .ram_en(copy1_write | copy1_read),
      .ram_we(copy1_write),
      .ram_addr(copy1_write ? lvt_write_addr : lvt_read_addr),
      .ram_wdata(lvt_write_data),
      .ram_rdata(copy1_rdata)
  );

  assign lvt_read_data = read_copy_q ? copy1_rdata : copy0_rdata;

endmodule
