// Dependency resolver checkers

module resolver_checker (
    input logic clk,
    input logic rst_n,
    input logic rsv_ldr_ready,
    input logic ldr_sched_wr_valid,
    input logic ldr_vtx_wr_valid,
    input logic ldr_edge_wr_valid,
    input logic ldr_link_wr_valid,
    input logic ldr_indeg_valid,
    input logic ldr_cnt_wr_valid,
    input logic [14:0] ldr_vtx_wr_vertex,
    input logic [14:0] ldr_indeg_vertex,
    input logic [14:0] ldr_cnt_wr_vertex,
    input logic [16:0] ldr_edge_wr_addr,
    input logic rsv_rewrite_valid,
    input logic ldr_rewrite_ready,
    input logic [5:0] rsv_rewrite_sched,
    input logic ldr_rewrite_done,
    input logic hq_run_valid,
    input logic rsv_run_ready,
    input logic [5:0] hq_run_handle,
    input logic [4:0] port_valid,
    input logic [4:0] port_ready,
    input logic [104:0] port_payload,
    input logic port_take,
    input logic [5:0] port_sched,
    input logic rsv_run_done_valid,
    input logic [5:0] rsv_run_done_handle,
    input logic [63:0] sched_running_q,
    input logic [63:0] rsv_busy,
    input logic walk_edge_valid,
    input logic rsv_ldr_op_valid_q2,
    input logic rsv_valid_v,
    input logic rsv_root_v,
    input logic count_v,
    input logic [5:0] rsv_sched_v,
    input logic [5:0] vtx_sched_v,
    input logic span_valid_v,
    input logic [7:0] rsv_epoch_d,
    input logic [63:0] abt_aborting,
    input logic rsv_keep_v,
    input logic rsv_last_v,
    input logic [7:0] rsv_sched_epoch_v,
    input logic [16:0] rsv_root_start_v,
    input logic [16:0] rsv_root_count_v,
    input logic rsv_root_some_v,
    input logic [7:0] table_epoch_v,
    input logic [14:0] table_done_v,
    input logic [14:0] table_last_v,
    input logic [16:0] table_root_start_v,
    input logic [16:0] table_root_count_v,
    input logic root_take,
    input logic vtx_wr_go,
    input logic vtx_rd_go,
    input logic arrival_push,
    input logic arrival_pop,
    input logic [2:0] arrival_count,
    input logic [1:0] rsv_run_state_q
);

  // loader writes per cycle
  a_ldr_one_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ldr_sched_wr_valid, ldr_vtx_wr_valid, ldr_link_wr_valid, ldr_cnt_wr_valid}
  ));
  a_ldr_indeg_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ldr_indeg_valid | ldr_edge_wr_valid) |-> !(ldr_sched_wr_valid | ldr_vtx_wr_valid |
                                                  ldr_link_wr_valid | ldr_cnt_wr_valid));

  // loader valid held until ready
  a_ldr_vtx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_vtx_wr_valid && !rsv_ldr_ready |=> ldr_vtx_wr_valid && $stable(
      ldr_vtx_wr_vertex
  ));
  a_ldr_indeg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_indeg_valid && !rsv_ldr_ready |=> ldr_indeg_valid && $stable(
      ldr_indeg_vertex
  ));
  a_ldr_cnt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_cnt_wr_valid && !rsv_ldr_ready |=> ldr_cnt_wr_valid && $stable(
      ldr_cnt_wr_vertex
  ));
  a_ldr_edge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_edge_wr_valid && !rsv_ldr_ready |=> ldr_edge_wr_valid && $stable(
      ldr_edge_wr_addr
  ));
  a_ldr_sched_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_sched_wr_valid && !rsv_ldr_ready |=> ldr_sched_wr_valid);
  a_ldr_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_link_wr_valid && !rsv_ldr_ready |=> ldr_link_wr_valid);

  // rewrite handshake
  a_rewrite_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_rewrite_valid && !ldr_rewrite_ready |=> rsv_rewrite_valid && $stable(
      rsv_rewrite_sched
  ));
  a_rewrite_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_rewrite_done |-> rsv_run_state_q == 2'd2);

  // run start handshake
  a_run_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_run_valid && !rsv_run_ready |=> hq_run_valid && $stable(
      hq_run_handle
  ));

  // completion ports
  genvar port;
  generate
    for (port = 0; port < 5; port = port + 1) begin : g_port
      a_cpl_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_valid[port] && !port_ready[port] |=> port_valid[port] &&
                                                    $stable(
          port_payload[port*21+:21]
      ));
      a_cpl_ready_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) port_ready[port] |-> port_valid[port]);
    end
  endgenerate

  a_cpl_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_ready));

  // a taken completion keeps its schedule busy
  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) port_take |=> ##1 rsv_busy[$past(port_sched, 2)]);

  // run done only for a running schedule, which then stops
  a_done_running :
  assert property (@(posedge clk) disable iff (!rst_n) count_v |-> sched_running_q[rsv_sched_v]);
  a_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_run_done_valid |-> !sched_running_q[rsv_run_done_handle]);

  // The span stage takes its schedule lookups from flops loaded in the data
  // stage. Each must equal a read of the table in the span stage, with the
  // aborting flags registered once.
  logic [ 7:0] epoch_v_q;
  logic [63:0] aborting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_v_q  <= '0;
      aborting_q <= '0;
    end else begin
      epoch_v_q  <= rsv_epoch_d;
      aborting_q <= abt_aborting;
    end
  end

  wire abort_v = aborting_q[rsv_sched_v];
  wire live_v = sched_running_q[rsv_sched_v] && epoch_v_q == table_epoch_v;

  a_lookup_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_keep_v == (rsv_valid_v && !abort_v && (rsv_root_v || live_v)));
  a_lookup_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_v == (rsv_valid_v && !rsv_root_v && !abort_v && live_v));
  a_lookup_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_valid_v |-> rsv_sched_epoch_v == table_epoch_v);
  a_lookup_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_valid_v |-> rsv_last_v == (table_done_v == table_last_v));
  a_lookup_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_valid_v && rsv_root_v |-> rsv_root_start_v == table_root_start_v &&
                                     rsv_root_count_v == table_root_count_v &&
                                     rsv_root_some_v == (table_root_count_v != 17'd0));

  // a completed vertex belongs to the schedule it names
  a_vertex_owner :
  assert property (@(posedge clk) disable iff (!rst_n) count_v |-> vtx_sched_v == rsv_sched_v);

  // loader counter writes and walker edges never meet
  a_op_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_edge_valid && rsv_ldr_op_valid_q2));

  // one user of the vertex table per cycle, and arrivals kept in order
  a_vtx_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({vtx_wr_go, vtx_rd_go, root_take}));
  a_arrival_bound :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_count <= 3'd4);
  a_arrival_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_push && !arrival_pop |-> arrival_count != 3'd4);
  a_arrival_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_count != 3'd0 && !vtx_wr_go && !root_take |-> arrival_pop);
  a_root_waits_for_loader_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_run_state_q == 2'd3 && !vtx_wr_go |-> root_take);

