// Operand mover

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
    rcv_chunk_hold,
    mov_chunk_open_next,
    mov_chunk_open,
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
  input wire [MDO_CHUNK_COUNT-1:0] rcv_chunk_hold;
  output wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  output wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open;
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


  localparam CLIENT_RED = 0;
  localparam CLIENT_COPY = 1;
  localparam CLIENT_HQ = 2;
  localparam CLIENT_LDR = 3;
  localparam TAG_COUNT = 64;

  integer i;
  genvar s;

  reg enable_q;
  reg [MDO_SCHED_COUNT-1:0] aborting_q;

  // reorder buffer
  wire rob_alloc_valid;
  wire [MDO_SCHED_W-1:0] rob_alloc_sched;
  wire rob_alloc_owned;
  wire rob_free_any;
  wire [MDO_CHUNK_W-1:0] rob_free_id;
  wire [MDO_CHUNK_COUNT-1:0] rob_release;
  wire [3:0] rob_rd_valid;
  wire [4*MDO_CHUNK_W-1:0] rob_rd_chunk;
  wire [4*MDO_CHUNK_BEAT_W-1:0] rob_rd_beat;
  wire [3:0] rob_rd_grant;
  wire [MDO_BEAT_W-1:0] rob_data;
  wire [MDO_CHUNK_COUNT-1:0] chunk_busy;
  wire [MDO_CHUNK_COUNT-1:0] chunk_owned;
  wire [MDO_CHUNK_COUNT*MDO_SCHED_W-1:0] chunk_sched;
  wire [MDO_CHUNK_COUNT*5-1:0] chunk_count;
  wire [MDO_CHUNK_COUNT-1:0] chunk_done;
  wire [MDO_CHUNK_COUNT-1:0] chunk_error;
  wire rob_err_valid;
  wire [MDO_SCHED_W-1:0] rob_err_sched;

  // read clients
  wire hq_push_ready;
  wire ldr_push_ready;
  wire hq_req_ready;
  wire ldr_req_ready;
  wire [MDO_CHUNK_BEAT_W-1:0] hq_len;
  wire [MDO_CHUNK_BEAT_W-1:0] ldr_len;
  wire [1:0] hq_len_unused_high;
  wire [6:0] hq_len_unused_low;
  wire [1:0] ldr_len_unused_high;
  wire [6:0] ldr_len_unused_low;
  wire hq_last_unused = hq_wr_last;
  wire hq_release_valid;
  wire [MDO_CHUNK_W-1:0] hq_release_chunk;
  wire ldr_release_valid;
  wire [MDO_CHUNK_W-1:0] ldr_release_chunk;

  // copy engine
  wire copy_rd_valid;
  wire copy_rd_ready;
  wire [MDO_CHUNK_W-1:0] copy_rd_chunk;
  wire [MDO_SCHED_W-1:0] copy_rd_sched;
  wire [MDO_ADDR_W-1:0] copy_rd_addr;
  wire [MDO_PIECE_BYTES_W:0] copy_rd_bytes;
  wire copy_release_valid;
  wire [MDO_CHUNK_W-1:0] copy_release_chunk;
  wire copy_burst_valid;
  wire copy_burst_take;
  wire [MDO_ADDR_W-1:0] copy_burst_addr;
  wire [MDO_PIECE_BYTES_W:0] copy_burst_bytes;
  wire copy_beat_valid;
  wire copy_beat_ready;
  wire [MDO_BEAT_W-1:0] copy_beat_data;
  wire copy_b_valid;
  wire copy_b_error;
  wire copy_active;
  wire [MDO_SCHED_W-1:0] copy_sched;

  // receive path
  wire rxd_release_valid;
  wire [MDO_CHUNK_W-1:0] rxd_release_chunk;
  wire rxd_tag_any;
  wire [MDO_AXI_ID_W-1:0] rxd_tag_id;
  wire rxd_tag_want;
  wire rxd_tag_alloc;
  wire rxd_tag_poison;
  wire rxd_plain_valid;
  wire rxd_plain_poison;
  wire rxd_plain_ready;
  wire red_burst_valid;
  wire red_burst_take;
  wire [MDO_AXI_ID_W-1:0] red_burst_tag;
  wire [MDO_ADDR_W-1:0] red_burst_addr;
  wire [MDO_PIECE_BYTES_W:0] red_burst_bytes;
  wire red_beat_valid;
  wire red_beat_ready;
  wire [MDO_BEAT_W-1:0] red_beat_data;
  wire red_beat_poison;

  // write engine
  wire wr_err_valid;
  wire [MDO_SCHED_W-1:0] wr_err_sched;
  wire [TAG_COUNT-1:0] tag_busy;
  wire [TAG_COUNT-1:0] tag_owned;
  wire [TAG_COUNT*MDO_SCHED_W-1:0] tag_sched;

  // abort reports
  reg [MDO_SCHED_COUNT-1:0] abort_pending_q;
  reg [MDO_SCHED_COUNT-1:0] abort_write_q;
  reg abort_any;
  reg [MDO_SCHED_W-1:0] abort_pick;
  reg mov_abort_valid_q;
  reg [MDO_SCHED_W-1:0] mov_abort_sched_q;
  reg [MDO_ERR_W-1:0] mov_abort_error_q;

  reg [MDO_SCHED_COUNT-1:0] busy_q;

  // Hold every port idle until the engine is ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= engine_ready;
    end
  end

  // Keep a local copy of the aborting flags for the chunk gates and the
  // copy engine.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      aborting_q <= abt_aborting;
    end
  end

  // fixed AXI fields
  assign m_axi_arsize = MDO_AXI_SIZE_BEAT;
  assign m_axi_arburst = MDO_AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_awsize = MDO_AXI_SIZE_BEAT;
  assign m_axi_awburst = MDO_AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_rready = enable_q;

  // free chunks named by every client
  assign rob_release = ({{(MDO_CHUNK_COUNT - 1) {1'b0}}, hq_release_valid} << hq_release_chunk) |
      ({{(MDO_CHUNK_COUNT - 1) {1'b0}}, ldr_release_valid} << ldr_release_chunk) |
      ({{(MDO_CHUNK_COUNT - 1) {1'b0}}, copy_release_valid} << copy_release_chunk) |
      ({{(MDO_CHUNK_COUNT - 1) {1'b0}}, rxd_release_valid} << rxd_release_chunk) |
      ({{(MDO_CHUNK_COUNT - 1) {1'b0}}, rcv_chunk_free_valid & enable_q} << rcv_chunk_free_id);

  mdo_mover_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .rob_r_valid(m_axi_rvalid & m_axi_rready),
      .rob_r_id(m_axi_rid),
      .rob_r_data(m_axi_rdata),
      .rob_r_resp(m_axi_rresp),
      .rob_r_last(m_axi_rlast),
      .rob_alloc_valid(rob_alloc_valid),
      .rob_alloc_sched(rob_alloc_sched),
      .rob_alloc_owned(rob_alloc_owned),
      .rob_free_any(rob_free_any),
      .rob_free_id(rob_free_id),
      .rob_release(rob_release),
      .rob_rd_valid(rob_rd_valid),
      .rob_rd_chunk(rob_rd_chunk),
      .rob_rd_beat(rob_rd_beat),
      .rob_rd_grant(rob_rd_grant),
      .rob_data(rob_data),
      .rob_chunk_busy(chunk_busy),
      .rob_chunk_owned(chunk_owned),
      .rob_chunk_sched(chunk_sched),
      .rob_chunk_count(chunk_count),
      .rob_chunk_done(chunk_done),
      .rob_chunk_error(chunk_error),
      .rob_err_valid(rob_err_valid),
      .rob_err_sched(rob_err_sched)
  );

  // beats per request, less one
  assign {hq_len_unused_high, hq_len, hq_len_unused_low} = hq_rd_req_bytes - 1'b1;
  assign {ldr_len_unused_high, ldr_len, ldr_len_unused_low} = ldr_rd_req_bytes - 1'b1;

  // read requests
  mdo_mover_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .rd_enable(enable_q),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .rcv_chunk_valid(rcv_chunk_valid),
      .mov_chunk_ready(mov_chunk_ready),
      .mov_chunk_id(mov_chunk_id),
      .rcv_chunk_sched(rcv_chunk_sched),
      .rcv_chunk_addr(rcv_chunk_addr),
      .rcv_chunk_bytes(rcv_chunk_bytes),
      .copy_rd_valid(copy_rd_valid),
      .copy_rd_ready(copy_rd_ready),
      .copy_rd_chunk(copy_rd_chunk),
      .copy_rd_sched(copy_rd_sched),
      .copy_rd_addr(copy_rd_addr),
      .copy_rd_bytes(copy_rd_bytes),
      .hq_rd_req_valid(hq_rd_req_valid & hq_push_ready),
      .mov_hq_rd_req_ready(hq_req_ready),
      .hq_rd_req_addr(hq_rd_req_addr),
      .hq_rd_req_bytes(hq_rd_req_bytes),
      .ldr_rd_req_valid(ldr_rd_req_valid & ldr_push_ready),
      .mov_ldr_rd_req_ready(ldr_req_ready),
      .ldr_rd_req_addr(ldr_rd_req_addr),
      .ldr_rd_req_bytes(ldr_rd_req_bytes),
      .rob_alloc_valid(rob_alloc_valid),
      .rob_alloc_sched(rob_alloc_sched),
      .rob_alloc_owned(rob_alloc_owned),
      .rob_free_any(rob_free_any),
      .rob_free_id(rob_free_id)
  );

  assign mov_hq_rd_req_ready  = hq_req_ready;
  assign mov_ldr_rd_req_ready = ldr_req_ready;

  // host queue read stream
  mdo_mover_stream u_hq_stream (
      .clk(clk),
      .rst_n(rst_n),
      .str_push_valid(hq_req_ready),
      .str_push_ready(hq_push_ready),
      .str_push_chunk(rob_free_id),
      .str_push_len(hq_len),
      .str_chunk_done(chunk_done),
      .str_chunk_error(chunk_error),
      .str_rd_valid(rob_rd_valid[CLIENT_HQ]),
      .str_rd_chunk(rob_rd_chunk[CLIENT_HQ*MDO_CHUNK_W+:MDO_CHUNK_W]),
      .str_rd_beat(rob_rd_beat[CLIENT_HQ*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W]),
      .str_rd_grant(rob_rd_grant[CLIENT_HQ]),
      .str_data(rob_data),
      .str_release_valid(hq_release_valid),
      .str_release_chunk(hq_release_chunk),
      .str_out_valid(mov_hq_rd_valid),
      .str_out_ready(hq_rd_ready),
      .str_out_data(mov_hq_rd_data),
      .str_out_last(mov_hq_rd_last),
      .str_out_error(mov_hq_rd_error)
  );

  // loader read stream
  mdo_mover_stream u_ldr_stream (
      .clk(clk),
      .rst_n(rst_n),
      .str_push_valid(ldr_req_ready),
      .str_push_ready(ldr_push_ready),
      .str_push_chunk(rob_free_id),
      .str_push_len(ldr_len),
      .str_chunk_done(chunk_done),
      .str_chunk_error(chunk_error),
      .str_rd_valid(rob_rd_valid[CLIENT_LDR]),
      .str_rd_chunk(rob_rd_chunk[CLIENT_LDR*MDO_CHUNK_W+:MDO_CHUNK_W]),
      .str_rd_beat(rob_rd_beat[CLIENT_LDR*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W]),
      .str_rd_grant(rob_rd_grant[CLIENT_LDR]),
      .str_data(rob_data),
      .str_release_valid(ldr_release_valid),
      .str_release_chunk(ldr_release_chunk),
      .str_out_valid(mov_ldr_rd_valid),
      .str_out_ready(ldr_rd_ready),
      .str_out_data(mov_ldr_rd_data),
      .str_out_last(mov_ldr_rd_last),
      .str_out_error(mov_ldr_rd_error)
  );

  // local copies
  mdo_mover_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .copy_enable(enable_q),
      .dsp_local_valid(dsp_local_valid),
      .mov_dsp_ready(mov_dsp_ready),
      .dsp_local_desc(dsp_local_desc),
      .mov_cpl_valid(mov_cpl_valid),
      .rsv_mov_cpl_ready(rsv_mov_cpl_ready),
      .mov_cpl_sched(mov_cpl_sched),
      .mov_cpl_vertex(mov_cpl_vertex),
      .abt_aborting(aborting_q),
      .copy_rd_valid(copy_rd_valid),
      .copy_rd_ready(copy_rd_ready),
      .copy_rd_chunk(copy_rd_chunk),
      .copy_rd_sched(copy_rd_sched),
      .copy_rd_addr(copy_rd_addr),
      .copy_rd_bytes(copy_rd_bytes),
      .copy_chunk_done(chunk_done),
      .copy_chunk_error(chunk_error),
      .copy_rob_valid(rob_rd_valid[CLIENT_COPY]),
      .copy_rob_chunk(rob_rd_chunk[CLIENT_COPY*MDO_CHUNK_W+:MDO_CHUNK_W]),
      .copy_rob_beat(rob_rd_beat[CLIENT_COPY*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W]),
      .copy_rob_grant(rob_rd_grant[CLIENT_COPY]),
      .copy_rob_data(rob_data),
      .copy_release_valid(copy_release_valid),
      .copy_release_chunk(copy_release_chunk),
      .copy_burst_valid(copy_burst_valid),
      .copy_burst_take(copy_burst_take),
      .copy_burst_addr(copy_burst_addr),
      .copy_burst_bytes(copy_burst_bytes),
      .copy_beat_valid(copy_beat_valid),
      .copy_beat_ready(copy_beat_ready),
      .copy_beat_data(copy_beat_data),
      .copy_b_valid(copy_b_valid),
      .copy_b_error(copy_b_error),
      .copy_active(copy_active),
      .copy_sched(copy_sched)
  );

  // receive data
  mdo_mover_rxd u_rxd (
      .clk(clk),
      .rst_n(rst_n),
      .rxd_enable(enable_q),
      .xp_rxd_valid(xp_rxd_valid),
      .xp_rxd_data(xp_rxd_data),
      .xp_rxd_last(xp_rxd_last),
      .xp_rxd_addr(xp_rxd_addr),
      .xp_rxd_bytes(xp_rxd_bytes),
      .xp_rxd_sched(xp_rxd_sched),
      .xp_rxd_reduce(xp_rxd_reduce),
      .xp_rxd_chunk(xp_rxd_chunk),
      .xp_rxd_format(xp_rxd_format),
      .xp_rxd_operator(xp_rxd_operator),
      .xp_rxd_saturate(xp_rxd_saturate),
      .rxd_accept(mov_rxd_ready),
      .abt_aborting(aborting_q),
      .rxd_chunk_count(chunk_count),
      .rxd_chunk_done(chunk_done),
      .rxd_chunk_error(chunk_error),
      .rxd_chunk_sched(chunk_sched),
      .rcv_chunk_hold(rcv_chunk_hold),
      .mov_chunk_open_next(mov_chunk_open_next),
      .mov_chunk_open(mov_chunk_open),
      .rxd_rob_valid(rob_rd_valid[CLIENT_RED]),
      .rxd_rob_chunk(rob_rd_chunk[CLIENT_RED*MDO_CHUNK_W+:MDO_CHUNK_W]),
      .rxd_rob_beat(rob_rd_beat[CLIENT_RED*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W]),
      .rxd_rob_grant(rob_rd_grant[CLIENT_RED]),
      .rxd_rob_data(rob_data),
      .rxd_release_valid(rxd_release_valid),
      .rxd_release_chunk(rxd_release_chunk),
      .rxd_tag_any(rxd_tag_any),
      .rxd_tag_id(rxd_tag_id),
      .rxd_tag_want(rxd_tag_want),
      .rxd_tag_alloc(rxd_tag_alloc),
      .rxd_tag_poison(rxd_tag_poison),
      .rxd_plain_valid(rxd_plain_valid),
      .rxd_plain_poison(rxd_plain_poison),
      .mov_red_valid(mov_red_valid),
      .mov_red_format(mov_red_format),
      .mov_red_operator(mov_red_operator),
      .mov_red_saturate(mov_red_saturate),
      .mov_red_data_a(mov_red_data_a),
      .mov_red_data_b(mov_red_data_b),
      .mov_red_user(mov_red_user),
      .red_out_valid(red_out_valid),
      .red_out_data(red_out_data),
      .red_out_user(red_out_user),
      .red_burst_valid(red_burst_valid),
      .red_burst_take(red_burst_take),
      .red_burst_tag(red_burst_tag),
      .red_burst_addr(red_burst_addr),
      .red_burst_bytes(red_burst_bytes),
      .red_beat_valid(red_beat_valid),
      .red_beat_ready(red_beat_ready),
      .red_beat_data(red_beat_data),
      .red_beat_poison(red_beat_poison)
  );

  assign mov_rxd_ready = rxd_plain_ready | rob_rd_grant[CLIENT_RED];

  // write bursts
  mdo_mover_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .wr_enable(enable_q),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .rxd_tag_any(rxd_tag_any),
      .rxd_tag_id(rxd_tag_id),
      .rxd_tag_want(rxd_tag_want),
      .rxd_tag_alloc(rxd_tag_alloc),
      .rxd_tag_poison(rxd_tag_poison),
      .xp_rxd_valid(xp_rxd_valid),
      .xp_rxd_data(xp_rxd_data),
      .xp_rxd_addr(xp_rxd_addr),
      .xp_rxd_bytes(xp_rxd_bytes),
      .xp_rxd_sched(xp_rxd_sched),
      .xp_rxd_owner(xp_rxd_owner),
      .xp_rxd_id(xp_rxd_id),
      .rxd_plain_valid(rxd_plain_valid),
      .rxd_plain_poison(rxd_plain_poison),
      .rxd_plain_ready(rxd_plain_ready),
      .red_burst_valid(red_burst_valid),
      .red_burst_take(red_burst_take),
      .red_burst_tag(red_burst_tag),
      .red_burst_addr(red_burst_addr),
      .red_burst_bytes(red_burst_bytes),
      .red_beat_valid(red_beat_valid),
      .red_beat_ready(red_beat_ready),
      .red_beat_data(red_beat_data),
      .red_beat_poison(red_beat_poison),
      .copy_burst_valid(copy_burst_valid),
      .copy_burst_take(copy_burst_take),
      .copy_burst_addr(copy_burst_addr),
      .copy_burst_bytes(copy_burst_bytes),
      .copy_sched(copy_sched),
      .copy_beat_valid(copy_beat_valid),
      .copy_beat_ready(copy_beat_ready),
      .copy_beat_data(copy_beat_data),
      .copy_b_valid(copy_b_valid),
      .copy_b_error(copy_b_error),
      .hq_wr_req_valid(hq_wr_req_valid),
      .mov_hq_wr_req_ready(mov_hq_wr_req_ready),
      .hq_wr_req_addr(hq_wr_req_addr),
      .hq_wr_req_bytes(hq_wr_req_bytes),
      .hq_wr_valid(hq_wr_valid),
      .mov_hq_wr_ready(mov_hq_wr_ready),
      .hq_wr_data(hq_wr_data),
      .hq_wr_strb(hq_wr_strb),
      .mov_hq_wr_done_valid(mov_hq_wr_done_valid),
      .mov_hq_wr_done_error(mov_hq_wr_done_error),
      .mov_wdone_valid(mov_wdone_valid),
      .mov_wdone_owner(mov_wdone_owner),
      .mov_wdone_id(mov_wdone_id),
      .mov_wdone_error(mov_wdone_error),
      .wr_err_valid(wr_err_valid),
      .wr_err_sched(wr_err_sched),
      .tag_busy(tag_busy),
      .tag_owned(tag_owned),
      .tag_sched(tag_sched)
  );

  // Collect errors per schedule and report one a cycle. Errors of a schedule
  // that meet before their report merge, since only the first one counts.
  always @(*) begin
    abort_any  = |abort_pending_q;
    abort_pick = {MDO_SCHED_W{1'b0}};
    for (i = MDO_SCHED_COUNT - 1; i >= 0; i = i - 1) begin
      if (abort_pending_q[i]) begin
        abort_pick = i[MDO_SCHED_W-1:0];
      end
    end
  end

  generate
    for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin : g_abort
      wire read_hit = rob_err_valid && (rob_err_sched == s);
      wire write_hit = wr_err_valid && (wr_err_sched == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          abort_pending_q[s] <= 1'b0;
          abort_write_q[s]   <= 1'b0;
        end else if (read_hit || write_hit) begin
          abort_pending_q[s] <= 1'b1;
          if (!abort_pending_q[s]) begin
            abort_write_q[s] <= !read_hit;
          end
        end else if (abort_any && (abort_pick == s)) begin
          abort_pending_q[s] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mov_abort_valid_q <= 1'b0;
      mov_abort_sched_q <= {MDO_SCHED_W{1'b0}};
      mov_abort_error_q <= MDO_ERR_NONE;
    end else begin
      mov_abort_valid_q <= abort_any;
      mov_abort_sched_q <= abort_pick;
      mov_abort_error_q <= abort_write_q[abort_pick] ? MDO_ERR_AXI_WRITE : MDO_ERR_AXI_READ;
    end
  end

  assign mov_abort_valid = mov_abort_valid_q;
  assign mov_abort_sched = mov_abort_sched_q;
  assign mov_abort_error = mov_abort_error_q;

  // schedules with chunks, writes or a copy in the mover
  generate
    for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin : g_busy
      reg [MDO_CHUNK_COUNT-1:0] chunk_hit;
      reg [TAG_COUNT-1:0] tag_hit;
      integer k;

      always @(*) begin
        for (k = 0; k < MDO_CHUNK_COUNT; k = k + 1) begin
          chunk_hit[k] = chunk_busy[k] && chunk_owned[k] &&
              (chunk_sched[k*MDO_SCHED_W+:MDO_SCHED_W] == s);
        end
        for (k = 0; k < TAG_COUNT; k = k + 1) begin
          tag_hit[k] = tag_busy[k] && tag_owned[k] && (tag_sched[k*MDO_SCHED_W+:MDO_SCHED_W] == s);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[s] <= 1'b0;
        end else begin
          busy_q[s] <= (|chunk_hit) || (|tag_hit) || (copy_active && (copy_sched == s));
        end
      end
    end
  endgenerate

  assign mov_busy = busy_q;

endmodule
