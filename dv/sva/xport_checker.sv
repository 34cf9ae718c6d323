// Transport interface checker

module xport_checker (
    clk,
    rst_n,
    engine_ready,
    m_axis_wr_tvalid,
    m_axis_wr_tready,
    m_axis_wr_tdata,
    s_axis_cpl_tvalid,
    s_axis_cpl_tready,
    s_axis_cpl_tdata,
    m_axis_ctl_tvalid,
    m_axis_ctl_tready,
    m_axis_ctl_tdata,
    s_axis_ctl_tvalid,
    s_axis_ctl_tready,
    s_axis_ctl_tdata,
    s_axis_ctl_tuser,
    s_axis_rxd_tvalid,
    s_axis_rxd_tready,
    s_axis_rxd_tdata,
    s_axis_rxd_tuser,
    s_axis_rxd_tlast,
    xp_idle,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rxd_valid,
    mov_rxd_ready,
    xp_rxd_last,
    xp_rxd_id,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    xp_cpl_vertex,
    ctl_credit,
    ctl_load,
    bulk_credit,
    bulk_load,
    wr_queued,
    table_sent,
    table_orphan,
    table_forwarded,
    table_pending,
    credit_pending,
    csr_wr_timeout,
    report_fire,
    completion_defer,
    deferred_fire,
    beat_count,
    beat_push,
    beat_pop,
    snd_ctl_valid,
    xp_snd_ctl_ready,
    snd_ctl_run,
    rcv_ctl_valid,
    xp_rcv_ctl_ready,
    rcv_ctl_run,
    rcv_rd_valid,
    xp_rcv_rd_ready,
    rcv_rd_run,
    piece_take,
    piece_run,
    alloc_valid,
    alloc_tag,
    report_timeout,
    timeout_tag,
    completion_tag,
    xp_abort_valid,
    xp_abort_run,
    alloc_reduce,
    alloc_chunk,
    accept_valid,
    accept_tag,
    mov_chunk_open_next,
    rxd_ready,
    rxd_middle,
    gate_open
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic engine_ready;
  input logic m_axis_wr_tvalid;
  input logic m_axis_wr_tready;
  input logic [255:0] m_axis_wr_tdata;
  input logic s_axis_cpl_tvalid;
  input logic s_axis_cpl_tready;
  input logic [255:0] s_axis_cpl_tdata;
  input logic m_axis_ctl_tvalid;
  input logic m_axis_ctl_tready;
  input logic [511:0] m_axis_ctl_tdata;
  input logic s_axis_ctl_tvalid;
  input logic s_axis_ctl_tready;
  input logic [511:0] s_axis_ctl_tdata;
  input logic [15:0] s_axis_ctl_tuser;
  input logic s_axis_rxd_tvalid;
  input logic s_axis_rxd_tready;
  input logic [1023:0] s_axis_rxd_tdata;
  input logic [7:0] s_axis_rxd_tuser;
  input logic s_axis_rxd_tlast;
  input logic xp_idle;
  input logic xp_snd_msg_valid;
  input logic snd_msg_ready;
  input logic [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  input logic xp_rcv_msg_valid;
  input logic rcv_msg_ready;
  input logic [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  input logic xp_rxd_valid;
  input logic mov_rxd_ready;
  input logic xp_rxd_last;
  input logic [MDO_SLOT_W-1:0] xp_rxd_id;
  input logic xp_cpl_valid;
  input logic rsv_xp_cpl_ready;
  input logic [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  input logic [6:0] ctl_credit;
  input logic [6:0] ctl_load;
  input logic [7:0] bulk_credit;
  input logic [7:0] bulk_load;
  input logic [1:0] wr_queued;
  input logic [MDO_WR_COUNT-1:0] table_sent;
  input logic [MDO_WR_COUNT-1:0] table_orphan;
  input logic [MDO_WR_COUNT-1:0] table_forwarded;
  input logic [MDO_WR_COUNT-1:0] table_pending;
  input logic credit_pending;
  input logic [31:0] csr_wr_timeout;
  input logic report_fire;
  input logic completion_defer;
  input logic deferred_fire;
  input logic [2:0] beat_count;
  input logic beat_push;
  input logic beat_pop;
  input logic snd_ctl_valid;
  input logic xp_snd_ctl_ready;
  input logic [MDO_RUN_W-1:0] snd_ctl_run;
  input logic rcv_ctl_valid;
  input logic xp_rcv_ctl_ready;
  input logic [MDO_RUN_W-1:0] rcv_ctl_run;
  input logic rcv_rd_valid;
  input logic xp_rcv_rd_ready;
  input logic [MDO_RUN_W-1:0] rcv_rd_run;
  input logic piece_take;
  input logic [MDO_RUN_W-1:0] piece_run;
  input logic alloc_valid;
  input logic [MDO_WR_TAG_W-1:0] alloc_tag;
  input logic report_timeout;
  input logic [MDO_WR_TAG_W-1:0] timeout_tag;
  input logic [MDO_WR_TAG_W-1:0] completion_tag;
  input logic xp_abort_valid;
  input logic [MDO_RUN_W-1:0] xp_abort_run;
  input logic alloc_reduce;
  input logic [MDO_CHUNK_W-1:0] alloc_chunk;
  input logic accept_valid;
  input logic [MDO_WR_TAG_W-1:0] accept_tag;
  input logic [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  input logic rxd_ready;
  input logic rxd_middle;
  input logic [MDO_WR_COUNT-1:0] gate_open;

  // stream stability, outputs of the unit
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_wr_tvalid && !m_axis_wr_tready |=> m_axis_wr_tvalid && $stable(m_axis_wr_tdata));
  a_ctl_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_ctl_tvalid && !m_axis_ctl_tready |=> m_axis_ctl_tvalid && $stable(m_axis_ctl_tdata));
  a_snd_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_snd_msg_valid && !snd_msg_ready |=> xp_snd_msg_valid && $stable(xp_snd_msg_data));
  a_rcv_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_rcv_msg_valid && !rcv_msg_ready |=> xp_rcv_msg_valid && $stable(xp_rcv_msg_data));
  a_rxd_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_rxd_valid && !mov_rxd_ready |=> xp_rxd_valid && $stable(xp_rxd_last) && $stable(xp_rxd_id));
  a_cpl_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_cpl_valid && !rsv_xp_cpl_ready |=> xp_cpl_valid && $stable(xp_cpl_vertex));

  // stream stability, inputs from the transport
  a_cpl_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_cpl_tvalid && !s_axis_cpl_tready |=> s_axis_cpl_tvalid && $stable(s_axis_cpl_tdata));
  a_ctl_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_ctl_tvalid && !s_axis_ctl_tready |=> s_axis_ctl_tvalid && $stable(s_axis_ctl_tdata) &&
      $stable(s_axis_ctl_tuser));
  a_rxd_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rxd_tvalid && !s_axis_rxd_tready |=> s_axis_rxd_tvalid && $stable(s_axis_rxd_tdata) &&
      $stable(s_axis_rxd_tuser) && $stable(s_axis_rxd_tlast));

  // nothing moves before the engine is ready
  a_quiet_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !engine_ready |=> !s_axis_cpl_tready && !s_axis_ctl_tready && !s_axis_rxd_tready &&
      !m_axis_wr_tvalid && !m_axis_ctl_tvalid);

  // completions are taken in every cycle once ready
  a_cpl_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(engine_ready) |-> s_axis_cpl_tready);

  // credits never exceed the load, and loads never exceed the pools
  a_ctl_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_credit <= ctl_load && ctl_load <= 7'd64);
  a_bulk_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_credit <= bulk_load && bulk_load <= 8'd192);

  // Every credit in use is a queued request, an outstanding entry or a
  // completion whose credit returns in the next cycle. A deferred completion
  // holds its tag but no credit.
  wire [9:0] in_use = 10'(ctl_load - ctl_credit) + 10'(bulk_load - bulk_credit);
  wire [9:0] held = 10'($countones(table_sent)) + 10'(wr_queued) + 10'(credit_pending);
  wire [7:0] ctl_sent = 8'($countones(table_sent[63:0]));
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) in_use == held);
  a_ctl_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sent <= 8'(ctl_load));
  a_orphan_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (table_orphan & ~table_sent) == '0);
  a_forwarded_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_forwarded & ~(table_sent | table_pending)) == '0);
  a_pending_completed :
  assert property (@(posedge clk) disable iff (!rst_n) (table_pending & (table_sent | table_orphan)) == '0);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) xp_idle |-> table_sent == '0 && wr_queued == 2'd0);

  // receive beat queue
  a_beat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_count < 3'd3 || beat_pop);
  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= 3'd3);

  // Report bounds. A work request is reported timed out, and becomes an
  // orphan, within 259 cycles of falling due, whatever completions arrive
  // meanwhile. A deferred completion is reported within 259 cycles.
  localparam int SWEEP_BOUND = 259;

  logic [31:0] now_q;
  logic [31:0] stamp_q[MDO_WR_COUNT];
  logic [8:0] overdue_q[MDO_WR_COUNT];
  logic [8:0] deferred_q[MDO_WR_COUNT];
  logic [MDO_WR_COUNT-1:0] overdue_late;
  logic [MDO_WR_COUNT-1:0] deferred_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      for (int t = 0; t < MDO_WR_COUNT; t++) begin
        overdue_q[t]  <= '0;
        deferred_q[t] <= '0;
      end
    end else begin
      now_q <= now_q + 32'd1;
      for (int t = 0; t < MDO_WR_COUNT; t++) begin
        if (table_sent[t] && !table_orphan[t] && csr_wr_timeout != 32'd0 &&
            now_q - stamp_q[t] >= csr_wr_timeout) begin
          overdue_q[t] <= overdue_q[t] + 9'd1;
        end else begin
          overdue_q[t] <= '0;
        end
        deferred_q[t] <= table_pending[t] ? deferred_q[t] + 9'd1 : 9'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) stamp_q[accept_tag] <= now_q;
  end

  always_comb begin
    for (int t = 0; t < MDO_WR_COUNT; t++) begin
      overdue_late[t]  = overdue_q[t] > 9'(SWEEP_BOUND);
      deferred_late[t] = deferred_q[t] > 9'(SWEEP_BOUND);
    end
  end

  a_timeout_bound :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_late == '0);
  a_deferred_bound :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_late == '0);
  a_timeout_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_timeout |-> csr_wr_timeout != 32'd0 && now_q - stamp_q[timeout_tag] >= csr_wr_timeout);

  // An error report names the run that came with the request of its tag.
  logic [MDO_RUN_W-1:0] request_run;
  logic [MDO_RUN_W-1:0] tag_run_q[MDO_WR_COUNT];
  logic [MDO_WR_TAG_W-1:0] report_tag_q;

  always_comb begin
    if (snd_ctl_valid && xp_snd_ctl_ready) request_run = snd_ctl_run;
    else if (rcv_ctl_valid && xp_rcv_ctl_ready) request_run = rcv_ctl_run;
    else if (rcv_rd_valid && xp_rcv_rd_ready) request_run = rcv_rd_run;
    else request_run = piece_run;
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) tag_run_q[alloc_tag] <= request_run;
    report_tag_q <= report_fire ? timeout_tag : completion_tag;
  end

  a_alloc_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> $onehot({snd_ctl_valid && xp_snd_ctl_ready, rcv_ctl_valid && xp_rcv_ctl_ready,
                               rcv_rd_valid && xp_rcv_rd_ready, piece_take}));
  a_report_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_abort_valid |-> xp_abort_run == tag_run_q[report_tag_q]);

  // Receive data gate, against a lookup of each tag's chunk in the registered
  // open flags, as the port decided before the per-tag bits. A bit never
  // reads open where the lookup is closed, and opens in the same cycle.
  logic [MDO_WR_COUNT-1:0] ref_reduce_q;
  logic [MDO_CHUNK_W-1:0] ref_chunk_q[MDO_WR_COUNT];
  logic [MDO_CHUNK_COUNT-1:0] ref_chunk_open_q;
  logic [MDO_WR_COUNT-1:0] ref_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_reduce_q <= '0;
      ref_chunk_open_q <= '0;
    end else begin
      if (alloc_valid) ref_reduce_q[alloc_tag] <= alloc_reduce;
      ref_chunk_open_q <= mov_chunk_open_next;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) ref_chunk_q[alloc_tag] <= alloc_chunk;
  end

  always_comb begin
    for (int t = 0; t < MDO_WR_COUNT; t++) begin
      ref_open[t] = !ref_reduce_q[t] || !table_sent[t] || table_orphan[t] ||
          ref_chunk_open_q[ref_chunk_q[t]];
    end
  end

  a_gate_bits :
  assert property (@(posedge clk) disable iff (!rst_n) gate_open == ref_open);
  a_gate_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rxd_tready == (rxd_ready && (rxd_middle || ref_open[s_axis_rxd_tuser])));

  // a tag is allocated while it is not outstanding, and accepted later
  a_alloc_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !table_sent[alloc_tag] && !(accept_valid && accept_tag == alloc_tag));

  c_all_bulk :
  cover property (@(posedge clk) disable iff (!rst_n) bulk_load == 8'd192 && bulk_credit == 8'd0);
  c_orphan :
  cover property (@(posedge clk) disable iff (!rst_n) table_orphan != '0);
  c_defer_beside_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) completion_defer && report_timeout);
  c_defer_beside_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) completion_defer && deferred_fire);