endmodule

module resolver_cplq_checker (
    input logic clk,
    input logic rst_n,
    input logic cplq_in_valid,
    input logic [47:0] in_entry,
    input logic cplq_dq_enable,
    input logic cplq_dq_valid,
    input logic [47:0] dq_entry,
    input logic [47:0] front,
    input logic [47:0] head_slot,
    input logic dq_head,
    input logic bypass,
    input logic to_head,
    input logic to_ram,
    input logic rd_issue,
    input logic [3:0] head_count,
    input logic [1:0] in_flight,
    input logic [15:0] ram_count,
    input logic [1:0] ram_en,
    input logic [1:0] ram_we
);

  localparam int QUEUE_DEPTH = 17408;

  // every arrival takes exactly one place
  a_arrival_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cplq_in_valid |-> $onehot({bypass, to_head, to_ram}));
  a_no_place_without_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cplq_in_valid |-> !(bypass || to_head || to_ram));

  // bounds of the head buffer, the reads in flight and the slots
  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_count + in_flight <= 4'd8);
  a_head_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dq_head |-> head_count != 4'd0);
  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= QUEUE_DEPTH);
  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      to_ram && !rd_issue |-> ram_count != QUEUE_DEPTH);
  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> ram_count != 16'd0);

  // at most one access per bank, and a write never meets a read
  a_bank_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_we & ~ram_en) == 2'b00);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_we));

  // the flop copy of the head slot
  a_front_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_count != 4'd0 |-> front == head_slot);

  a_dq_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) cplq_dq_valid |-> cplq_dq_enable);

  // The queue is first in, first out: each dequeue gives the oldest arrival
  // not yet dequeued, or the arrival itself when nothing older waits.
  logic [47:0] order_q[$];
  wire order_empty = order_q.size() == 0;
  wire [47:0] order_head = order_empty ? in_entry : order_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (cplq_dq_valid && !order_empty) begin
        void'(order_q.pop_front());
      end
      if (cplq_in_valid && !(cplq_dq_valid && order_empty)) begin
        order_q.push_back(in_entry);
      end
    end
  end

  a_dq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cplq_dq_valid |-> (!order_empty || cplq_in_valid) && dq_entry == order_head);
  a_dq_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      cplq_dq_enable && (head_count != 4'd0 || (cplq_in_valid && in_flight == 2'd0 &&
                                                ram_count == 16'd0)) |-> cplq_dq_valid);

endmodule

module resolver_walk_checker (
    input logic clk,
    input logic rst_n,
    input logic walk_go,
    input logic issue,
    input logic walk_edge_wr_en,
    input logic walk_link_wr_en,
    input logic link_rd,
    input logic walk_link_rd_q,
    input logic walk_active_q,
    input logic cur_cross,
    input logic cur_new_block,
    input logic block_end,
    input logic last_edge,
    input logic [16:0] walk_left_q,
    input logic walk_sched_abort_q,
    input logic walk_sched_aborting
);

  logic link_held_q;

  // The link read at block entry must have returned before any crossing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_held_q <= 1'b0;
    end else if (link_rd) begin
      link_held_q <= 1'b0;
    end else if (walk_link_rd_q) begin
      link_held_q <= 1'b1;
    end
  end

  a_cross_has_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && block_end && !cur_new_block && !last_edge |-> walk_link_rd_q || link_held_q);
  a_cross_has_link_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_q && cur_cross |-> walk_link_rd_q || link_held_q);

  // loader writes only in held cycles
  a_edge_ram_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && walk_edge_wr_en));
  a_link_ram_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_rd && walk_link_wr_en));
  a_hold_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_go |-> !issue);

  // the registered flag of the walked schedule
  a_sched_abort_flag :
  assert property (@(posedge clk) disable iff (!rst_n) walk_sched_abort_q == walk_sched_aborting);

  // an active span always has edges left
  a_span_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active_q |-> walk_left_q != 17'd0);

