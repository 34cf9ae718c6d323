// Murdo-COE collective offload engine

module mdo_coe_top #(
    parameter VARIANT = 0
) (
    input wire clk,
    input wire rst_n,

    // register interface
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [15:0] s_axil_araddr,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // memory manager
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [5:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [1023:0] m_axi_wdata,
    output wire [127:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [5:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [5:0] m_axi_arid,
    output wire [63:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [5:0] m_axi_rid,
    input wire [1023:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,

    // work requests to the transport
    output wire m_axis_wr_tvalid,
    input wire m_axis_wr_tready,
    output wire [255:0] m_axis_wr_tdata,

    // work request completions
    input wire s_axis_cpl_tvalid,
    output wire s_axis_cpl_tready,
    input wire [255:0] s_axis_cpl_tdata,

    // control messages out
    output wire m_axis_ctl_tvalid,
    input wire m_axis_ctl_tready,
    output wire [511:0] m_axis_ctl_tdata,

    // control messages in, source peer in TUSER
    input wire s_axis_ctl_tvalid,
    output wire s_axis_ctl_tready,
    input wire [511:0] s_axis_ctl_tdata,
    input wire [15:0] s_axis_ctl_tuser,

    // RDMA read response data, work request tag in TUSER
    input wire s_axis_rxd_tvalid,
    output wire s_axis_rxd_tready,
    input wire [1023:0] s_axis_rxd_tdata,
    input wire [7:0] s_axis_rxd_tuser,
    input wire s_axis_rxd_tlast
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"
`include "mdo_regs.vh"

  // reset
  wire rst_n_sync;

  // readiness after the post-reset clear
  wire snd_init_done;
  wire rcv_init_done;
  wire mat_init_done;
  wire xp_init_done;
  wire engine_ready;

  // configuration
  wire csr_enable;
  wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  wire [63:0] csr_sq_base;
  wire [3:0] csr_sq_size;
  wire [15:0] csr_sq_tail;
  wire csr_sq_doorbell;
  wire [63:0] csr_cq_base;
  wire [3:0] csr_cq_size;
  wire [15:0] csr_cq_head;
  wire [63:0] csr_irq_addr;
  wire [31:0] csr_irq_data;
  wire csr_irq_enable;
  wire [MDO_IRQ_COUNT_W-1:0] csr_irq_count;
  wire [MDO_IRQ_TIMER_W-1:0] csr_irq_timer;
  wire [MDO_CREDIT_W-1:0] csr_ctl_credits;
  wire [MDO_CREDIT_W-1:0] csr_bulk_credits;
  wire csr_credit_load;
  wire [31:0] csr_wr_timeout;
  wire [31:0] csr_run_timeout;
  wire [63:0] csr_scratch_base;
  wire [31:0] csr_scratch_slice;

  // communicator table and rank map lookups
  wire ldr_comm_rd_valid;
  wire [MDO_COMM_W-1:0] ldr_comm_rd_id;
  wire csr_comm_rd_enabled;
  wire [MDO_RANK_W-1:0] csr_comm_rd_size;
  wire [MDO_RANK_W-1:0] csr_comm_rd_rank;
  wire [MDO_RANKMAP_W-1:0] csr_comm_rd_base;
  wire ldr_rankmap_rd_valid;
  wire [MDO_RANKMAP_W-1:0] ldr_rankmap_rd_index;
  wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;

  // The receive engine reads the communicator table and the rank map on the
  // loader's ports in cycles that the loader leaves free.
  wire rcv_comm_rd_valid;
  wire [MDO_COMM_W-1:0] rcv_comm_rd_id;
  wire rcv_rankmap_rd_valid;
  wire [MDO_RANKMAP_W-1:0] rcv_rankmap_rd_index;
  wire comm_rd_valid = ldr_comm_rd_valid | rcv_comm_rd_valid;
  wire [MDO_COMM_W-1:0] comm_rd_id = ldr_comm_rd_valid ? ldr_comm_rd_id : rcv_comm_rd_id;
  wire rankmap_rd_valid = ldr_rankmap_rd_valid | rcv_rankmap_rd_valid;
  wire [MDO_RANKMAP_W-1:0] rankmap_rd_index = ldr_rankmap_rd_valid ? ldr_rankmap_rd_index :
      rcv_rankmap_rd_index;

  // status and counters
  wire [15:0] hq_sq_head;
  wire [15:0] hq_cq_tail;
  wire hq_fatal;
  wire [7:0] hq_fatal_cause;
  wire xp_idle;
  wire [2*MDO_COUNTER_COUNT-1:0] cnt_inc;
  wire hq_cnt_command;
  wire hq_cnt_completion;
  wire hq_cnt_interrupt;
  wire hq_cnt_abort;
  wire hq_cnt_run_finished;
  wire abt_cnt_abort;
  wire snd_cnt_stale;
  wire rcv_cnt_stale;
  wire snd_cnt_unmatched;
  wire rcv_cnt_unmatched;
  wire xp_cnt_timeout;

  // ring fetch reads
  wire hq_rd_req_valid;
  wire mov_hq_rd_req_ready;
  wire [63:0] hq_rd_req_addr;
  wire [MDO_PIECE_BYTES_W:0] hq_rd_req_bytes;
  wire mov_hq_rd_valid;
  wire hq_rd_ready;
  wire [MDO_BEAT_W-1:0] mov_hq_rd_data;
  wire mov_hq_rd_last;
  wire mov_hq_rd_error;

  // completion and interrupt writes
  wire hq_wr_req_valid;
  wire mov_hq_wr_req_ready;
  wire [63:0] hq_wr_req_addr;
  wire [MDO_PIECE_BYTES_W:0] hq_wr_req_bytes;
  wire hq_wr_valid;
  wire mov_hq_wr_ready;
  wire [MDO_BEAT_W-1:0] hq_wr_data;
  wire [MDO_STRB_W-1:0] hq_wr_strb;
  wire hq_wr_last;
  wire mov_hq_wr_done_valid;
  wire mov_hq_wr_done_error;

  // load and unload commands
  wire hq_load_valid;
  wire ldr_load_ready;
  wire [MDO_SCHED_W-1:0] hq_load_handle;
  wire [63:0] hq_load_addr;
  wire [31:0] hq_load_bytes;
  wire ldr_load_done_valid;
  wire [MDO_SCHED_W-1:0] ldr_load_done_handle;
  wire [MDO_ERR_W-1:0] ldr_load_done_error;
  wire [31:0] ldr_load_done_detail;
  wire hq_unload_valid;
  wire ldr_unload_ready;
  wire [MDO_SCHED_W-1:0] hq_unload_handle;
  wire ldr_unload_done_valid;

  // per-schedule dispatch settings
  wire hq_sched_cfg_valid;
  wire [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  wire [MDO_SQE_WEIGHT_W-1:0] hq_sched_cfg_weight;
  wire [MDO_SQE_LIMIT_W-1:0] hq_sched_cfg_limit;

  // run control
  wire hq_run_valid;
  wire rsv_run_ready;
  wire [MDO_SCHED_W-1:0] hq_run_handle;
  wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  wire rsv_run_done_valid;
  wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  wire hq_abort_valid;
  wire [MDO_SCHED_W-1:0] hq_abort_handle;

  // loader reads
  wire ldr_rd_req_valid;
  wire mov_ldr_rd_req_ready;
  wire [63:0] ldr_rd_req_addr;
  wire [MDO_PIECE_BYTES_W:0] ldr_rd_req_bytes;
  wire mov_ldr_rd_valid;
  wire ldr_rd_ready;
  wire [MDO_BEAT_W-1:0] mov_ldr_rd_data;
  wire mov_ldr_rd_last;
  wire mov_ldr_rd_error;

  // loader writes into the resolver tables
  wire rsv_ldr_ready;
  wire ldr_sched_wr_valid;
  wire [MDO_SCHED_W-1:0] ldr_sched_wr_handle;
  wire [MDO_VCOUNT_W-1:0] ldr_sched_wr_vertex_count;
  wire [MDO_EDGE_W-1:0] ldr_sched_wr_root_start;
  wire [MDO_ECOUNT_W-1:0] ldr_sched_wr_root_count;
  wire ldr_vtx_wr_valid;
  wire [MDO_VERTEX_W-1:0] ldr_vtx_wr_vertex;
  wire [MDO_SCHED_W-1:0] ldr_vtx_wr_sched;
  wire [MDO_EDGE_W-1:0] ldr_vtx_wr_edge_start;
  wire [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  wire ldr_edge_wr_valid;
  wire [MDO_EDGE_W-1:0] ldr_edge_wr_addr;
  wire [MDO_VERTEX_W-1:0] ldr_edge_wr_vertex;
  wire ldr_link_wr_valid;
  wire [MDO_BLOCK_W-1:0] ldr_link_wr_block;
  wire [MDO_BLOCK_W-1:0] ldr_link_wr_next;
  wire ldr_indeg_valid;
  wire [MDO_VERTEX_W-1:0] ldr_indeg_vertex;
  wire rsv_indeg_ack_valid;
  wire rsv_indeg_ack_first;
  wire ldr_cnt_wr_valid;
  wire [MDO_VERTEX_W-1:0] ldr_cnt_wr_vertex;
  wire rsv_rewrite_valid;
  wire ldr_rewrite_ready;
  wire [MDO_SCHED_W-1:0] rsv_rewrite_sched;
  wire ldr_rewrite_done;

  // operation RAM writes
  wire ldr_op_wr_valid;
  wire dsp_op_wr_ready;
  wire [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  wire [MDO_OPR_W-1:0] ldr_op_wr_data;

  // releases and completions
  wire rsv_release_valid;
  wire [MDO_SCHED_W-1:0] rsv_release_sched;
  wire [MDO_VERTEX_W-1:0] rsv_release_vertex;
  wire rsv_cpl_taken_valid;
  wire [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  wire dsp_cpl_valid;
  wire rsv_dsp_cpl_ready;
  wire [MDO_SCHED_W-1:0] dsp_cpl_sched;
  wire [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  wire snd_cpl_valid;
  wire rsv_snd_cpl_ready;
  wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  wire rcv_cpl_valid;
  wire rsv_rcv_cpl_ready;
  wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  wire xp_cpl_valid;
  wire rsv_xp_cpl_ready;
  wire [MDO_SCHED_W-1:0] xp_cpl_sched;
  wire [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  wire mov_cpl_valid;
  wire rsv_mov_cpl_ready;
  wire [MDO_SCHED_W-1:0] mov_cpl_sched;
  wire [MDO_VERTEX_W-1:0] mov_cpl_vertex;

  // descriptors
  wire dsp_snd_valid;
  wire snd_dsp_ready;
  wire [MDO_DSC_W-1:0] dsp_snd_desc;
  wire dsp_rcv_valid;
  wire rcv_dsp_ready;
  wire [MDO_DSC_W-1:0] dsp_rcv_desc;
  wire dsp_rdma_valid;
  wire xp_dsp_ready;
  wire [MDO_DSC_W-1:0] dsp_rdma_desc;
  wire dsp_local_valid;
  wire mov_dsp_ready;
  wire [MDO_DSC_W-1:0] dsp_local_desc;
  wire rcv_back_valid;
  wire [MDO_SCHED_W-1:0] rcv_back_sched;
  wire [MDO_VERTEX_W-1:0] rcv_back_vertex;

  // matcher
  wire rcv_post_valid;
  wire mat_post_ready;
  wire [MDO_SLOT_W-1:0] rcv_post_slot;
  wire [MDO_SCHED_W-1:0] rcv_post_sched;
  wire [MDO_COMM_W-1:0] rcv_post_comm;
  wire [MDO_RANK_W-1:0] rcv_post_rank;
  wire [MDO_TAG_W-1:0] rcv_post_tag;
  wire rcv_post_any_source;
  wire rcv_post_any_tag;
  wire mat_post_done_valid;
  wire mat_post_done_ok;
  wire [MDO_SLOT_W-1:0] mat_post_done_slot;
  wire rcv_match_valid;
  wire mat_match_ready;
  wire [MDO_COMM_W-1:0] rcv_match_comm;
  wire [MDO_RANK_W-1:0] rcv_match_rank;
  wire [MDO_TAG_W-1:0] rcv_match_tag;
  wire [7:0] rcv_match_id;
  wire mat_decision_valid;
  wire mat_decision_found;
  wire [MDO_SLOT_W-1:0] mat_decision_slot;
  wire [7:0] mat_decision_id;
  wire rcv_unpost_valid;
  wire mat_unpost_ready;
  wire [MDO_SLOT_W-1:0] rcv_unpost_slot;

  // control messages between the engines and the transport interface
  wire xp_snd_msg_valid;
  wire snd_msg_ready;
  wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  wire xp_rcv_msg_valid;
  wire rcv_msg_ready;
  wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;
  wire snd_ctl_valid;
  wire xp_snd_ctl_ready;
  wire [MDO_PEER_W-1:0] snd_ctl_peer;
  wire [MDO_SCHED_W-1:0] snd_ctl_sched;
  wire [MDO_CTL_DATA_W-1:0] snd_ctl_data;
  wire [MDO_RUN_W-1:0] snd_ctl_run;
  wire rcv_ctl_valid;
  wire xp_rcv_ctl_ready;
  wire [MDO_PEER_W-1:0] rcv_ctl_peer;
  wire [MDO_SCHED_W-1:0] rcv_ctl_sched;
  wire [MDO_CTL_DATA_W-1:0] rcv_ctl_data;
  wire [MDO_RUN_W-1:0] rcv_ctl_run;

  // receive RDMA reads
  wire rcv_rd_valid;
  wire xp_rcv_rd_ready;
  wire [MDO_PEER_W-1:0] rcv_rd_peer;
  wire [MDO_SCHED_W-1:0] rcv_rd_sched;
  wire [MDO_SLOT_W-1:0] rcv_rd_slot;
  wire [63:0] rcv_rd_remote_addr;
  wire [63:0] rcv_rd_local_addr;
  wire [MDO_PIECE_BYTES_W:0] rcv_rd_bytes;
  wire rcv_rd_reduce;
  wire [MDO_CHUNK_W-1:0] rcv_rd_chunk;
  wire [MDO_FMT_W-1:0] rcv_rd_format;
  wire [MDO_ROP_W-1:0] rcv_rd_operator;
  wire rcv_rd_saturate;
  wire [MDO_RUN_W-1:0] rcv_rd_run;
  wire xp_rcv_rd_done_valid;
  wire [MDO_SLOT_W-1:0] xp_rcv_rd_done_slot;
  wire xp_rcv_rd_done_error;
  wire xp_rcv_rd_done_forwarded;
  wire [MDO_CHUNK_W-1:0] xp_rcv_rd_done_chunk;

  // operand chunks for reduce receives
  wire rcv_chunk_valid;
  wire mov_chunk_ready;
  wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  wire [63:0] rcv_chunk_addr;
  wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  wire rcv_chunk_free_valid;
  wire [MDO_CHUNK_W-1:0] rcv_chunk_free_id;

  // received data beats with their work request context
  wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open;
  wire [MDO_CHUNK_COUNT-1:0] rcv_chunk_hold;
  wire xp_rxd_valid;
  wire mov_rxd_ready;
  wire [MDO_BEAT_W-1:0] xp_rxd_data;
  wire xp_rxd_last;
  wire [63:0] xp_rxd_addr;
  wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  wire xp_rxd_owner;
  wire [MDO_SLOT_W-1:0] xp_rxd_id;
  wire xp_rxd_reduce;
  wire [MDO_CHUNK_W-1:0] xp_rxd_chunk;
  wire [MDO_FMT_W-1:0] xp_rxd_format;
  wire [MDO_ROP_W-1:0] xp_rxd_operator;
  wire xp_rxd_saturate;
  wire mov_wdone_valid;
  wire mov_wdone_owner;
  wire [MDO_SLOT_W-1:0] mov_wdone_id;
  wire mov_wdone_error;

  // reduction lanes
  wire mov_red_valid;
  wire [MDO_FMT_W-1:0] mov_red_format;
  wire [MDO_ROP_W-1:0] mov_red_operator;
  wire mov_red_saturate;
  wire [MDO_BEAT_W-1:0] mov_red_data_a;
  wire [MDO_BEAT_W-1:0] mov_red_data_b;
  wire [15:0] mov_red_user;
  wire red_out_valid;
  wire [MDO_BEAT_W-1:0] red_out_data;
  wire [15:0] red_out_user;

  // errors and abort
  wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  wire abt_done_valid;
  wire [MDO_SCHED_W-1:0] abt_done_sched;
  wire [MDO_ERR_W-1:0] abt_done_error;
  wire snd_abort_valid;
  wire [MDO_SCHED_W-1:0] snd_abort_sched;
  wire [MDO_ERR_W-1:0] snd_abort_error;
  wire rcv_abort_valid;
  wire [MDO_SCHED_W-1:0] rcv_abort_sched;
  wire [MDO_ERR_W-1:0] rcv_abort_error;
  wire xp_abort_valid;
  wire [MDO_SCHED_W-1:0] xp_abort_sched;
  wire [MDO_RUN_W-1:0] xp_abort_run;
  wire [MDO_ERR_W-1:0] xp_abort_error;
  wire mov_abort_valid;
  wire [MDO_SCHED_W-1:0] mov_abort_sched;
  wire [MDO_ERR_W-1:0] mov_abort_error;
  wire [MDO_SCHED_COUNT-1:0] rsv_busy;
  wire [MDO_SCHED_COUNT-1:0] dsp_busy;
  wire [MDO_SCHED_COUNT-1:0] snd_busy;
  wire [MDO_SCHED_COUNT-1:0] rcv_busy;
  wire [MDO_SCHED_COUNT-1:0] xp_busy;
  wire [MDO_SCHED_COUNT-1:0] mov_busy;

  // reset synchronizer
  mdo_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // ready once every RAM-resident valid bit is clear
  assign engine_ready = snd_init_done & rcv_init_done & mat_init_done & xp_init_done;

  // event counter increments, two bits per counter
  assign cnt_inc = {
    {1'b0, hq_cnt_interrupt},
    {1'b0, xp_cnt_timeout},
    {snd_cnt_unmatched & rcv_cnt_unmatched, snd_cnt_unmatched ^ rcv_cnt_unmatched},
    {snd_cnt_stale & rcv_cnt_stale, snd_cnt_stale ^ rcv_cnt_stale},
    {1'b0, hq_cnt_abort},
    {1'b0, hq_cnt_run_finished},
    {1'b0, hq_cnt_completion},
    {1'b0, hq_cnt_command}
  };

  // The host queue counts RUNS_FINISHED and ABORTS, because only it knows
  // whether an abort or the end of the run decided the RUN completion.
  wire unused_abort_count = abt_cnt_abort;

  // registers
  mdo_csr #(
      .VARIANT(VARIANT)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .engine_ready(engine_ready),
      .csr_enable(csr_enable),
      .csr_incarnation(csr_incarnation),
      .csr_sq_base(csr_sq_base),
      .csr_sq_size(csr_sq_size),
      .csr_sq_tail(csr_sq_tail),
      .csr_sq_doorbell(csr_sq_doorbell),
      .csr_cq_base(csr_cq_base),
      .csr_cq_size(csr_cq_size),
      .csr_cq_head(csr_cq_head),
      .csr_irq_addr(csr_irq_addr),
      .csr_irq_data(csr_irq_data),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_count(csr_irq_count),
      .csr_irq_timer(csr_irq_timer),
      .csr_ctl_credits(csr_ctl_credits),
      .csr_bulk_credits(csr_bulk_credits),
      .csr_credit_load(csr_credit_load),
      .csr_wr_timeout(csr_wr_timeout),
      .csr_run_timeout(csr_run_timeout),
      .csr_scratch_base(csr_scratch_base),
      .csr_scratch_slice(csr_scratch_slice),
      .hq_sq_head(hq_sq_head),
      .hq_cq_tail(hq_cq_tail),
      .hq_fatal(hq_fatal),
      .hq_fatal_cause(hq_fatal_cause),
      .xp_idle(xp_idle),
      .ldr_comm_rd_valid(comm_rd_valid),
      .ldr_comm_rd_id(comm_rd_id),
      .csr_comm_rd_enabled(csr_comm_rd_enabled),
      .csr_comm_rd_size(csr_comm_rd_size),
      .csr_comm_rd_rank(csr_comm_rd_rank),
      .csr_comm_rd_base(csr_comm_rd_base),
      .ldr_rankmap_rd_valid(rankmap_rd_valid),
      .ldr_rankmap_rd_index(rankmap_rd_index),
      .csr_rankmap_rd_peer(csr_rankmap_rd_peer),
      .cnt_inc(cnt_inc)
  );

  // host queue interface
  mdo_hostq u_hostq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .engine_ready(engine_ready),
      .csr_enable(csr_enable),
      .csr_sq_base(csr_sq_base),
      .csr_sq_size(csr_sq_size),
      .csr_sq_tail(csr_sq_tail),
      .csr_sq_doorbell(csr_sq_doorbell),
      .csr_cq_base(csr_cq_base),
      .csr_cq_size(csr_cq_size),
      .csr_cq_head(csr_cq_head),
      .csr_irq_addr(csr_irq_addr),
      .csr_irq_data(csr_irq_data),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_count(csr_irq_count),
      .csr_irq_timer(csr_irq_timer),
      .hq_sq_head(hq_sq_head),
      .hq_cq_tail(hq_cq_tail),
      .hq_fatal(hq_fatal),
      .hq_fatal_cause(hq_fatal_cause),
      .hq_cnt_command(hq_cnt_command),
      .hq_cnt_completion(hq_cnt_completion),
      .hq_cnt_interrupt(hq_cnt_interrupt),
      .hq_cnt_abort(hq_cnt_abort),
      .hq_cnt_run_finished(hq_cnt_run_finished),
      .hq_rd_req_valid(hq_rd_req_valid),
      .mov_hq_rd_req_ready(mov_hq_rd_req_ready),
      .hq_rd_req_addr(hq_rd_req_addr),
      .hq_rd_req_bytes(hq_rd_req_bytes),
      .mov_hq_rd_valid(mov_hq_rd_valid),
      .hq_rd_ready(hq_rd_ready),
      .mov_hq_rd_data(mov_hq_rd_data),
      .mov_hq_rd_last(mov_hq_rd_last),
      .mov_hq_rd_error(mov_hq_rd_error),
      .hq_wr_req_valid(hq_wr_req_valid),
      .mov_hq_wr_req_ready(mov_hq_wr_req_ready),
      .hq_wr_req_addr(hq_wr_req_addr),
      .hq_wr_req_bytes(hq_wr_req_bytes),
      .hq_wr_valid(hq_wr_valid),
      .mov_hq_wr_ready(mov_hq_wr_ready),
      .hq_wr_data(hq_wr_data),
      .hq_wr_strb(hq_wr_strb),
      .hq_wr_last(hq_wr_last),
      .mov_hq_wr_done_valid(mov_hq_wr_done_valid),
      .mov_hq_wr_done_error(mov_hq_wr_done_error),
      .hq_load_valid(hq_load_valid),
      .ldr_load_ready(ldr_load_ready),
      .hq_load_handle(hq_load_handle),
      .hq_load_addr(hq_load_addr),
      .hq_load_bytes(hq_load_bytes),
      .ldr_load_done_valid(ldr_load_done_valid),
      .ldr_load_done_handle(ldr_load_done_handle),
      .ldr_load_done_error(ldr_load_done_error),
      .ldr_load_done_detail(ldr_load_done_detail),
      .hq_unload_valid(hq_unload_valid),
      .ldr_unload_ready(ldr_unload_ready),
      .hq_unload_handle(hq_unload_handle),
      .ldr_unload_done_valid(ldr_unload_done_valid),
      .hq_sched_cfg_valid(hq_sched_cfg_valid),
      .hq_sched_cfg_handle(hq_sched_cfg_handle),
      .hq_sched_cfg_weight(hq_sched_cfg_weight),
      .hq_sched_cfg_limit(hq_sched_cfg_limit),
      .hq_run_valid(hq_run_valid),
      .rsv_run_ready(rsv_run_ready),
      .hq_run_handle(hq_run_handle),
      .hq_run_number(hq_run_number),
      .rsv_run_done_valid(rsv_run_done_valid),
      .rsv_run_done_handle(rsv_run_done_handle),
      .hq_abort_valid(hq_abort_valid),
      .hq_abort_handle(hq_abort_handle),
      .abt_done_valid(abt_done_valid),
      .abt_done_sched(abt_done_sched),
      .abt_done_error(abt_done_error),
      .abt_aborting(abt_aborting)
  );

  // schedule loader
  mdo_loader #(
      .VARIANT(VARIANT)
  ) u_loader (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_scratch_base(csr_scratch_base),
      .csr_scratch_slice(csr_scratch_slice),
      .hq_load_valid(hq_load_valid),
      .ldr_load_ready(ldr_load_ready),
      .hq_load_handle(hq_load_handle),
      .hq_load_addr(hq_load_addr),
      .hq_load_bytes(hq_load_bytes),
      .ldr_load_done_valid(ldr_load_done_valid),
      .ldr_load_done_handle(ldr_load_done_handle),
      .ldr_load_done_error(ldr_load_done_error),
      .ldr_load_done_detail(ldr_load_done_detail),
      .hq_unload_valid(hq_unload_valid),
      .ldr_unload_ready(ldr_unload_ready),
      .hq_unload_handle(hq_unload_handle),
      .ldr_unload_done_valid(ldr_unload_done_valid),
      .ldr_rd_req_valid(ldr_rd_req_valid),
      .mov_ldr_rd_req_ready(mov_ldr_rd_req_ready),
      .ldr_rd_req_addr(ldr_rd_req_addr),
      .ldr_rd_req_bytes(ldr_rd_req_bytes),
      .mov_ldr_rd_valid(mov_ldr_rd_valid),
      .ldr_rd_ready(ldr_rd_ready),
      .mov_ldr_rd_data(mov_ldr_rd_data),
      .mov_ldr_rd_last(mov_ldr_rd_last),
      .mov_ldr_rd_error(mov_ldr_rd_error),
      .ldr_comm_rd_valid(ldr_comm_rd_valid),
      .ldr_comm_rd_id(ldr_comm_rd_id),
      .csr_comm_rd_enabled(csr_comm_rd_enabled),
      .csr_comm_rd_size(csr_comm_rd_size),
      .csr_comm_rd_rank(csr_comm_rd_rank),
      .csr_comm_rd_base(csr_comm_rd_base),
      .ldr_rankmap_rd_valid(ldr_rankmap_rd_valid),
      .ldr_rankmap_rd_index(ldr_rankmap_rd_index),
      .csr_rankmap_rd_peer(csr_rankmap_rd_peer),
      .rsv_ldr_ready(rsv_ldr_ready),
      .ldr_sched_wr_valid(ldr_sched_wr_valid),
      .ldr_sched_wr_handle(ldr_sched_wr_handle),
      .ldr_sched_wr_vertex_count(ldr_sched_wr_vertex_count),
      .ldr_sched_wr_root_start(ldr_sched_wr_root_start),
      .ldr_sched_wr_root_count(ldr_sched_wr_root_count),
      .ldr_vtx_wr_valid(ldr_vtx_wr_valid),
      .ldr_vtx_wr_vertex(ldr_vtx_wr_vertex),
      .ldr_vtx_wr_sched(ldr_vtx_wr_sched),
      .ldr_vtx_wr_edge_start(ldr_vtx_wr_edge_start),
      .ldr_vtx_wr_edge_count(ldr_vtx_wr_edge_count),
      .ldr_edge_wr_valid(ldr_edge_wr_valid),
      .ldr_edge_wr_addr(ldr_edge_wr_addr),
      .ldr_edge_wr_vertex(ldr_edge_wr_vertex),
      .ldr_link_wr_valid(ldr_link_wr_valid),
      .ldr_link_wr_block(ldr_link_wr_block),
      .ldr_link_wr_next(ldr_link_wr_next),
      .ldr_indeg_valid(ldr_indeg_valid),
      .ldr_indeg_vertex(ldr_indeg_vertex),
      .rsv_indeg_ack_valid(rsv_indeg_ack_valid),
      .rsv_indeg_ack_first(rsv_indeg_ack_first),
      .ldr_cnt_wr_valid(ldr_cnt_wr_valid),
      .ldr_cnt_wr_vertex(ldr_cnt_wr_vertex),
      .rsv_rewrite_valid(rsv_rewrite_valid),
      .ldr_rewrite_ready(ldr_rewrite_ready),
      .rsv_rewrite_sched(rsv_rewrite_sched),
      .ldr_rewrite_done(ldr_rewrite_done),
      .ldr_op_wr_valid(ldr_op_wr_valid),
      .dsp_op_wr_ready(dsp_op_wr_ready),
      .ldr_op_wr_vertex(ldr_op_wr_vertex),
      .ldr_op_wr_data(ldr_op_wr_data)
  );

  // dependency resolver
  mdo_resolver u_resolver (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rsv_ldr_ready(rsv_ldr_ready),
      .ldr_sched_wr_valid(ldr_sched_wr_valid),
      .ldr_sched_wr_handle(ldr_sched_wr_handle),
      .ldr_sched_wr_vertex_count(ldr_sched_wr_vertex_count),
      .ldr_sched_wr_root_start(ldr_sched_wr_root_start),
      .ldr_sched_wr_root_count(ldr_sched_wr_root_count),
      .ldr_vtx_wr_valid(ldr_vtx_wr_valid),
      .ldr_vtx_wr_vertex(ldr_vtx_wr_vertex),
      .ldr_vtx_wr_sched(ldr_vtx_wr_sched),
      .ldr_vtx_wr_edge_start(ldr_vtx_wr_edge_start),
      .ldr_vtx_wr_edge_count(ldr_vtx_wr_edge_count),
      .ldr_edge_wr_valid(ldr_edge_wr_valid),
      .ldr_edge_wr_addr(ldr_edge_wr_addr),
      .ldr_edge_wr_vertex(ldr_edge_wr_vertex),
      .ldr_link_wr_valid(ldr_link_wr_valid),
      .ldr_link_wr_block(ldr_link_wr_block),
      .ldr_link_wr_next(ldr_link_wr_next),
      .ldr_indeg_valid(ldr_indeg_valid),
      .ldr_indeg_vertex(ldr_indeg_vertex),
      .rsv_indeg_ack_valid(rsv_indeg_ack_valid),
      .rsv_indeg_ack_first(rsv_indeg_ack_first),
      .ldr_cnt_wr_valid(ldr_cnt_wr_valid),
      .ldr_cnt_wr_vertex(ldr_cnt_wr_vertex),
      .rsv_rewrite_valid(rsv_rewrite_valid),
      .ldr_rewrite_ready(ldr_rewrite_ready),
      .rsv_rewrite_sched(rsv_rewrite_sched),
      .ldr_rewrite_done(ldr_rewrite_done),
      .hq_run_valid(hq_run_valid),
      .rsv_run_ready(rsv_run_ready),
      .hq_run_handle(hq_run_handle),
      .rsv_run_done_valid(rsv_run_done_valid),
      .rsv_run_done_handle(rsv_run_done_handle),
      .dsp_cpl_valid(dsp_cpl_valid),
      .rsv_dsp_cpl_ready(rsv_dsp_cpl_ready),
      .dsp_cpl_sched(dsp_cpl_sched),
      .dsp_cpl_vertex(dsp_cpl_vertex),
      .snd_cpl_valid(snd_cpl_valid),
      .rsv_snd_cpl_ready(rsv_snd_cpl_ready),
      .snd_cpl_sched(snd_cpl_sched),
      .snd_cpl_vertex(snd_cpl_vertex),
      .rcv_cpl_valid(rcv_cpl_valid),
      .rsv_rcv_cpl_ready(rsv_rcv_cpl_ready),
      .rcv_cpl_sched(rcv_cpl_sched),
      .rcv_cpl_vertex(rcv_cpl_vertex),
      .xp_cpl_valid(xp_cpl_valid),
      .rsv_xp_cpl_ready(rsv_xp_cpl_ready),
      .xp_cpl_sched(xp_cpl_sched),
      .xp_cpl_vertex(xp_cpl_vertex),
      .mov_cpl_valid(mov_cpl_valid),
      .rsv_mov_cpl_ready(rsv_mov_cpl_ready),
      .mov_cpl_sched(mov_cpl_sched),
      .mov_cpl_vertex(mov_cpl_vertex),
      .rsv_release_valid(rsv_release_valid),
      .rsv_release_sched(rsv_release_sched),
      .rsv_release_vertex(rsv_release_vertex),
      .rsv_cpl_taken_valid(rsv_cpl_taken_valid),
      .rsv_cpl_taken_sched(rsv_cpl_taken_sched),
      .abt_aborting(abt_aborting),
      .rsv_busy(rsv_busy)
  );

  // dispatcher
  mdo_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rsv_release_valid(rsv_release_valid),
      .rsv_release_sched(rsv_release_sched),
      .rsv_release_vertex(rsv_release_vertex),
      .ldr_op_wr_valid(ldr_op_wr_valid),
      .dsp_op_wr_ready(dsp_op_wr_ready),
      .ldr_op_wr_vertex(ldr_op_wr_vertex),
      .ldr_op_wr_data(ldr_op_wr_data),
      .hq_sched_cfg_valid(hq_sched_cfg_valid),
      .hq_sched_cfg_handle(hq_sched_cfg_handle),
      .hq_sched_cfg_weight(hq_sched_cfg_weight),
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
      .rcv_back_vertex(rcv_back_vertex),
      .dsp_cpl_valid(dsp_cpl_valid),
      .rsv_dsp_cpl_ready(rsv_dsp_cpl_ready),
      .dsp_cpl_sched(dsp_cpl_sched),
      .dsp_cpl_vertex(dsp_cpl_vertex),
      .rsv_cpl_taken_valid(rsv_cpl_taken_valid),
      .rsv_cpl_taken_sched(rsv_cpl_taken_sched),
      .abt_aborting(abt_aborting),
      .dsp_busy(dsp_busy)
  );

  // tag matcher
  mdo_matcher u_matcher (
      .clk(clk),
      .rst_n(rst_n_sync),
      .mat_init_done(mat_init_done),
      .rcv_post_valid(rcv_post_valid),
      .mat_post_ready(mat_post_ready),
      .rcv_post_slot(rcv_post_slot),
      .rcv_post_sched(rcv_post_sched),
      .rcv_post_comm(rcv_post_comm),
      .rcv_post_rank(rcv_post_rank),
      .rcv_post_tag(rcv_post_tag),
      .rcv_post_any_source(rcv_post_any_source),
      .rcv_post_any_tag(rcv_post_any_tag),
      .mat_post_done_valid(mat_post_done_valid),
      .mat_post_done_ok(mat_post_done_ok),
      .mat_post_done_slot(mat_post_done_slot),
      .rcv_match_valid(rcv_match_valid),
      .mat_match_ready(mat_match_ready),
      .rcv_match_comm(rcv_match_comm),
      .rcv_match_rank(rcv_match_rank),
      .rcv_match_tag(rcv_match_tag),
      .rcv_match_id(rcv_match_id),
      .mat_decision_valid(mat_decision_valid),
      .mat_decision_found(mat_decision_found),
      .mat_decision_slot(mat_decision_slot),
      .mat_decision_id(mat_decision_id),
      .rcv_unpost_valid(rcv_unpost_valid),
      .mat_unpost_ready(mat_unpost_ready),
      .rcv_unpost_slot(rcv_unpost_slot)
  );

  // send protocol engine
  mdo_send u_send (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_incarnation(csr_incarnation),
      .snd_init_done(snd_init_done),
      .dsp_snd_valid(dsp_snd_valid),
      .snd_dsp_ready(snd_dsp_ready),
      .dsp_snd_desc(dsp_snd_desc),
      .xp_snd_msg_valid(xp_snd_msg_valid),
      .snd_msg_ready(snd_msg_ready),
      .xp_snd_msg_data(xp_snd_msg_data),
      .xp_snd_msg_peer(xp_snd_msg_peer),
      .snd_ctl_valid(snd_ctl_valid),
      .xp_snd_ctl_ready(xp_snd_ctl_ready),
      .snd_ctl_peer(snd_ctl_peer),
      .snd_ctl_sched(snd_ctl_sched),
      .snd_ctl_data(snd_ctl_data),
      .snd_ctl_run(snd_ctl_run),
      .snd_cpl_valid(snd_cpl_valid),
      .rsv_snd_cpl_ready(rsv_snd_cpl_ready),
      .snd_cpl_sched(snd_cpl_sched),
      .snd_cpl_vertex(snd_cpl_vertex),
      .abt_aborting(abt_aborting),
      .hq_run_number(hq_run_number),
      .snd_busy(snd_busy),
      .snd_abort_valid(snd_abort_valid),
      .snd_abort_sched(snd_abort_sched),
      .snd_abort_error(snd_abort_error),
      .snd_cnt_stale(snd_cnt_stale),
      .snd_cnt_unmatched(snd_cnt_unmatched)
  );

  // receive protocol engine
  mdo_recv u_recv (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_incarnation(csr_incarnation),
      .rcv_init_done(rcv_init_done),
      .dsp_rcv_valid(dsp_rcv_valid),
      .rcv_dsp_ready(rcv_dsp_ready),
      .dsp_rcv_desc(dsp_rcv_desc),
      .rcv_back_valid(rcv_back_valid),
      .rcv_back_sched(rcv_back_sched),
      .rcv_back_vertex(rcv_back_vertex),
      .rcv_post_valid(rcv_post_valid),
      .mat_post_ready(mat_post_ready),
      .rcv_post_slot(rcv_post_slot),
      .rcv_post_sched(rcv_post_sched),
      .rcv_post_comm(rcv_post_comm),
      .rcv_post_rank(rcv_post_rank),
      .rcv_post_tag(rcv_post_tag),
      .rcv_post_any_source(rcv_post_any_source),
      .rcv_post_any_tag(rcv_post_any_tag),
      .mat_post_done_valid(mat_post_done_valid),
      .mat_post_done_ok(mat_post_done_ok),
      .mat_post_done_slot(mat_post_done_slot),
      .rcv_match_valid(rcv_match_valid),
      .mat_match_ready(mat_match_ready),
      .rcv_match_comm(rcv_match_comm),
      .rcv_match_rank(rcv_match_rank),
      .rcv_match_tag(rcv_match_tag),
      .rcv_match_id(rcv_match_id),
      .mat_decision_valid(mat_decision_valid),
      .mat_decision_found(mat_decision_found),
      .mat_decision_slot(mat_decision_slot),
      .mat_decision_id(mat_decision_id),
      .rcv_unpost_valid(rcv_unpost_valid),
      .mat_unpost_ready(mat_unpost_ready),
      .rcv_unpost_slot(rcv_unpost_slot),
      .xp_rcv_msg_valid(xp_rcv_msg_valid),
      .rcv_msg_ready(rcv_msg_ready),
      .xp_rcv_msg_data(xp_rcv_msg_data),
      .xp_rcv_msg_peer(xp_rcv_msg_peer),
      .rcv_ctl_valid(rcv_ctl_valid),
      .xp_rcv_ctl_ready(xp_rcv_ctl_ready),
      .rcv_ctl_peer(rcv_ctl_peer),
      .rcv_ctl_sched(rcv_ctl_sched),
      .rcv_ctl_data(rcv_ctl_data),
      .rcv_ctl_run(rcv_ctl_run),
      .rcv_comm_rd_valid(rcv_comm_rd_valid),
      .rcv_comm_rd_id(rcv_comm_rd_id),
      .ldr_comm_rd_valid(ldr_comm_rd_valid),
      .csr_comm_rd_size(csr_comm_rd_size),
      .csr_comm_rd_base(csr_comm_rd_base),
      .rcv_rankmap_rd_valid(rcv_rankmap_rd_valid),
      .rcv_rankmap_rd_index(rcv_rankmap_rd_index),
      .ldr_rankmap_rd_valid(ldr_rankmap_rd_valid),
      .csr_rankmap_rd_peer(csr_rankmap_rd_peer),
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
      .xp_rcv_rd_done_valid(xp_rcv_rd_done_valid),
      .xp_rcv_rd_done_slot(xp_rcv_rd_done_slot),
      .xp_rcv_rd_done_error(xp_rcv_rd_done_error),
      .xp_rcv_rd_done_forwarded(xp_rcv_rd_done_forwarded),
      .xp_rcv_rd_done_chunk(xp_rcv_rd_done_chunk),
      .mov_wdone_valid(mov_wdone_valid),
      .mov_wdone_owner(mov_wdone_owner),
      .mov_wdone_id(mov_wdone_id),
      .mov_wdone_error(mov_wdone_error),
      .rcv_chunk_valid(rcv_chunk_valid),
      .mov_chunk_ready(mov_chunk_ready),
      .mov_chunk_id(mov_chunk_id),
      .rcv_chunk_sched(rcv_chunk_sched),
      .rcv_chunk_addr(rcv_chunk_addr),
      .rcv_chunk_bytes(rcv_chunk_bytes),
      .rcv_chunk_free_valid(rcv_chunk_free_valid),
      .rcv_chunk_free_id(rcv_chunk_free_id),
      .mov_chunk_open(mov_chunk_open),
      .rcv_chunk_hold(rcv_chunk_hold),
      .rcv_cpl_valid(rcv_cpl_valid),
      .rsv_rcv_cpl_ready(rsv_rcv_cpl_ready),
      .rcv_cpl_sched(rcv_cpl_sched),
      .rcv_cpl_vertex(rcv_cpl_vertex),
      .abt_aborting(abt_aborting),
      .hq_run_number(hq_run_number),
      .rcv_busy(rcv_busy),
      .rcv_abort_valid(rcv_abort_valid),
      .rcv_abort_sched(rcv_abort_sched),
      .rcv_abort_error(rcv_abort_error),
      .rcv_cnt_stale(rcv_cnt_stale),
      .rcv_cnt_unmatched(rcv_cnt_unmatched)
  );

  // transport interface
  mdo_xport u_xport (
      .clk(clk),
      .rst_n(rst_n_sync),
      .engine_ready(engine_ready),
      .xp_init_done(xp_init_done),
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
      .mov_chunk_open_next(mov_chunk_open_next),
      .csr_ctl_credits(csr_ctl_credits),
      .csr_bulk_credits(csr_bulk_credits),
      .csr_credit_load(csr_credit_load),
      .csr_wr_timeout(csr_wr_timeout),
      .xp_idle(xp_idle),
      .xp_snd_msg_valid(xp_snd_msg_valid),
      .snd_msg_ready(snd_msg_ready),
      .xp_snd_msg_data(xp_snd_msg_data),
      .xp_snd_msg_peer(xp_snd_msg_peer),
      .xp_rcv_msg_valid(xp_rcv_msg_valid),
      .rcv_msg_ready(rcv_msg_ready),
      .xp_rcv_msg_data(xp_rcv_msg_data),
      .xp_rcv_msg_peer(xp_rcv_msg_peer),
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
      .xp_rcv_rd_done_valid(xp_rcv_rd_done_valid),
      .xp_rcv_rd_done_slot(xp_rcv_rd_done_slot),
      .xp_rcv_rd_done_error(xp_rcv_rd_done_error),
      .xp_rcv_rd_done_forwarded(xp_rcv_rd_done_forwarded),
      .xp_rcv_rd_done_chunk(xp_rcv_rd_done_chunk),
      .dsp_rdma_valid(dsp_rdma_valid),
      .xp_dsp_ready(xp_dsp_ready),
      .dsp_rdma_desc(dsp_rdma_desc),
      .xp_cpl_valid(xp_cpl_valid),
      .rsv_xp_cpl_ready(rsv_xp_cpl_ready),
      .xp_cpl_sched(xp_cpl_sched),
      .xp_cpl_vertex(xp_cpl_vertex),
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
      .xp_rxd_saturate(xp_rxd_saturate),
      .mov_wdone_valid(mov_wdone_valid),
      .mov_wdone_owner(mov_wdone_owner),
      .mov_wdone_id(mov_wdone_id),
      .mov_wdone_error(mov_wdone_error),
      .abt_aborting(abt_aborting),
      .hq_run_number(hq_run_number),
      .xp_busy(xp_busy),
      .xp_abort_valid(xp_abort_valid),
      .xp_abort_sched(xp_abort_sched),
      .xp_abort_run(xp_abort_run),
      .xp_abort_error(xp_abort_error),
      .xp_cnt_timeout(xp_cnt_timeout)
  );

  // operand mover
  mdo_mover u_mover (
      .clk(clk),
      .rst_n(rst_n_sync),
      .engine_ready(engine_ready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .hq_rd_req_valid(hq_rd_req_valid),
      .mov_hq_rd_req_ready(mov_hq_rd_req_ready),
      .hq_rd_req_addr(hq_rd_req_addr),
      .hq_rd_req_bytes(hq_rd_req_bytes),
      .mov_hq_rd_valid(mov_hq_rd_valid),
      .hq_rd_ready(hq_rd_ready),
      .mov_hq_rd_data(mov_hq_rd_data),
      .mov_hq_rd_last(mov_hq_rd_last),
      .mov_hq_rd_error(mov_hq_rd_error),
      .hq_wr_req_valid(hq_wr_req_valid),
      .mov_hq_wr_req_ready(mov_hq_wr_req_ready),
      .hq_wr_req_addr(hq_wr_req_addr),
      .hq_wr_req_bytes(hq_wr_req_bytes),
      .hq_wr_valid(hq_wr_valid),
      .mov_hq_wr_ready(mov_hq_wr_ready),
      .hq_wr_data(hq_wr_data),
      .hq_wr_strb(hq_wr_strb),
      .hq_wr_last(hq_wr_last),
      .mov_hq_wr_done_valid(mov_hq_wr_done_valid),
      .mov_hq_wr_done_error(mov_hq_wr_done_error),
      .ldr_rd_req_valid(ldr_rd_req_valid),
      .mov_ldr_rd_req_ready(mov_ldr_rd_req_ready),
      .ldr_rd_req_addr(ldr_rd_req_addr),
      .ldr_rd_req_bytes(ldr_rd_req_bytes),
      .mov_ldr_rd_valid(mov_ldr_rd_valid),
      .ldr_rd_ready(ldr_rd_ready),
      .mov_ldr_rd_data(mov_ldr_rd_data),
      .mov_ldr_rd_last(mov_ldr_rd_last),
      .mov_ldr_rd_error(mov_ldr_rd_error),
      .dsp_local_valid(dsp_local_valid),
      .mov_dsp_ready(mov_dsp_ready),
      .dsp_local_desc(dsp_local_desc),
      .mov_cpl_valid(mov_cpl_valid),
      .rsv_mov_cpl_ready(rsv_mov_cpl_ready),
      .mov_cpl_sched(mov_cpl_sched),
      .mov_cpl_vertex(mov_cpl_vertex),
      .rcv_chunk_valid(rcv_chunk_valid),
      .mov_chunk_ready(mov_chunk_ready),
      .mov_chunk_id(mov_chunk_id),
      .rcv_chunk_sched(rcv_chunk_sched),
      .rcv_chunk_addr(rcv_chunk_addr),
      .rcv_chunk_bytes(rcv_chunk_bytes),
      .rcv_chunk_free_valid(rcv_chunk_free_valid),
      .rcv_chunk_free_id(rcv_chunk_free_id),
      .rcv_chunk_hold(rcv_chunk_hold),
      .mov_chunk_open_next(mov_chunk_open_next),
      .mov_chunk_open(mov_chunk_open),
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
      .xp_rxd_saturate(xp_rxd_saturate),
      .mov_wdone_valid(mov_wdone_valid),
      .mov_wdone_owner(mov_wdone_owner),
      .mov_wdone_id(mov_wdone_id),
      .mov_wdone_error(mov_wdone_error),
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
      .abt_aborting(abt_aborting),
      .mov_busy(mov_busy),
      .mov_abort_valid(mov_abort_valid),
      .mov_abort_sched(mov_abort_sched),
      .mov_abort_error(mov_abort_error)
  );

  // reduce-on-receive lanes
  mdo_reduce #(
      .VARIANT(VARIANT)
  ) u_reduce (
      .clk(clk),
      .rst_n(rst_n_sync),
      .mov_red_valid(mov_red_valid),
      .mov_red_format(mov_red_format),
      .mov_red_operator(mov_red_operator),
      .mov_red_saturate(mov_red_saturate),
      .mov_red_data_a(mov_red_data_a),
      .mov_red_data_b(mov_red_data_b),
      .mov_red_user(mov_red_user),
      .red_out_valid(red_out_valid),
      .red_out_data(red_out_data),
      .red_out_user(red_out_user)
  );

  // error and abort
  mdo_abort u_abort (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_run_timeout(csr_run_timeout),
      .hq_run_valid(hq_run_valid),
      .rsv_run_ready(rsv_run_ready),
      .hq_run_handle(hq_run_handle),
      .hq_run_number(hq_run_number),
      .rsv_run_done_valid(rsv_run_done_valid),
      .rsv_run_done_handle(rsv_run_done_handle),
      .hq_abort_valid(hq_abort_valid),
      .hq_abort_handle(hq_abort_handle),
      .snd_abort_valid(snd_abort_valid),
      .snd_abort_sched(snd_abort_sched),
      .snd_abort_error(snd_abort_error),
      .rcv_abort_valid(rcv_abort_valid),
      .rcv_abort_sched(rcv_abort_sched),
      .rcv_abort_error(rcv_abort_error),
      .xp_abort_valid(xp_abort_valid),
      .xp_abort_sched(xp_abort_sched),
      .xp_abort_run(xp_abort_run),
      .xp_abort_error(xp_abort_error),
      .mov_abort_valid(mov_abort_valid),
      .mov_abort_sched(mov_abort_sched),
      .mov_abort_error(mov_abort_error),
      .rsv_busy(rsv_busy),
      .dsp_busy(dsp_busy),
      .snd_busy(snd_busy),
      .rcv_busy(rcv_busy),
      .xp_busy(xp_busy),
      .mov_busy(mov_busy),
      .abt_aborting(abt_aborting),
      .abt_done_valid(abt_done_valid),
      .abt_done_sched(abt_done_sched),
      .abt_done_error(abt_done_error),
      .abt_cnt_abort(abt_cnt_abort)
  );

endmodule
