// Transport table from reset
module mdo_xport_table_proof (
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
    alloc_id,
    alloc_chunk,
    accept_valid,
    accept_tag,
    accept_owner,
    accept_sched,
    accept_id,
    free_valid,
    free_tag,
    table_sent,
    table_orphan,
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
    xp_abort_error,
    xp_cnt_timeout
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam RDMA_CONTEXT_W = 4;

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
  input wire [MDO_SLOT_W-1:0] alloc_id;
  input wire [MDO_CHUNK_W-1:0] alloc_chunk;
  input wire accept_valid;
  input wire [MDO_WR_TAG_W-1:0] accept_tag;
  input wire [1:0] accept_owner;
  input wire [MDO_SCHED_W-1:0] accept_sched;
  input wire [MDO_SLOT_W-1:0] accept_id;
  output wire free_valid;
  output wire [MDO_WR_TAG_W-1:0] free_tag;
  output wire [MDO_WR_COUNT-1:0] table_sent;
  output wire [MDO_WR_COUNT-1:0] table_orphan;
  output wire [MDO_SCHED_COUNT-1:0] table_busy;
  output wire rdma_event_valid;
  output wire [RDMA_CONTEXT_W-1:0] rdma_event_context;
  output wire rdma_event_error;
  input wire response_kept;
  input wire [MDO_WR_TAG_W-1:0] response_tag;
  output wire xp_rcv_rd_done_valid;
  output wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  output wire xp_rcv_rd_done_error;
  output wire xp_rcv_rd_done_forwarded;
  output wire [MDO_CHUNK_W-1:0] xp_rcv_rd_done_chunk;
  output wire xp_abort_valid;
  output wire [MDO_SCHED_W-1:0] xp_abort_sched;
  output wire [MDO_ERR_W-1:0] xp_abort_error;
  output wire xp_cnt_timeout;

  wire proof_rst_n;

  mdo_proof_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .proof_rst_n(proof_rst_n)
  );

  mdo_xport_table u_table (
      .clk(clk),
      .rst_n(proof_rst_n),
      .table_enable(table_enable),
      .csr_wr_timeout(csr_wr_timeout),
      .s_axis_cpl_tvalid(s_axis_cpl_tvalid),
      .s_axis_cpl_tready(s_axis_cpl_tready),
      .s_axis_cpl_tdata(s_axis_cpl_tdata),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_owner(alloc_owner),
      .alloc_sched(alloc_sched),
      .alloc_id(alloc_id),
      .alloc_chunk(alloc_chunk),
      .accept_valid(accept_valid),
      .accept_tag(accept_tag),
      .accept_owner(accept_owner),
      .accept_sched(accept_sched),
      .accept_id(accept_id),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .table_sent(table_sent),
      .table_orphan(table_orphan),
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
      .xp_abort_error(xp_abort_error),
      .xp_cnt_timeout(xp_cnt_timeout)
  );

endmodule
