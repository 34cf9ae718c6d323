// Resolver edge walker

module mdo_resolver_walk (
    clk,
    rst_n,
    walk_go,
    walk_span_valid,
    walk_span_start,
    walk_span_count,
    walk_span_sched,
    walk_span_epoch,
    walk_fifo_count,
    walk_edge_wr_en,
    walk_edge_wr_addr,
    walk_edge_wr_vertex,
    walk_link_wr_en,
    walk_link_wr_block,
    walk_link_wr_next,
    abt_aborting,
    walk_edge_valid,
    walk_edge_vertex,
    walk_edge_sched,
    walk_edge_epoch,
    walk_busy
);

  `include "mdo_limits.vh"

  localparam SPAN_W = MDO_EDGE_W + MDO_ECOUNT_W + MDO_SCHED_W + MDO_EPOCH_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_ADDR_W = 2;
  localparam EPOCH_LSB = 0;
  localparam SCHED_LSB = MDO_EPOCH_W;
  localparam COUNT_LSB = MDO_EPOCH_W + MDO_SCHED_W;
  localparam START_LSB = MDO_EPOCH_W + MDO_SCHED_W + MDO_ECOUNT_W;

  input wire clk;
  input wire rst_n;
  input wire walk_go;
  input wire walk_span_valid;
  input wire [MDO_EDGE_W-1:0] walk_span_start;
  input wire [MDO_ECOUNT_W-1:0] walk_span_count;
  input wire [MDO_SCHED_W-1:0] walk_span_sched;
  input wire [MDO_EPOCH_W-1:0] walk_span_epoch;
  output wire [FIFO_ADDR_W:0] walk_fifo_count;
  input wire walk_edge_wr_en;
  input wire [MDO_EDGE_W-1:0] walk_edge_wr_addr;
  input wire [MDO_VERTEX_W-1:0] walk_edge_wr_vertex;
  input wire walk_link_wr_en;
  input wire [MDO_BLOCK_W-1:0] walk_link_wr_block;
  input wire [MDO_BLOCK_W-1:0] walk_link_wr_next;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output reg walk_edge_valid;
  output wire [MDO_VERTEX_W-1:0] walk_edge_vertex;
  output reg [MDO_SCHED_W-1:0] walk_edge_sched;
  output reg [MDO_EPOCH_W-1:0] walk_edge_epoch;
  output wire [MDO_SCHED_COUNT-1:0] walk_busy;

  function [MDO_SCHED_COUNT-1:0] sched_bit;
    input [MDO_SCHED_W-1:0] sched;
    begin
      sched_bit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, 1'b1} << sched;
    end
  endfunction

  // span queue
  reg [SPAN_W-1:0] walk_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_ADDR_W-1:0] walk_fifo_rd_q;
  reg [FIFO_ADDR_W-1:0] walk_fifo_wr_q;
  reg [FIFO_ADDR_W:0] walk_fifo_count_q;

  // walker state
  reg walk_active_q;
  reg [MDO_EDGE_W-1:0] walk_addr_q;
  reg [MDO_ECOUNT_W-1:0] walk_left_q;
  reg [MDO_SCHED_W-1:0] walk_sched_q;
  reg [MDO_EPOCH_W-1:0] walk_epoch_q;
  reg walk_new_block_q;
  reg walk_wait_q;

  // next block of the current block
  reg walk_link_rd_q;
  reg [MDO_BLOCK_W-1:0] walk_link_q;
  wire [MDO_BLOCK_W-1:0] link_rdata;

  wire fifo_any = (walk_fifo_count_q != {(FIFO_ADDR_W + 1) {1'b0}});
  wire [SPAN_W-1:0] in_span = {walk_span_start, walk_span_count, walk_span_sched, walk_span_epoch};
  wire [SPAN_W-1:0] next_span = fifo_any ? walk_fifo_q[walk_fifo_rd_q] : in_span;
  wire next_valid = fifo_any | walk_span_valid;

  // issue one edge per cycle
  wire abort_now = walk_active_q & abt_aborting[walk_sched_q];
  wire issue = walk_go & walk_active_q & ~walk_wait_q & ~abort_now;
  wire last_edge = (walk_left_q == {{(MDO_ECOUNT_W - 1) {1'b0}}, 1'b1});
  wire block_end = (walk_addr_q[MDO_EBLOCK_SHIFT-1:0] == {MDO_EBLOCK_SHIFT{1'b1}});
  wire link_rd = issue & walk_new_block_q & ~last_edge;
  wire [MDO_BLOCK_W-1:0] link_now = walk_link_rd_q ? link_rdata : walk_link_q;

  // load the next span as the current one ends
  wire load_slot = walk_go & (~walk_active_q | abort_now | (issue & last_edge));
  wire load = load_slot & next_valid;
  wire pop = load & fifo_any;
  wire push = walk_span_valid & ~(load & ~fifo_any);

  assign walk_fifo_count = walk_fifo_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_fifo_rd_q <= {FIFO_ADDR_W{1'b0}};
      walk_fifo_wr_q <= {FIFO_ADDR_W{1'b0}};
      walk_fifo_count_q <= {(FIFO_ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        walk_fifo_wr_q <= walk_fifo_wr_q + 1'b1;
      end
      if (pop) begin
        walk_fifo_rd_q <= walk_fifo_rd_q + 1'b1;
      end
      if (push & ~pop) begin
        walk_fifo_count_q <= walk_fifo_count_q + 1'b1;
      end else if (pop & ~push) begin
        walk_fifo_count_q <= walk_fifo_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      walk_fifo_q[walk_fifo_wr_q] <= in_span;
    end
  end

  // walker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_wait_q <= 1'b0;
      walk_new_block_q <= 1'b0;
    end else if (load) begin
      walk_active_q <= 1'b1;
      walk_wait_q <= 1'b0;
      walk_new_block_q <= 1'b1;
    end else if (walk_go & walk_active_q) begin
      if (abort_now | (issue & last_edge)) begin
        walk_active_q <= 1'b0;
      end else if (walk_wait_q) begin
        walk_wait_q <= 1'b0;
        walk_new_block_q <= 1'b1;
      end else if (issue) begin
        // A span entering its block at the last edge waits one cycle for the link.
        walk_wait_q <= block_end & walk_new_block_q;
        walk_new_block_q <= block_end & ~walk_new_block_q;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      walk_addr_q  <= next_span[START_LSB+:MDO_EDGE_W];
      walk_left_q  <= next_span[COUNT_LSB+:MDO_ECOUNT_W];
      walk_sched_q <= next_span[SCHED_LSB+:MDO_SCHED_W];
      walk_epoch_q <= next_span[EPOCH_LSB+:MDO_EPOCH_W];
    end else if (walk_go & walk_active_q & ~abort_now) begin
      if (walk_wait_q) begin
        walk_addr_q <= {link_now, {MDO_EBLOCK_SHIFT{1'b0}}};
      end else if (issue) begin
        walk_left_q <= walk_left_q - 1'b1;
        if (!block_end) begin
          walk_addr_q <= walk_addr_q + 1'b1;
        end else if (!walk_new_block_q) begin
          walk_addr_q <= {link_now, {MDO_EBLOCK_SHIFT{1'b0}}};
        end
      end
    end
  end

  // capture the link the cycle after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_link_rd_q <= 1'b0;
    end else begin
      walk_link_rd_q <= link_rd;
    end
  end

  always @(posedge clk) begin
    if (walk_link_rd_q) begin
      walk_link_q <= link_rdata;
    end
  end

  // edge stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_edge_valid <= 1'b0;
    end else begin
      walk_edge_valid <= issue;
    end
  end

  always @(posedge clk) begin
    walk_edge_sched <= walk_sched_q;
    walk_edge_epoch <= walk_epoch_q;
  end

  // edge RAM, written only in cycles the walker is held
  mdo_ram_sp #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (MDO_EDGE_PHYS),
      .ADDR_W(MDO_EDGE_W)
  ) u_edge_ram (
      .clk(clk),
      .ram_en(issue | walk_edge_wr_en),
      .ram_we(walk_edge_wr_en),
      .ram_addr(walk_edge_wr_en ? walk_edge_wr_addr : walk_addr_q),
      .ram_wdata(walk_edge_wr_vertex),
      .ram_rdata(walk_edge_vertex)
  );

  // edge block link table
  mdo_ram_sp #(
      .WIDTH (MDO_BLOCK_W),
      .DEPTH (MDO_BLOCK_COUNT),
      .ADDR_W(MDO_BLOCK_W)
  ) u_link_ram (
      .clk(clk),
      .ram_en(link_rd | walk_link_wr_en),
      .ram_we(walk_link_wr_en),
      .ram_addr(walk_link_wr_en ? walk_link_wr_block : walk_addr_q[MDO_EDGE_W-1:MDO_EBLOCK_SHIFT]),
      .ram_wdata(walk_link_wr_next),
      .ram_rdata(link_rdata)
  );

  // schedules with spans queued or walking
  reg [MDO_SCHED_COUNT-1:0] fifo_busy;
  reg [FIFO_ADDR_W:0] fifo_age;
  integer entry;
  always @(*) begin
    fifo_busy = {MDO_SCHED_COUNT{1'b0}};
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
      fifo_age = {1'b0, entry[FIFO_ADDR_W-1:0] - walk_fifo_rd_q};
      if (fifo_age < walk_fifo_count_q) begin
        fifo_busy = fifo_busy | sched_bit(walk_fifo_q[entry][SCHED_LSB+:MDO_SCHED_W]);
      end
    end
  end

  assign walk_busy = fifo_busy | (walk_active_q ? sched_bit(
      walk_sched_q
  ) : {MDO_SCHED_COUNT{1'b0}}) | (walk_edge_valid ? sched_bit(
      walk_edge_sched
  ) : {MDO_SCHED_COUNT{1'b0}});

endmodule
