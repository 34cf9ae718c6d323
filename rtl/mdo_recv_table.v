// Receive slot table, one read and one write per cycle

module mdo_recv_table #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4096,
    parameter ADDR_W = 12
) (
    clk,
    rst_n,
    tbl_read,
    tbl_read_addr,
    tbl_write,
    tbl_write_addr,
    tbl_write_data,
    tbl_read_data
);

  input wire clk;
  input wire rst_n;
  input wire tbl_read;
  input wire [ADDR_W-1:0] tbl_read_addr;
  input wire tbl_write;
  input wire [ADDR_W-1:0] tbl_write_addr;
  input wire [WIDTH-1:0] tbl_write_data;
  output reg [WIDTH-1:0] tbl_read_data;

  // Two single-port copies and a live-value table. A read asked for in cycle
  // t returns in cycle t + 3, and sees every write asked for before t + 3:
  // the macros hold those up to t, and the three later ones are forwarded.
  // The forwarding is decided a cycle ahead, so the read data leaves
  // through one mux that is steered by flops.

  reg [DEPTH-1:0] live_q;

  // macro controls, all taken from flops
  reg copy0_en_q;
  reg copy0_we_q;
  reg [ADDR_W-1:0] copy0_addr_q;
  reg copy1_en_q;
  reg copy1_we_q;
  reg [ADDR_W-1:0] copy1_addr_q;

  // writes in flight, newest first
  reg write1_q;
  reg write1_copy_q;
  reg [ADDR_W-1:0] write1_addr_q;
  reg [WIDTH-1:0] write1_data_q;
  reg write2_q;
  reg [ADDR_W-1:0] write2_addr_q;
  reg [WIDTH-1:0] write2_data_q;

  // reads in flight
  reg read2_copy_q;
  reg [ADDR_W-1:0] read2_addr_q;
  reg read3_copy_q;
  reg [ADDR_W-1:0] read3_addr_q;
  reg read4_copy_q;

  // forwarding decided in the cycle before the read returns
  reg newest_hit_q;
  reg older_hit_q;
  reg [WIDTH-1:0] older_data_q;

  wire [WIDTH-1:0] copy0_rdata;
  wire [WIDTH-1:0] copy1_rdata;
  reg [WIDTH-1:0] copy0_data_q;
  reg [WIDTH-1:0] copy1_data_q;

  // Look up the copy that holds the newest word. The write now at the
  // macros has not reached the live-value table yet.
  wire live_copy = live_q[tbl_read_addr];
  wire read_copy = (write1_q && (write1_addr_q == tbl_read_addr)) ? write1_copy_q : live_copy;

  // Send the write of the next cycle to the copy that the read leaves free
  wire write_copy = tbl_read & ~read_copy;

  // Compare the writes with the read one cycle before it returns. The write
  // asked for now and the two before it become the three writes that the
  // returning read must see, newest first.
  wire newest_hit = tbl_write & (tbl_write_addr == read3_addr_q);
  wire write1_hit = write1_q & (write1_addr_q == read3_addr_q);
  wire write2_hit = write2_q & (write2_addr_q == read3_addr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {DEPTH{1'b0}};
      copy0_en_q <= 1'b0;
      copy0_we_q <= 1'b0;
      copy1_en_q <= 1'b0;
      copy1_we_q <= 1'b0;
      write1_q <= 1'b0;
      write2_q <= 1'b0;
      newest_hit_q <= 1'b0;
      older_hit_q <= 1'b0;
    end else begin
      copy0_en_q <= (tbl_read & ~read_copy) | (tbl_write & ~write_copy);
      copy0_we_q <= tbl_write & ~write_copy;
      copy1_en_q <= (tbl_read & read_copy) | (tbl_write & write_copy);
      copy1_we_q <= tbl_write & write_copy;
      write1_q <= tbl_write;
      write2_q <= write1_q;
      newest_hit_q <= newest_hit;
      older_hit_q <= write1_hit | write2_hit;
      if (write1_q) begin
        live_q[write1_addr_q] <= write1_copy_q;
      end
    end
  end

  always @(posedge clk) begin
    copy0_addr_q  <= (tbl_write & ~write_copy) ? tbl_write_addr : tbl_read_addr;
    copy1_addr_q  <= (tbl_write & write_copy) ? tbl_write_addr : tbl_read_addr;
    write1_copy_q <= write_copy;
    write1_addr_q <= tbl_write_addr;
    write1_data_q <= tbl_write_data;
    write2_addr_q <= write1_addr_q;
    write2_data_q <= write1_data_q;
    read2_copy_q  <= read_copy;
    read2_addr_q  <= tbl_read_addr;
    read3_copy_q  <= read2_copy_q;
    read3_addr_q  <= read2_addr_q;
    read4_copy_q  <= read3_copy_q;
    older_data_q  <= write1_hit ? write1_data_q : write2_data_q;
    copy0_data_q  <= copy0_rdata;
    copy1_data_q  <= copy1_rdata;
  end

  mdo_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_copy0 (
      .clk(clk),
      .ram_en(copy0_en_q),
      .ram_we(copy0_we_q),
      .ram_addr(copy0_addr_q),
      .ram_wdata(write1_data_q),
      .ram_rdata(copy0_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_copy1 (
      .clk(clk),
      .ram_en(copy1_en_q),
      .ram_we(copy1_we_q),
      .ram_addr(copy1_addr_q),
      .ram_wdata(write1_data_q),
      .ram_rdata(copy1_rdata)
  );

  // forward the writes that the macros had not taken at the read
  always @(*) begin
    if (newest_hit_q) begin
      tbl_read_data = write1_data_q;
    end else if (older_hit_q) begin
      tbl_read_data = older_data_q;
    end else if (read4_copy_q) begin
      tbl_read_data = copy1_data_q;
    end else begin
      tbl_read_data = copy0_data_q;
    end
  end

endmodule
