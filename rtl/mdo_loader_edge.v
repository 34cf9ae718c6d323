// Loader edge check and relocation

module mdo_loader_edge (
    clk,
    rst_n,
    edg_start,
    edg_vertex_count,
    edg_root_count,
    edg_span_enable,
    edg_span_total,
    edg_span_wr_valid,
    edg_span_wr_addr,
    edg_span_wr_data,
    edg_failed,
    edg_in_valid,
    edg_in_ready,
    edg_in_successor,
    edg_in_index,
    edg_err_valid,
    edg_err_code,
    edg_err_detail,
    edg_pipe_busy,
    edg_busy,
    edg_vmap_rd_valid,
    edg_vmap_rd_addr,
    edg_vmap_rd_data,
    edg_emap_rd_valid,
    edg_emap_rd_addr,
    edg_emap_rd_data,
    rsv_ldr_ready,
    ldr_edge_wr_valid,
    ldr_edge_wr_addr,
    ldr_edge_wr_vertex,
    ldr_indeg_valid,
    ldr_indeg_vertex
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  localparam INDEX_W = 14;
  localparam SPAN_W = INDEX_W + MDO_ECOUNT_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_ADDR_W = 3;
  localparam EDGE_FIFO_W = MDO_EDGE_W + MDO_VERTEX_W;
  localparam SPAN_FIFO_DEPTH = 4;
  localparam SPAN_FIFO_ADDR_W = 2;

  input wire clk;
  input wire rst_n;
  input wire edg_start;
  input wire [MDO_VCOUNT_W-1:0] edg_vertex_count;
  input wire [MDO_ECOUNT_W-1:0] edg_root_count;
  input wire edg_span_enable;
  input wire [INDEX_W:0] edg_span_total;
  input wire edg_span_wr_valid;
  input wire [INDEX_W-1:0] edg_span_wr_addr;
  input wire [SPAN_W-1:0] edg_span_wr_data;
  input wire edg_failed;
  input wire edg_in_valid;
  output wire edg_in_ready;
  input wire [31:0] edg_in_successor;
  input wire [15:0] edg_in_index;
  output reg edg_err_valid;
  output reg [MDO_ERR_W-1:0] edg_err_code;
  output reg [31:0] edg_err_detail;
  output wire edg_pipe_busy;
  output wire edg_busy;
  output wire edg_vmap_rd_valid;
  output wire [9:0] edg_vmap_rd_addr;
  input wire [MDO_BLOCK_W-1:0] edg_vmap_rd_data;
  output wire edg_emap_rd_valid;
  output wire [9:0] edg_emap_rd_addr;
  input wire [MDO_BLOCK_W-1:0] edg_emap_rd_data;
  input wire rsv_ldr_ready;
  output wire ldr_edge_wr_valid;
  output wire [MDO_EDGE_W-1:0] ldr_edge_wr_addr;
  output wire [MDO_VERTEX_W-1:0] ldr_edge_wr_vertex;
  output wire ldr_indeg_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_indeg_vertex;

  reg valid_s1;
  reg valid_s2;
  reg stopped_q;

  // span reader
  reg [INDEX_W:0] span_ptr_q;
  reg span_pending_q;
  wire span_ram_en;
  wire [INDEX_W-1:0] span_ram_addr;
  wire [SPAN_W-1:0] span_ram_rdata;
  wire span_fifo_in_ready;
  wire span_fifo_valid;
  wire span_fifo_pop;
  wire [SPAN_W-1:0] span_fifo_data;
  wire [SPAN_FIFO_ADDR_W:0] span_fifo_count;

  wire span_read = edg_span_enable & (span_ptr_q < edg_span_total) &
      (({1'b0, span_fifo_count} + {{(SPAN_FIFO_ADDR_W + 1) {1'b0}}, span_pending_q}) <
       SPAN_FIFO_DEPTH[SPAN_FIFO_ADDR_W+1:0]);

  assign span_ram_en   = span_read | edg_span_wr_valid;
  assign span_ram_addr = edg_span_wr_valid ? edg_span_wr_addr : span_ptr_q[INDEX_W-1:0];

  mdo_ram_sp #(
      .WIDTH (SPAN_W),
      .DEPTH (MDO_VERTEX_LIMIT),
      .ADDR_W(INDEX_W)
  ) u_span (
      .clk(clk),
      .ram_en(span_ram_en),
      .ram_we(edg_span_wr_valid),
      .ram_addr(span_ram_addr),
      .ram_wdata(edg_span_wr_data),
      .ram_rdata(span_ram_rdata)
  );

  mdo_fifo #(
      .WIDTH (SPAN_W),
      .DEPTH (SPAN_FIFO_DEPTH),
      .ADDR_W(SPAN_FIFO_ADDR_W)
  ) u_span_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(span_pending_q),
      .fifo_in_ready(span_fifo_in_ready),
      .fifo_in_data(span_ram_rdata),
      .fifo_out_valid(span_fifo_valid),
      .fifo_out_ready(span_fifo_pop),
      .fifo_out_data(span_fifo_data),
      .fifo_count(span_fifo_count)
  );

  // owner of the incoming edge
  reg [INDEX_W-1:0] owner_q;
  reg [MDO_ECOUNT_W-1:0] owner_end_q;
  reg owner_root_q;

  wire advance = ({1'b0, edg_in_index} == owner_end_q);
  wire [INDEX_W-1:0] owner = advance ? span_fifo_data[SPAN_W-1-:INDEX_W] : owner_q;
  wire owner_root = advance ? 1'b0 : owner_root_q;

  // edge queue credits
  wire edge_fifo_in_ready;
  wire edge_fifo_out_valid;
  wire [EDGE_FIFO_W-1:0] edge_fifo_out_data;
  wire [FIFO_ADDR_W:0] edge_fifo_count;
  wire [1:0] inflight = {1'b0, valid_s1} + {1'b0, valid_s2};

  assign edg_in_ready = (({1'b0, edge_fifo_count} + {{FIFO_ADDR_W{1'b0}}, inflight}) <
                         FIFO_DEPTH[FIFO_ADDR_W+1:0]) & (~advance | span_fifo_valid);
  wire in_fire = edg_in_valid & edg_in_ready;
  // Empty the span queue outside the edge pass, so a failed load leaves
  // nothing behind for the next one.
  assign span_fifo_pop = (in_fire & advance) | (~edg_span_enable & span_fifo_valid);

  // stage 1, bounds and self-edge
  reg [31:0] successor_s1;
  reg [15:0] index_s1;
  reg [INDEX_W-1:0] owner_s1;
  reg root_s1;

  wire bad_successor = (successor_s1 >= {17'd0, edg_vertex_count});
  wire self_edge = ~root_s1 & (successor_s1[INDEX_W-1:0] == owner_s1);

  assign edg_vmap_rd_valid = valid_s1;
  assign edg_vmap_rd_addr  = successor_s1[INDEX_W-1:MDO_VBLOCK_SHIFT];
  assign edg_emap_rd_valid = valid_s1;
  assign edg_emap_rd_addr  = index_s1[15:MDO_EBLOCK_SHIFT];

  // stage 2, relocation
  reg [MDO_ERR_W-1:0] code_s2;
  reg [15:0] index_s2;
  reg [MDO_VBLOCK_SHIFT-1:0] successor_low_s2;

  wire accept_s2 = valid_s2 & ~stopped_q & ~edg_failed & (code_s2 == MDO_ERR_NONE);
  wire reject_s2 = valid_s2 & ~stopped_q & ~edg_failed & (code_s2 != MDO_ERR_NONE);
  wire [MDO_VERTEX_W-1:0] vertex_s2 = {edg_vmap_rd_data, successor_low_s2};
  wire [MDO_EDGE_W-1:0] edge_addr_s2 = {edg_emap_rd_data, index_s2[MDO_EBLOCK_SHIFT-1:0]};

  mdo_fifo #(
      .WIDTH (EDGE_FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_edge_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(accept_s2),
      .fifo_in_ready(edge_fifo_in_ready),
      .fifo_in_data({edge_addr_s2, vertex_s2}),
      .fifo_out_valid(edge_fifo_out_valid),
      .fifo_out_ready(rsv_ldr_ready),
      .fifo_out_data(edge_fifo_out_data),
      .fifo_count(edge_fifo_count)
  );

  assign ldr_edge_wr_valid = edge_fifo_out_valid;
  assign ldr_edge_wr_addr = edge_fifo_out_data[EDGE_FIFO_W-1-:MDO_EDGE_W];
  assign ldr_edge_wr_vertex = edge_fifo_out_data[MDO_VERTEX_W-1:0];
  assign ldr_indeg_valid = edge_fifo_out_valid;
  assign ldr_indeg_vertex = edge_fifo_out_data[MDO_VERTEX_W-1:0];

  assign edg_pipe_busy = valid_s1 | valid_s2;
  assign edg_busy = edg_pipe_busy | edge_fifo_out_valid;

  // control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      stopped_q <= 1'b0;
      span_ptr_q <= {(INDEX_W + 1) {1'b0}};
      span_pending_q <= 1'b0;
      owner_q <= {INDEX_W{1'b0}};
      owner_end_q <= {MDO_ECOUNT_W{1'b0}};
      owner_root_q <= 1'b1;
      edg_err_valid <= 1'b0;
      edg_err_code <= MDO_ERR_NONE;
      edg_err_detail <= 32'd0;
    end else begin
      valid_s1 <= in_fire;
      valid_s2 <= valid_s1;
      span_pending_q <= span_read;

      if (edg_start) begin
        span_ptr_q <= {(INDEX_W + 1) {1'b0}};
        owner_root_q <= 1'b1;
        owner_end_q <= edg_root_count;
        stopped_q <= 1'b0;
      end else begin
        if (span_read) begin
          span_ptr_q <= span_ptr_q + 1'b1;
        end
        if (span_fifo_pop) begin
          owner_q <= span_fifo_data[SPAN_W-1-:INDEX_W];
          owner_end_q <= span_fifo_data[MDO_ECOUNT_W-1:0];
          owner_root_q <= 1'b0;
        end
        if (reject_s2) begin
          stopped_q <= 1'b1;
        end
      end

      edg_err_valid <= reject_s2;
      if (reject_s2) begin
        edg_err_code   <= code_s2;
        edg_err_detail <= {16'd0, index_s2};
      end
    end
  end

  // stage registers
  always @(posedge clk) begin
    if (in_fire) begin
      successor_s1 <= edg_in_successor;
      index_s1 <= edg_in_index;
      owner_s1 <= owner;
      root_s1 <= owner_root;
    end

    code_s2 <= bad_successor ? MDO_ERR_BAD_SUCCESSOR : (self_edge ? MDO_ERR_SELF_EDGE : MDO_ERR_NONE);
    index_s2 <= index_s1;
    successor_low_s2 <= successor_s1[MDO_VBLOCK_SHIFT-1:0];
  end

  wire unused_ok = &{1'b0, span_fifo_in_ready, edge_fifo_in_ready};

endmodule
