// Transport interface

module mdo_xport (
    clk,
    rst_n,
    engine_ready,
    xp_init_done,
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
    csr_ctl_credits,
    csr_bulk_credits,
    csr_credit_load,
    csr_wr_timeout,
    xp_idle,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_snd_msg_peer,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rcv_msg_peer,
    snd_ctl_valid,
    xp_snd_ctl_ready,
    snd_ctl_peer,
    snd_ctl_sched,
    snd_ctl_data,
    snd_ctl_run,
    rcv_ctl_valid,
    xp_rcv_ctl_ready,
    rcv_ctl_peer,
    rcv_ctl_sched,
    rcv_ctl_data,
    rcv_ctl_run,
    rcv_rd_valid,
    xp_rcv_rd_ready,
    rcv_rd_peer,
    rcv_rd_sched,
    rcv_rd_slot,
    rcv_rd_remote_addr,
    rcv_rd_local_addr,
    rcv_rd_bytes,
    rcv_rd_reduce,
    rcv_rd_chunk,
    rcv_rd_format,
    rcv_rd_operator,
    rcv_rd_saturate,
    rcv_rd_run,
    xp_rcv_rd_done_valid,
    xp_rcv_rd_done_slot,
    xp_rcv_rd_done_error,
    xp_rcv_rd_done_forwarded,
    xp_rcv_rd_done_chunk,
    dsp_rdma_valid,
    xp_dsp_ready,
    dsp_rdma_desc,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    xp_cpl_sched,
    xp_cpl_vertex,
    xp_rxd_valid,
    mov_rxd_ready,
    xp_rxd_data,
    xp_rxd_last,
    xp_rxd_addr,
    xp_rxd_bytes,
    xp_rxd_sched,
    xp_rxd_owner,
    xp_rxd_id,
    xp_rxd_reduce,
    xp_rxd_chunk,
    xp_rxd_format,
    xp_rxd_operator,
    xp_rxd_saturate,
    mov_wdone_valid,
    mov_wdone_owner,
    mov_wdone_id,
    mov_wdone_error,
    abt_aborting,
    hq_run_number,
    mov_chunk_open_next,
    xp_busy,
    xp_abort_valid,
    xp_abort_sched,
    xp_abort_run,
    xp_abort_error,
    xp_cnt_timeout
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  output wire xp_init_done;
  output wire m_axis_wr_tvalid;
  input wire m_axis_wr_tready;
  output wire [255:0] m_axis_wr_tdata;
  input wire s_axis_cpl_tvalid;
  output wire s_axis_cpl_tready;
  input wire [255:0] s_axis_cpl_tdata;
  output wire m_axis_ctl_tvalid;
  input wire m_axis_ctl_tready;
  output wire [511:0] m_axis_ctl_tdata;
  input wire s_axis_ctl_tvalid;
  output wire s_axis_ctl_tready;
  input wire [511:0] s_axis_ctl_tdata;
  input wire [15:0] s_axis_ctl_tuser;
  input wire s_axis_rxd_tvalid;
  output wire s_axis_rxd_tready;
  input wire [1023:0] s_axis_rxd_tdata;
  input wire [7:0] s_axis_rxd_tuser;
  input wire s_axis_rxd_tlast;
  input wire [MDO_CREDIT_W-1:0] csr_ctl_credits;
  input wire [MDO_CREDIT_W-1:0] csr_bulk_credits;
  input wire csr_credit_load;
  input wire [31:0] csr_wr_timeout;
  output wire xp_idle;
  output wire xp_snd_msg_valid;
  input wire snd_msg_ready;
  output wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  output wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  output wire xp_rcv_msg_valid;
  input wire rcv_msg_ready;
  output wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  output wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;
  input wire snd_ctl_valid;
  output wire xp_snd_ctl_ready;
  input wire [MDO_PEER_W-1:0] snd_ctl_peer;
  input wire [MDO_SCHED_W-1:0] snd_ctl_sched;
  input wire [MDO_CTL_DATA_W-1:0] snd_ctl_data;
  input wire [MDO_RUN_W-1:0] snd_ctl_run;
  input wire rcv_ctl_valid;
  output wire xp_rcv_ctl_ready;
  input wire [MDO_PEER_W-1:0] rcv_ctl_peer;
  input wire [MDO_SCHED_W-1:0] rcv_ctl_sched;
  input wire [MDO_CTL_DATA_W-1:0] rcv_ctl_data;
  input wire [MDO_RUN_W-1:0] rcv_ctl_run;
  input wire rcv_rd_valid;
  output wire xp_rcv_rd_ready;
  input wire [MDO_PEER_W-1:0] rcv_rd_peer;
  input wire [MDO_SCHED_W-1:0] rcv_rd_sched;
  input wire [MDO_SLOT_W-1:0] rcv_rd_slot;
  input wire [63:0] rcv_rd_remote_addr;
  input wire [63:0] rcv_rd_local_addr;
  input wire [MDO_PIECE_BYTES_W:0] rcv_rd_bytes;
  input wire rcv_rd_reduce;
  input wire [MDO_CHUNK_W-1:0] rcv_rd_chunk;
  input wire [MDO_FMT_W-1:0] rcv_rd_format;
  input wire [MDO_ROP_W-1:0] rcv_rd_operator;
  input wire rcv_rd_saturate;
  input wire [MDO_RUN_W-1:0] rcv_rd_run;
  output wire xp_rcv_rd_done_valid;
  output wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  output wire xp_rcv_rd_done_error;
  output wire xp_rcv_rd_done_forwarded;
  output wire [MDO_CHUNK_W-1:0] xp_rcv_rd_done_chunk;
  input wire dsp_rdma_valid;
  output wire xp_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_rdma_desc;
  output wire xp_cpl_valid;
  input wire rsv_xp_cpl_ready;
  output wire [MDO_SCHED_W-1:0] xp_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  output wire xp_rxd_valid;
  input wire mov_rxd_ready;
  output wire [MDO_BEAT_W-1:0] xp_rxd_data;
  output wire xp_rxd_last;
  output wire [63:0] xp_rxd_addr;
  output wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  output wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  output wire xp_rxd_owner;
  output wire [MDO_SLOT_W-1:0] xp_rxd_id;
  output wire xp_rxd_reduce;
  output wire [MDO_CHUNK_W-1:0] xp_rxd_chunk;
  output wire [MDO_FMT_W-1:0] xp_rxd_format;
  output wire [MDO_ROP_W-1:0] xp_rxd_operator;
  output wire xp_rxd_saturate;
  input wire mov_wdone_valid;
  input wire mov_wdone_owner;
  input wire [MDO_SLOT_W-1:0] mov_wdone_id;
  input wire mov_wdone_error;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  input wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  output wire [MDO_SCHED_COUNT-1:0] xp_busy;
  output wire xp_abort_valid;
  output wire [MDO_SCHED_W-1:0] xp_abort_sched;
  output wire [MDO_RUN_W-1:0] xp_abort_run;
  output wire [MDO_ERR_W-1:0] xp_abort_error;
  output wire xp_cnt_timeout;

  localparam RDMA_CONTEXT_W = 4;
  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam CONTEXT_W = MDO_ADDR_W + BYTES_W + 1 + MDO_CHUNK_W + MDO_FMT_W + MDO_ROP_W + 1;

  reg init_done_q;
  reg ready_q;

  wire alloc_valid;
  wire [MDO_WR_TAG_W-1:0] alloc_tag;
  wire [1:0] alloc_owner;
  wire [MDO_SCHED_W-1:0] alloc_sched;
  wire [MDO_RUN_W-1:0] alloc_run;
  wire [MDO_SLOT_W-1:0] alloc_id;
  wire [CONTEXT_W-1:0] alloc_context;
  wire [MDO_CHUNK_W-1:0] alloc_chunk = alloc_context[MDO_FMT_W+MDO_ROP_W+1+:MDO_CHUNK_W];
  wire accept_valid;
  wire [MDO_WR_TAG_W-1:0] accept_tag;
  wire [1:0] accept_owner;
  wire [MDO_SCHED_W-1:0] accept_sched;
  wire [MDO_SLOT_W-1:0] accept_id;
  wire credit_valid;
  wire [MDO_WR_TAG_W-1:0] credit_tag;
  wire free_valid;
  wire [MDO_WR_TAG_W-1:0] free_tag;
  wire issue_idle;
  wire [MDO_WR_COUNT-1:0] table_sent;
  wire [MDO_WR_COUNT-1:0] table_orphan;
  wire [MDO_WR_COUNT-1:0] table_sent_next;
  wire [MDO_WR_COUNT-1:0] table_orphan_next;
  wire [MDO_SCHED_COUNT-1:0] table_busy;
  wire [MDO_SCHED_COUNT-1:0] rdma_busy;
  wire rdma_event_valid;
  wire [RDMA_CONTEXT_W-1:0] rdma_event_context;
  wire rdma_event_error;
  wire forward_valid;
  wire [RDMA_CONTEXT_W-1:0] forward_context;
  wire response_kept;
  wire [MDO_WR_TAG_W-1:0] response_tag;
  wire piece_valid;
  wire piece_ready;
  wire piece_write;
  wire [MDO_PEER_W-1:0] piece_peer;
  wire [MDO_SCHED_W-1:0] piece_sched;
  wire [MDO_RUN_W-1:0] piece_run;
  wire [RDMA_CONTEXT_W-1:0] piece_context;
  wire [MDO_LEN_W-1:0] piece_length;
  wire [63:0] piece_local_addr;
  wire [63:0] piece_remote_addr;

  // Every valid bit of the table is a flop cleared by reset, so the table is
  // ready in the first cycle after it. Streams open with engine_ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      ready_q <= engine_ready;
    end
  end

  assign xp_init_done = init_done_q;
  assign xp_idle = init_done_q & issue_idle;
  assign xp_busy = table_busy | rdma_busy;

  mdo_xport_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .issue_enable(ready_q),
      .csr_ctl_credits(csr_ctl_credits),
      .csr_bulk_credits(csr_bulk_credits),
      .csr_credit_load(csr_credit_load),
      .snd_ctl_valid(snd_ctl_valid),
      .xp_snd_ctl_ready(xp_snd_ctl_ready),
      .snd_ctl_peer(snd_ctl_peer),
      .snd_ctl_sched(snd_ctl_sched),
      .snd_ctl_data(snd_ctl_data),
      .snd_ctl_run(snd_ctl_run),
      .rcv_ctl_valid(rcv_ctl_valid),
      .xp_rcv_ctl_ready(xp_rcv_ctl_ready),
      .rcv_ctl_peer(rcv_ctl_peer),
      .rcv_ctl_sched(rcv_ctl_sched),
      .rcv_ctl_data(rcv_ctl_data),
      .rcv_ctl_run(rcv_ctl_run),
      .rcv_rd_valid(rcv_rd_valid),
      .xp_rcv_rd_ready(xp_rcv_rd_ready),
      .rcv_rd_peer(rcv_rd_peer),
      .rcv_rd_sched(rcv_rd_sched),
      .rcv_rd_slot(rcv_rd_slot),
      .rcv_rd_remote_addr(rcv_rd_remote_addr),
      .rcv_rd_local_addr(rcv_rd_local_addr),
      .rcv_rd_bytes(rcv_rd_bytes),
      .rcv_rd_reduce(rcv_rd_reduce),
      .rcv_rd_chunk(rcv_rd_chunk),
      .rcv_rd_format(rcv_rd_format),
      .rcv_rd_operator(rcv_rd_operator),
      .rcv_rd_saturate(rcv_rd_saturate),
      .rcv_rd_run(rcv_rd_run),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece_write(piece_write),
      .piece_peer(piece_peer),
      .piece_sched(piece_sched),
      .piece_run(piece_run),
      .piece_context(piece_context),
      .piece_length(piece_length),
      .piece_local_addr(piece_local_addr),
      .piece_remote_addr(piece_remote_addr),
      .credit_valid(credit_valid),
      .credit_tag(credit_tag),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_owner(alloc_owner),
      .alloc_sched(alloc_sched),
      .alloc_run(alloc_run),
      .alloc_id(alloc_id),
      .alloc_context(alloc_context),
      .accept_valid(accept_valid),
      .accept_tag(accept_tag),
      .accept_owner(accept_owner),
      .accept_sched(accept_sched),
      .accept_id(accept_id),
      .issue_idle(issue_idle),
      .m_axis_wr_tvalid(m_axis_wr_tvalid),
      .m_axis_wr_tready(m_axis_wr_tready),
      .m_axis_wr_tdata(m_axis_wr_tdata),
      .m_axis_ctl_tvalid(m_axis_ctl_tvalid),
      .m_axis_ctl_tready(m_axis_ctl_tready),
      .m_axis_ctl_tdata(m_axis_ctl_tdata)
  );

  mdo_xport_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .table_enable(ready_q),
      .csr_wr_timeout(csr_wr_timeout),
      .s_axis_cpl_tvalid(s_axis_cpl_tvalid),
      .s_axis_cpl_tready(s_axis_cpl_tready),
      .s_axis_cpl_tdata(s_axis_cpl_tdata),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_owner(alloc_owner),
      .alloc_sched(alloc_sched),
      .alloc_run(alloc_run),
      .alloc_id(alloc_id),
      .alloc_chunk(alloc_chunk),
      .accept_valid(accept_valid),
      .accept_tag(accept_tag),
      .accept_owner(accept_owner),
      .accept_sched(accept_sched),
      .accept_id(accept_id),
      .credit_valid(credit_valid),
      .credit_tag(credit_tag),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .table_sent(table_sent),
      .table_orphan(table_orphan),
      .table_sent_next(table_sent_next),
      .table_orphan_next(table_orphan_next),
      .table_busy(table_busy),
      .rdma_event_valid(rdma_event_valid),
      .rdma_event_context(rdma_event_context),
      .rdma_event_error(rdma_event_error),
      .response_kept(response_kept),
      .response_tag(response_tag),
      .xp_rcv_rd_done_valid(xp_rcv_rd_done_valid),
      .xp_rcv_rd_done_slot(xp_rcv_rd_done_slot),
      .xp_rcv_rd_done_error(xp_rcv_rd_done_error),
      .xp_rcv_rd_done_forwarded(xp_rcv_rd_done_forwarded),
      .xp_rcv_rd_done_chunk(xp_rcv_rd_done_chunk),
      .xp_abort_valid(xp_abort_valid),
      .xp_abort_sched(xp_abort_sched),
      .xp_abort_run(xp_abort_run),
      .xp_abort_error(xp_abort_error),
      .xp_cnt_timeout(xp_cnt_timeout)
  );

  mdo_xport_rxd u_rxd (
      .clk(clk),
      .rst_n(rst_n),
      .rxd_enable(ready_q),
      .s_axis_rxd_tvalid(s_axis_rxd_tvalid),
      .s_axis_rxd_tready(s_axis_rxd_tready),
      .s_axis_rxd_tdata(s_axis_rxd_tdata),
      .s_axis_rxd_tuser(s_axis_rxd_tuser),
      .s_axis_rxd_tlast(s_axis_rxd_tlast),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_owner(alloc_owner),
      .alloc_sched(alloc_sched),
      .alloc_id(alloc_id),
      .alloc_context(alloc_context),
      .table_sent(table_sent),
      .table_orphan(table_orphan),
      .table_sent_next(table_sent_next),
      .table_orphan_next(table_orphan_next),
      .abt_aborting(abt_aborting),
      .mov_chunk_open_next(mov_chunk_open_next),
      .forward_valid(forward_valid),
      .forward_context(forward_context),
      .response_kept(response_kept),
      .response_tag(response_tag),
      .xp_rxd_valid(xp_rxd_valid),
      .mov_rxd_ready(mov_rxd_ready),
      .xp_rxd_data(xp_rxd_data),
      .xp_rxd_last(xp_rxd_last),
      .xp_rxd_addr(xp_rxd_addr),
      .xp_rxd_bytes(xp_rxd_bytes),
      .xp_rxd_sched(xp_rxd_sched),
      .xp_rxd_owner(xp_rxd_owner),
      .xp_rxd_id(xp_rxd_id),
      .xp_rxd_reduce(xp_rxd_reduce),
      .xp_rxd_chunk(xp_rxd_chunk),
      .xp_rxd_format(xp_rxd_format),
      .xp_rxd_operator(xp_rxd_operator),
      .xp_rxd_saturate(xp_rxd_saturate)
  );

  mdo_xport_inbox u_inbox (
      .clk(clk),
      .rst_n(rst_n),
      .inbox_enable(ready_q),
      .s_axis_ctl_tvalid(s_axis_ctl_tvalid),
      .s_axis_ctl_tready(s_axis_ctl_tready),
      .s_axis_ctl_tdata(s_axis_ctl_tdata),
      .s_axis_ctl_tuser(s_axis_ctl_tuser),
      .xp_snd_msg_valid(xp_snd_msg_valid),
      .snd_msg_ready(snd_msg_ready),
      .xp_snd_msg_data(xp_snd_msg_data),
      .xp_snd_msg_peer(xp_snd_msg_peer),
      .xp_rcv_msg_valid(xp_rcv_msg_valid),
      .rcv_msg_ready(rcv_msg_ready),
      .xp_rcv_msg_data(xp_rcv_msg_data),
      .xp_rcv_msg_peer(xp_rcv_msg_peer)
  );

  mdo_xport_rdma u_rdma (
      .clk(clk),
      .rst_n(rst_n),
      .rdma_enable(ready_q),
      .dsp_rdma_valid(dsp_rdma_valid),
      .xp_dsp_ready(xp_dsp_ready),
      .dsp_rdma_desc(dsp_rdma_desc),
      .abt_aborting(abt_aborting),
      .hq_run_number(hq_run_number),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece_write(piece_write),
      .piece_peer(piece_peer),
      .piece_sched(piece_sched),
      .piece_run(piece_run),
      .piece_context(piece_context),
      .piece_length(piece_length),
      .piece_local_addr(piece_local_addr),
      .piece_remote_addr(piece_remote_addr),
      .event_valid(rdma_event_valid),
      .event_context(rdma_event_context),
      .event_error(rdma_event_error),
      .forward_valid(forward_valid),
      .forward_context(forward_context),
      .mov_wdone_valid(mov_wdone_valid),
      .mov_wdone_owner(mov_wdone_owner),
      .mov_wdone_id(mov_wdone_id),
      .mov_wdone_error(mov_wdone_error),
      .xp_cpl_valid(xp_cpl_valid),
      .rsv_xp_cpl_ready(rsv_xp_cpl_ready),
      .xp_cpl_sched(xp_cpl_sched),
      .xp_cpl_vertex(xp_cpl_vertex),
      .rdma_busy(rdma_busy)
  );

endmodule
