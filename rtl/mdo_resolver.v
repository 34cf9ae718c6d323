// mdo_resolver, placeholder

module mdo_resolver (
    clk,
    rst_n,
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
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    rsv_run_done_handle,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    dsp_cpl_sched,
    dsp_cpl_vertex,
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    snd_cpl_sched,
    snd_cpl_vertex,
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    rcv_cpl_sched,
    rcv_cpl_vertex,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    xp_cpl_sched,
    xp_cpl_vertex,
    mov_cpl_valid,
    rsv_mov_cpl_ready,
    mov_cpl_sched,
    mov_cpl_vertex,
    rsv_release_valid,
    rsv_release_sched,
    rsv_release_vertex,
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting,
    rsv_busy
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  output wire rsv_ldr_ready;
  input wire ldr_sched_wr_valid;
  input wire [MDO_SCHED_W-1:0] ldr_sched_wr_handle;
  input wire [MDO_VCOUNT_W-1:0] ldr_sched_wr_vertex_count;
  input wire [MDO_EDGE_W-1:0] ldr_sched_wr_root_start;
  input wire [MDO_ECOUNT_W-1:0] ldr_sched_wr_root_count;
  input wire ldr_vtx_wr_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_vtx_wr_vertex;
  input wire [MDO_SCHED_W-1:0] ldr_vtx_wr_sched;
  input wire [MDO_EDGE_W-1:0] ldr_vtx_wr_edge_start;
  input wire [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  input wire ldr_edge_wr_valid;
  input wire [MDO_EDGE_W-1:0] ldr_edge_wr_addr;
  input wire [MDO_VERTEX_W-1:0] ldr_edge_wr_vertex;
  input wire ldr_link_wr_valid;
  input wire [MDO_BLOCK_W-1:0] ldr_link_wr_block;
  input wire [MDO_BLOCK_W-1:0] ldr_link_wr_next;
  input wire ldr_indeg_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_indeg_vertex;
  output wire rsv_indeg_ack_valid;
  output wire rsv_indeg_ack_first;
  input wire ldr_cnt_wr_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_cnt_wr_vertex;
  output wire rsv_rewrite_valid;
  input wire ldr_rewrite_ready;
  output wire [MDO_SCHED_W-1:0] rsv_rewrite_sched;
  input wire ldr_rewrite_done;
  input wire hq_run_valid;
  output wire rsv_run_ready;
  input wire [MDO_SCHED_W-1:0] hq_run_handle;
  output wire rsv_run_done_valid;
  output wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  input wire dsp_cpl_valid;
  output wire rsv_dsp_cpl_ready;
  input wire [MDO_SCHED_W-1:0] dsp_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  input wire snd_cpl_valid;
  output wire rsv_snd_cpl_ready;
  input wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  input wire rcv_cpl_valid;
  output wire rsv_rcv_cpl_ready;
  input wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  input wire xp_cpl_valid;
  output wire rsv_xp_cpl_ready;
  input wire [MDO_SCHED_W-1:0] xp_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  input wire mov_cpl_valid;
  output wire rsv_mov_cpl_ready;
  input wire [MDO_SCHED_W-1:0] mov_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] mov_cpl_vertex;
  output wire rsv_release_valid;
  output wire [MDO_SCHED_W-1:0] rsv_release_sched;
  output wire [MDO_VERTEX_W-1:0] rsv_release_vertex;
  output wire rsv_cpl_taken_valid;
  output wire [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] rsv_busy;

  // Not built yet: every output is tied off and no request is accepted.
  assign rsv_ldr_ready = 0;
  assign rsv_indeg_ack_valid = 0;
  assign rsv_indeg_ack_first = 0;
  assign rsv_rewrite_valid = 0;
  assign rsv_rewrite_sched = 0;
  assign rsv_run_ready = 0;
  assign rsv_run_done_valid = 0;
  assign rsv_run_done_handle = 0;
  assign rsv_dsp_cpl_ready = 0;
  assign rsv_snd_cpl_ready = 0;
  assign rsv_rcv_cpl_ready = 0;
  assign rsv_xp_cpl_ready = 0;
  assign rsv_mov_cpl_ready = 0;
  assign rsv_release_valid = 0;
  assign rsv_release_sched = 0;
  assign rsv_release_vertex = 0;
  assign rsv_cpl_taken_valid = 0;
  assign rsv_cpl_taken_sched = 0;
  assign rsv_busy = 0;

endmodule
