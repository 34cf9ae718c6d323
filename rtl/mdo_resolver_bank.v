// Resolver counter bank

module mdo_resolver_bank (
    clk,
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
  input wire bank_rd_en;
  input wire [INDEX_W-1:0] bank_rd_index;
  output wire [WORD_W-1:0] bank_rd_data;
  input wire bank_wr_en;
  input wire [INDEX_W-1:0] bank_wr_index;
  input wire [WORD_W-1:0] bank_wr_data;

  // Live-value table, one bit per word naming the copy that holds it. Like
  // the RAM contents it needs no reset: every word is written before use.
  reg [BANK_DEPTH-1:0] bank_live_q;
  reg bank_rd_copy_q;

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
    if (bank_rd_en) begin
      bank_rd_copy_q <= rd_copy;
    end
  end

  assign bank_rd_data = bank_rd_copy_q ? copy1_rdata : copy0_rdata;

  // copy 0
  mdo_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(INDEX_W)
  ) u_copy0 (
      .clk(clk),
      .ram_en(rd_copy0 | wr_copy0),
      .ram_we(wr_copy0),
      .ram_addr(wr_copy0 ? bank_wr_index : bank_rd_index),
      .ram_wdata(bank_wr_data),
      .ram_rdata(copy0_rdata)
  );

  // copy 1
  mdo_ram_sp #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(INDEX_W)
  ) u_copy1 (
      .clk(clk),
      .ram_en(rd_copy1 | wr_copy1),
      .ram_we(wr_copy1),
      .ram_addr(wr_copy1 ? bank_wr_index : bank_rd_index),
      .ram_wdata(bank_wr_data),
      .ram_rdata(copy1_rdata)
  );

endmodule
