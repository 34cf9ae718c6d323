// Transport interface, placeholder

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
    rcv_ctl_valid,
    xp_rcv_ctl_ready,
    rcv_ctl_peer,
    rcv_ctl_sched,
    rcv_ctl_data,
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
    xp_rcv_rd_done_valid,
    xp_rcv_rd_done_slot,
    xp_rcv_rd_done_error,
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
    xp_busy,
    xp_abort_valid,
    xp_abort_sched,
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
  input wire rcv_ctl_valid;
  output wire xp_rcv_ctl_ready;
  input wire [MDO_PEER_W-1:0] rcv_ctl_peer;
  input wire [MDO_SCHED_W-1:0] rcv_ctl_sched;
  input wire [MDO_CTL_DATA_W-1:0] rcv_ctl_data;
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
  output wire xp_rcv_rd_done_valid;
  output wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  output wire xp_rcv_rd_done_error;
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
  output wire [MDO_SCHED_COUNT-1:0] xp_busy;
  output wire xp_abort_valid;
  output wire [MDO_SCHED_W-1:0] xp_abort_sched;
  output wire [MDO_ERR_W-1:0] xp_abort_error;
  output wire xp_cnt_timeout;

  // Not built yet: every output is tied off and no request is accepted.
  assign xp_init_done = 1'b1;
  assign m_axis_wr_tvalid = 0;
  assign m_axis_wr_tdata = 0;
  assign s_axis_cpl_tready = 0;
  assign m_axis_ctl_tvalid = 0;
  assign m_axis_ctl_tdata = 0;
  assign s_axis_ctl_tready = 0;
  assign s_axis_rxd_tready = 0;
  assign xp_idle = 1'b1;
  assign xp_snd_msg_valid = 0;
  assign xp_snd_msg_data = 0;
  assign xp_snd_msg_peer = 0;
  assign xp_rcv_msg_valid = 0;
  assign xp_rcv_msg_data = 0;
  assign xp_rcv_msg_peer = 0;
  assign xp_snd_ctl_ready = 0;
  assign xp_rcv_ctl_ready = 0;
  assign xp_rcv_rd_ready = 0;
  assign xp_rcv_rd_done_valid = 0;
  assign xp_rcv_rd_done_slot = 0;
  assign xp_rcv_rd_done_error = 0;
  assign xp_dsp_ready = 0;
  assign xp_cpl_valid = 0;
  assign xp_cpl_sched = 0;
  assign xp_cpl_vertex = 0;
  assign xp_rxd_valid = 0;
  assign xp_rxd_data = 0;
  assign xp_rxd_last = 0;
  assign xp_rxd_addr = 0;
  assign xp_rxd_bytes = 0;
  assign xp_rxd_sched = 0;
  assign xp_rxd_owner = 0;
  assign xp_rxd_id = 0;
  assign xp_rxd_reduce = 0;
  assign xp_rxd_chunk = 0;
  assign xp_rxd_format = 0;
  assign xp_rxd_operator = 0;
  assign xp_rxd_saturate = 0;
  assign xp_busy = 0;
  assign xp_abort_valid = 0;
  assign xp_abort_sched = 0;
  assign xp_abort_error = 0;
  assign xp_cnt_timeout = 0;

endmodule
