// Dispatcher checker

module dispatch_checker (
    clk,
    rst_n,
    rsv_release_valid,
    ldr_op_wr_valid,
    dsp_op_wr_ready,
    ldr_op_wr_vertex,
    ldr_op_wr_data,
    hq_sched_cfg_valid,
    hq_sched_cfg_handle,
    hq_sched_cfg_limit,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    dsp_rcv_valid,
    rcv_dsp_ready,
    dsp_rcv_desc,
    dsp_rdma_valid,
    xp_dsp_ready,
    dsp_rdma_desc,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    rcv_back_valid,
    rcv_back_sched,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    dsp_cpl_sched,
    dsp_cpl_vertex,
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting,
    dsp_busy,
    out_push,
    out_in_ready,
    commit,
    sel_queue,
    sel_back,
    sel_round,
    queue_ready,
    credit_any,
    in_flight_q,
    nonempty_q,
    aborting_q,
    back_top_valid,
    b1_valid_q,
    b1_take,
    b1_sched_q,
    b2_push_q,
    p1_valid_q,
    p1_queue,
    p1_refill_read,
    p2_valid_q,
    p2_queue,
    p3_valid_q,
    p3_queue,
    p4_valid_q,
    p4_queue,
    p4_vertex,
    p4_drop,
    p4_forward_q,
    p4_catch,
    p4_back_refill,
    ldr_second_q,
    rsv_release_sched,
    rsv_release_vertex,
    rcv_back_vertex,
    p2_back_q,
    p2_entry_q,
    r3_append_behind,
    r3_tail,
    r3_entry_q,
    link_rd_en_flat,
    link_rd_addr_flat,
    link_wr_en_flat,
    link_wr_addr_flat,
    link_wr_data_flat,
    places_flat,
    fill_flat
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam ENTRY_W = MDO_VERTEX_W + 4;
  localparam LINK_GROUP_W = 10;
  localparam LINK_GROUP_COUNT = (MDO_VERTEX_PHYS + (1 << LINK_GROUP_W) - 1) >> LINK_GROUP_W;
  localparam LINK_SELECT_W = MDO_VERTEX_W - LINK_GROUP_W;

  input logic clk;
  input logic rst_n;
  input logic rsv_release_valid;
  input logic ldr_op_wr_valid;
  input logic dsp_op_wr_ready;
  input logic [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  input logic [MDO_OPR_W-1:0] ldr_op_wr_data;
  input logic hq_sched_cfg_valid;
  input logic [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  input logic [MDO_SQE_LIMIT_W-1:0] hq_sched_cfg_limit;
  input logic dsp_snd_valid;
  input logic snd_dsp_ready;
  input logic [MDO_DSC_W-1:0] dsp_snd_desc;
  input logic dsp_rcv_valid;
  input logic rcv_dsp_ready;
  input logic [MDO_DSC_W-1:0] dsp_rcv_desc;
  input logic dsp_rdma_valid;
  input logic xp_dsp_ready;
  input logic [MDO_DSC_W-1:0] dsp_rdma_desc;
  input logic dsp_local_valid;
  input logic mov_dsp_ready;
  input logic [MDO_DSC_W-1:0] dsp_local_desc;
  input logic rcv_back_valid;
  input logic [MDO_SCHED_W-1:0] rcv_back_sched;
  input logic dsp_cpl_valid;
  input logic rsv_dsp_cpl_ready;
  input logic [MDO_SCHED_W-1:0] dsp_cpl_sched;
  input logic [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  input logic rsv_cpl_taken_valid;
  input logic [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input logic [MDO_SCHED_COUNT-1:0] abt_aborting;
  input logic [MDO_SCHED_COUNT-1:0] dsp_busy;
  input logic [4:0] out_push;
  input logic [4:0] out_in_ready;
  input logic commit;
  input logic [MDO_SCHED_W+2:0] sel_queue;
  input logic sel_back;
  input logic sel_round;
  input logic [5*MDO_SCHED_COUNT-1:0] queue_ready;
  input logic [5*MDO_SCHED_COUNT-1:0] credit_any;
  input logic [5*MDO_SCHED_COUNT-1:0] in_flight_q;
  input logic [5*MDO_SCHED_COUNT-1:0] nonempty_q;
  input logic [MDO_SCHED_COUNT-1:0] aborting_q;
  input logic [MDO_SCHED_COUNT-1:0] back_top_valid;
  input logic b1_valid_q;
  input logic b1_take;
  input logic [MDO_SCHED_W-1:0] b1_sched_q;
  input logic b2_push_q;
  input logic p1_valid_q;
  input logic [MDO_SCHED_W+2:0] p1_queue;
  input logic p1_refill_read;
  input logic p2_valid_q;
  input logic [MDO_SCHED_W+2:0] p2_queue;
  input logic p3_valid_q;
  input logic [MDO_SCHED_W+2:0] p3_queue;
  input logic p4_valid_q;
  input logic [MDO_SCHED_W+2:0] p4_queue;
  input logic [MDO_VERTEX_W-1:0] p4_vertex;
  input logic p4_drop;
  input logic p4_forward_q;
  input logic p4_catch;
  input logic p4_back_refill;
  input logic ldr_second_q;
  input logic [MDO_SCHED_W-1:0] rsv_release_sched;
  input logic [MDO_VERTEX_W-1:0] rsv_release_vertex;
  input logic [MDO_VERTEX_W-1:0] rcv_back_vertex;
  input logic p2_back_q;
  input logic [ENTRY_W-1:0] p2_entry_q;
  input logic r3_append_behind;
  input logic [MDO_VERTEX_W-1:0] r3_tail;
  input logic [ENTRY_W-1:0] r3_entry_q;
  input logic [LINK_GROUP_COUNT-1:0] link_rd_en_flat;
  input logic [LINK_GROUP_COUNT*LINK_GROUP_W-1:0] link_rd_addr_flat;
  input logic [LINK_GROUP_COUNT-1:0] link_wr_en_flat;
  input logic [LINK_GROUP_COUNT*LINK_GROUP_W-1:0] link_wr_addr_flat;
  input logic [LINK_GROUP_COUNT*ENTRY_W-1:0] link_wr_data_flat;
  input logic [5*4-1:0] places_flat;
  input logic [5*4-1:0] fill_flat;

  // shadow of the transfers handed to engines
  logic [13:0] taken_count[64];
  logic [12:0] limit_shadow[64];
  logic [63:0] aborting_prev;

  function automatic logic [13:0] limit_of(input logic [12:0] value);
    return (value == 13'd0) ? 14'd4096 : {1'b0, value};
  endfunction

  wire snd_take = dsp_snd_valid & snd_dsp_ready;
  wire rcv_take = dsp_rcv_valid & rcv_dsp_ready;
  wire rdma_take = dsp_rdma_valid & xp_dsp_ready;
  wire local_take = dsp_local_valid & mov_dsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 64; s++) begin
        taken_count[s]  <= '0;
        limit_shadow[s] <= '0;
      end
      aborting_prev <= '0;
    end else begin
      aborting_prev <= abt_aborting;
      for (int s = 0; s < 64; s++) begin
        automatic int delta = 0;
        if (snd_take && dsp_snd_desc[5:0] == s) delta++;
        if (rcv_take && dsp_rcv_desc[5:0] == s) delta++;
        if (rdma_take && dsp_rdma_desc[5:0] == s) delta++;
        if (local_take && dsp_local_desc[5:0] == s) delta++;
        if (rsv_cpl_taken_valid && rsv_cpl_taken_sched == s) delta--;
        if (rcv_back_valid && rcv_back_sched == s) delta--;
        if (aborting_prev[s] && !abt_aborting[s]) taken_count[s] <= '0;
        else taken_count[s] <= 14'(int'(taken_count[s]) + delta);
        if (hq_sched_cfg_valid && hq_sched_cfg_handle == s) limit_shadow[s] <= hq_sched_cfg_limit;
      end
    end
  end

  // outstanding transfers stay within the limit and never go below zero
  for (genvar s = 0; s < 64; s++) begin : g_sched
    a_limit :
    assert property (@(posedge clk) disable iff (!rst_n) taken_count[s] <= limit_of(
        limit_shadow[s]
    ));
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) !taken_count[s][13]);
  end

  // handshakes hold valid and payload until taken
  a_snd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_snd_valid && !snd_dsp_ready |=> dsp_snd_valid && $stable(
      dsp_snd_desc
  ));
  a_rcv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rcv_valid && !rcv_dsp_ready |=> dsp_rcv_valid && $stable(
      dsp_rcv_desc
  ));
  a_rdma_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rdma_valid && !xp_dsp_ready |=> dsp_rdma_valid && $stable(
      dsp_rdma_desc
  ));
  a_local_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_local_valid && !mov_dsp_ready |=> dsp_local_valid && $stable(
      dsp_local_desc
  ));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_cpl_valid && !rsv_dsp_cpl_ready |=> dsp_cpl_valid && $stable(
      {dsp_cpl_sched, dsp_cpl_vertex}
  ));

  // each engine gets only its own operations
  a_snd_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_snd_valid |-> dsp_snd_desc[24:21] == MDO_OPC_SEND);
  a_rcv_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rcv_valid |-> dsp_rcv_desc[24:21] inside {MDO_OPC_RECV, MDO_OPC_RECV_REDUCE});
  a_rdma_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rdma_valid |-> dsp_rdma_desc[24:21] inside {MDO_OPC_PUT, MDO_OPC_GET});
  a_local_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_local_valid |-> dsp_local_desc[24:21] == MDO_OPC_COPY);

  // loader writes are taken at most every other cycle
  a_loader_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_op_wr_valid && dsp_op_wr_ready |=> !dsp_op_wr_ready);
  a_loader_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_op_wr_valid && !dsp_op_wr_ready |=> ldr_op_wr_valid && $stable(
      {ldr_op_wr_vertex, ldr_op_wr_data}
  ));

  // output buffers never overflow
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_in_ready) == 5'd0);

  // every hand-back lands in the next cycle, or is dropped by its abort
  a_back_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_back_valid |=> b1_valid_q && (b1_take || aborting_q[b1_sched_q]));

  // picks
  a_pick_not_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !aborting_q[sel_queue[5:0]]);
  a_pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !in_flight_q[sel_queue]);
  a_pick_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (sel_back ? back_top_valid[sel_queue[5:0]] : nonempty_q[sel_queue]));

  // Charge every pick. A pick may go to a schedule without credit only if
  // no other schedule of its kind was ready, idle and with credit both in
  // this cycle and the one before, the cycle in which the candidate formed.
  logic [5*MDO_SCHED_COUNT-1:0] charged_ready;
  logic [5*MDO_SCHED_COUNT-1:0] charged_ready_prev;

  assign charged_ready = queue_ready & ~in_flight_q & credit_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) charged_ready_prev <= '0;
    else charged_ready_prev <= charged_ready;
  end

  wire [MDO_SCHED_COUNT-1:0] charged_other = (charged_ready & charged_ready_prev)
      >> (sel_queue[MDO_SCHED_W+2:MDO_SCHED_W] * MDO_SCHED_COUNT);

  wire [MDO_SCHED_COUNT-1:0] busy_credit = (queue_ready & in_flight_q & credit_any)
      >> (sel_queue[MDO_SCHED_W+2:MDO_SCHED_W] * MDO_SCHED_COUNT);

  a_pick_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> credit_any[sel_queue] || (charged_other & ~(64'd1 << sel_queue[5:0])) == '0);

  // a round opens only on a schedule that has spent its credit
  a_round_spent :
  assert property (@(posedge clk) disable iff (!rst_n) commit && sel_round |-> !credit_any[sel_queue]);

  // Each kind counts as taken the places of its output buffer that hold a
  // descriptor, and of the picks from P1 to P4.
  for (genvar k = 0; k < 5; k++) begin : g_places
    wire [3:0] piped = 4'(p1_valid_q && p1_queue[8:6] == k) + 4'(p2_valid_q && p2_queue[8:6] == k)
        + 4'(p3_valid_q && p3_queue[8:6] == k) + 4'(p4_valid_q && p4_queue[8:6] == k);
    a_places :
    assert property (@(posedge clk) disable iff (!rst_n)
        places_flat[k*4+:4] == fill_flat[k*4+:4] + piped);
  end

  // one queue has one pop at a time past its pick
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(p1_valid_q && p2_valid_q && p1_queue == p2_queue)
      && !(p1_valid_q && p3_valid_q && p1_queue == p3_queue)
      && !(p1_valid_q && p4_valid_q && p1_queue == p4_queue)
      && !(p2_valid_q && p3_valid_q && p2_queue == p3_queue)
      && !(p2_valid_q && p4_valid_q && p2_queue == p4_queue)
      && !(p3_valid_q && p4_valid_q && p3_queue == p4_queue));

  // single-port RAMs are never wanted twice in one cycle
  a_back_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(b2_push_q && p1_refill_read));
  a_op_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldr_second_q && p1_valid_q));

  // Shadow of the vertices handed out since their last release or
  // hand-back. A release starts a new run of the vertex.
  logic [MDO_VERTEX_PHYS-1:0] handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed <= '0;
    end else begin
      if (rsv_release_valid) handed[rsv_release_vertex] <= 1'b0;
      if (rcv_back_valid) handed[rcv_back_vertex] <= 1'b0;
      if (out_push != 5'd0) handed[p4_vertex] <= 1'b1;
    end
  end

  // no vertex is dispatched twice in one run
  a_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) out_push != 5'd0 |-> !handed[p4_vertex]);

  // an aborting schedule is dropped and its queues stay empty
  for (genvar s = 0; s < 64; s++) begin : g_abort
    a_abort_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        aborting_q[s] |=> !nonempty_q[s] && !nonempty_q[64+s] && !nonempty_q[128+s]
            && !nonempty_q[192+s] && !nonempty_q[256+s] && !back_top_valid[s]);

    // busy, one register late, from a queued entry or a pick to hand-out
    a_busy_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        nonempty_q[s] || nonempty_q[64+s] || nonempty_q[128+s] || nonempty_q[192+s]
            || nonempty_q[256+s] || back_top_valid[s] |=> dsp_busy[s]);
    a_busy_picked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (p1_valid_q && p1_queue[5:0] == s) || (p2_valid_q && p2_queue[5:0] == s)
            || (p3_valid_q && p3_queue[5:0] == s) || (p4_valid_q && p4_queue[5:0] == s)
            |=> dsp_busy[s]);
    a_busy_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsv_release_valid && rsv_release_sched == s |=> dsp_busy[s]);
  end

  // Link RAM group copies. Each group's flops must match the read in P2 or
  // the append from R3 whenever that group is accessed, and only that group
  // may be. The checker keeps its own record of the append, because the RTL
  // keeps no single write flop.
  logic link_write_q;
  logic [MDO_VERTEX_W-1:0] link_tail_q;
  logic [ENTRY_W-1:0] link_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) link_write_q <= 1'b0;
    else link_write_q <= r3_append_behind;
  end

  always_ff @(posedge clk) begin
    if (r3_append_behind) begin
      link_tail_q  <= r3_tail;
      link_entry_q <= r3_entry_q;
    end
  end

  wire link_read = p2_valid_q && !p2_back_q;
  wire [LINK_SELECT_W-1:0] link_read_select = p2_entry_q[LINK_GROUP_W+:LINK_SELECT_W];
  wire [LINK_SELECT_W-1:0] link_write_select = link_tail_q[LINK_GROUP_W+:LINK_SELECT_W];

  for (genvar g = 0; g < LINK_GROUP_COUNT; g++) begin : g_link
    a_link_read_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_rd_en_flat[g] == (link_read && link_read_select == g));
    a_link_read_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_rd_en_flat[g] |-> link_rd_addr_flat[g*LINK_GROUP_W+:LINK_GROUP_W]
            == p2_entry_q[LINK_GROUP_W-1:0]);
    a_link_write_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_wr_en_flat[g] == (link_write_q && link_write_select == g));
    a_link_write_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_wr_en_flat[g] |-> link_wr_addr_flat[g*LINK_GROUP_W+:LINK_GROUP_W]
            == link_tail_q[LINK_GROUP_W-1:0]
            && link_wr_data_flat[g*ENTRY_W+:ENTRY_W] == link_entry_q);
  end

  // reachability
  c_back_push :
  cover property (@(posedge clk) disable iff (!rst_n) b1_take);
  c_back_push_meets_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      b1_take && p1_valid_q && p1_queue[8:6] == 3'd1 && p1_queue[5:0] == b1_sched_q);
  c_back_refill :
  cover property (@(posedge clk) disable iff (!rst_n) p4_back_refill);
  c_catch_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) p4_valid_q && p4_forward_q);
  c_catch_at_head_write :
  cover property (@(posedge clk) disable iff (!rst_n) p4_catch);
  c_stale_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      p4_drop && !aborting_q[p4_queue[5:0]]);
  c_round_pick :
  cover property (@(posedge clk) disable iff (!rst_n) commit && sel_round);
  c_pick_past_busy_credit :
  cover property (@(posedge clk) disable iff (!rst_n) commit && busy_credit != '0);
  c_link_read_last_group :
  cover property (@(posedge clk) disable iff (!rst_n) link_rd_en_flat[LINK_GROUP_COUNT-1]);
  c_link_write_last_group :
  cover property (@(posedge clk) disable iff (!rst_n) link_wr_en_flat[LINK_GROUP_COUNT-1]);
  c_all_kinds :
  cover property (@(posedge clk) disable iff (!rst_n)
      dsp_snd_valid && dsp_rcv_valid && dsp_rdma_valid && dsp_local_valid && dsp_cpl_valid);

endmodule

bind mdo_dispatch dispatch_checker u_dispatch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rsv_release_valid(rsv_release_valid),
    .ldr_op_wr_valid(ldr_op_wr_valid),
    .dsp_op_wr_ready(dsp_op_wr_ready),
    .ldr_op_wr_vertex(ldr_op_wr_vertex),
    .ldr_op_wr_data(ldr_op_wr_data),
    .hq_sched_cfg_valid(hq_sched_cfg_valid),
    .hq_sched_cfg_handle(hq_sched_cfg_handle),
    .hq_sched_cfg_limit(hq_sched_cfg_limit),
    .dsp_snd_valid(dsp_snd_valid),
    .snd_dsp_ready(snd_dsp_ready),
    .dsp_snd_desc(dsp_snd_desc),
    .dsp_rcv_valid(dsp_rcv_valid),
    .rcv_dsp_ready(rcv_dsp_ready),
    .dsp_rcv_desc(dsp_rcv_desc),
    .dsp_rdma_valid(dsp_rdma_valid),
    .xp_dsp_ready(xp_dsp_ready),
    .dsp_rdma_desc(dsp_rdma_desc),
    .dsp_local_valid(dsp_local_valid),
    .mov_dsp_ready(mov_dsp_ready),
    .dsp_local_desc(dsp_local_desc),
    .rcv_back_valid(rcv_back_valid),
    .rcv_back_sched(rcv_back_sched),
    .dsp_cpl_valid(dsp_cpl_valid),
    .rsv_dsp_cpl_ready(rsv_dsp_cpl_ready),
    .dsp_cpl_sched(dsp_cpl_sched),
    .dsp_cpl_vertex(dsp_cpl_vertex),
    .rsv_cpl_taken_valid(rsv_cpl_taken_valid),
    .rsv_cpl_taken_sched(rsv_cpl_taken_sched),
    .abt_aborting(abt_aborting),
    .dsp_busy(dsp_busy),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .commit(commit),
    .sel_queue(sel_queue),
    .sel_back(sel_back),
    .sel_round(sel_round),
    .queue_ready(queue_ready),
    .credit_any(credit_any),
    .in_flight_q(in_flight_q),
    .nonempty_q(nonempty_q),
    .aborting_q(aborting_q),
    .back_top_valid(back_top_valid),
    .b1_valid_q(b1_valid),
    .b1_take(b1_take),
    .b1_sched_q(b1_sched),
    .b2_push_q(b2_push),
    .p1_valid_q(p1_valid_q),
    .p1_queue(p1_queue),
    .p1_refill_read(p1_refill_read),
    .p2_valid_q(p2_valid_q),
    .p2_queue(p2_queue),
    .p3_valid_q(p3_valid_q),
    .p3_queue(p3_queue),
    .p4_valid_q(p4_valid_q),
    .p4_queue(p4_queue),
    .p4_vertex(p4_vertex),
    .p4_drop(p4_drop),
    .p4_forward_q(p4_forward_q),
    .p4_catch(p4_catch),
    .p4_back_refill(p4_back_refill),
    .ldr_second_q(ldr_second_q),
    .rsv_release_sched(rsv_release_sched),
    .rsv_release_vertex(rsv_release_vertex),
    .rcv_back_vertex(rcv_back_vertex),
    .p2_back_q(p2_back_q),
    .p2_entry_q(p2_entry_q),
    .r3_append_behind(r3_append_behind),
    .r3_tail(r3_tail),
    .r3_entry_q(r3_entry_q),
    .link_rd_en_flat(link_rd_en_flat),
    .link_rd_addr_flat(link_rd_addr_flat),
    .link_wr_en_flat(link_wr_en_flat),
    .link_wr_addr_flat(link_wr_addr_flat),
    .link_wr_data_flat(link_wr_data_flat),
    .places_flat(places_flat),
    .fill_flat(fill_flat)
);

