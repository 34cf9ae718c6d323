// mdo_mover, placeholder

module mdo_mover (
    clk,
    rst_n,
    engine_ready,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    hq_rd_req_valid,
    mov_hq_rd_req_ready,
    hq_rd_req_addr,
    hq_rd_req_bytes,
    mov_hq_rd_valid,
    hq_rd_ready,
    mov_hq_rd_data,
    mov_hq_rd_last,
    mov_hq_rd_error,
    hq_wr_req_valid,
    mov_hq_wr_req_ready,
    hq_wr_req_addr,
    hq_wr_req_bytes,
    hq_wr_valid,
    mov_hq_wr_ready,
    hq_wr_data,
    hq_wr_strb,
    hq_wr_last,
    mov_hq_wr_done_valid,
    mov_hq_wr_done_error,
    ldr_rd_req_valid,
    mov_ldr_rd_req_ready,
    ldr_rd_req_addr,
    ldr_rd_req_bytes,
    mov_ldr_rd_valid,
    ldr_rd_ready,
    mov_ldr_rd_data,
    mov_ldr_rd_last,
    mov_ldr_rd_error,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    mov_cpl_valid,
    rsv_mov_cpl_ready,
    mov_cpl_sched,
    mov_cpl_vertex,
    rcv_chunk_valid,
    mov_chunk_ready,
    mov_chunk_id,
    rcv_chunk_sched,
    rcv_chunk_addr,
    rcv_chunk_bytes,
    rcv_chunk_free_valid,
    rcv_chunk_free_id,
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
    mov_red_valid,
    mov_red_format,
    mov_red_operator,
    mov_red_saturate,
    mov_red_data_a,
    mov_red_data_b,
    mov_red_user,
    red_out_valid,
    red_out_data,
    red_out_user,
    abt_aborting,
    mov_busy,
    mov_abort_valid,
    mov_abort_sched,
    mov_abort_error
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [5:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [1023:0] m_axi_wdata;
  output wire [127:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [5:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [5:0] m_axi_arid;
  output wire [63:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [5:0] m_axi_rid;
  input wire [1023:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire hq_rd_req_valid;
  output wire mov_hq_rd_req_ready;
  input wire [63:0] hq_rd_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] hq_rd_req_bytes;
  output wire mov_hq_rd_valid;
  input wire hq_rd_ready;
  output wire [MDO_BEAT_W-1:0] mov_hq_rd_data;
  output wire mov_hq_rd_last;
  output wire mov_hq_rd_error;
  input wire hq_wr_req_valid;
  output wire mov_hq_wr_req_ready;
  input wire [63:0] hq_wr_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] hq_wr_req_bytes;
  input wire hq_wr_valid;
  output wire mov_hq_wr_ready;
  input wire [MDO_BEAT_W-1:0] hq_wr_data;
  input wire [MDO_STRB_W-1:0] hq_wr_strb;
  input wire hq_wr_last;
  output wire mov_hq_wr_done_valid;
  output wire mov_hq_wr_done_error;
  input wire ldr_rd_req_valid;
  output wire mov_ldr_rd_req_ready;
  input wire [63:0] ldr_rd_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] ldr_rd_req_bytes;
  output wire mov_ldr_rd_valid;
  input wire ldr_rd_ready;
  output wire [MDO_BEAT_W-1:0] mov_ldr_rd_data;
  output wire mov_ldr_rd_last;
  output wire mov_ldr_rd_error;
  input wire dsp_local_valid;
  output wire mov_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_local_desc;
  output wire mov_cpl_valid;
  input wire rsv_mov_cpl_ready;
  output wire [MDO_SCHED_W-1:0] mov_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] mov_cpl_vertex;
  input wire rcv_chunk_valid;
  output wire mov_chunk_ready;
  output wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  input wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  input wire [63:0] rcv_chunk_addr;
  input wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  input wire rcv_chunk_free_valid;
  input wire [MDO_CHUNK_W-1:0] rcv_chunk_free_id;
  input wire xp_rxd_valid;
  output wire mov_rxd_ready;
  input wire [MDO_BEAT_W-1:0] xp_rxd_data;
  input wire xp_rxd_last;
  input wire [63:0] xp_rxd_addr;
  input wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  input wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  input wire xp_rxd_owner;
  input wire [MDO_SLOT_W-1:0] xp_rxd_id;
  input wire xp_rxd_reduce;
  input wire [MDO_CHUNK_W-1:0] xp_rxd_chunk;
  input wire [MDO_FMT_W-1:0] xp_rxd_format;
  input wire [MDO_ROP_W-1:0] xp_rxd_operator;
  input wire xp_rxd_saturate;
  output wire mov_wdone_valid;
  output wire mov_wdone_owner;
  output wire [MDO_SLOT_W-1:0] mov_wdone_id;
  output wire mov_wdone_error;
  output wire mov_red_valid;
  output wire [MDO_FMT_W-1:0] mov_red_format;
  output wire [MDO_ROP_W-1:0] mov_red_operator;
  output wire mov_red_saturate;
  output wire [MDO_BEAT_W-1:0] mov_red_data_a;
  output wire [MDO_BEAT_W-1:0] mov_red_data_b;
  output wire [15:0] mov_red_user;
  input wire red_out_valid;
  input wire [MDO_BEAT_W-1:0] red_out_data;
  input wire [15:0] red_out_user;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] mov_busy;
  output wire mov_abort_valid;
  output wire [MDO_SCHED_W-1:0] mov_abort_sched;
  output wire [MDO_ERR_W-1:0] mov_abort_error;

  // Not built yet: every output is tied off and no request is accepted.
  assign m_axi_awvalid = 0;
  assign m_axi_awid = 0;
  assign m_axi_awaddr = 0;
  assign m_axi_awlen = 0;
  assign m_axi_awsize = 0;
  assign m_axi_awburst = 0;
  assign m_axi_awlock = 0;
  assign m_axi_awcache = 0;
  assign m_axi_awprot = 0;
  assign m_axi_wvalid = 0;
  assign m_axi_wdata = 0;
  assign m_axi_wstrb = 0;
  assign m_axi_wlast = 0;
  assign m_axi_bready = 0;
  assign m_axi_arvalid = 0;
  assign m_axi_arid = 0;
  assign m_axi_araddr = 0;
  assign m_axi_arlen = 0;
  assign m_axi_arsize = 0;
  assign m_axi_arburst = 0;
  assign m_axi_arlock = 0;
  assign m_axi_arcache = 0;
  assign m_axi_arprot = 0;
  assign m_axi_rready = 0;
  assign mov_hq_rd_req_ready = 0;
  assign mov_hq_rd_valid = 0;
  assign mov_hq_rd_data = 0;
  assign mov_hq_rd_last = 0;
  assign mov_hq_rd_error = 0;
  assign mov_hq_wr_req_ready = 0;
  assign mov_hq_wr_ready = 0;
  assign mov_hq_wr_done_valid = 0;
  assign mov_hq_wr_done_error = 0;
  assign mov_ldr_rd_req_ready = 0;
  assign mov_ldr_rd_valid = 0;
  assign mov_ldr_rd_data = 0;
  assign mov_ldr_rd_last = 0;
  assign mov_ldr_rd_error = 0;
  assign mov_dsp_ready = 0;
  assign mov_cpl_valid = 0;
  assign mov_cpl_sched = 0;
  assign mov_cpl_vertex = 0;
  assign mov_chunk_ready = 0;
  assign mov_chunk_id = 0;
  assign mov_rxd_ready = 0;
  assign mov_wdone_valid = 0;
  assign mov_wdone_owner = 0;
  assign mov_wdone_id = 0;
  assign mov_wdone_error = 0;
  assign mov_red_valid = 0;
  assign mov_red_format = 0;
  assign mov_red_operator = 0;
  assign mov_red_saturate = 0;
  assign mov_red_data_a = 0;
  assign mov_red_data_b = 0;
  assign mov_red_user = 0;
  assign mov_busy = 0;
  assign mov_abort_valid = 0;
  assign mov_abort_sched = 0;
  assign mov_abort_error = 0;

endmodule