endmodule

bind mdo_xport xport_checker u_xport_checker (
    .clk(clk),
    .rst_n(rst_n),
    .engine_ready(engine_ready),
    .m_axis_wr_tvalid(m_axis_wr_tvalid),
    .m_axis_wr_tready(m_axis_wr_tready),
    .m_axis_wr_tdata(m_axis_wr_tdata),
    .s_axis_cpl_tvalid(s_axis_cpl_tvalid),
    .s_axis_cpl_tready(s_axis_cpl_tready),
    .s_axis_cpl_tdata(s_axis_cpl_tdata),
    .m_axis_ctl_tvalid(m_axis_ctl_tvalid),
    .m_axis_ctl_tready(m_axis_ctl_tready),
    .m_axis_ctl_tdata(m_axis_ctl_tdata),
    .s_axis_ctl_tvalid(s_axis_ctl_tvalid),
    .s_axis_ctl_tready(s_axis_ctl_tready),
    .s_axis_ctl_tdata(s_axis_ctl_tdata),
    .s_axis_ctl_tuser(s_axis_ctl_tuser),
    .s_axis_rxd_tvalid(s_axis_rxd_tvalid),
    .s_axis_rxd_tready(s_axis_rxd_tready),
    .s_axis_rxd_tdata(s_axis_rxd_tdata),
    .s_axis_rxd_tuser(s_axis_rxd_tuser),
    .s_axis_rxd_tlast(s_axis_rxd_tlast),
    .xp_idle(xp_idle),
    .xp_snd_msg_valid(xp_snd_msg_valid),
    .snd_msg_ready(snd_msg_ready),
    .xp_snd_msg_data(xp_snd_msg_data),
    .xp_rcv_msg_valid(xp_rcv_msg_valid),
    .rcv_msg_ready(rcv_msg_ready),
    .xp_rcv_msg_data(xp_rcv_msg_data),
    .xp_rxd_valid(xp_rxd_valid),
    .mov_rxd_ready(mov_rxd_ready),
    .xp_rxd_last(xp_rxd_last),
    .xp_rxd_id(xp_rxd_id),
    .xp_cpl_valid(xp_cpl_valid),
    .rsv_xp_cpl_ready(rsv_xp_cpl_ready),
    .xp_cpl_vertex(xp_cpl_vertex),
    .ctl_credit(u_issue.ctl_credit_q),
    .ctl_load(u_issue.ctl_load_q),
    .bulk_credit(u_issue.bulk_credit_q),
    .bulk_load(u_issue.bulk_load_q),
    .wr_queued(u_issue.u_wr_out.count_q),
    .table_sent(table_sent),
    .table_orphan(table_orphan),
    .table_forwarded(u_table.table_forwarded),
    .table_pending(u_table.table_pending),
    .credit_pending(credit_valid),
    .csr_wr_timeout(csr_wr_timeout),
    .report_fire(u_table.sweep_abort),
    .completion_defer(u_table.cpl_defer),
    .deferred_fire(u_table.defer_fire),
    .beat_count(u_rxd.beat_count),
    .beat_push(u_rxd.entry_push),
    .beat_pop(u_rxd.beat_pop),
    .snd_ctl_valid(snd_ctl_valid),
    .xp_snd_ctl_ready(xp_snd_ctl_ready),
    .snd_ctl_run(snd_ctl_run),
    .rcv_ctl_valid(rcv_ctl_valid),
    .xp_rcv_ctl_ready(xp_rcv_ctl_ready),
    .rcv_ctl_run(rcv_ctl_run),
    .rcv_rd_valid(rcv_rd_valid),
    .xp_rcv_rd_ready(xp_rcv_rd_ready),
    .rcv_rd_run(rcv_rd_run),
    .piece_take(piece_valid && piece_ready),
    .piece_run(piece_run),
    .alloc_valid(alloc_valid),
    .alloc_tag(alloc_tag),
    .report_timeout(u_table.sweep_fire),
    .timeout_tag(u_table.s3_tag_q),
    .completion_tag(u_table.cpl_tag_q),
    .xp_abort_valid(xp_abort_valid),
    .xp_abort_run(xp_abort_run),
    .alloc_reduce(alloc_context[MDO_FMT_W+MDO_ROP_W+1+MDO_CHUNK_W]),
    .alloc_chunk(alloc_chunk),
    .accept_valid(accept_valid),
    .accept_tag(accept_tag),
    .mov_chunk_open_next(mov_chunk_open_next),
    .rxd_ready(u_rxd.ready_q),
    .rxd_middle(u_rxd.middle_q),
    .gate_open(u_rxd.gate_open_q)
);

// Work request tag ownership
module xport_issue_checker (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [7:0] alloc_tag,
    input logic free_valid,
    input logic [7:0] free_tag
);

  logic [255:0] tag_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_q <= '0;
    end else begin
      if (free_valid) tag_out_q[free_tag] <= 1'b0;
      if (alloc_valid) tag_out_q[alloc_tag] <= 1'b1;
    end
  end

  // a tag goes out only from its pool, and comes back only while out
  a_alloc_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !tag_out_q[alloc_tag]);
  a_free_tag_out :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> tag_out_q[free_tag]);
  a_alloc_free_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && free_valid |-> alloc_tag != free_tag);

endmodule

bind mdo_xport_issue xport_issue_checker u_xport_issue_checker (.*);
