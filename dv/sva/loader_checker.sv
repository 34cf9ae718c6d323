// Schedule loader checkers

module loader_checker (
    input wire clk,
    input wire rst_n,
    input wire hq_load_valid,
    input wire ldr_load_ready,
    input wire [5:0] hq_load_handle,
    input wire ldr_load_done_valid,
    input wire hq_unload_valid,
    input wire ldr_unload_ready,
    input wire ldr_unload_done_valid,
    input wire ldr_rd_req_valid,
    input wire mov_ldr_rd_req_ready,
    input wire [63:0] ldr_rd_req_addr,
    input wire [12:0] ldr_rd_req_bytes,
    input wire ldr_comm_rd_valid,
    input wire ldr_rankmap_rd_valid,
    input wire rsv_ldr_ready,
    input wire ldr_sched_wr_valid,
    input wire [5:0] ldr_sched_wr_handle,
    input wire [14:0] ldr_sched_wr_vertex_count,
    input wire [16:0] ldr_sched_wr_root_start,
    input wire [16:0] ldr_sched_wr_root_count,
    input wire ldr_vtx_wr_valid,
    input wire [14:0] ldr_vtx_wr_vertex,
    input wire [16:0] ldr_vtx_wr_edge_start,
    input wire [16:0] ldr_vtx_wr_edge_count,
    input wire ldr_edge_wr_valid,
    input wire [16:0] ldr_edge_wr_addr,
    input wire [14:0] ldr_edge_wr_vertex,
    input wire ldr_link_wr_valid,
    input wire [10:0] ldr_link_wr_block,
    input wire [10:0] ldr_link_wr_next,
    input wire ldr_indeg_valid,
    input wire [14:0] ldr_indeg_vertex,
    input wire rsv_indeg_ack_valid,
    input wire ldr_cnt_wr_valid,
    input wire [14:0] ldr_cnt_wr_vertex,
    input wire rsv_rewrite_valid,
    input wire ldr_rewrite_ready,
    input wire ldr_rewrite_done,
    input wire ldr_op_wr_valid,
    input wire dsp_op_wr_ready,
    input wire [14:0] ldr_op_wr_vertex,
    input wire [228:0] ldr_op_wr_data,
    input wire [3:0] state_q,
    input wire failed_q,
    input wire [16:0] acks_q,
    input wire [14:0] reached_q,
    input wire [63:0] loaded_q,
    input wire link_valid_q,
    input wire beat_valid,
    input wire [9:0] fetch_beats_out
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_FINISH = 4'd9;
  localparam [3:0] ST_UNLOAD = 4'd10;
  localparam [3:0] ST_REWRITE = 4'd12;

  wire write_any = ldr_sched_wr_valid | ldr_vtx_wr_valid | ldr_link_wr_valid | ldr_cnt_wr_valid;
  wire [2:0] write_count = {2'd0, ldr_sched_wr_valid} + {2'd0, ldr_vtx_wr_valid} +
      {2'd0, ldr_link_wr_valid} + {2'd0, ldr_cnt_wr_valid};

  // held requests keep valid and payload until taken
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_rd_req_valid && !mov_ldr_rd_req_ready |=> ldr_rd_req_valid && $stable(
      ldr_rd_req_addr
  ) && $stable(
      ldr_rd_req_bytes
  ));
  a_sched_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_sched_wr_valid && !rsv_ldr_ready |=> ldr_sched_wr_valid && $stable(
      ldr_sched_wr_handle
  ) && $stable(
      ldr_sched_wr_vertex_count
  ) && $stable(
      ldr_sched_wr_root_start
  ) && $stable(
      ldr_sched_wr_root_count
  ));
  a_vtx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_vtx_wr_valid && !rsv_ldr_ready |=> ldr_vtx_wr_valid && $stable(
      ldr_vtx_wr_vertex
  ) && $stable(
      ldr_vtx_wr_edge_start
  ) && $stable(
      ldr_vtx_wr_edge_count
  ));
  a_edge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_edge_wr_valid && !rsv_ldr_ready |=> ldr_edge_wr_valid && $stable(
      ldr_edge_wr_addr
  ) && $stable(
      ldr_edge_wr_vertex
  ));
  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_link_wr_valid && !rsv_ldr_ready |=> ldr_link_wr_valid && $stable(
      ldr_link_wr_block
  ) && $stable(
      ldr_link_wr_next
  ));
  a_cnt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_cnt_wr_valid && !rsv_ldr_ready |=> ldr_cnt_wr_valid && $stable(
      ldr_cnt_wr_vertex
  ));
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_op_wr_valid && !dsp_op_wr_ready |=> ldr_op_wr_valid && $stable(
      ldr_op_wr_vertex
  ) && $stable(
      ldr_op_wr_data
  ));

  // read requests are aligned and stay inside one 2 KB block
  a_rd_req_align :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_rd_req_valid |-> ldr_rd_req_addr[6:0] == 7'd0);
  a_rd_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_rd_req_valid |-> ldr_rd_req_bytes != 13'd0 && ldr_rd_req_bytes <= 13'd2048);
  a_rd_req_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_rd_req_valid |-> {2'b00, ldr_rd_req_addr[10:0]} + ldr_rd_req_bytes <= 13'd2048);

  // resolver writes share one port
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_count <= 3'd1);
  a_edge_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_edge_wr_valid |-> !write_any);
  a_edge_indeg :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_edge_wr_valid == ldr_indeg_valid && (!ldr_indeg_valid || ldr_indeg_vertex == ldr_edge_wr_vertex));

  // physical numbers stay inside the tables
  a_vertex_range :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_vtx_wr_valid |-> ldr_vtx_wr_vertex < 15'd17408);
  a_edge_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_edge_wr_valid |-> ldr_edge_wr_addr < 17'd69632 && ldr_edge_wr_vertex < 15'd17408);
  a_link_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_link_wr_valid |-> ldr_link_wr_block < 11'd1088 && ldr_link_wr_next < 11'd1088 &&
    ldr_link_wr_block != ldr_link_wr_next);
  a_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_cnt_wr_valid |-> ldr_cnt_wr_vertex < 15'd17408);

  // table writes and lookups belong to a load
  a_load_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_vtx_wr_valid || ldr_edge_wr_valid || ldr_link_wr_valid || ldr_sched_wr_valid || ldr_op_wr_valid ||
    ldr_comm_rd_valid || ldr_rankmap_rd_valid || ldr_rd_req_valid |-> state_q != ST_IDLE);
  a_cnt_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_cnt_wr_valid |-> state_q == ST_REWRITE);
  a_sched_success :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_sched_wr_valid |-> !failed_q);

  // done pulses last one cycle and leave the loader idle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_load_done_valid |-> state_q == ST_IDLE && $past(
      state_q
  ) == ST_FINISH);
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldr_load_done_valid |-> acks_q == 17'd0 && !link_valid_q && !beat_valid && fetch_beats_out == 10'd0);
  a_unload_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_unload_done_valid |-> $past(
      state_q
  ) == ST_UNLOAD);
  a_rewrite_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_rewrite_done |-> $past(
      state_q
  ) == ST_REWRITE);

  // one command at a time
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((hq_load_valid && ldr_load_ready) && (hq_unload_valid && ldr_unload_ready)));
  a_rewrite_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsv_rewrite_valid && ldr_rewrite_ready |-> !ldr_load_ready && !ldr_unload_ready);
  a_load_free_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
    hq_load_valid && ldr_load_ready |-> !loaded_q[hq_load_handle]);

  // acknowledgments never outrun in-degree writes
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsv_indeg_ack_valid |-> acks_q != 17'd0 || (ldr_edge_wr_valid && rsv_ldr_ready));
  a_reached_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reached_q <= 15'd16384);

