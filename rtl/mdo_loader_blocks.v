// Loader block free list

module mdo_loader_blocks (
    clk,
    rst_n,
    blk_free_count,
    blk_alloc_start,
    blk_alloc_count,
    blk_alloc_busy,
    blk_alloc_ready,
    blk_alloc_valid,
    blk_alloc_block,
    blk_splice_valid,
    blk_splice_ready,
    blk_splice_head,
    blk_splice_tail,
    blk_splice_count,
    blk_walk_valid,
    blk_walk_block,
    blk_walk_next
);

  `include "mdo_limits.vh"

  input wire clk;
  input wire rst_n;
  output wire [MDO_BLOCK_W-1:0] blk_free_count;
  input wire blk_alloc_start;
  input wire [MDO_BLOCK_W-1:0] blk_alloc_count;
  output wire blk_alloc_busy;
  input wire blk_alloc_ready;
  output wire blk_alloc_valid;
  output wire [MDO_BLOCK_W-1:0] blk_alloc_block;
  input wire blk_splice_valid;
  output wire blk_splice_ready;
  input wire [MDO_BLOCK_W-1:0] blk_splice_head;
  input wire [MDO_BLOCK_W-1:0] blk_splice_tail;
  input wire [MDO_BLOCK_W-1:0] blk_splice_count;
  input wire blk_walk_valid;
  input wire [MDO_BLOCK_W-1:0] blk_walk_block;
  output wire [MDO_BLOCK_W-1:0] blk_walk_next;

  localparam [MDO_BLOCK_W-1:0] LAST_BLOCK = MDO_BLOCK_COUNT - 1;
  localparam [MDO_BLOCK_W-1:0] ALL_BLOCKS = MDO_BLOCK_COUNT;

  // Blocks below fresh_q have been handed out at least once. Blocks returned
  // since then sit on a list linked through the next RAM, which also holds
  // every loaded schedule's own chain, so a free is one splice.
  reg [MDO_BLOCK_W-1:0] fresh_q;
  reg [MDO_BLOCK_W-1:0] head_q;
  reg [MDO_BLOCK_W-1:0] free_q;
  reg [MDO_BLOCK_W-1:0] left_q;
  reg read_pending_q;

  wire ram_en;
  wire ram_we;
  wire [MDO_BLOCK_W-1:0] ram_addr;
  wire [MDO_BLOCK_W-1:0] ram_wdata;
  wire [MDO_BLOCK_W-1:0] ram_rdata;

  wire fresh_left = (fresh_q != ALL_BLOCKS);
  wire [MDO_BLOCK_W-1:0] linked_head = read_pending_q ? ram_rdata : head_q;
  wire step = (left_q != {MDO_BLOCK_W{1'b0}}) & blk_alloc_ready;
  wire splice_fire = blk_splice_valid & blk_splice_ready;

  assign blk_free_count = free_q;
  assign blk_alloc_busy = (left_q != {MDO_BLOCK_W{1'b0}}) | read_pending_q;
  assign blk_alloc_valid = step;
  assign blk_alloc_block = fresh_left ? fresh_q : linked_head;
  assign blk_splice_ready = ~blk_alloc_busy;
  assign blk_walk_next = ram_rdata;

  // A fresh block links to the next fresh one, and the last fresh block to
  // the linked list, so an allocation that runs from one into the other is
  // already chained. A linked block is chained by construction.
  assign ram_en = step | splice_fire | blk_walk_valid;
  assign ram_we = (step & fresh_left) | splice_fire;
  assign ram_addr = step ? blk_alloc_block : (splice_fire ? blk_splice_tail : blk_walk_block);
  assign ram_wdata = splice_fire ? head_q : ((fresh_q == LAST_BLOCK) ? head_q : fresh_q + 1'b1);

  mdo_ram_sp #(
      .WIDTH (MDO_BLOCK_W),
      .DEPTH (MDO_BLOCK_COUNT),
      .ADDR_W(MDO_BLOCK_W)
  ) u_next (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // allocation and splice state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {MDO_BLOCK_W{1'b0}};
      head_q <= {MDO_BLOCK_W{1'b0}};
      free_q <= ALL_BLOCKS;
      left_q <= {MDO_BLOCK_W{1'b0}};
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= step & ~fresh_left;
      if (read_pending_q) begin
        head_q <= ram_rdata;
      end

      if (blk_alloc_start) begin
        left_q <= blk_alloc_count;
        free_q <= free_q - blk_alloc_count;
      end else if (step) begin
        left_q <= left_q - 1'b1;
      end

      if (step & fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end

      if (splice_fire) begin
        head_q <= blk_splice_head;
        free_q <= free_q + blk_splice_count;
      end
    end
  end

endmodule