endmodule

module resolver_count_checker (
    input logic clk,
    input logic rst_n,
    input logic cnt_valid_c,
    input logic [1:0] cnt_type_c,
    input logic [14:0] cnt_vertex_c,
    input logic [7:0] cnt_epoch_c,
    input logic [16:0] cnt_count_c,
    input logic [16:0] cnt_indeg_c,
    input logic cnt_zero_next_c,
    input logic cnt_release_valid,
    input logic [14:0] cnt_release_vertex
);

  localparam int VERTEX_PHYS = 17408;

  logic seen_q[VERTEX_PHYS];
  logic [7:0] seen_epoch_q[VERTEX_PHYS];

  wire dec_c = cnt_valid_c && cnt_type_c == 2'd0;
  wire release_c = dec_c && cnt_zero_next_c;
  wire clear_c = cnt_valid_c && (cnt_type_c == 2'd2 || cnt_type_c == 2'd3);
  wire repeat_c = release_c && seen_q[cnt_vertex_c] && seen_epoch_q[cnt_vertex_c] == cnt_epoch_c;

  // Remember each release with its run epoch. A reload or counter rewrite
  // forgets it, so an epoch reused after the wrap is not a repeat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vertex = 0; vertex < VERTEX_PHYS; vertex++) begin
        seen_q[vertex] <= 1'b0;
      end
    end else if (release_c) begin
      seen_q[cnt_vertex_c] <= 1'b1;
      seen_epoch_q[cnt_vertex_c] <= cnt_epoch_c;
    end else if (clear_c) begin
      seen_q[cnt_vertex_c] <= 1'b0;
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dec_c |-> cnt_count_c != 17'd0);
  a_no_indeg_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid_c && cnt_type_c == 2'd1 |-> cnt_indeg_c != 17'h1ffff);
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_c);

  // In-degree from the loader's increments, and decrements in the run
  // epoch of each vertex. Epoch 0 is never a run's, so a reload or rewrite
  // that sets it starts the count again.
  logic [16:0] indeg_q[VERTEX_PHYS];
  logic [16:0] dec_count_q[VERTEX_PHYS];
  logic [7:0] dec_epoch_q[VERTEX_PHYS];

  wire [16:0] dec_count_c = (dec_epoch_q[cnt_vertex_c] == cnt_epoch_c) ? dec_count_q[cnt_vertex_c] + 17'd1 : 17'd1;

  always_ff @(posedge clk) begin
    if (rst_n && cnt_valid_c) begin
      case (cnt_type_c)
        2'd0: begin
          dec_count_q[cnt_vertex_c] <= dec_count_c;
          dec_epoch_q[cnt_vertex_c] <= cnt_epoch_c;
        end
        2'd1: indeg_q[cnt_vertex_c] <= indeg_q[cnt_vertex_c] + 17'd1;
        2'd2: begin
          indeg_q[cnt_vertex_c] <= '0;
          dec_epoch_q[cnt_vertex_c] <= '0;
        end
        default: dec_epoch_q[cnt_vertex_c] <= '0;
      endcase
    end
  end

  // released with the decrement of its last predecessor, and then at once
  a_release_after_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_release_valid |-> dec_c && cnt_release_vertex == cnt_vertex_c &&
                            dec_count_c == indeg_q[cnt_vertex_c]);
  a_release_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_c && dec_count_c == indeg_q[cnt_vertex_c] |-> cnt_zero_next_c);

