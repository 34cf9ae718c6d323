// Resolver counter bank

module mdo_resolver_bank (
    clk,
    rst_n,
    bank_rd_en,
    bank_rd_index,
    bank_rd_data,
    bank_wr_en,
    bank_wr_index,
    bank_wr_data
);

  `include "mdo_limits.vh"

  localparam BANK_DEPTH = MDO_VERTEX_PHYS / MDO_COUNTER_BANKS;
  localparam INDEX_W = MDO_VERTEX_W - MDO_COUNTER_BANK_W;
  localparam WORD_W = 2 * MDO_INDEG_W + MDO_EPOCH_W;

  input wire clk;
  input wire rst_n;
  input wire bank_rd_en;
  input wire [INDEX_W-1:0] bank_rd_index;
  output wire [WORD_W-1:0] bank_rd_data;
  input wire bank_wr_en;
  input wire [INDEX_W-1:0] bank_wr_index;
  input wire [WORD_W-1:0] bank_wr_data;

  // Live-value table, one bit per word naming the copy that holds it. Like
  // the RAM contents it needs no reset: every word is written before use.
  reg [BANK_DEPTH-1:0] bank_live_q;

  // macro inputs, one set per copy
  reg bank_en0_q;
  reg bank_we0_q;
  reg [INDEX_W-1:0] bank_addr0_q;
  reg bank_en1_q;
  reg bank_we1_q;
  reg [INDEX_W-1:0] bank_addr1_q;
  reg [WORD_W-1:0] bank_wdata_q;

  // read copy through the access, data and update stages
  reg bank_copy_r;
  reg bank_copy_d;
  reg bank_copy_c;
  reg [WORD_W-1:0] bank_data0_c;
  reg [WORD_W-1:0] bank_data1_c;

  wire [WORD_W-1:0] copy0_rdata;
  wire [WORD_W-1:0] copy1_rdata;

  // pick read and write copies
  wire rd_copy = bank_live_q[bank_rd_index];
  wire wr_both = bank_wr_en & ~bank_rd_en;
  wire wr_copy0 = bank_wr_en & (wr_both | rd_copy);
  wire wr_copy1 = bank_wr_en & (wr_both | ~rd_copy);
  wire rd_copy0 = bank_rd_en & ~rd_copy;
  wire rd_copy1 = bank_rd_en & rd_copy;

  always @(posedge clk) begin
    if (bank_wr_en) begin
      bank_live_q[bank_wr_index] <= ~wr_both & ~rd_copy;
    end
  end

  // register the macro inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en0_q <= 1'b0;
      bank_we0_q <= 1'b0;
      bank_en1_q <= 1'b0;
      bank_we1_q <= 1'b0;
    end else begin
      bank_en0_q <= rd_copy0 | wr_copy0;
      bank_we0_q <= wr_copy0;
      bank_en1_q <= rd_copy1 | wr_copy1;
      bank_we1_q <= wr_copy1;
    end
  end

  always @(posedge clk) begin
    bank_addr0_q <= wr_copy0 ? bank_wr_index : bank_rd_index;
    bank_addr1_q <= wr_copy1 ? bank_wr_index : bank_rd_index;
    bank_wdata_q <= bank_wr_data;
    bank_copy_r  <= rd_copy;
  end

  // register the read data of both copies before the copy select
  always @(posedge clk) begin
    bank_copy_d  <= bank_copy_r;
    bank_copy_c  <= bank_copy_d;
    bank_data0_c <= copy0_rdata;
    bank_data1_c <= copy1_rdata;
  end

  assign bank_rd_data = bank_copy_c ? bank_data1_c : bank_data0_c;

  // copy 0
  mdo_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(INDEX_W)
  ) u_copy0 (
      .clk(clk),
      .ram_en(bank_en0_q),
      .ram_we(bank_we0_q),
      .ram_addr(bank_addr0_q),
      .ram_wdata(bank_wdata_q),
      .ram_rdata(copy0_rdata)
  );

  // copy 1
  mdo_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(INDEX_W)
  ) u_copy1 (
      .clk(clk),
      .ram_en(bank_en1_q),
      .ram_we(bank_we1_q),
      .ram_addr(bank_addr1_q),
      .ram_wdata(bank_wdata_q),
      .ram_rdata(copy1_rdata)
  );

endmodule
