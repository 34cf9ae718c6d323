// Transport interface work request table, completions and timeouts

module mdo_xport_table (
    clk,
    rst_n,
    table_enable,
    csr_wr_timeout,
    s_axis_cpl_tvalid,
    s_axis_cpl_tready,
    s_axis_cpl_tdata,
    alloc_valid,
    alloc_tag,
    alloc_owner,
    alloc_sched,
    alloc_run,
    alloc_id,
    alloc_chunk,
    accept_valid,
    accept_tag,
    accept_owner,
    accept_sched,
    accept_id,
    credit_valid,
    credit_tag,
    free_valid,
    free_tag,
    table_sent,
    table_orphan,
    table_sent_next,
    table_orphan_next,
    table_busy,
    rdma_event_valid,
    rdma_event_context,
    rdma_event_error,
    response_kept,
    response_tag,
    xp_rcv_rd_done_valid,
    xp_rcv_rd_done_slot,
    xp_rcv_rd_done_error,
    xp_rcv_rd_done_forwarded,
    xp_rcv_rd_done_chunk,
    xp_abort_valid,
    xp_abort_sched,
    xp_abort_run,
    xp_abort_error,
    xp_cnt_timeout
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam OWNER_RECV = 2'd0;
  localparam OWNER_GET = 2'd1;
  localparam OWNER_PUT = 2'd2;
  localparam RDMA_CONTEXT_W = 4;
  localparam STAMP_W = 32;
  localparam SWEEP_W = STAMP_W + 2 + MDO_SCHED_W + MDO_SLOT_W;
  localparam COUNT_W = MDO_WR_TAG_W + 1;

  input wire clk;
  input wire rst_n;
  input wire table_enable;
  input wire [31:0] csr_wr_timeout;
  input wire s_axis_cpl_tvalid;
  output wire s_axis_cpl_tready;
  input wire [MDO_CPL_DATA_W-1:0] s_axis_cpl_tdata;
  input wire alloc_valid;
  input wire [MDO_WR_TAG_W-1:0] alloc_tag;
  input wire [1:0] alloc_owner;
  input wire [MDO_SCHED_W-1:0] alloc_sched;
  input wire [MDO_RUN_W-1:0] alloc_run;
  input wire [MDO_SLOT_W-1:0] alloc_id;
  input wire [MDO_CHUNK_W-1:0] alloc_chunk;
  input wire accept_valid;
  input wire [MDO_WR_TAG_W-1:0] accept_tag;
  input wire [1:0] accept_owner;
  input wire [MDO_SCHED_W-1:0] accept_sched;
  input wire [MDO_SLOT_W-1:0] accept_id;
  output reg credit_valid;
  output reg [MDO_WR_TAG_W-1:0] credit_tag;
  output reg free_valid;
  output reg [MDO_WR_TAG_W-1:0] free_tag;
  output reg [MDO_WR_COUNT-1:0] table_sent;
  output reg [MDO_WR_COUNT-1:0] table_orphan;
  output wire [MDO_WR_COUNT-1:0] table_sent_next;
  output wire [MDO_WR_COUNT-1:0] table_orphan_next;
  output wire [MDO_SCHED_COUNT-1:0] table_busy;
  output reg rdma_event_valid;
  output reg [RDMA_CONTEXT_W-1:0] rdma_event_context;
  output reg rdma_event_error;
  input wire response_kept;
  input wire [MDO_WR_TAG_W-1:0] response_tag;
  output reg xp_rcv_rd_done_valid;
  output reg [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  output reg xp_rcv_rd_done_error;
  output reg xp_rcv_rd_done_forwarded;
  output reg [MDO_CHUNK_W-1:0] xp_rcv_rd_done_chunk;
  output reg xp_abort_valid;
  output reg [MDO_SCHED_W-1:0] xp_abort_sched;
  output reg [MDO_RUN_W-1:0] xp_abort_run;
  output reg [MDO_ERR_W-1:0] xp_abort_error;
  output reg xp_cnt_timeout;

  integer i;

  // owner, schedule, id and operand chunk of every tag, read by the
  // completion path and the timeout report
  reg [1:0] owner_q[0:MDO_WR_COUNT-1];
  reg [MDO_SCHED_W-1:0] sched_q[0:MDO_WR_COUNT-1];
  reg [MDO_SLOT_W-1:0] id_q[0:MDO_WR_COUNT-1];
  reg [MDO_CHUNK_W-1:0] chunk_q[0:MDO_WR_COUNT-1];
  reg [COUNT_W-1:0] sched_count_q[0:MDO_SCHED_COUNT-1];

  // Write the arrays and count the allocation a cycle after the pick, from
  // registers, so that no input of the unit reaches them through the issue
  // arbiter. Nothing reads a tag's entry until its completion or its
  // timeout, at least two cycles after the allocation.
  reg write_valid_q;
  reg [MDO_WR_TAG_W-1:0] write_tag_q;
  reg [1:0] write_owner_q;
  reg [MDO_SCHED_W-1:0] write_sched_q;
  reg [MDO_RUN_W-1:0] write_run_q;
  reg [MDO_SLOT_W-1:0] write_id_q;
  reg [MDO_CHUNK_W-1:0] write_chunk_q;
  reg [MDO_RUN_W-1:0] run_q[0:MDO_WR_COUNT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= alloc_valid;
    end
  end

  always @(posedge clk) begin
    write_tag_q <= alloc_tag;
    write_owner_q <= alloc_owner;
    write_sched_q <= alloc_sched;
    write_run_q <= alloc_run;
    write_id_q <= alloc_id;
    write_chunk_q <= alloc_chunk;
    if (write_valid_q) begin
      owner_q[write_tag_q] <= write_owner_q;
      sched_q[write_tag_q] <= write_sched_q;
      run_q[write_tag_q] <= write_run_q;
      id_q[write_tag_q] <= write_id_q;
      chunk_q[write_tag_q] <= write_chunk_q;
    end
  end

  // Completion path

  reg cpl_valid_q;
  reg [MDO_WR_TAG_W-1:0] cpl_tag_q;
  reg cpl_error_q;

  assign s_axis_cpl_tready = table_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_tag_q   <= {MDO_WR_TAG_W{1'b0}};
      cpl_error_q <= 1'b0;
    end else begin
      cpl_valid_q <= s_axis_cpl_tvalid & table_enable;
      if (s_axis_cpl_tvalid) begin
        cpl_tag_q   <= s_axis_cpl_tdata[MDO_CPL_TAG_LSB+:MDO_WR_TAG_W];
        cpl_error_q <= (s_axis_cpl_tdata[MDO_CPL_STATUS_LSB+:8] != MDO_CPL_STATUS_OK);
      end
    end
  end

  // A completion for a tag that is not outstanding is dropped. One for an
  // orphan frees the tag and reports nothing.
  wire cpl_hit = cpl_valid_q & table_sent[cpl_tag_q];
  wire cpl_orphan = table_orphan[cpl_tag_q];
  wire cpl_live = cpl_hit & !cpl_orphan;
  wire [1:0] cpl_owner = owner_q[cpl_tag_q];
  wire [MDO_SCHED_W-1:0] cpl_sched = sched_q[cpl_tag_q];
  wire [MDO_SLOT_W-1:0] cpl_id = id_q[cpl_tag_q];
  wire [MDO_CHUNK_W-1:0] cpl_chunk = chunk_q[cpl_tag_q];
  wire cpl_recv = cpl_live & (cpl_owner == OWNER_RECV);
  wire cpl_rdma = cpl_live & ((cpl_owner == OWNER_GET) | (cpl_owner == OWNER_PUT));
  wire cpl_abort = cpl_live & cpl_error_q;

  // Timeout sweep

  // The sweep visits one entry per cycle and never stops, so every entry is
  // looked at once in 256 cycles. Stage 0 reads the stamp, stage 1 ages it,
  // stage 2 compares it with a registered copy of csr_wr_timeout and stage 3
  // fires. A stage is cancelled when its tag is accepted again or freed while
  // it is in flight. Deferred completions ride the same stages to their
  // report.
  reg [STAMP_W-1:0] now_q;
  reg [STAMP_W-1:0] wr_timeout_q;
  reg [MDO_WR_TAG_W-1:0] sweep_tag_q;
  reg s1_valid_q;
  reg s1_defer_q;
  reg [MDO_WR_TAG_W-1:0] s1_tag_q;
  reg s2_valid_q;
  reg s2_defer_q;
  reg [MDO_WR_TAG_W-1:0] s2_tag_q;
  reg [STAMP_W-1:0] s2_age_q;
  reg [1:0] s2_owner_q;
  reg [MDO_SCHED_W-1:0] s2_sched_q;
  reg [MDO_SLOT_W-1:0] s2_id_q;
  reg s3_valid_q;
  reg s3_defer_q;
  reg [MDO_WR_TAG_W-1:0] s3_tag_q;
  reg [1:0] s3_owner_q;
  reg [MDO_SCHED_W-1:0] s3_sched_q;
  reg [MDO_SLOT_W-1:0] s3_id_q;
  reg [MDO_WR_COUNT-1:0] table_pending;
  reg [MDO_WR_COUNT-1:0] pending_report;
  reg [MDO_WR_COUNT-1:0] pending_error;

  wire [SWEEP_W-1:0] sweep_word;
  wire [STAMP_W-1:0] s1_stamp = sweep_word[SWEEP_W-1-:STAMP_W];
  wire [1:0] s1_owner = sweep_word[MDO_SCHED_W+MDO_SLOT_W+:2];
  wire [MDO_SCHED_W-1:0] s1_sched = sweep_word[MDO_SLOT_W+:MDO_SCHED_W];
  wire [MDO_SLOT_W-1:0] s1_id = sweep_word[MDO_SLOT_W-1:0];

  wire sweep_fire = s3_valid_q & table_sent[s3_tag_q] & !table_orphan[s3_tag_q] &
      !(cpl_valid_q & (cpl_tag_q == s3_tag_q));
  wire sweep_read = table_enable;
  wire s0_live = table_sent[sweep_tag_q] & !table_orphan[sweep_tag_q] &
      !(accept_valid & (accept_tag == sweep_tag_q));
  wire s0_defer = table_pending[sweep_tag_q];
  wire s1_kill = (accept_valid & (accept_tag == s1_tag_q)) | (cpl_hit & (cpl_tag_q == s1_tag_q));
  wire s2_kill = (accept_valid & (accept_tag == s2_tag_q)) | (cpl_hit & (cpl_tag_q == s2_tag_q));
  wire s2_expired = (wr_timeout_q != 32'd0) & (s2_age_q >= wr_timeout_q);

  mdo_xport_lvt #(
      .WIDTH (SWEEP_W),
      .DEPTH (MDO_WR_COUNT),
      .ADDR_W(MDO_WR_TAG_W)
  ) u_stamp (
      .clk(clk),
      .rst_n(rst_n),
      .lvt_write(accept_valid),
      .lvt_write_addr(accept_tag),
      .lvt_write_data({now_q, accept_owner, accept_sched, accept_id}),
      .lvt_read(sweep_read),
      .lvt_read_addr(sweep_tag_q),
      .lvt_read_data(sweep_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {STAMP_W{1'b0}};
      wr_timeout_q <= {STAMP_W{1'b0}};
      sweep_tag_q <= {MDO_WR_TAG_W{1'b0}};
      s1_valid_q <= 1'b0;
      s1_defer_q <= 1'b0;
      s1_tag_q <= {MDO_WR_TAG_W{1'b0}};
      s2_valid_q <= 1'b0;
      s2_defer_q <= 1'b0;
      s2_tag_q <= {MDO_WR_TAG_W{1'b0}};
      s2_age_q <= {STAMP_W{1'b0}};
      s2_owner_q <= 2'd0;
      s2_sched_q <= {MDO_SCHED_W{1'b0}};
      s2_id_q <= {MDO_SLOT_W{1'b0}};
      s3_valid_q <= 1'b0;
      s3_defer_q <= 1'b0;
      s3_tag_q <= {MDO_WR_TAG_W{1'b0}};
      s3_owner_q <= 2'd0;
      s3_sched_q <= {MDO_SCHED_W{1'b0}};
      s3_id_q <= {MDO_SLOT_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
      wr_timeout_q <= csr_wr_timeout;
      if (sweep_read) begin
        sweep_tag_q <= sweep_tag_q + 1'b1;
      end
      s1_valid_q <= sweep_read & s0_live;
      s1_defer_q <= sweep_read & s0_defer;
      s1_tag_q <= sweep_tag_q;
      s2_valid_q <= s1_valid_q & !s1_kill;
      s2_defer_q <= s1_defer_q;
      s2_tag_q <= s1_tag_q;
      s2_age_q <= now_q - s1_stamp;
      s2_owner_q <= s1_owner;
      s2_sched_q <= s1_sched;
      s2_id_q <= s1_id;
      s3_valid_q <= s2_valid_q & !s2_kill & s2_expired;
      s3_defer_q <= s2_defer_q;
      s3_tag_q <= s2_tag_q;
      s3_owner_q <= s2_owner_q;
      s3_sched_q <= s2_sched_q;
      s3_id_q <= s2_id_q;
    end
  end

  // Report arbitration

  // Stage 3 of the sweep reports first, so a timeout is never held back. A
  // completion that needs a port that stage 3 takes in the same cycle is
  // deferred: its credit returns at once, but its tag stays allocated, with
  // the report owed, until the sweep reaches the tag again and reports it
  // from stage 3. A deferred report takes the free port, so every completion
  // beside it is deferred as well.
  wire defer_fire = s3_defer_q;
  wire defer_report = defer_fire & pending_report[s3_tag_q];
  wire s3_error = sweep_fire | pending_error[s3_tag_q];
  wire s3_recv = (s3_owner_q == OWNER_RECV);
  wire s3_rdma = (s3_owner_q == OWNER_GET) | (s3_owner_q == OWNER_PUT);
  wire sweep_abort = sweep_fire | (defer_report & pending_error[s3_tag_q]);
  wire sweep_done = (sweep_fire | defer_report) & s3_recv;
  wire sweep_event = (sweep_fire | defer_report) & s3_rdma;
  wire cpl_defer = cpl_hit & (defer_fire | (cpl_abort & sweep_abort) | (cpl_recv & sweep_done) |
      (cpl_rdma & sweep_event));
  wire cpl_now = cpl_hit & !cpl_defer;
  wire cpl_free = cpl_now | defer_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending  <= {MDO_WR_COUNT{1'b0}};
      pending_report <= {MDO_WR_COUNT{1'b0}};
      pending_error  <= {MDO_WR_COUNT{1'b0}};
    end else begin
      if (cpl_defer) begin
        table_pending[cpl_tag_q]  <= 1'b1;
        pending_report[cpl_tag_q] <= cpl_live;
        pending_error[cpl_tag_q]  <= cpl_error_q;
      end
      if (defer_fire) begin
        table_pending[s3_tag_q] <= 1'b0;
      end
    end
  end

  // Table state

  // A tag is marked forwarded when the first beat of its response is kept.
  // The report reads the mark with a bypass, because a timeout can fire in
  // the cycle in which the first beat is judged.
  reg [MDO_WR_COUNT-1:0] table_forwarded;
  wire cpl_forwarded = table_forwarded[cpl_tag_q] | (response_kept & (response_tag == cpl_tag_q));
  wire s3_forwarded = table_forwarded[s3_tag_q] | (response_kept & (response_tag == s3_tag_q));

  // The receive data gate registers its own view of every tag, so it takes
  // the sent and orphan marks as they will be after this edge.
  wire [MDO_WR_COUNT-1:0] accept_mark = {{(MDO_WR_COUNT - 1) {1'b0}}, accept_valid} << accept_tag;
  wire [MDO_WR_COUNT-1:0] orphan_mark = {{(MDO_WR_COUNT - 1) {1'b0}}, sweep_fire} << s3_tag_q;
  wire [MDO_WR_COUNT-1:0] cpl_clear = {{(MDO_WR_COUNT - 1) {1'b0}}, cpl_hit} << cpl_tag_q;

  assign table_sent_next   = (table_sent | accept_mark) & ~cpl_clear;
  assign table_orphan_next = (table_orphan | orphan_mark) & ~cpl_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sent <= {MDO_WR_COUNT{1'b0}};
      table_orphan <= {MDO_WR_COUNT{1'b0}};
      table_forwarded <= {MDO_WR_COUNT{1'b0}};
    end else begin
      if (accept_valid) begin
        table_sent[accept_tag] <= 1'b1;
      end
      if (sweep_fire) begin
        table_orphan[s3_tag_q] <= 1'b1;
      end
      if (response_kept) begin
        table_forwarded[response_tag] <= 1'b1;
      end
      if (cpl_hit) begin
        table_sent[cpl_tag_q]   <= 1'b0;
        table_orphan[cpl_tag_q] <= 1'b0;
      end
      if (cpl_now) begin
        table_forwarded[cpl_tag_q] <= 1'b0;
      end
      if (defer_fire) begin
        table_forwarded[s3_tag_q] <= 1'b0;
      end
    end
  end

  // Entries per schedule, from allocation to the free of the tag, orphans
  // and deferred completions included. The busy flag also covers the
  // allocation that is still in the write register.
  wire [MDO_SCHED_W-1:0] free_sched = defer_fire ? s3_sched_q : cpl_sched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        sched_count_q[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        sched_count_q[i] <= sched_count_q[i] +
            {{(COUNT_W - 1) {1'b0}}, write_valid_q && (write_sched_q == i[MDO_SCHED_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, cpl_free && (free_sched == i[MDO_SCHED_W-1:0])};
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_busy
      assign table_busy[gs] = (sched_count_q[gs] != {COUNT_W{1'b0}}) |
          (write_valid_q & (write_sched_q == gs[MDO_SCHED_W-1:0]));
    end
  endgenerate

  // Reports

  // Each port takes the stage 3 report when that report needs it, and the
  // completion otherwise. Arbitration keeps the two apart.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid <= 1'b0;
      credit_tag <= {MDO_WR_TAG_W{1'b0}};
      free_valid <= 1'b0;
      free_tag <= {MDO_WR_TAG_W{1'b0}};
      rdma_event_valid <= 1'b0;
      rdma_event_context <= {RDMA_CONTEXT_W{1'b0}};
      rdma_event_error <= 1'b0;
      xp_rcv_rd_done_valid <= 1'b0;
      xp_rcv_rd_done_slot <= {MDO_SLOT_W{1'b0}};
      xp_rcv_rd_done_error <= 1'b0;
      xp_rcv_rd_done_forwarded <= 1'b0;
      xp_rcv_rd_done_chunk <= {MDO_CHUNK_W{1'b0}};
      xp_abort_valid <= 1'b0;
      xp_abort_sched <= {MDO_SCHED_W{1'b0}};
      xp_abort_run <= {MDO_RUN_W{1'b0}};
      xp_abort_error <= MDO_ERR_NONE;
      xp_cnt_timeout <= 1'b0;
    end else begin
      credit_valid <= cpl_hit;
      credit_tag <= cpl_tag_q;
      free_valid <= cpl_free;
      free_tag <= defer_fire ? s3_tag_q : cpl_tag_q;
      xp_cnt_timeout <= sweep_fire;

      // one-sided path
      rdma_event_valid <= sweep_event | (cpl_rdma & cpl_now);
      rdma_event_context <= sweep_event ? s3_id_q[RDMA_CONTEXT_W-1:0] : cpl_id[RDMA_CONTEXT_W-1:0];
      rdma_event_error <= sweep_event ? s3_error : cpl_error_q;

      // receive engine
      xp_rcv_rd_done_valid <= sweep_done | (cpl_recv & cpl_now);
      xp_rcv_rd_done_slot <= sweep_done ? s3_id_q : cpl_id;
      xp_rcv_rd_done_error <= sweep_done ? s3_error : cpl_error_q;
      xp_rcv_rd_done_forwarded <= sweep_done ? s3_forwarded : cpl_forwarded;
      xp_rcv_rd_done_chunk <= sweep_done ? chunk_q[s3_tag_q] : cpl_chunk;

      // abort unit
      xp_abort_valid <= sweep_abort | (cpl_abort & cpl_now);
      xp_abort_sched <= sweep_abort ? s3_sched_q : cpl_sched;
      xp_abort_run <= sweep_abort ? run_q[s3_tag_q] : run_q[cpl_tag_q];
      xp_abort_error <= sweep_fire ? MDO_ERR_WR_TIMEOUT : MDO_ERR_TRANSPORT;
    end
  end

  wire unused_table = |s_axis_cpl_tdata[MDO_CPL_DATA_W-1:MDO_CPL_STATUS_LSB+8] |
      |s_axis_cpl_tdata[MDO_CPL_TAG_LSB-1:0] | |s3_id_q[MDO_SLOT_W-1:RDMA_CONTEXT_W] |
      |cpl_id[MDO_SLOT_W-1:RDMA_CONTEXT_W];

endmodule