endmodule

bind mdo_resolver resolver_checker u_resolver_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rsv_ldr_ready(rsv_ldr_ready),
    .ldr_sched_wr_valid(ldr_sched_wr_valid),
    .ldr_vtx_wr_valid(ldr_vtx_wr_valid),
    .ldr_edge_wr_valid(ldr_edge_wr_valid),
    .ldr_link_wr_valid(ldr_link_wr_valid),
    .ldr_indeg_valid(ldr_indeg_valid),
    .ldr_cnt_wr_valid(ldr_cnt_wr_valid),
    .ldr_vtx_wr_vertex(ldr_vtx_wr_vertex),
    .ldr_indeg_vertex(ldr_indeg_vertex),
    .ldr_cnt_wr_vertex(ldr_cnt_wr_vertex),
    .ldr_edge_wr_addr(ldr_edge_wr_addr),
    .rsv_rewrite_valid(rsv_rewrite_valid),
    .ldr_rewrite_ready(ldr_rewrite_ready),
    .rsv_rewrite_sched(rsv_rewrite_sched),
    .ldr_rewrite_done(ldr_rewrite_done),
    .hq_run_valid(hq_run_valid),
    .rsv_run_ready(rsv_run_ready),
    .hq_run_handle(hq_run_handle),
    .port_valid(port_valid),
    .port_ready({
      rsv_mov_cpl_ready, rsv_xp_cpl_ready, rsv_rcv_cpl_ready, rsv_snd_cpl_ready, rsv_dsp_cpl_ready
    }),
    .port_payload({
      mov_cpl_sched,
      mov_cpl_vertex,
      xp_cpl_sched,
      xp_cpl_vertex,
      rcv_cpl_sched,
      rcv_cpl_vertex,
      snd_cpl_sched,
      snd_cpl_vertex,
      dsp_cpl_sched,
      dsp_cpl_vertex
    }),
    .port_take(port_take),
    .port_sched(port_sched),
    .rsv_run_done_valid(rsv_run_done_valid),
    .rsv_run_done_handle(rsv_run_done_handle),
    .sched_running_q(sched_running_q),
    .rsv_busy(rsv_busy),
    .walk_edge_valid(walk_edge_valid),
    .rsv_ldr_op_valid_q2(rsv_ldr_op_valid_q2),
    .rsv_valid_v(rsv_valid_v),
    .rsv_root_v(rsv_root_v),
    .count_v(count_v),
    .rsv_sched_v(rsv_sched_v),
    .vtx_sched_v(span_sched_v),
    .span_valid_v(span_valid_v),
    .rsv_epoch_d(rsv_epoch_d),
    .abt_aborting(abt_aborting),
    .rsv_keep_v(rsv_keep_v),
    .rsv_last_v(rsv_last_v),
    .rsv_sched_epoch_v(rsv_sched_epoch_v),
    .rsv_root_start_v(rsv_root_start_v),
    .rsv_root_count_v(rsv_root_count_v),
    .rsv_root_some_v(rsv_root_some_v),
    .table_epoch_v(sched_epoch_q[rsv_sched_v]),
    .table_done_v(sched_done_q[rsv_sched_v]),
    .table_last_v(sched_last_q[rsv_sched_v]),
    .table_root_start_v(sched_root_start_q[rsv_sched_v]),
    .table_root_count_v(sched_root_count_q[rsv_sched_v]),
    .root_take(root_take),
    .vtx_wr_go(vtx_wr_go),
    .vtx_rd_go(vtx_rd_go),
    .arrival_push(arrival_push),
    .arrival_pop(arrival_pop),
    .arrival_count(rsv_arrival_count_q),
    .rsv_run_state_q(rsv_run_state_q)
);

