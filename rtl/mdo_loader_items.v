// Loader beat queue and item split

module mdo_loader_items (
    clk,
    rst_n,
    itm_live,
    mov_ldr_rd_valid,
    ldr_rd_ready,
    mov_ldr_rd_data,
    mov_ldr_rd_error,
    itm_restart,
    itm_body_start,
    itm_body,
    itm_failed,
    itm_header_pop,
    itm_phase_buffers,
    itm_phase_vertices,
    itm_phase_edges,
    itm_phase_end,
    itm_vertex_offset,
    itm_edge_offset,
    itm_buffer_count,
    itm_vertex_count,
    itm_edge_count,
    itm_alloc_done,
    itm_buffer_busy,
    itm_vertex_busy,
    itm_beat_valid,
    itm_beat_error,
    itm_beat_data,
    itm_buffer_fire,
    itm_buffer_last,
    itm_buffer_item,
    itm_buffer_index,
    itm_vertex_valid,
    itm_vertex_ready,
    itm_vertex_fire,
    itm_vertex_last,
    itm_vertex_item,
    itm_vertex_index,
    itm_edge_valid,
    itm_edge_ready,
    itm_edge_fire,
    itm_edge_last,
    itm_edge_item,
    itm_edge_index
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  localparam INDEX_W = 14;
  localparam EDGE_INDEX_W = 16;
  localparam BEAT_BYTES = 128;

  input wire clk;
  input wire rst_n;
  input wire itm_live;
  input wire mov_ldr_rd_valid;
  output wire ldr_rd_ready;
  input wire [MDO_BEAT_W-1:0] mov_ldr_rd_data;
  input wire mov_ldr_rd_error;
  input wire itm_restart;
  input wire itm_body_start;
  input wire itm_body;
  input wire itm_failed;
  input wire itm_header_pop;
  input wire itm_phase_buffers;
  input wire itm_phase_vertices;
  input wire itm_phase_edges;
  input wire itm_phase_end;
  input wire [31:0] itm_vertex_offset;
  input wire [31:0] itm_edge_offset;
  input wire [MDO_BUFFER_W:0] itm_buffer_count;
  input wire [MDO_VCOUNT_W-1:0] itm_vertex_count;
  input wire [MDO_ECOUNT_W-1:0] itm_edge_count;
  input wire itm_alloc_done;
  input wire itm_buffer_busy;
  input wire itm_vertex_busy;
  output wire itm_beat_valid;
  output wire itm_beat_error;
  output wire [MDO_BEAT_W-1:0] itm_beat_data;
  output wire itm_buffer_fire;
  output wire itm_buffer_last;
  output reg [MDO_BUFE_BITS-1:0] itm_buffer_item;
  output wire [MDO_BUFFER_W:0] itm_buffer_index;
  output wire itm_vertex_valid;
  input wire itm_vertex_ready;
  output wire itm_vertex_fire;
  output wire itm_vertex_last;
  output reg [MDO_VREC_BITS-1:0] itm_vertex_item;
  output wire [INDEX_W-1:0] itm_vertex_index;
  output wire itm_edge_valid;
  input wire itm_edge_ready;
  output wire itm_edge_fire;
  output wire itm_edge_last;
  output reg [MDO_EDGE_ENTRY_BITS-1:0] itm_edge_item;
  output wire [EDGE_INDEX_W-1:0] itm_edge_index;

  reg [31:0] beat_offset_q;
  reg [MDO_BUFFER_W:0] buffer_index_q;
  reg [INDEX_W-1:0] vertex_index_q;
  reg [EDGE_INDEX_W-1:0] edge_index_q;
  wire beat_queue_ready;
  wire [1:0] beat_queue_count;

  assign itm_buffer_index = buffer_index_q;
  assign itm_vertex_index = vertex_index_q;
  assign itm_edge_index   = edge_index_q;

  // select the item of each kind from the beat
  integer slot;
  always @(*) begin
    itm_buffer_item = {MDO_BUFE_BITS{1'b0}};
    itm_vertex_item = {MDO_VREC_BITS{1'b0}};
    itm_edge_item   = {MDO_EDGE_ENTRY_BITS{1'b0}};
    for (slot = 0; slot < MDO_BEAT_W / MDO_EDGE_ENTRY_BITS; slot = slot + 1) begin
      itm_edge_item = itm_edge_item |
          (itm_beat_data[slot*MDO_EDGE_ENTRY_BITS+:MDO_EDGE_ENTRY_BITS] &
          {MDO_EDGE_ENTRY_BITS{edge_index_q[4:0] == slot[4:0]}});
    end
    for (slot = 0; slot < MDO_BEAT_W / MDO_BUFE_BITS; slot = slot + 1) begin
      itm_buffer_item = itm_buffer_item | (itm_beat_data[slot*MDO_BUFE_BITS+:MDO_BUFE_BITS] &
          {MDO_BUFE_BITS{buffer_index_q[2:0] == slot[2:0]}});
    end
    for (slot = 0; slot < MDO_BEAT_W / MDO_VREC_BITS; slot = slot + 1) begin
      itm_vertex_item = itm_vertex_item | (itm_beat_data[slot*MDO_VREC_BITS+:MDO_VREC_BITS] &
          {MDO_VREC_BITS{vertex_index_q[1:0] == slot[1:0]}});
    end
  end

  assign itm_buffer_last = ({1'b0, buffer_index_q} == itm_buffer_count - 1'b1);
  assign itm_vertex_last = ({1'b0, vertex_index_q} == itm_vertex_count - 1'b1);
  assign itm_edge_last   = ({1'b0, edge_index_q} == itm_edge_count - 1'b1);

  wire beat_ok = itm_body & itm_beat_valid & ~itm_beat_error & ~itm_failed;

  // Beats in a gap before an array, and after the last one, are skipped.
  wire before_vertices = (beat_offset_q < itm_vertex_offset);
  wire before_edges = (beat_offset_q < itm_edge_offset);
  wire skip_fire = beat_ok & (itm_phase_end | (itm_phase_vertices & before_vertices) |
      (itm_phase_edges & before_edges));
  assign itm_buffer_fire = beat_ok & itm_phase_buffers;
  assign itm_vertex_valid = beat_ok & itm_phase_vertices & ~before_vertices & itm_alloc_done &
      ~itm_buffer_busy;
  assign itm_vertex_fire = itm_vertex_valid & itm_vertex_ready;
  assign itm_edge_valid = beat_ok & itm_phase_edges & ~before_edges & ~itm_vertex_busy;
  assign itm_edge_fire = itm_edge_valid & itm_edge_ready;

  wire beat_pop = itm_header_pop | skip_fire |
      (itm_buffer_fire & ((buffer_index_q[2:0] == 3'd7) | itm_buffer_last)) |
      (itm_vertex_fire & ((vertex_index_q[1:0] == 2'd3) | itm_vertex_last)) |
      (itm_edge_fire & ((edge_index_q[4:0] == 5'd31) | itm_edge_last));

  // Beats wait in a two-entry queue, so ldr_rd_ready comes from a
  // register. Once a load has failed, every beat still owed by the mover is
  // taken and dropped.
  assign ldr_rd_ready = itm_live & beat_queue_ready;

  mdo_fifo #(
      .WIDTH (MDO_BEAT_W + 1),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mov_ldr_rd_valid & itm_live),
      .fifo_in_ready(beat_queue_ready),
      .fifo_in_data({mov_ldr_rd_error, mov_ldr_rd_data}),
      .fifo_out_valid(itm_beat_valid),
      .fifo_out_ready(beat_pop | itm_failed),
      .fifo_out_data({itm_beat_error, itm_beat_data}),
      .fifo_count(beat_queue_count)
  );

  // count bytes and items
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_offset_q  <= 32'd0;
      buffer_index_q <= {(MDO_BUFFER_W + 1) {1'b0}};
      vertex_index_q <= {INDEX_W{1'b0}};
      edge_index_q   <= {EDGE_INDEX_W{1'b0}};
    end else begin
      if (itm_restart) begin
        beat_offset_q <= 32'd0;
      end else if (beat_pop) begin
        beat_offset_q <= beat_offset_q + BEAT_BYTES;
      end

      if (itm_body_start) begin
        buffer_index_q <= {(MDO_BUFFER_W + 1) {1'b0}};
        vertex_index_q <= {INDEX_W{1'b0}};
        edge_index_q   <= {EDGE_INDEX_W{1'b0}};
      end else begin
        if (itm_buffer_fire) begin
          buffer_index_q <= buffer_index_q + 1'b1;
        end
        if (itm_vertex_fire) begin
          vertex_index_q <= vertex_index_q + 1'b1;
        end
        if (itm_edge_fire) begin
          edge_index_q <= edge_index_q + 1'b1;
        end
      end
    end
  end

  wire unused_items = ^beat_queue_count;

endmodule
