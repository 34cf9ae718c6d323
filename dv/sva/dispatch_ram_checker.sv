// Dispatcher grouped RAM checker

module dispatch_ram_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4096,
    parameter ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic grp_en,
    input logic grp_we,
    input logic [ADDR_W-1:0] grp_addr,
    input logic [WIDTH-1:0] grp_wdata,
    input logic [WIDTH-1:0] grp_rdata
);

  // Shadow of the whole RAM as one array. A read returns, two cycles after
  // its request, the last word written by an earlier request, whichever
  // group holds it.
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] written;
  logic read_q;
  logic read_qq;
  logic known_q;
  logic known_qq;
  logic [WIDTH-1:0] expect_q;
  logic [WIDTH-1:0] expect_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      read_q <= 1'b0;
      read_qq <= 1'b0;
    end else begin
      if (grp_en && grp_we) written[grp_addr] <= 1'b1;
      read_q <= grp_en && !grp_we;
      read_qq <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grp_en && grp_we) shadow[grp_addr] <= grp_wdata;
    known_q <= written[grp_addr];
    expect_q <= shadow[grp_addr];
    known_qq <= known_q;
    expect_qq <= expect_q;
  end

  // requests stay inside the RAM
  a_ram_address :
  assert property (@(posedge clk) disable iff (!rst_n) grp_en |-> grp_addr < DEPTH);

  // every group returns the word of the shadow
  a_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_qq && known_qq |-> grp_rdata == expect_qq);

  c_ram_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_qq && known_qq);

endmodule

bind mdo_dispatch_ram dispatch_ram_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grp_en(grp_en),
    .grp_we(grp_we),
    .grp_addr(grp_addr),
    .grp_wdata(grp_wdata),
    .grp_rdata(grp_rdata)
);
