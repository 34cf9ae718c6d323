// Schedule loader

module mdo_loader #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_scratch_base,
    csr_scratch_slice,
    hq_load_valid,
    ldr_load_ready,
    hq_load_handle,
    hq_load_addr,
    hq_load_bytes,
    ldr_load_done_valid,
    ldr_load_done_handle,
    ldr_load_done_error,
    ldr_load_done_detail,
    hq_unload_valid,
    ldr_unload_ready,
    hq_unload_handle,
    ldr_unload_done_valid,
    ldr_rd_req_valid,
    mov_ldr_rd_req_ready,
    ldr_rd_req_addr,
    ldr_rd_req_bytes,
    mov_ldr_rd_valid,
    ldr_rd_ready,
    mov_ldr_rd_data,
    mov_ldr_rd_last,
    mov_ldr_rd_error,
    ldr_comm_rd_valid,
    ldr_comm_rd_id,
    csr_comm_rd_enabled,
    csr_comm_rd_size,
    csr_comm_rd_rank,
    csr_comm_rd_base,
    ldr_rankmap_rd_valid,
    ldr_rankmap_rd_index,
    csr_rankmap_rd_peer,
    rsv_ldr_ready,
    ldr_sched_wr_valid,
    ldr_sched_wr_handle,
    ldr_sched_wr_vertex_count,
    ldr_sched_wr_root_start,
    ldr_sched_wr_root_count,
    ldr_vtx_wr_valid,
    ldr_vtx_wr_vertex,
    ldr_vtx_wr_sched,
    ldr_vtx_wr_edge_start,
    ldr_vtx_wr_edge_count,
    ldr_edge_wr_valid,
    ldr_edge_wr_addr,
    ldr_edge_wr_vertex,
    ldr_link_wr_valid,
    ldr_link_wr_block,
    ldr_link_wr_next,
    ldr_indeg_valid,
    ldr_indeg_vertex,
    rsv_indeg_ack_valid,
    rsv_indeg_ack_first,
    ldr_cnt_wr_valid,
    ldr_cnt_wr_vertex,
    rsv_rewrite_valid,
    ldr_rewrite_ready,
    rsv_rewrite_sched,
    ldr_rewrite_done,
    ldr_op_wr_valid,
    dsp_op_wr_ready,
    ldr_op_wr_vertex,
    ldr_op_wr_data
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [63:0] csr_scratch_base;
  input wire [31:0] csr_scratch_slice;
  input wire hq_load_valid;
  output wire ldr_load_ready;
  input wire [MDO_SCHED_W-1:0] hq_load_handle;
  input wire [63:0] hq_load_addr;
  input wire [31:0] hq_load_bytes;
  output wire ldr_load_done_valid;
  output wire [MDO_SCHED_W-1:0] ldr_load_done_handle;
  output wire [MDO_ERR_W-1:0] ldr_load_done_error;
  output wire [31:0] ldr_load_done_detail;
  input wire hq_unload_valid;
  output wire ldr_unload_ready;
  input wire [MDO_SCHED_W-1:0] hq_unload_handle;
  output wire ldr_unload_done_valid;
  output wire ldr_rd_req_valid;
  input wire mov_ldr_rd_req_ready;
  output wire [63:0] ldr_rd_req_addr;
  output wire [MDO_PIECE_BYTES_W:0] ldr_rd_req_bytes;
  input wire mov_ldr_rd_valid;
  output wire ldr_rd_ready;
  input wire [MDO_BEAT_W-1:0] mov_ldr_rd_data;
  input wire mov_ldr_rd_last;
  input wire mov_ldr_rd_error;
  output wire ldr_comm_rd_valid;
  output wire [MDO_COMM_W-1:0] ldr_comm_rd_id;
  input wire csr_comm_rd_enabled;
  input wire [MDO_RANK_W-1:0] csr_comm_rd_size;
  input wire [MDO_RANK_W-1:0] csr_comm_rd_rank;
  input wire [MDO_RANKMAP_W-1:0] csr_comm_rd_base;
  output wire ldr_rankmap_rd_valid;
  output wire [MDO_RANKMAP_W-1:0] ldr_rankmap_rd_index;
  input wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;
  input wire rsv_ldr_ready;
  output wire ldr_sched_wr_valid;
  output wire [MDO_SCHED_W-1:0] ldr_sched_wr_handle;
  output wire [MDO_VCOUNT_W-1:0] ldr_sched_wr_vertex_count;
  output wire [MDO_EDGE_W-1:0] ldr_sched_wr_root_start;
  output wire [MDO_ECOUNT_W-1:0] ldr_sched_wr_root_count;
  output wire ldr_vtx_wr_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_vtx_wr_vertex;
  output wire [MDO_SCHED_W-1:0] ldr_vtx_wr_sched;
  output wire [MDO_EDGE_W-1:0] ldr_vtx_wr_edge_start;
  output wire [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  output wire ldr_edge_wr_valid;
  output wire [MDO_EDGE_W-1:0] ldr_edge_wr_addr;
  output wire [MDO_VERTEX_W-1:0] ldr_edge_wr_vertex;
  output wire ldr_link_wr_valid;
  output wire [MDO_BLOCK_W-1:0] ldr_link_wr_block;
  output wire [MDO_BLOCK_W-1:0] ldr_link_wr_next;
  output wire ldr_indeg_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_indeg_vertex;
  input wire rsv_indeg_ack_valid;
  input wire rsv_indeg_ack_first;
  output wire ldr_cnt_wr_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_cnt_wr_vertex;
  input wire rsv_rewrite_valid;
  output wire ldr_rewrite_ready;
  input wire [MDO_SCHED_W-1:0] rsv_rewrite_sched;
  output wire ldr_rewrite_done;
  output wire ldr_op_wr_valid;
  input wire dsp_op_wr_ready;
  output wire [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  output wire [MDO_OPR_W-1:0] ldr_op_wr_data;

  localparam INDEX_W = 14;
  localparam SPAN_W = INDEX_W + MDO_ECOUNT_W;
  localparam BUFT_W = 90;
  localparam HEADER_BITS = 352;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INIT = 4'd1;
  localparam [3:0] ST_HEADER = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_SPACE = 4'd4;
  localparam [3:0] ST_BODY = 4'd5;
  localparam [3:0] ST_DRAIN = 4'd6;
  localparam [3:0] ST_RELEASE = 4'd7;
  localparam [3:0] ST_SCHED = 4'd8;
  localparam [3:0] ST_FINISH = 4'd9;
  localparam [3:0] ST_UNLOAD = 4'd10;
  localparam [3:0] ST_REWRITE_READ = 4'd11;
  localparam [3:0] ST_REWRITE = 4'd12;
  localparam [3:0] ST_DECIDE = 4'd13;

  localparam [2:0] PH_HEADER = 3'd0;
  localparam [2:0] PH_BUFFERS = 3'd1;
  localparam [2:0] PH_VERTICES = 3'd2;
  localparam [2:0] PH_EDGES = 3'd3;
  localparam [2:0] PH_END = 3'd4;

  reg live_q;
  reg [3:0] state_q;
  reg [2:0] phase_q;

  // load command
  reg [MDO_SCHED_W-1:0] handle_q;
  reg [63:0] loaded_q;

  // outcome
  reg failed_q;
  reg [MDO_ERR_W-1:0] error_q;
  reg [31:0] detail_q;
  reg done_valid_q;
  reg unload_done_q;
  reg rewrite_done_q;

  // beats and items
  wire beat_valid;
  wire beat_error;
  wire [MDO_BEAT_W-1:0] beat_data;
  wire [MDO_BUFFER_W:0] buffer_index;
  wire [INDEX_W-1:0] vertex_index;
  wire [15:0] edge_index;
  wire [MDO_BUFE_BITS-1:0] buffer_item;
  wire [MDO_VREC_BITS-1:0] vertex_item;
  wire [MDO_EDGE_ENTRY_BITS-1:0] edge_item;
  wire buffer_fire;
  wire buffer_last;
  wire vertex_fire;
  wire vertex_last;
  wire edge_item_fire;
  wire edge_last;

  // allocation
  reg alloc_wait_q;
  reg allocated_q;
  reg [MDO_BLOCK_W-1:0] vertex_alloc_index_q;
  reg [MDO_BLOCK_W-1:0] edge_alloc_index_q;
  reg [MDO_BLOCK_W-1:0] vertex_head_q;
  reg [MDO_BLOCK_W-1:0] vertex_tail_q;
  reg [MDO_BLOCK_W-1:0] edge_head_q;
  reg [MDO_BLOCK_W-1:0] edge_tail_q;
  reg link_valid_q;
  reg [MDO_BLOCK_W-1:0] link_block_q;
  reg [MDO_BLOCK_W-1:0] link_next_q;

  // in-degree acknowledgments
  reg [MDO_ECOUNT_W-1:0] acks_q;
  reg [MDO_VCOUNT_W-1:0] reached_q;

  // resolver schedule write
  reg sched_valid_q;

  // counter rewrite
  reg unload_loaded_q;
  reg rewrite_loaded_q;
  reg [MDO_SCHED_W-1:0] unload_handle_q;
  wire rewrite_end;

  // header fields and buffer table
  wire region_ready;
  wire [MDO_ERR_W-1:0] header_code;
  wire [MDO_VCOUNT_W-1:0] vertex_count;
  wire [MDO_ECOUNT_W-1:0] edge_count;
  wire [MDO_ECOUNT_W-1:0] root_count;
  wire [MDO_BUFFER_W:0] buffer_count;
  wire [31:0] vertex_offset;
  wire [31:0] edge_offset;
  wire [MDO_BLOCK_W-1:0] vertex_blocks;
  wire [MDO_BLOCK_W-1:0] edge_blocks;
  wire buffer_busy;
  wire buffer_err;
  wire [MDO_ERR_W-1:0] buffer_err_code;
  wire [31:0] buffer_err_detail;
  wire [MDO_BUFFER_LIMIT*BUFT_W-1:0] buffer_table;

  // submodule connections
  wire [MDO_BLOCK_W-1:0] vertex_free;
  wire vertex_alloc_busy;
  wire vertex_alloc_valid;
  wire [MDO_BLOCK_W-1:0] vertex_alloc_block;
  wire vertex_splice_valid;
  wire vertex_splice_ready;
  wire [MDO_BLOCK_W-1:0] vertex_splice_head;
  wire [MDO_BLOCK_W-1:0] vertex_splice_tail;
  wire [MDO_BLOCK_W-1:0] vertex_splice_count;
  wire vertex_walk_valid;
  wire [MDO_BLOCK_W-1:0] vertex_walk_block;
  wire [MDO_BLOCK_W-1:0] vertex_walk_next;
  wire [MDO_BLOCK_W-1:0] edge_free;
  wire edge_alloc_busy;
  wire edge_alloc_ready;
  wire edge_alloc_valid;
  wire [MDO_BLOCK_W-1:0] edge_alloc_block;
  wire edge_splice_valid;
  wire edge_splice_ready;
  wire [MDO_BLOCK_W-1:0] edge_splice_head;
  wire [MDO_BLOCK_W-1:0] edge_splice_tail;
  wire [MDO_BLOCK_W-1:0] edge_splice_count;
  wire [MDO_BLOCK_W-1:0] edge_walk_next;

  wire fetch_idle;
  wire fetch_done;
  wire [9:0] fetch_beats_out;

  wire vtx_in_valid;
  wire vtx_in_ready;
  wire vtx_err_valid;
  wire [MDO_ERR_W-1:0] vtx_err_code;
  wire [31:0] vtx_err_detail;
  wire vtx_pipe_busy;
  wire vtx_busy;
  wire vtx_vmap_rd_valid;
  wire [9:0] vtx_vmap_rd_addr;
  wire vtx_emap_rd_valid;
  wire [9:0] vtx_emap_rd_addr;
  wire span_wr_valid;
  wire [INDEX_W-1:0] span_wr_addr;
  wire [SPAN_W-1:0] span_wr_data;
  wire [INDEX_W:0] span_count;

  wire edg_in_valid;
  wire edg_in_ready;
  wire edg_err_valid;
  wire [MDO_ERR_W-1:0] edg_err_code;
  wire [31:0] edg_err_detail;
  wire edg_pipe_busy;
  wire edg_busy;
  wire edg_vmap_rd_valid;
  wire [9:0] edg_vmap_rd_addr;
  wire edg_emap_rd_valid;
  wire [9:0] edg_emap_rd_addr;

  wire [MDO_BLOCK_W-1:0] vmap_rdata;
  wire [MDO_BLOCK_W-1:0] emap_rdata;

  // handshakes
  wire load_fire = hq_load_valid & ldr_load_ready;
  wire unload_fire = hq_unload_valid & ldr_unload_ready;
  wire rewrite_fire = rsv_rewrite_valid & ldr_rewrite_ready;
  wire rd_fire = mov_ldr_rd_valid & ldr_rd_ready;
  wire edge_fire = ldr_edge_wr_valid & rsv_ldr_ready;
  wire link_fire = link_valid_q & rsv_ldr_ready;
  wire sched_fire = sched_valid_q & rsv_ldr_ready;

  // Nothing is accepted before the first cycle out of reset.
  assign ldr_load_ready = live_q & (state_q == ST_IDLE) & ~rsv_rewrite_valid;
  assign ldr_unload_ready = live_q & (state_q == ST_IDLE) & ~rsv_rewrite_valid & ~hq_load_valid;
  assign ldr_rewrite_ready = live_q & (state_q == ST_IDLE);

  // load command checks that need no fetch
  wire load_bad = (hq_load_addr[MDO_ALIGN_SHIFT-1:0] != 7'd0) | (hq_load_bytes < 32'd128);

  wire alloc_done = ~alloc_wait_q & ~vertex_alloc_busy & ~edge_alloc_busy & ~link_valid_q;
  wire pipes_busy = buffer_busy | vtx_pipe_busy | edg_pipe_busy;
  wire header_pop = (state_q == ST_HEADER) & beat_valid & ~beat_error & ~failed_q;
  wire body_start = (state_q == ST_DECIDE) & (header_code == MDO_ERR_NONE);
  wire fetch_error = (state_q == ST_BODY) & beat_valid & beat_error & ~failed_q & ~pipes_busy;

  // quiet when nothing of the load is left anywhere
  wire quiet = fetch_idle & (failed_q | fetch_done) & (fetch_beats_out == 10'd0) & ~beat_valid & ~pipes_busy & ~vtx_busy &
      ~edg_busy & (acks_q == {MDO_ECOUNT_W{1'b0}}) & alloc_done;

  // beat queue and item split
  mdo_loader_items u_items (
      .clk(clk),
      .rst_n(rst_n),
      .itm_live(live_q),
      .mov_ldr_rd_valid(mov_ldr_rd_valid),
      .ldr_rd_ready(ldr_rd_ready),
      .mov_ldr_rd_data(mov_ldr_rd_data),
      .mov_ldr_rd_error(mov_ldr_rd_error),
      .itm_restart(load_fire),
      .itm_body_start(body_start),
      .itm_body(state_q == ST_BODY),
      .itm_failed(failed_q),
      .itm_header_pop(header_pop),
      .itm_phase_buffers(phase_q == PH_BUFFERS),
      .itm_phase_vertices(phase_q == PH_VERTICES),
      .itm_phase_edges(phase_q == PH_EDGES),
      .itm_phase_end(phase_q == PH_END),
      .itm_vertex_offset(vertex_offset),
      .itm_edge_offset(edge_offset),
      .itm_buffer_count(buffer_count),
      .itm_vertex_count(vertex_count),
      .itm_edge_count(edge_count),
      .itm_alloc_done(alloc_done),
      .itm_buffer_busy(buffer_busy),
      .itm_vertex_busy(vtx_busy),
      .itm_beat_valid(beat_valid),
      .itm_beat_error(beat_error),
      .itm_beat_data(beat_data),
      .itm_buffer_fire(buffer_fire),
      .itm_buffer_last(buffer_last),
      .itm_buffer_item(buffer_item),
      .itm_buffer_index(buffer_index),
      .itm_vertex_valid(vtx_in_valid),
      .itm_vertex_ready(vtx_in_ready),
      .itm_vertex_fire(vertex_fire),
      .itm_vertex_last(vertex_last),
      .itm_vertex_item(vertex_item),
      .itm_vertex_index(vertex_index),
      .itm_edge_valid(edg_in_valid),
      .itm_edge_ready(edg_in_ready),
      .itm_edge_fire(edge_item_fire),
      .itm_edge_last(edge_last),
      .itm_edge_item(edge_item),
      .itm_edge_index(edge_index)
  );

  // schedule table, block returns and counter rewrite
  wire release_now = (state_q == ST_RELEASE);
  wire unload_now = (state_q == ST_UNLOAD) & unload_loaded_q;

  mdo_loader_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .sch_write((state_q == ST_SCHED) & ~sched_valid_q),
      .sch_handle(handle_q),
      .sch_vertex_count(vertex_count),
      .sch_vertex_blocks(vertex_blocks),
      .sch_vertex_head(vertex_head_q),
      .sch_vertex_tail(vertex_tail_q),
      .sch_edge_blocks(edge_blocks),
      .sch_edge_head(edge_head_q),
      .sch_edge_tail(edge_tail_q),
      .sch_unload(unload_fire),
      .sch_unload_handle(hq_unload_handle),
      .sch_rewrite(rewrite_fire),
      .sch_rewrite_handle(rsv_rewrite_sched),
      .sch_release_now(release_now),
      .sch_unload_now(unload_now),
      .sch_rewrite_read(state_q == ST_REWRITE_READ),
      .sch_rewrite_run(state_q == ST_REWRITE),
      .sch_rewrite_loaded(rewrite_loaded_q),
      .sch_rewrite_end(rewrite_end),
      .sch_vertex_splice_valid(vertex_splice_valid),
      .sch_vertex_splice_head(vertex_splice_head),
      .sch_vertex_splice_tail(vertex_splice_tail),
      .sch_vertex_splice_count(vertex_splice_count),
      .sch_edge_splice_valid(edge_splice_valid),
      .sch_edge_splice_head(edge_splice_head),
      .sch_edge_splice_tail(edge_splice_tail),
      .sch_edge_splice_count(edge_splice_count),
      .sch_vertex_walk_valid(vertex_walk_valid),
      .sch_vertex_walk_block(vertex_walk_block),
      .sch_vertex_walk_next(vertex_walk_next),
      .rsv_ldr_ready(rsv_ldr_ready),
      .ldr_cnt_wr_valid(ldr_cnt_wr_valid),
      .ldr_cnt_wr_vertex(ldr_cnt_wr_vertex)
  );

  assign edge_alloc_ready = ~link_valid_q | rsv_ldr_ready;

  // block maps of the load in progress
  wire vmap_en = vertex_alloc_valid | vtx_vmap_rd_valid | edg_vmap_rd_valid;
  wire [9:0] vmap_addr = vertex_alloc_valid ? vertex_alloc_index_q[9:0] :
      (vtx_vmap_rd_valid ? vtx_vmap_rd_addr : edg_vmap_rd_addr);
  wire emap_en = edge_alloc_valid | vtx_emap_rd_valid | edg_emap_rd_valid;
  wire [9:0] emap_addr = edge_alloc_valid ? edge_alloc_index_q[9:0] :
      (vtx_emap_rd_valid ? vtx_emap_rd_addr : edg_emap_rd_addr);

  mdo_ram_sp #(
      .WIDTH (MDO_BLOCK_W),
      .DEPTH (MDO_VERTEX_LIMIT / MDO_VBLOCK_SIZE),
      .ADDR_W(10)
  ) u_vmap (
      .clk(clk),
      .ram_en(vmap_en),
      .ram_we(vertex_alloc_valid),
      .ram_addr(vmap_addr),
      .ram_wdata(vertex_alloc_block),
      .ram_rdata(vmap_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (MDO_BLOCK_W),
      .DEPTH (MDO_EDGE_LIMIT / MDO_EBLOCK_SIZE),
      .ADDR_W(10)
  ) u_emap (
      .clk(clk),
      .ram_en(emap_en),
      .ram_we(edge_alloc_valid),
      .ram_addr(emap_addr),
      .ram_wdata(edge_alloc_block),
      .ram_rdata(emap_rdata)
  );

  mdo_loader_blocks u_vertex_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .blk_free_count(vertex_free),
      .blk_alloc_start(body_start),
      .blk_alloc_count(vertex_blocks),
      .blk_alloc_busy(vertex_alloc_busy),
      .blk_alloc_ready(1'b1),
      .blk_alloc_valid(vertex_alloc_valid),
      .blk_alloc_block(vertex_alloc_block),
      .blk_splice_valid(vertex_splice_valid),
      .blk_splice_ready(vertex_splice_ready),
      .blk_splice_head(vertex_splice_head),
      .blk_splice_tail(vertex_splice_tail),
      .blk_splice_count(vertex_splice_count),
      .blk_walk_valid(vertex_walk_valid),
      .blk_walk_block(vertex_walk_block),
      .blk_walk_next(vertex_walk_next)
  );

  mdo_loader_blocks u_edge_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .blk_free_count(edge_free),
      .blk_alloc_start(body_start),
      .blk_alloc_count(edge_blocks),
      .blk_alloc_busy(edge_alloc_busy),
      .blk_alloc_ready(edge_alloc_ready),
      .blk_alloc_valid(edge_alloc_valid),
      .blk_alloc_block(edge_alloc_block),
      .blk_splice_valid(edge_splice_valid),
      .blk_splice_ready(edge_splice_ready),
      .blk_splice_head(edge_splice_head),
      .blk_splice_tail(edge_splice_tail),
      .blk_splice_count(edge_splice_count),
      .blk_walk_valid(1'b0),
      .blk_walk_block({MDO_BLOCK_W{1'b0}}),
      .blk_walk_next(edge_walk_next)
  );

  mdo_loader_header u_header (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_load(load_fire & ~load_bad),
      .hdr_handle(hq_load_handle),
      .hdr_load_bytes(hq_load_bytes),
      .csr_scratch_base(csr_scratch_base),
      .csr_scratch_slice(csr_scratch_slice),
      .hdr_region_ready(region_ready),
      .hdr_capture(header_pop),
      .hdr_beat(beat_data[HEADER_BITS-1:0]),
      .hdr_check(state_q == ST_CHECK),
      .hdr_vertex_free(vertex_free),
      .hdr_edge_free(edge_free),
      .hdr_code(header_code),
      .hdr_vertex_count(vertex_count),
      .hdr_edge_count(edge_count),
      .hdr_root_count(root_count),
      .hdr_buffer_count(buffer_count),
      .hdr_vertex_offset(vertex_offset),
      .hdr_edge_offset(edge_offset),
      .hdr_vertex_blocks(vertex_blocks),
      .hdr_edge_blocks(edge_blocks),
      .hdr_failed(failed_q),
      .hdr_buffer_valid(buffer_fire),
      .hdr_buffer_entry(buffer_item),
      .hdr_buffer_index(buffer_index[MDO_BUFFER_W-1:0]),
      .hdr_buffer_busy(buffer_busy),
      .hdr_buffer_err_valid(buffer_err),
      .hdr_buffer_err_code(buffer_err_code),
      .hdr_buffer_err_detail(buffer_err_detail),
      .hdr_buffer_table(buffer_table)
  );

  mdo_loader_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fch_start(load_fire & ~load_bad),
      .fch_image_addr(hq_load_addr),
      .fch_image_bytes(hq_load_bytes),
      .fch_stop(failed_q),
      .fch_idle(fetch_idle),
      .fch_done(fetch_done),
      .fch_beats_out(fetch_beats_out),
      .fch_beat_taken(rd_fire),
      .fch_beat_last(mov_ldr_rd_last),
      .ldr_rd_req_valid(ldr_rd_req_valid),
      .mov_ldr_rd_req_ready(mov_ldr_rd_req_ready),
      .ldr_rd_req_addr(ldr_rd_req_addr),
      .ldr_rd_req_bytes(ldr_rd_req_bytes)
  );

  mdo_loader_vertex #(
      .VARIANT(VARIANT)
  ) u_vertex (
      .clk(clk),
      .rst_n(rst_n),
      .vtx_start(body_start),
      .vtx_handle(handle_q),
      .vtx_vertex_count(vertex_count),
      .vtx_edge_count(edge_count),
      .vtx_root_count(root_count),
      .vtx_buffer_count(buffer_count),
      .vtx_buffer_table(buffer_table),
      .vtx_failed(failed_q),
      .vtx_in_valid(vtx_in_valid),
      .vtx_in_ready(vtx_in_ready),
      .vtx_in_record(vertex_item),
      .vtx_in_index(vertex_index),
      .vtx_err_valid(vtx_err_valid),
      .vtx_err_code(vtx_err_code),
      .vtx_err_detail(vtx_err_detail),
      .vtx_pipe_busy(vtx_pipe_busy),
      .vtx_busy(vtx_busy),
      .ldr_comm_rd_valid(ldr_comm_rd_valid),
      .ldr_comm_rd_id(ldr_comm_rd_id),
      .csr_comm_rd_enabled(csr_comm_rd_enabled),
      .csr_comm_rd_size(csr_comm_rd_size),
      .csr_comm_rd_rank(csr_comm_rd_rank),
      .csr_comm_rd_base(csr_comm_rd_base),
      .ldr_rankmap_rd_valid(ldr_rankmap_rd_valid),
      .ldr_rankmap_rd_index(ldr_rankmap_rd_index),
      .csr_rankmap_rd_peer(csr_rankmap_rd_peer),
      .vtx_vmap_rd_valid(vtx_vmap_rd_valid),
      .vtx_vmap_rd_addr(vtx_vmap_rd_addr),
      .vtx_vmap_rd_data(vmap_rdata),
      .vtx_emap_rd_valid(vtx_emap_rd_valid),
      .vtx_emap_rd_addr(vtx_emap_rd_addr),
      .vtx_emap_rd_data(emap_rdata),
      .vtx_span_wr_valid(span_wr_valid),
      .vtx_span_wr_addr(span_wr_addr),
      .vtx_span_wr_data(span_wr_data),
      .vtx_span_count(span_count),
      .rsv_ldr_ready(rsv_ldr_ready),
      .ldr_vtx_wr_valid(ldr_vtx_wr_valid),
      .ldr_vtx_wr_vertex(ldr_vtx_wr_vertex),
      .ldr_vtx_wr_sched(ldr_vtx_wr_sched),
      .ldr_vtx_wr_edge_start(ldr_vtx_wr_edge_start),
      .ldr_vtx_wr_edge_count(ldr_vtx_wr_edge_count),
      .ldr_op_wr_valid(ldr_op_wr_valid),
      .dsp_op_wr_ready(dsp_op_wr_ready),
      .ldr_op_wr_vertex(ldr_op_wr_vertex),
      .ldr_op_wr_data(ldr_op_wr_data)
  );

  mdo_loader_edge u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .edg_start(body_start),
      .edg_vertex_count(vertex_count),
      .edg_root_count(root_count),
      .edg_span_enable((phase_q == PH_EDGES) & ~vtx_busy),
      .edg_span_total(span_count),
      .edg_span_wr_valid(span_wr_valid),
      .edg_span_wr_addr(span_wr_addr),
      .edg_span_wr_data(span_wr_data),
      .edg_failed(failed_q),
      .edg_in_valid(edg_in_valid),
      .edg_in_ready(edg_in_ready),
      .edg_in_successor(edge_item),
      .edg_in_index(edge_index),
      .edg_err_valid(edg_err_valid),
      .edg_err_code(edg_err_code),
      .edg_err_detail(edg_err_detail),
      .edg_pipe_busy(edg_pipe_busy),
      .edg_busy(edg_busy),
      .edg_vmap_rd_valid(edg_vmap_rd_valid),
      .edg_vmap_rd_addr(edg_vmap_rd_addr),
      .edg_vmap_rd_data(vmap_rdata),
      .edg_emap_rd_valid(edg_emap_rd_valid),
      .edg_emap_rd_addr(edg_emap_rd_addr),
      .edg_emap_rd_data(emap_rdata),
      .rsv_ldr_ready(rsv_ldr_ready),
      .ldr_edge_wr_valid(ldr_edge_wr_valid),
      .ldr_edge_wr_addr(ldr_edge_wr_addr),
      .ldr_edge_wr_vertex(ldr_edge_wr_vertex),
      .ldr_indeg_valid(ldr_indeg_valid),
      .ldr_indeg_vertex(ldr_indeg_vertex)
  );

  // resolver writes owned here
  assign ldr_link_wr_valid = link_valid_q;
  assign ldr_link_wr_block = link_block_q;
  assign ldr_link_wr_next = link_next_q;
  assign ldr_sched_wr_valid = sched_valid_q;
  assign ldr_sched_wr_handle = handle_q;
  assign ldr_sched_wr_vertex_count = vertex_count;
  assign ldr_sched_wr_root_start = (root_count == {MDO_ECOUNT_W{1'b0}}) ? {MDO_EDGE_W{1'b0}} :
      {edge_head_q, {MDO_EBLOCK_SHIFT{1'b0}}};
  assign ldr_sched_wr_root_count = root_count;

  // completions to the host queue and the resolver
  assign ldr_load_done_valid = done_valid_q;
  assign ldr_load_done_handle = handle_q;
  assign ldr_load_done_error = error_q;
  assign ldr_load_done_detail = detail_q;
  assign ldr_unload_done_valid = unload_done_q;
  assign ldr_rewrite_done = rewrite_done_q;

  // load, unload and rewrite sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      state_q <= ST_IDLE;
      phase_q <= PH_HEADER;
      handle_q <= {MDO_SCHED_W{1'b0}};
      loaded_q <= 64'd0;
      failed_q <= 1'b0;
      error_q <= MDO_ERR_NONE;
      detail_q <= 32'd0;
      done_valid_q <= 1'b0;
      unload_done_q <= 1'b0;
      rewrite_done_q <= 1'b0;
      allocated_q <= 1'b0;
      sched_valid_q <= 1'b0;
      unload_loaded_q <= 1'b0;
      rewrite_loaded_q <= 1'b0;
      unload_handle_q <= {MDO_SCHED_W{1'b0}};
    end else begin
      live_q <= 1'b1;
      done_valid_q <= 1'b0;
      unload_done_q <= 1'b0;
      rewrite_done_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (rewrite_fire) begin
            rewrite_loaded_q <= loaded_q[rsv_rewrite_sched];
            state_q <= ST_REWRITE_READ;
          end else if (load_fire) begin
            handle_q <= hq_load_handle;
            phase_q <= PH_HEADER;
            allocated_q <= 1'b0;
            if (load_bad) begin
              failed_q <= 1'b1;
              error_q  <= MDO_ERR_BAD_LAYOUT;
              detail_q <= 32'd0;
              state_q  <= ST_FINISH;
            end else begin
              failed_q <= 1'b0;
              error_q  <= MDO_ERR_NONE;
              detail_q <= 32'd0;
              state_q  <= ST_INIT;
            end
          end else if (unload_fire) begin
            unload_handle_q <= hq_unload_handle;
            unload_loaded_q <= loaded_q[hq_unload_handle];
            state_q <= ST_UNLOAD;
          end
        end

        ST_INIT: begin
          if (region_ready) begin
            state_q <= ST_HEADER;
          end
        end

        ST_HEADER: begin
          if (beat_valid & beat_error) begin
            failed_q <= 1'b1;
            error_q  <= MDO_ERR_FETCH;
            detail_q <= 32'd0;
            state_q  <= ST_DRAIN;
          end else if (header_pop) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          state_q <= ST_SPACE;
        end

        ST_SPACE: begin
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (header_code != MDO_ERR_NONE) begin
            failed_q <= 1'b1;
            error_q  <= header_code;
            detail_q <= 32'd0;
            state_q  <= ST_DRAIN;
          end else begin
            allocated_q <= 1'b1;
            phase_q <= (buffer_count != {(MDO_BUFFER_W + 1) {1'b0}}) ? PH_BUFFERS : PH_VERTICES;
            state_q <= ST_BODY;
          end
        end

        ST_BODY: begin
          if (buffer_err) begin
            failed_q <= 1'b1;
            error_q  <= buffer_err_code;
            detail_q <= buffer_err_detail;
            state_q  <= ST_DRAIN;
          end else if (vtx_err_valid) begin
            failed_q <= 1'b1;
            error_q  <= vtx_err_code;
            detail_q <= vtx_err_detail;
            state_q  <= ST_DRAIN;
          end else if (edg_err_valid) begin
            failed_q <= 1'b1;
            error_q  <= edg_err_code;
            detail_q <= edg_err_detail;
            state_q  <= ST_DRAIN;
          end else if (fetch_error) begin
            failed_q <= 1'b1;
            error_q  <= MDO_ERR_FETCH;
            detail_q <= 32'd0;
            state_q  <= ST_DRAIN;
          end else if ((phase_q == PH_END) & quiet) begin
            if (reached_q != vertex_count) begin
              failed_q <= 1'b1;
              error_q  <= MDO_ERR_UNREACHED;
              detail_q <= 32'd0;
              state_q  <= ST_RELEASE;
            end else begin
              state_q <= ST_SCHED;
            end
          end

          // advance through the regions
          if (buffer_fire & buffer_last) begin
            phase_q <= PH_VERTICES;
          end else if (vertex_fire & vertex_last) begin
            phase_q <= (edge_count != {MDO_ECOUNT_W{1'b0}}) ? PH_EDGES : PH_END;
          end else if (edge_item_fire & edge_last) begin
            phase_q <= PH_END;
          end
        end

        ST_DRAIN: begin
          if (quiet) begin
            state_q <= allocated_q ? ST_RELEASE : ST_FINISH;
          end
        end

        ST_RELEASE: begin
          state_q <= ST_FINISH;
        end

        ST_SCHED: begin
          if (!sched_valid_q) begin
            sched_valid_q <= 1'b1;
            loaded_q[handle_q] <= 1'b1;
          end else if (sched_fire) begin
            sched_valid_q <= 1'b0;
            state_q <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          done_valid_q <= 1'b1;
          state_q <= ST_IDLE;
        end

        ST_UNLOAD: begin
          loaded_q[unload_handle_q] <= 1'b0;
          unload_done_q <= 1'b1;
          state_q <= ST_IDLE;
        end

        ST_REWRITE_READ: begin
          state_q <= ST_REWRITE;
        end

        ST_REWRITE: begin
          if (rewrite_end) begin
            rewrite_done_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // block allocation bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_wait_q <= 1'b0;
      vertex_alloc_index_q <= {MDO_BLOCK_W{1'b0}};
      edge_alloc_index_q <= {MDO_BLOCK_W{1'b0}};
      vertex_head_q <= {MDO_BLOCK_W{1'b0}};
      vertex_tail_q <= {MDO_BLOCK_W{1'b0}};
      edge_head_q <= {MDO_BLOCK_W{1'b0}};
      edge_tail_q <= {MDO_BLOCK_W{1'b0}};
      link_valid_q <= 1'b0;
      link_block_q <= {MDO_BLOCK_W{1'b0}};
      link_next_q <= {MDO_BLOCK_W{1'b0}};
    end else begin
      alloc_wait_q <= body_start;

      if (body_start) begin
        vertex_alloc_index_q <= {MDO_BLOCK_W{1'b0}};
        edge_alloc_index_q   <= {MDO_BLOCK_W{1'b0}};
      end

      if (vertex_alloc_valid) begin
        vertex_alloc_index_q <= vertex_alloc_index_q + 1'b1;
        vertex_tail_q <= vertex_alloc_block;
        if (vertex_alloc_index_q == {MDO_BLOCK_W{1'b0}}) begin
          vertex_head_q <= vertex_alloc_block;
        end
      end

      // Every edge block after the first is linked from its predecessor,
      // so a span can run on across a block end in the resolver.
      if (edge_alloc_valid) begin
        edge_alloc_index_q <= edge_alloc_index_q + 1'b1;
        edge_tail_q <= edge_alloc_block;
        if (edge_alloc_index_q == {MDO_BLOCK_W{1'b0}}) begin
          edge_head_q <= edge_alloc_block;
        end
      end

      if (edge_alloc_valid & (edge_alloc_index_q != {MDO_BLOCK_W{1'b0}})) begin
        link_valid_q <= 1'b1;
        link_block_q <= edge_tail_q;
        link_next_q  <= edge_alloc_block;
      end else if (link_fire) begin
        link_valid_q <= 1'b0;
      end
    end
  end

  // in-degree acknowledgments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_q <= {MDO_ECOUNT_W{1'b0}};
      reached_q <= {MDO_VCOUNT_W{1'b0}};
    end else begin
      acks_q <= acks_q + {{(MDO_ECOUNT_W - 1) {1'b0}}, edge_fire} -
          {{(MDO_ECOUNT_W - 1) {1'b0}}, rsv_indeg_ack_valid};
      if (body_start) begin
        reached_q <= {MDO_VCOUNT_W{1'b0}};
      end else if (rsv_indeg_ack_valid & rsv_indeg_ack_first) begin
        reached_q <= reached_q + 1'b1;
      end
    end
  end

  wire unused_ok = &{
    1'b0,
    vertex_splice_ready,
    edge_splice_ready,
    edge_walk_next,
    beat_data[MDO_BEAT_W-1:HEADER_BITS],
    buffer_index[MDO_BUFFER_W]
  };

endmodule