bind mdo_resolver_cplq resolver_cplq_checker u_resolver_cplq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cplq_in_valid(cplq_in_valid),
    .in_entry(in_entry),
    .cplq_dq_enable(cplq_dq_enable),
    .cplq_dq_valid(cplq_dq_head | cplq_dq_bypass),
    .dq_entry(cplq_dq_bypass ? in_entry : cplq_front_q),
    .front(cplq_front_q),
    .head_slot(cplq_head_q[cplq_head_rd_q]),
    .dq_head(dq_head),
    .bypass(bypass),
    .to_head(to_head),
    .to_ram(to_ram),
    .rd_issue(rd_issue),
    .head_count(cplq_head_count_q),
    .in_flight(in_flight),
    .ram_count(cplq_ram_count_q),
    .ram_en(cplq_ram_en_q),
    .ram_we(cplq_ram_we_q)
);

bind mdo_resolver_walk resolver_walk_checker u_resolver_walk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .walk_go(walk_go),
    .issue(issue),
    .walk_edge_wr_en(walk_edge_wr_en),
    .walk_link_wr_en(walk_link_wr_en),
    .link_rd(link_rd),
    .walk_link_rd_q(walk_link_rd_q),
    .walk_active_q(walk_active_q),
    .cur_cross(cur_cross),
    .cur_new_block(cur_new_block),
    .block_end(block_end),
    .last_edge(last_edge),
    .walk_left_q(walk_left_q),
    .walk_sched_abort_q(walk_sched_abort_q),
    .walk_sched_aborting(walk_aborting_q[walk_sched_q])
);

bind mdo_resolver_count resolver_count_checker u_resolver_count_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_valid_c(cnt_valid_c),
    .cnt_type_c(cnt_type_c),
    .cnt_vertex_c(cnt_vertex_c),
    .cnt_epoch_c(cnt_epoch_c),
    .cnt_count_c(cnt_count_c),
    .cnt_indeg_c(cnt_indeg_c),
    .cnt_zero_next_c(cnt_zero_next_c),
    .cnt_release_valid(cnt_release_valid),
    .cnt_release_vertex(cnt_release_vertex)
);
