// Loader schedule table, block returns and counter rewrite

module mdo_loader_sched (
    clk,
    rst_n,
    sch_write,
    sch_handle,
    sch_vertex_count,
    sch_vertex_blocks,
    sch_vertex_head,
    sch_vertex_tail,
    sch_edge_blocks,
    sch_edge_head,
    sch_edge_tail,
    sch_unload,
    sch_unload_handle,
    sch_rewrite,
    sch_rewrite_handle,
    sch_release_now,
    sch_unload_now,
    sch_rewrite_read,
    sch_rewrite_run,
    sch_rewrite_loaded,
    sch_rewrite_end,
    sch_vertex_splice_valid,
    sch_vertex_splice_head,
    sch_vertex_splice_tail,
    sch_vertex_splice_count,
    sch_edge_splice_valid,
    sch_edge_splice_head,
    sch_edge_splice_tail,
    sch_edge_splice_count,
    sch_vertex_walk_valid,
    sch_vertex_walk_block,
    sch_vertex_walk_next,
    rsv_ldr_ready,
    ldr_cnt_wr_valid,
    ldr_cnt_wr_vertex
);

  `include "mdo_limits.vh"

  localparam SCHED_W = 6 * MDO_BLOCK_W + MDO_VCOUNT_W;

  // schedule table word
  localparam SCH_VHEAD_LSB = 0;
  localparam SCH_VTAIL_LSB = MDO_BLOCK_W;
  localparam SCH_VBLOCKS_LSB = 2 * MDO_BLOCK_W;
  localparam SCH_EHEAD_LSB = 3 * MDO_BLOCK_W;
  localparam SCH_ETAIL_LSB = 4 * MDO_BLOCK_W;
  localparam SCH_EBLOCKS_LSB = 5 * MDO_BLOCK_W;
  localparam SCH_VCOUNT_LSB = 6 * MDO_BLOCK_W;

  input wire clk;
  input wire rst_n;
  input wire sch_write;
  input wire [MDO_SCHED_W-1:0] sch_handle;
  input wire [MDO_VCOUNT_W-1:0] sch_vertex_count;
  input wire [MDO_BLOCK_W-1:0] sch_vertex_blocks;
  input wire [MDO_BLOCK_W-1:0] sch_vertex_head;
  input wire [MDO_BLOCK_W-1:0] sch_vertex_tail;
  input wire [MDO_BLOCK_W-1:0] sch_edge_blocks;
  input wire [MDO_BLOCK_W-1:0] sch_edge_head;
  input wire [MDO_BLOCK_W-1:0] sch_edge_tail;
  input wire sch_unload;
  input wire [MDO_SCHED_W-1:0] sch_unload_handle;
  input wire sch_rewrite;
  input wire [MDO_SCHED_W-1:0] sch_rewrite_handle;
  input wire sch_release_now;
  input wire sch_unload_now;
  input wire sch_rewrite_read;
  input wire sch_rewrite_run;
  input wire sch_rewrite_loaded;
  output wire sch_rewrite_end;
  output wire sch_vertex_splice_valid;
  output wire [MDO_BLOCK_W-1:0] sch_vertex_splice_head;
  output wire [MDO_BLOCK_W-1:0] sch_vertex_splice_tail;
  output wire [MDO_BLOCK_W-1:0] sch_vertex_splice_count;
  output wire sch_edge_splice_valid;
  output wire [MDO_BLOCK_W-1:0] sch_edge_splice_head;
  output wire [MDO_BLOCK_W-1:0] sch_edge_splice_tail;
  output wire [MDO_BLOCK_W-1:0] sch_edge_splice_count;
  output wire sch_vertex_walk_valid;
  output wire [MDO_BLOCK_W-1:0] sch_vertex_walk_block;
  input wire [MDO_BLOCK_W-1:0] sch_vertex_walk_next;
  input wire rsv_ldr_ready;
  output wire ldr_cnt_wr_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_cnt_wr_vertex;

  reg [MDO_BLOCK_W-1:0] rewrite_block_q;
  reg [MDO_BLOCK_W-1:0] rewrite_next_q;
  reg rewrite_walk_q;
  reg [MDO_VCOUNT_W-1:0] rewrite_index_q;
  reg [MDO_VCOUNT_W-1:0] rewrite_count_q;
  reg cnt_valid_q;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_q;

  // one word per handle, written when a load succeeds
  wire [SCHED_W-1:0] sched_rdata;
  wire sched_read = sch_unload | sch_rewrite;
  wire [SCHED_W-1:0] sched_wdata = {
    sch_vertex_count,
    sch_edge_blocks,
    sch_edge_tail,
    sch_edge_head,
    sch_vertex_blocks,
    sch_vertex_tail,
    sch_vertex_head
  };
  wire [MDO_SCHED_W-1:0] sched_addr = sch_write ? sch_handle :
      (sch_unload ? sch_unload_handle : sch_rewrite_handle);

  mdo_ram_sp #(
      .WIDTH (SCHED_W),
      .DEPTH (MDO_SCHED_COUNT),
      .ADDR_W(MDO_SCHED_W)
  ) u_sched (
      .clk(clk),
      .ram_en(sch_write | sched_read),
      .ram_we(sch_write),
      .ram_addr(sched_addr),
      .ram_wdata(sched_wdata),
      .ram_rdata(sched_rdata)
  );

  wire [MDO_BLOCK_W-1:0] sched_edge_blocks = sched_rdata[SCH_EBLOCKS_LSB+:MDO_BLOCK_W];

  // block returns, from a failed load or an unload
  assign sch_vertex_splice_valid = sch_release_now | sch_unload_now;
  assign sch_vertex_splice_head = sch_release_now ? sch_vertex_head :
      sched_rdata[SCH_VHEAD_LSB+:MDO_BLOCK_W];
  assign sch_vertex_splice_tail = sch_release_now ? sch_vertex_tail :
      sched_rdata[SCH_VTAIL_LSB+:MDO_BLOCK_W];
  assign sch_vertex_splice_count = sch_release_now ? sch_vertex_blocks :
      sched_rdata[SCH_VBLOCKS_LSB+:MDO_BLOCK_W];
  assign sch_edge_splice_valid = (sch_release_now & (sch_edge_blocks != {MDO_BLOCK_W{1'b0}})) |
      (sch_unload_now & (sched_edge_blocks != {MDO_BLOCK_W{1'b0}}));
  assign sch_edge_splice_head = sch_release_now ? sch_edge_head :
      sched_rdata[SCH_EHEAD_LSB+:MDO_BLOCK_W];
  assign sch_edge_splice_tail = sch_release_now ? sch_edge_tail :
      sched_rdata[SCH_ETAIL_LSB+:MDO_BLOCK_W];
  assign sch_edge_splice_count = sch_release_now ? sch_edge_blocks : sched_edge_blocks;

  // chain walk for the counter rewrite
  wire cnt_fire = cnt_valid_q & rsv_ldr_ready;
  wire cnt_issue = sch_rewrite_run & (rewrite_index_q != rewrite_count_q) &
      (~cnt_valid_q | rsv_ldr_ready);
  wire rewrite_switch = cnt_issue & (rewrite_index_q[MDO_VBLOCK_SHIFT-1:0] == 4'd15);
  assign sch_vertex_walk_valid = sch_rewrite_read | rewrite_switch;
  assign sch_vertex_walk_block = sch_rewrite_read ? sched_rdata[SCH_VHEAD_LSB+:MDO_BLOCK_W] :
      rewrite_next_q;
  assign sch_rewrite_end = (rewrite_index_q == rewrite_count_q) & ~cnt_valid_q;

  assign ldr_cnt_wr_valid = cnt_valid_q;
  assign ldr_cnt_wr_vertex = cnt_vertex_q;

  // step through the vertex blocks of the schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_block_q <= {MDO_BLOCK_W{1'b0}};
      rewrite_next_q <= {MDO_BLOCK_W{1'b0}};
      rewrite_walk_q <= 1'b0;
      rewrite_index_q <= {MDO_VCOUNT_W{1'b0}};
      rewrite_count_q <= {MDO_VCOUNT_W{1'b0}};
      cnt_valid_q <= 1'b0;
      cnt_vertex_q <= {MDO_VERTEX_W{1'b0}};
    end else begin
      rewrite_walk_q <= sch_vertex_walk_valid;
      if (rewrite_walk_q) begin
        rewrite_next_q <= sch_vertex_walk_next;
      end

      if (sch_rewrite_read) begin
        rewrite_block_q <= sched_rdata[SCH_VHEAD_LSB+:MDO_BLOCK_W];
        rewrite_index_q <= {MDO_VCOUNT_W{1'b0}};
        rewrite_count_q <= sch_rewrite_loaded ? sched_rdata[SCH_VCOUNT_LSB+:MDO_VCOUNT_W] :
            {MDO_VCOUNT_W{1'b0}};
      end else if (cnt_issue) begin
        rewrite_index_q <= rewrite_index_q + 1'b1;
        if (rewrite_switch) begin
          rewrite_block_q <= rewrite_next_q;
        end
      end

      if (cnt_issue) begin
        cnt_valid_q  <= 1'b1;
        cnt_vertex_q <= {rewrite_block_q, rewrite_index_q[MDO_VBLOCK_SHIFT-1:0]};
      end else if (cnt_fire) begin
        cnt_valid_q <= 1'b0;
      end
    end
  end

endmodule
