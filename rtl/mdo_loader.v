// mdo_loader, placeholder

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

  // Not built yet: every output is tied off and no request is accepted.
  assign ldr_load_ready = 0;
  assign ldr_load_done_valid = 0;
  assign ldr_load_done_handle = 0;
  assign ldr_load_done_error = 0;
  assign ldr_load_done_detail = 0;
  assign ldr_unload_ready = 0;
  assign ldr_unload_done_valid = 0;
  assign ldr_rd_req_valid = 0;
  assign ldr_rd_req_addr = 0;
  assign ldr_rd_req_bytes = 0;
  assign ldr_rd_ready = 0;
  assign ldr_comm_rd_valid = 0;
  assign ldr_comm_rd_id = 0;
  assign ldr_rankmap_rd_valid = 0;
  assign ldr_rankmap_rd_index = 0;
  assign ldr_sched_wr_valid = 0;
  assign ldr_sched_wr_handle = 0;
  assign ldr_sched_wr_vertex_count = 0;
  assign ldr_sched_wr_root_start = 0;
  assign ldr_sched_wr_root_count = 0;
  assign ldr_vtx_wr_valid = 0;
  assign ldr_vtx_wr_vertex = 0;
  assign ldr_vtx_wr_sched = 0;
  assign ldr_vtx_wr_edge_start = 0;
  assign ldr_vtx_wr_edge_count = 0;
  assign ldr_edge_wr_valid = 0;
  assign ldr_edge_wr_addr = 0;
  assign ldr_edge_wr_vertex = 0;
  assign ldr_link_wr_valid = 0;
  assign ldr_link_wr_block = 0;
  assign ldr_link_wr_next = 0;
  assign ldr_indeg_valid = 0;
  assign ldr_indeg_vertex = 0;
  assign ldr_cnt_wr_valid = 0;
  assign ldr_cnt_wr_vertex = 0;
  assign ldr_rewrite_ready = 0;
  assign ldr_rewrite_done = 0;
  assign ldr_op_wr_valid = 0;
  assign ldr_op_wr_vertex = 0;
  assign ldr_op_wr_data = 0;

endmodule