// Grouped RAM checker

module dispatch_ram_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4096,
    parameter ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic grp_en,
    input logic grp_we,
    input logic [ADDR_W-1:0] grp_addr,
    input logic [WIDTH-1:0] grp_wdata,
    input logic [WIDTH-1:0] grp_rdata
);

  // Shadow of the whole RAM as one array. A read returns, two cycles after
  // its request, the last word written by an earlier request, whichever
  // group holds it.
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] written;
  logic read_q;
  logic read_qq;
  logic known_q;
  logic known_qq;
  logic [WIDTH-1:0] expect_q;
  logic [WIDTH-1:0] expect_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      read_q <= 1'b0;
      read_qq <= 1'b0;
    end else begin
      if (grp_en && grp_we) written[grp_addr] <= 1'b1;
      read_q <= grp_en && !grp_we;
      read_qq <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grp_en && grp_we) shadow[grp_addr] <= grp_wdata;
    known_q <= written[grp_addr];
    expect_q <= shadow[grp_addr];
    known_qq <= known_q;
    expect_qq <= expect_q;
  end

  // requests stay inside the RAM
  a_ram_address :
  assert property (@(posedge clk) disable iff (!rst_n) grp_en |-> grp_addr < DEPTH);

  // every group returns the word of the shadow
  a_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_qq && known_qq |-> grp_rdata == expect_qq);

  c_ram_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_qq && known_qq);

endmodule

bind mdo_dispatch_ram dispatch_ram_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grp_en(grp_en),
    .grp_we(grp_we),
    .grp_addr(grp_addr),
    .grp_wdata(grp_wdata),
    .grp_rdata(grp_rdata)
);
