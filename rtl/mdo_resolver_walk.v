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
    walk_next_sched,
    walk_next_epoch,
    walk_next_running,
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
  localparam PEND_W = MDO_VERTEX_W + 1;
  localparam EPOCH_LSB = 0;
  localparam SCHED_LSB = MDO_EPOCH_W;
  localparam COUNT_LSB = MDO_EPOCH_W + MDO_SCHED_W;
  localparam START_LSB = MDO_EPOCH_W + MDO_SCHED_W + MDO_ECOUNT_W;
  localparam [MDO_ECOUNT_W-1:0] ONE_LEFT = 1;

  input wire clk;
  input wire rst_n;
  input wire walk_go;
  input wire walk_span_valid;
  input wire [MDO_EDGE_W-1:0] walk_span_start;
  input wire [MDO_ECOUNT_W-1:0] walk_span_count;
  input wire [MDO_SCHED_W-1:0] walk_span_sched;
  input wire [MDO_EPOCH_W-1:0] walk_span_epoch;
  output wire [MDO_SCHED_W-1:0] walk_next_sched;
  input wire [MDO_EPOCH_W-1:0] walk_next_epoch;
  input wire walk_next_running;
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

  // aborting flags, registered once at the walker, and the flag of the
  // schedule being walked
  reg [MDO_SCHED_COUNT-1:0] walk_aborting_q;
  reg walk_sched_abort_q;

  // edge RAM inputs and read stage
  reg walk_ram_en_q;
  reg walk_ram_we_q;
  reg [MDO_EDGE_W-1:0] walk_ram_addr_q;
  reg [MDO_VERTEX_W-1:0] walk_ram_wdata_q;
  reg walk_read_s1;
  reg [MDO_SCHED_W-1:0] walk_sched_s1;
  reg [MDO_EPOCH_W-1:0] walk_epoch_s1;

  // walker state
  reg walk_active_q;
  reg [MDO_EDGE_W-1:0] walk_addr_q;
  reg [MDO_ECOUNT_W-1:0] walk_left_q;
  reg [MDO_SCHED_W-1:0] walk_sched_q;
  reg [MDO_EPOCH_W-1:0] walk_epoch_q;
  reg walk_new_block_q;
  reg walk_cross_q;

  // queue pushes and pops, registered for the counts
  reg walk_push_q;
  reg [MDO_SCHED_W-1:0] walk_push_sched_q;
  reg walk_pop_q;
  reg [MDO_SCHED_W-1:0] walk_pop_sched_q;

  // next block of the current block
  reg walk_link_rd_q;
  reg [MDO_BLOCK_W-1:0] walk_link_q;
  wire [MDO_BLOCK_W-1:0] link_rdata;

  wire [SPAN_W-1:0] in_span = {walk_span_start, walk_span_count, walk_span_sched, walk_span_epoch};
  wire [SPAN_W-1:0] head_span;
  wire bypass;

  // Load a span once the current one has issued its last edge, and issue its
  // first edge in the same cycle. Incoming spans were checked against the
  // aborting flags and the run epoch already, so only a queued one is checked
  // here, and dropped if its schedule aborts or its run is no longer current.
  // The check reads the head of the queue, never the incoming span, so it does
  // not wait for the span stage.
  wire abort_now = walk_active_q & walk_sched_abort_q;
  wire pop;
  wire load = pop | bypass;
  wire push = walk_span_valid & ~bypass;
  wire [MDO_EPOCH_W-1:0] head_epoch = head_span[EPOCH_LSB+:MDO_EPOCH_W];
  wire head_stale = ~walk_next_running | (head_epoch != walk_next_epoch);
  wire load_abort = pop & (walk_aborting_q[walk_next_sched] | head_stale);

  assign walk_next_sched = head_span[SCHED_LSB+:MDO_SCHED_W];

  // completion queue of spans waiting for the walker
  mdo_resolver_cplq u_cplq (
      .clk(clk),
      .rst_n(rst_n),
      .cplq_in_valid(walk_span_valid),
      .cplq_in_span(in_span),
      .cplq_dq_enable(~walk_active_q | abort_now),
      .cplq_dq_head(pop),
      .cplq_dq_bypass(bypass),
      .cplq_head_span(head_span)
  );

  // A span that enters its block at the last edge crosses to the next block
  // before its link is in flops, so the address is taken from the link read.
  wire [MDO_BLOCK_W-1:0] link_now = walk_link_rd_q ? link_rdata : walk_link_q;
  wire cur_cross = ~load & walk_cross_q;
  wire [MDO_EDGE_W-1:0] link_addr = {link_now, {MDO_EBLOCK_SHIFT{1'b0}}};

  // the edge about to issue, from the incoming span, the queue head or the state
  wire cur_active = load | (walk_active_q & ~abort_now);
  wire cur_new_block = load | walk_new_block_q;
  wire [MDO_EDGE_W-1:0] head_start = head_span[START_LSB+:MDO_EDGE_W];
  wire [MDO_ECOUNT_W-1:0] head_count = head_span[COUNT_LSB+:MDO_ECOUNT_W];
  wire [MDO_EDGE_W-1:0] cur_addr = bypass ? walk_span_start : pop ? head_start :
                                   cur_cross ? link_addr : walk_addr_q;
  wire [MDO_ECOUNT_W-1:0] cur_left = bypass ? walk_span_count : pop ? head_count : walk_left_q;
  wire [MDO_SCHED_W-1:0] cur_sched = bypass ? walk_span_sched :
                                     pop ? walk_next_sched : walk_sched_q;
  wire [MDO_EPOCH_W-1:0] cur_epoch = bypass ? walk_span_epoch : pop ? head_epoch : walk_epoch_q;

  // Test each source for its last edge ahead of the pick, which keeps the
  // compare off the path from the span stage.
  wire last_edge = bypass ? (walk_span_count == ONE_LEFT) :
                   pop ? (head_count == ONE_LEFT) : (walk_left_q == ONE_LEFT);

  // Step within the block. An edge that is not the block's last cannot carry
  // out of the block offset, so only the offset is incremented.
  wire [MDO_EBLOCK_SHIFT-1:0] cur_offset = cur_addr[MDO_EBLOCK_SHIFT-1:0];
  wire [MDO_EDGE_W-1:0] step_addr = {cur_addr[MDO_EDGE_W-1:MDO_EBLOCK_SHIFT], cur_offset + 1'b1};

  // issue one edge per cycle into the edge RAM registers
  wire issue = walk_go & cur_active & ~load_abort;
  wire block_end = (cur_offset == {MDO_EBLOCK_SHIFT{1'b1}});
  wire link_rd = issue & cur_new_block & ~last_edge;

  // Register the walked schedule's flag beside the flags, so that a walk
  // stops on a flop. The walked schedule of the next cycle is always cur_sched.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_aborting_q <= {MDO_SCHED_COUNT{1'b0}};
      walk_sched_abort_q <= 1'b0;
    end else begin
      walk_aborting_q <= abt_aborting;
      walk_sched_abort_q <= abt_aborting[cur_sched];
    end
  end

  // Count spans queued per schedule from the registered push and pop, which
  // keeps the counters off the span stage. A push is shown busy from its
  // register until the count has it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_push_q <= 1'b0;
      walk_pop_q  <= 1'b0;
    end else begin
      walk_push_q <= push;
      walk_pop_q  <= pop;
    end
  end

  always @(posedge clk) begin
    walk_push_sched_q <= walk_span_sched;
    walk_pop_sched_q  <= walk_next_sched;
  end

  wire [MDO_SCHED_COUNT-1:0] queue_busy;
  genvar schedule;
  generate
    for (schedule = 0; schedule < MDO_SCHED_COUNT; schedule = schedule + 1) begin : g_pend
      localparam [MDO_SCHED_W-1:0] SCHED_ID = schedule;
      reg [PEND_W-1:0] pend_q;
      wire inc = walk_push_q & (walk_push_sched_q == SCHED_ID);
      wire dec = walk_pop_q & (walk_pop_sched_q == SCHED_ID);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= {PEND_W{1'b0}};
        end else if (inc & ~dec) begin
          pend_q <= pend_q + 1'b1;
        end else if (dec & ~inc) begin
          pend_q <= pend_q - 1'b1;
        end
      end
      assign queue_busy[schedule] = (pend_q != {PEND_W{1'b0}});
    end
  endgenerate

  // walker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_cross_q <= 1'b0;
      walk_new_block_q <= 1'b0;
    end else begin
      if (load) begin
        walk_active_q <= ~load_abort;
        walk_cross_q <= 1'b0;
        walk_new_block_q <= 1'b1;
      end else if (abort_now) begin
        walk_active_q <= 1'b0;
      end
      if (issue) begin
        if (last_edge) begin
          walk_active_q <= 1'b0;
        end
        walk_cross_q <= block_end & cur_new_block;
        walk_new_block_q <= block_end;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      walk_addr_q  <= cur_addr;
      walk_left_q  <= cur_left;
      walk_sched_q <= cur_sched;
      walk_epoch_q <= cur_epoch;
    end
    if (issue) begin
      walk_left_q <= cur_left - 1'b1;
      walk_addr_q <= block_end ? link_addr : step_addr;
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

  // register the edge RAM inputs; loader writes take cycles the walker is held
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ram_en_q <= 1'b0;
      walk_ram_we_q <= 1'b0;
      walk_read_s1 <= 1'b0;
      walk_edge_valid <= 1'b0;
    end else begin
      walk_ram_en_q <= issue | walk_edge_wr_en;
      walk_ram_we_q <= walk_edge_wr_en;
      walk_read_s1 <= issue;
      walk_edge_valid <= walk_read_s1;
    end
  end

  always @(posedge clk) begin
    walk_ram_addr_q <= walk_edge_wr_en ? walk_edge_wr_addr : cur_addr;
    walk_ram_wdata_q <= walk_edge_wr_vertex;
    walk_sched_s1 <= cur_sched;
    walk_epoch_s1 <= cur_epoch;
    walk_edge_sched <= walk_sched_s1;
    walk_edge_epoch <= walk_epoch_s1;
  end

  // edge RAM
  mdo_ram_sp #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (MDO_EDGE_PHYS),
      .ADDR_W(MDO_EDGE_W)
  ) u_edge_ram (
      .clk(clk),
      .ram_en(walk_ram_en_q),
      .ram_we(walk_ram_we_q),
      .ram_addr(walk_ram_addr_q),
      .ram_wdata(walk_ram_wdata_q),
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
      .ram_addr(walk_link_wr_en ? walk_link_wr_block : cur_addr[MDO_EDGE_W-1:MDO_EBLOCK_SHIFT]),
      .ram_wdata(walk_link_wr_next),
      .ram_rdata(link_rdata)
  );

  // schedules with spans queued or walking
  assign walk_busy = queue_busy | (walk_push_q ? sched_bit(
      walk_push_sched_q
  ) : {MDO_SCHED_COUNT{1'b0}}) | (walk_active_q ? sched_bit(
      walk_sched_q
  ) : {MDO_SCHED_COUNT{1'b0}}) | (walk_read_s1 ? sched_bit(
      walk_sched_s1
  ) : {MDO_SCHED_COUNT{1'b0}}) | (walk_edge_valid ? sched_bit(
      walk_edge_sched
  ) : {MDO_SCHED_COUNT{1'b0}});

endmodule