endmodule

module loader_fetch_checker (
    input wire clk,
    input wire rst_n,
    input wire [4:0] reads_q,
    input wire [9:0] beats_q,
    input wire fch_beat_taken,
    input wire fch_stop,
    input wire ldr_rd_req_valid
);

  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= 5'd16);
  a_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beats_q <= 10'd256);
  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fch_beat_taken |-> beats_q != 10'd0);
  a_stop_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    fch_stop && !ldr_rd_req_valid |=> !ldr_rd_req_valid);

endmodule

module loader_blocks_checker (
    input wire clk,
    input wire rst_n,
    input wire [10:0] fresh_q,
    input wire [10:0] free_q,
    input wire [10:0] left_q,
    input wire blk_alloc_start,
    input wire [10:0] blk_alloc_count,
    input wire blk_alloc_busy,
    input wire blk_splice_valid,
    input wire blk_splice_ready,
    input wire [10:0] blk_splice_count,
    input wire blk_walk_valid,
    input wire blk_alloc_valid,
    input wire [10:0] blk_alloc_block
);

  a_fresh_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q <= 11'd1088);
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= 11'd1088);
  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_alloc_start |-> blk_alloc_count <= free_q && !blk_alloc_busy);
  a_splice_ready :
  assert property (@(posedge clk) disable iff (!rst_n) blk_splice_valid |-> blk_splice_ready);
  a_splice_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_splice_valid |-> {1'b0, free_q} + {1'b0, blk_splice_count} <= 12'd1088);
  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_walk_valid |-> !blk_alloc_busy && !blk_splice_valid);
  a_block_range :
  assert property (@(posedge clk) disable iff (!rst_n) blk_alloc_valid |-> blk_alloc_block < 11'd1088);
  a_left_bound :
  assert property (@(posedge clk) disable iff (!rst_n) left_q <= 11'd1088);

endmodule

module loader_vertex_checker (
    input wire clk,
    input wire rst_n,
    input wire accept_s4,
    input wire vtx_fifo_in_ready,
    input wire op_fifo_in_ready,
    input wire vtx_in_valid,
    input wire vtx_in_ready,
    input wire vtx_err_valid,
    input wire valid_s1,
    input wire ldr_comm_rd_valid
);

  a_vtx_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept_s4 |-> vtx_fifo_in_ready && op_fifo_in_ready);
  a_comm_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_comm_rd_valid |-> valid_s1);
  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) vtx_err_valid |=> !vtx_err_valid);

endmodule

module loader_edge_checker (
    input wire clk,
    input wire rst_n,
    input wire accept_s2,
    input wire edge_fifo_in_ready,
    input wire span_pending_q,
    input wire span_fifo_in_ready,
    input wire span_fifo_pop,
    input wire span_fifo_valid,
    input wire edg_span_wr_valid,
    input wire edg_span_enable,
    input wire edg_err_valid
);

  a_edge_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept_s2 |-> edge_fifo_in_ready);
  a_span_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) span_pending_q |-> span_fifo_in_ready);
  a_span_fifo_data :
  assert property (@(posedge clk) disable iff (!rst_n) span_fifo_pop |-> span_fifo_valid);
  a_span_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) edg_span_wr_valid |-> !edg_span_enable);
  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) edg_err_valid |=> !edg_err_valid);

endmodule

bind mdo_loader loader_checker u_loader_checker (.*);
bind mdo_loader_fetch loader_fetch_checker u_loader_fetch_checker (.*);
bind mdo_loader_blocks loader_blocks_checker u_loader_blocks_checker (.*);
bind mdo_loader_vertex loader_vertex_checker u_loader_vertex_checker (.*);
bind mdo_loader_edge loader_edge_checker u_loader_edge_checker (.*);
