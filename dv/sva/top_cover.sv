// Engine cover points

module mdo_top_cover #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_arvalid,
    s_axil_arready,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awlen,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wstrb,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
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
    s_axis_rxd_tlast,
    hq_load_valid,
    ldr_load_ready,
    hq_load_handle,
    ldr_load_done_valid,
    ldr_load_done_error,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    hq_unload_valid,
    ldr_unload_ready,
    hq_abort_valid,
    hq_fatal,
    hq_fatal_cause,
    hq_cq_tail,
    hq_cnt_interrupt,
    snd_cnt_stale,
    rcv_cnt_stale,
    snd_cnt_unmatched,
    rcv_cnt_unmatched,
    xp_cnt_timeout,
    rsv_rewrite_valid,
    ldr_rewrite_ready,
    ldr_vtx_wr_valid,
    ldr_vtx_wr_edge_count,
    rsv_release_valid,
    rsv_release_sched,
    rsv_busy,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    abt_aborting,
    abt_done_valid,
    abt_done_sched,
    abt_done_error,
    rcv_post_valid,
    mat_post_ready,
    rcv_post_slot,
    rcv_post_comm,
    rcv_post_rank,
    rcv_post_tag,
    rcv_post_any_source,
    rcv_post_any_tag,
    rcv_match_valid,
    mat_match_ready,
    rcv_match_comm,
    rcv_match_rank,
    rcv_match_tag,
    rcv_match_id,
    mat_decision_valid,
    mat_decision_found,
    mat_decision_slot,
    mat_decision_id,
    mov_red_valid,
    mov_red_format,
    mov_red_saturate,
    red_out_valid
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [15:0] s_axil_awaddr;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [7:0] m_axi_awlen;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [127:0] m_axi_wstrb;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [5:0] m_axi_arid;
  input logic [63:0] m_axi_araddr;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [5:0] m_axi_rid;
  input logic [1023:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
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
  input logic s_axis_rxd_tlast;
  input logic hq_load_valid;
  input logic ldr_load_ready;
  input logic [MDO_SCHED_W-1:0] hq_load_handle;
  input logic ldr_load_done_valid;
  input logic [MDO_ERR_W-1:0] ldr_load_done_error;
  input logic hq_run_valid;
  input logic rsv_run_ready;
  input logic [MDO_SCHED_W-1:0] hq_run_handle;
  input logic rsv_run_done_valid;
  input logic hq_unload_valid;
  input logic ldr_unload_ready;
  input logic hq_abort_valid;
  input logic hq_fatal;
  input logic [7:0] hq_fatal_cause;
  input logic [15:0] hq_cq_tail;
  input logic hq_cnt_interrupt;
  input logic snd_cnt_stale;
  input logic rcv_cnt_stale;
  input logic snd_cnt_unmatched;
  input logic rcv_cnt_unmatched;
  input logic xp_cnt_timeout;
  input logic rsv_rewrite_valid;
  input logic ldr_rewrite_ready;
  input logic ldr_vtx_wr_valid;
  input logic [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  input logic rsv_release_valid;
  input logic [MDO_SCHED_W-1:0] rsv_release_sched;
  input logic [MDO_SCHED_COUNT-1:0] rsv_busy;
  input logic dsp_local_valid;
  input logic mov_dsp_ready;
  input logic [MDO_DSC_W-1:0] dsp_local_desc;
  input logic [MDO_SCHED_COUNT-1:0] abt_aborting;
  input logic abt_done_valid;
  input logic [MDO_SCHED_W-1:0] abt_done_sched;
  input logic [MDO_ERR_W-1:0] abt_done_error;
  input logic rcv_post_valid;
  input logic mat_post_ready;
  input logic [MDO_SLOT_W-1:0] rcv_post_slot;
  input logic [MDO_COMM_W-1:0] rcv_post_comm;
  input logic [MDO_RANK_W-1:0] rcv_post_rank;
  input logic [MDO_TAG_W-1:0] rcv_post_tag;
  input logic rcv_post_any_source;
  input logic rcv_post_any_tag;
  input logic rcv_match_valid;
  input logic mat_match_ready;
  input logic [MDO_COMM_W-1:0] rcv_match_comm;
  input logic [MDO_RANK_W-1:0] rcv_match_rank;
  input logic [MDO_TAG_W-1:0] rcv_match_tag;
  input logic [7:0] rcv_match_id;
  input logic mat_decision_valid;
  input logic mat_decision_found;
  input logic [MDO_SLOT_W-1:0] mat_decision_slot;
  input logic [7:0] mat_decision_id;
  input logic mov_red_valid;
  input logic [MDO_FMT_W-1:0] mov_red_format;
  input logic mov_red_saturate;
  input logic red_out_valid;

  localparam int READ_LIMIT = 64;
  localparam int BULK_TAGS = 192;
  localparam int CONTROL_TAGS = 64;
  localparam int WIDE_FANOUT = 4096;
  localparam int WALK_GAP = 16;
  localparam int REDUCE_WINDOW = 64;
  localparam logic [15:0] INCARNATION_ADDR = 16'h0010;
  localparam logic [15:0] SQ_BASE_LO_ADDR = 16'h0020;
  localparam logic [15:0] SQ_BASE_HI_ADDR = 16'h0024;
  localparam logic [15:0] SQ_SIZE_ADDR = 16'h0028;
  localparam int SQE_BITS = 512;
  localparam logic [7:0] SQE_LOAD = 8'd1;
  localparam int SQE_LIMIT_LSB = 176;
  localparam int SQE_KEY_LSB = 32;
  localparam int SQE_KEY_W = 128;
  localparam int FULL_LIMIT = 4096;
  localparam int REFILL_WINDOW = 64;
  localparam int SHARE_PORTS = 3;
  localparam int SHARE_RUN = 3;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // handshakes
  wire axil_aw_take = s_axil_awvalid && s_axil_awready;
  wire axil_w_take = s_axil_wvalid && s_axil_wready;
  wire axil_ar_take = s_axil_arvalid && s_axil_arready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire wr_take = m_axis_wr_tvalid && m_axis_wr_tready;
  wire cpl_take = s_axis_cpl_tvalid && s_axis_cpl_tready;
  wire ctl_out_take = m_axis_ctl_tvalid && m_axis_ctl_tready;
  wire ctl_in_take = s_axis_ctl_tvalid && s_axis_ctl_tready;
  wire rxd_take = s_axis_rxd_tvalid && s_axis_rxd_tready;
  wire post_take = rcv_post_valid && mat_post_ready;
  wire match_take = rcv_match_valid && mat_match_ready;
  wire load_take = hq_load_valid && ldr_load_ready;
  wire run_take = hq_run_valid && rsv_run_ready;

  // work request and completion fields
  wire [7:0] wr_opcode = m_axis_wr_tdata[MDO_WR_OPCODE_LSB+:8];
  wire [7:0] wr_tag = m_axis_wr_tdata[MDO_WR_TAG_LSB+:8];
  wire [15:0] wr_peer = m_axis_wr_tdata[MDO_WR_PEER_LSB+:16];
  wire [7:0] cpl_tag = s_axis_cpl_tdata[MDO_CPL_TAG_LSB+:8];
  wire [7:0] cpl_status = s_axis_cpl_tdata[MDO_CPL_STATUS_LSB+:8];

  // outgoing control message fields
  wire [MDO_MSG_TYPE_W-1:0] out_type = m_axis_ctl_tdata[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire out_any_source = m_axis_ctl_tdata[MDO_MSG_ANY_SOURCE_BIT];
  wire out_any_tag = m_axis_ctl_tdata[MDO_MSG_ANY_TAG_BIT];
  wire [MDO_COMM_W-1:0] out_comm = m_axis_ctl_tdata[MDO_MSG_COMM_LSB+:MDO_COMM_W];
  wire [MDO_RANK_W-1:0] out_src_rank = m_axis_ctl_tdata[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] out_dst_rank = m_axis_ctl_tdata[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W];
  wire [MDO_SLOT_W-1:0] out_snd_slot = m_axis_ctl_tdata[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] out_snd_gen = m_axis_ctl_tdata[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
  wire [MDO_SLOT_W-1:0] out_rcv_slot = m_axis_ctl_tdata[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] out_rcv_gen = m_axis_ctl_tdata[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];

  // incoming control message fields
  wire [MDO_MSG_TYPE_W-1:0] in_type = s_axis_ctl_tdata[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire in_any_source = s_axis_ctl_tdata[MDO_MSG_ANY_SOURCE_BIT];
  wire in_any_tag = s_axis_ctl_tdata[MDO_MSG_ANY_TAG_BIT];
  wire [MDO_SLOT_W-1:0] in_snd_slot = s_axis_ctl_tdata[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] in_snd_gen = s_axis_ctl_tdata[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
  wire [MDO_SLOT_W-1:0] in_rcv_slot = s_axis_ctl_tdata[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] in_rcv_gen = s_axis_ctl_tdata[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
  wire in_announce = (in_type == MDO_MSG_SND_RDY) || (in_type == MDO_MSG_ACK);

  // Count outstanding reads and open read bursts
  logic [7:0] reads_q;
  logic read_open_q;
  logic [5:0] read_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      read_open_q <= 1'b0;
      read_id_q <= '0;
    end else begin
      reads_q <= reads_q + {7'd0, ar_take} - {7'd0, r_take && m_axi_rlast};
      if (r_take) begin
        read_open_q <= !m_axi_rlast;
        read_id_q <= m_axi_rid;
      end
    end
  end

  // Track outstanding work request tags and the order of paired messages
  logic [255:0] tag_out_q;
  logic [15:0] inline_count_q;
  logic [15:0] ctl_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_q <= '0;
      inline_count_q <= '0;
      ctl_count_q <= '0;
    end else begin
      if (cpl_take) tag_out_q[cpl_tag] <= 1'b0;
      if (wr_take) tag_out_q[wr_tag] <= 1'b1;
      if (wr_take && wr_opcode == MDO_WR_SEND_INLINE) inline_count_q <= inline_count_q + 16'd1;
      if (ctl_out_take) ctl_count_q <= ctl_count_q + 16'd1;
    end
  end

  wire [8:0] bulk_tags_out = $countones(tag_out_q[255:CONTROL_TAGS]);

  // Remember the last generation sent for each slot
  logic [MDO_GEN_W-1:0] snd_gen_q[MDO_SLOT_COUNT];
  logic [MDO_GEN_W-1:0] rcv_gen_q[MDO_SLOT_COUNT];
  logic [MDO_SLOT_COUNT-1:0] snd_known_q;
  logic [MDO_SLOT_COUNT-1:0] rcv_known_q;
  wire out_sender = (out_type == MDO_MSG_SND_RDY) || (out_type == MDO_MSG_ACK) || (out_type == MDO_MSG_FIN_ACK);
  wire out_receiver = (out_type == MDO_MSG_RCV_RDY) || (out_type == MDO_MSG_FIN) ||
      (out_type == MDO_MSG_RCV_CANCEL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_known_q <= '0;
      rcv_known_q <= '0;
    end else if (ctl_out_take) begin
      if (out_sender) begin
        snd_known_q[out_snd_slot] <= 1'b1;
        snd_gen_q[out_snd_slot] <= out_snd_gen;
      end
      if (out_receiver) begin
        rcv_known_q[out_rcv_slot] <= 1'b1;
        rcv_gen_q[out_rcv_slot] <= out_rcv_gen;
      end
    end
  end

  wire in_rcv_reused = rcv_known_q[in_rcv_slot] && (rcv_gen_q[in_rcv_slot] != in_rcv_gen);
  wire in_snd_reused = snd_known_q[in_snd_slot] && (snd_gen_q[in_snd_slot] != in_snd_gen);

  // Follow the register writes that name INCARNATION and the submission ring
  logic axil_addr_held_q;
  logic [15:0] axil_addr_q;
  logic axil_data_held_q;
  logic [31:0] axil_data_q;
  logic [3:0] axil_strobe_q;
  logic [3:0] incarnation_q;
  logic [63:0] sq_base_q;
  logic [3:0] sq_size_q;
  wire axil_addr_in = axil_aw_take || axil_addr_held_q;
  wire axil_data_in = axil_w_take || axil_data_held_q;
  wire [15:0] axil_addr = axil_addr_held_q ? axil_addr_q : s_axil_awaddr;
  wire [31:0] axil_data = axil_data_held_q ? axil_data_q : s_axil_wdata;
  wire [3:0] axil_strobe = axil_data_held_q ? axil_strobe_q : s_axil_wstrb;
  wire [31:0] axil_mask = {{8{axil_strobe[3]}}, {8{axil_strobe[2]}}, {8{axil_strobe[1]}}, {8{axil_strobe[0]}}};

  wire [31:0] incarnation_written = ({28'd0, incarnation_q} & ~axil_mask) | (axil_data & axil_mask);
  wire [31:0] sq_base_lo_written = (sq_base_q[31:0] & ~axil_mask) | (axil_data & axil_mask);
  wire [31:0] sq_base_hi_written = (sq_base_q[63:32] & ~axil_mask) | (axil_data & axil_mask);
  wire [31:0] sq_size_written = ({28'd0, sq_size_q} & ~axil_mask) | (axil_data & axil_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_addr_held_q <= 1'b0;
      axil_addr_q <= '0;
      axil_data_held_q <= 1'b0;
      axil_data_q <= '0;
      axil_strobe_q <= '0;
      incarnation_q <= '0;
      sq_base_q <= '0;
      sq_size_q <= '0;
    end else if (axil_addr_in && axil_data_in) begin
      axil_addr_held_q <= 1'b0;
      axil_data_held_q <= 1'b0;
      case (axil_addr[15:2])
        INCARNATION_ADDR[15:2]: incarnation_q <= incarnation_written[3:0];
        SQ_BASE_LO_ADDR[15:2]: sq_base_q[31:0] <= sq_base_lo_written & 32'hFFFF_F000;
        SQ_BASE_HI_ADDR[15:2]: sq_base_q[63:32] <= sq_base_hi_written;
        SQ_SIZE_ADDR[15:2]: sq_size_q <= sq_size_written[3:0];
        default: ;
      endcase
    end else begin
      if (axil_aw_take) begin
        axil_addr_held_q <= 1'b1;
        axil_addr_q <= s_axil_awaddr;
      end
      if (axil_w_take) begin
        axil_data_held_q <= 1'b1;
        axil_data_q <= s_axil_wdata;
        axil_strobe_q <= s_axil_wstrb;
      end
    end
  end

  // Note the reads of the submission ring
  wire [63:0] ar_sq_offset = m_axi_araddr - sq_base_q;
  wire ar_in_sq = sq_size_q != 4'd0 && m_axi_araddr >= sq_base_q && ar_sq_offset < (64'd64 << sq_size_q);
  logic [63:0] sq_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sq_read_q <= '0;
    else if (ar_take) sq_read_q[m_axi_arid] <= ar_in_sq;
  end

  // A beat holds two entries, and a burst can start one entry before the
  // head, so an entry can be seen twice. LOAD entries are told apart by
  // their cookie and image address.
  logic load_seen_q;
  logic loads_many_q;
  logic [SQE_KEY_W-1:0] load_key_q;
  logic [12:0] load_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_seen_q <= 1'b0;
      loads_many_q <= 1'b0;
      load_key_q <= '0;
      load_limit_q <= '0;
    end else if (r_take && sq_read_q[m_axi_rid]) begin
      automatic logic seen = load_seen_q;
      automatic logic many = loads_many_q;
      automatic logic [SQE_KEY_W-1:0] key = load_key_q;
      automatic logic [12:0] limit = load_limit_q;
      for (int half = 0; half < 2; half++) begin
        automatic logic [SQE_BITS-1:0] entry = m_axi_rdata[half*SQE_BITS+:SQE_BITS];
        if (entry[7:0] == SQE_LOAD) begin
          if (!seen) begin
            seen = 1'b1;
            key = entry[SQE_KEY_LSB+:SQE_KEY_W];
            limit = entry[SQE_LIMIT_LSB+:13];
          end else if (entry[SQE_KEY_LSB+:SQE_KEY_W] != key) begin
            many = 1'b1;
          end
        end
      end
      load_seen_q <= seen;
      loads_many_q <= many;
      load_key_q <= key;
      load_limit_q <= limit;
    end
  end

  wire one_limited_load = load_seen_q && !loads_many_q && load_limit_q != 13'd0 && load_limit_q < FULL_LIMIT[12:0];

  wire out_snd_earlier = out_snd_gen[MDO_GEN_W-1-:4] != incarnation_q;
  wire in_rcv_earlier = in_rcv_gen[MDO_GEN_W-1-:4] != incarnation_q;

  // A transfer is open from the first message of its slot generation until
  // the FIN of a send arrives or the FIN_ACK of a receive arrives. An aborted
  // transfer stays open until its slot is used again.
  logic [MDO_SLOT_COUNT-1:0] snd_open_q;
  logic [MDO_SLOT_COUNT-1:0] rcv_open_q;
  wire out_snd_new = !snd_known_q[out_snd_slot] || (snd_gen_q[out_snd_slot] != out_snd_gen);
  wire out_rcv_new = !rcv_known_q[out_rcv_slot] || (rcv_gen_q[out_rcv_slot] != out_rcv_gen);
  wire send_opens = ctl_out_take && ((out_type == MDO_MSG_SND_RDY) || (out_type == MDO_MSG_ACK)) && out_snd_new;
  wire receive_opens = ctl_out_take && out_receiver && out_rcv_new;
  wire send_closes = ctl_in_take && (in_type == MDO_MSG_FIN) && snd_open_q[in_snd_slot] &&
      (snd_gen_q[in_snd_slot] == in_snd_gen);
  wire receive_closes = ctl_in_take && (in_type == MDO_MSG_FIN_ACK) && rcv_open_q[in_rcv_slot] &&
      (rcv_gen_q[in_rcv_slot] == in_rcv_gen);
  wire opens_new = (send_opens && !snd_open_q[out_snd_slot]) || (receive_opens && !rcv_open_q[out_rcv_slot]);
  logic [13:0] open_count_q;
  logic [6:0] since_close_q;
  logic close_at_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_open_q <= '0;
      rcv_open_q <= '0;
      open_count_q <= '0;
      since_close_q <= '1;
      close_at_limit_q <= 1'b0;
    end else begin
      if (send_opens) snd_open_q[out_snd_slot] <= 1'b1;
      if (receive_opens) rcv_open_q[out_rcv_slot] <= 1'b1;
      if (send_closes) snd_open_q[in_snd_slot] <= 1'b0;
      if (receive_closes) rcv_open_q[in_rcv_slot] <= 1'b0;
      open_count_q <= open_count_q + {13'd0, opens_new} - {13'd0, send_closes || receive_closes};
      if (send_closes || receive_closes) begin
        since_close_q <= '0;
        close_at_limit_q <= one_limited_load && open_count_q == {1'b0, load_limit_q};
      end else if (since_close_q != '1) begin
        since_close_q <= since_close_q + 7'd1;
      end
    end
  end

  wire refill = close_at_limit_q && since_close_q < REFILL_WINDOW[6:0];

  // Follow runs of hand-outs to one peer on the send, receive and RDMA ports
  wire [SHARE_PORTS-1:0] share_take = {
    wr_take && (wr_opcode == MDO_WR_RDMA_WRITE),
    receive_opens && (out_type == MDO_MSG_RCV_RDY) && !out_any_source,
    send_opens
  };
  wire [21:0] share_party[SHARE_PORTS];
  assign share_party[0] = {out_comm, out_dst_rank};
  assign share_party[1] = {out_comm, out_src_rank};
  assign share_party[2] = {6'd0, wr_peer};
  logic [SHARE_PORTS-1:0] share_seen_q;
  logic [SHARE_PORTS-1:0] share_after_other_q;
  logic [21:0] share_last_q[SHARE_PORTS];
  logic [3:0] share_length_q[SHARE_PORTS];
  logic [SHARE_PORTS-1:0] share_run_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_seen_q <= '0;
      share_after_other_q <= '0;
      for (int port = 0; port < SHARE_PORTS; port++) begin
        share_last_q[port] <= '0;
        share_length_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < SHARE_PORTS; port++) begin
        if (share_take[port]) begin
          share_seen_q[port] <= 1'b1;
          if (share_seen_q[port] && share_party[port] == share_last_q[port]) begin
            if (share_length_q[port] != 4'hF) share_length_q[port] <= share_length_q[port] + 4'd1;
          end else begin
            share_last_q[port] <= share_party[port];
            share_length_q[port] <= 4'd1;
            share_after_other_q[port] <= share_seen_q[port];
          end
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < SHARE_PORTS; port++) begin
      share_run_ends[port] = share_take[port] && share_seen_q[port] && share_party[port] != share_last_q[port] &&
          share_after_other_q[port] && share_length_q[port] >= SHARE_RUN[3:0];
    end
  end

  // Remember the last announcement from a peer
  logic announce_seen_q;
  logic [15:0] announce_peer_q;
  logic [MDO_SLOT_W-1:0] announce_slot_q;
  logic [MDO_GEN_W-1:0] announce_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announce_seen_q <= 1'b0;
      announce_peer_q <= '0;
      announce_slot_q <= '0;
      announce_gen_q <= '0;
    end else if (ctl_in_take && in_announce) begin
      announce_seen_q <= 1'b1;
      announce_peer_q <= s_axis_ctl_tuser;
      announce_slot_q <= in_snd_slot;
      announce_gen_q <= in_snd_gen;
    end
  end

  wire in_repeat = announce_seen_q && (announce_peer_q == s_axis_ctl_tuser) &&
      (announce_slot_q == in_snd_slot) && (announce_gen_q == in_snd_gen);

  // Follow a wildcard receive and a later specific receive that it also accepts
  logic wild_valid_q;
  logic [MDO_SLOT_W-1:0] wild_slot_q;
  logic [MDO_COMM_W-1:0] wild_comm_q;
  logic [MDO_RANK_W-1:0] wild_rank_q;
  logic [MDO_TAG_W-1:0] wild_tag_q;
  logic wild_any_source_q;
  logic wild_any_tag_q;
  logic specific_valid_q;
  logic [MDO_RANK_W-1:0] specific_rank_q;
  logic [MDO_TAG_W-1:0] specific_tag_q;
  logic [255:0] header_both_q;
  wire post_wildcard = rcv_post_any_source || rcv_post_any_tag;
  wire post_under_wild = wild_valid_q && !post_wildcard && (rcv_post_comm == wild_comm_q) &&
      (wild_any_source_q || rcv_post_rank == wild_rank_q) && (wild_any_tag_q || rcv_post_tag == wild_tag_q);
  wire header_specific = specific_valid_q && (rcv_match_comm == wild_comm_q) &&
      (rcv_match_rank == specific_rank_q) && (rcv_match_tag == specific_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wild_valid_q <= 1'b0;
      wild_slot_q <= '0;
      wild_comm_q <= '0;
      wild_rank_q <= '0;
      wild_tag_q <= '0;
      wild_any_source_q <= 1'b0;
      wild_any_tag_q <= 1'b0;
      specific_valid_q <= 1'b0;
      specific_rank_q <= '0;
      specific_tag_q <= '0;
      header_both_q <= '0;
    end else begin
      if (post_take && post_wildcard) begin
        wild_valid_q <= 1'b1;
        wild_slot_q <= rcv_post_slot;
        wild_comm_q <= rcv_post_comm;
        wild_rank_q <= rcv_post_rank;
        wild_tag_q <= rcv_post_tag;
        wild_any_source_q <= rcv_post_any_source;
        wild_any_tag_q <= rcv_post_any_tag;
        specific_valid_q <= 1'b0;
      end else if (post_take && post_under_wild) begin
        specific_valid_q <= 1'b1;
        specific_rank_q <= rcv_post_rank;
        specific_tag_q <= rcv_post_tag;
      end
      if (match_take) header_both_q[rcv_match_id] <= header_specific;
    end
  end

  wire wild_wins = mat_decision_valid && mat_decision_found && wild_valid_q &&
      (mat_decision_slot == wild_slot_q) && header_both_q[mat_decision_id];

  // Note the handles that have run since their load
  logic [MDO_SCHED_COUNT-1:0] ran_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_q <= '0;
    end else begin
      if (load_take) ran_q[hq_load_handle] <= 1'b0;
      if (run_take) ran_q[hq_run_handle] <= 1'b1;
    end
  end

  // Count a burst of releases of one schedule
  logic [15:0] walk_count_q;
  logic [4:0] walk_idle_q;
  logic [MDO_SCHED_W-1:0] walk_sched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= '0;
      walk_idle_q <= '0;
      walk_sched_q <= '0;
    end else if (rsv_release_valid) begin
      walk_idle_q <= '0;
      walk_sched_q <= rsv_release_sched;
      if (walk_count_q != 0 && rsv_release_sched != walk_sched_q) walk_count_q <= 16'd1;
      else if (walk_count_q != 16'hFFFF) walk_count_q <= walk_count_q + 16'd1;
    end else if (walk_idle_q == WALK_GAP[4:0]) begin
      walk_count_q <= '0;
    end else begin
      walk_idle_q <= walk_idle_q + 5'd1;
    end
  end

  // Note the last local pick, the reduce activity and an abort begun at the read limit
  logic local_seen_q;
  logic [MDO_SCHED_W-1:0] local_sched_q;
  logic [7:0] since_reduce_q;
  logic abort_at_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_seen_q <= 1'b0;
      local_sched_q <= '0;
      since_reduce_q <= 8'hFF;
      abort_at_limit_q <= 1'b0;
    end else begin
      if (dsp_local_valid && mov_dsp_ready) begin
        local_seen_q <= 1'b1;
        local_sched_q <= dsp_local_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
      end
      if (red_out_valid) since_reduce_q <= '0;
      else if (since_reduce_q != 8'hFF) since_reduce_q <= since_reduce_q + 8'd1;
      if (abt_done_valid) abort_at_limit_q <= 1'b0;
      if (|abt_aborting && reads_q == READ_LIMIT[7:0]) abort_at_limit_q <= 1'b1;
    end
  end

  wire reducing = since_reduce_q < REDUCE_WINDOW[7:0];
  wire fp8_beat = mov_red_valid && (mov_red_format == MDO_FMT_E4M3 || mov_red_format == MDO_FMT_E5M2);
  wire [MDO_SCHED_COUNT-1:0] done_bit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, 1'b1} << abt_done_sched;

  // register interface
  c_axil_write_together :
  cover property (@(posedge clk) disable iff (!rst_n) axil_aw_take && axil_w_take);
  c_axil_read :
  cover property (@(posedge clk) disable iff (!rst_n) axil_ar_take);

  // memory manager
  c_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) reads_q == READ_LIMIT[7:0]);
  c_read_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && read_open_q && m_axi_rid != read_id_q);
  c_write_burst_16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && m_axi_awlen == 8'd15);
  c_write_partial_strobes :
  cover property (@(posedge clk) disable iff (!rst_n) w_take && m_axi_wstrb != '1 && m_axi_wstrb != '0);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && m_axi_rresp == RESP_SLVERR);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && m_axi_rresp == RESP_DECERR);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && m_axi_bresp == RESP_SLVERR);
  c_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && m_axi_bresp == RESP_DECERR);

  // work requests and completions
  c_wr_send_inline :
  cover property (@(posedge clk) disable iff (!rst_n) wr_take && wr_opcode == MDO_WR_SEND_INLINE);
  c_wr_rdma_read :
  cover property (@(posedge clk) disable iff (!rst_n) wr_take && wr_opcode == MDO_WR_RDMA_READ);
  c_wr_rdma_write :
  cover property (@(posedge clk) disable iff (!rst_n) wr_take && wr_opcode == MDO_WR_RDMA_WRITE);
  c_ctl_ahead_of_wr :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_count_q > inline_count_q);
  c_wr_ahead_of_ctl :
  cover property (@(posedge clk) disable iff (!rst_n) inline_count_q > ctl_count_q);
  c_cpl_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && cpl_status != MDO_CPL_STATUS_OK);
  c_cpl_unknown_tag :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && !tag_out_q[cpl_tag]);
  c_bulk_tags_all_out :
  cover property (@(posedge clk) disable iff (!rst_n) bulk_tags_out == BULK_TAGS[8:0]);
  c_wr_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) xp_cnt_timeout);
  c_rxd_multi_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rxd_take && !s_axis_rxd_tlast);
  c_rxd_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_rxd_tvalid && !s_axis_rxd_tready);

  // control messages sent
  c_out_snd_rdy :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_SND_RDY);
  c_out_rcv_rdy_specific :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_out_take && out_type == MDO_MSG_RCV_RDY && !out_any_source && !out_any_tag);
  c_out_rcv_rdy_any_source :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_out_take && out_type == MDO_MSG_RCV_RDY && out_any_source);
  c_out_rcv_rdy_any_tag :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_out_take && out_type == MDO_MSG_RCV_RDY && out_any_tag);
  c_out_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_ACK);
  c_out_fin :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_FIN);
  c_out_fin_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_FIN_ACK);
  c_out_rcv_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_RCV_CANCEL);

  // control messages received
  c_in_snd_rdy :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_SND_RDY);
  c_in_rcv_rdy_specific :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in_take && in_type == MDO_MSG_RCV_RDY && !in_any_source && !in_any_tag);
  c_in_rcv_rdy_wildcard :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in_take && in_type == MDO_MSG_RCV_RDY && (in_any_source || in_any_tag));
  c_in_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_ACK);
  c_in_fin :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_FIN);
  c_in_fin_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_FIN_ACK);
  c_in_rcv_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_RCV_CANCEL);

  // protocol races and drops
  c_repeated_announcement :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_announce && in_repeat);
  c_ack_after_slot_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_ACK && in_rcv_reused);
  c_fin_after_slot_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_FIN && in_snd_reused);
  c_fin_ack_after_slot_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in_take && in_type == MDO_MSG_FIN_ACK && in_rcv_reused);
  c_stale_drop_send :
  cover property (@(posedge clk) disable iff (!rst_n) snd_cnt_stale);
  c_stale_drop_receive :
  cover property (@(posedge clk) disable iff (!rst_n) rcv_cnt_stale);
  c_unmatched_drop_send :
  cover property (@(posedge clk) disable iff (!rst_n) snd_cnt_unmatched);
  c_unmatched_drop_receive :
  cover property (@(posedge clk) disable iff (!rst_n) rcv_cnt_unmatched);
  c_wildcard_before_specific :
  cover property (@(posedge clk) disable iff (!rst_n) wild_wins);

  // generations of an earlier INCARNATION in announcements
  c_snd_rdy_earlier_incarnation :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_out_take && out_type == MDO_MSG_SND_RDY && out_snd_earlier);
  c_ack_earlier_incarnation :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_out_take && out_type == MDO_MSG_ACK && out_snd_earlier);
  c_ack_hint_earlier_incarnation :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_in_take && in_type == MDO_MSG_ACK && in_rcv_earlier);

  // commands, handles and rings
  c_cmd_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_take);
  c_cmd_run :
  cover property (@(posedge clk) disable iff (!rst_n) run_take);
  c_cmd_unload :
  cover property (@(posedge clk) disable iff (!rst_n) hq_unload_valid && ldr_unload_ready);
  c_cmd_abort :
  cover property (@(posedge clk) disable iff (!rst_n) hq_abort_valid);
  c_load_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      ldr_load_done_valid && ldr_load_done_error != MDO_ERR_NONE && ldr_load_done_error != MDO_ERR_FETCH);
  c_load_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n) ldr_load_done_valid && ldr_load_done_error == MDO_ERR_FETCH);
  c_rerun_without_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) run_take && ran_q[hq_run_handle]);
  c_epoch_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_rewrite_valid && ldr_rewrite_ready);
  c_run_done :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_run_done_valid);
  c_cq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) hq_cq_tail == 16'd0 && $past(hq_cq_tail) != 16'd0);
  c_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) hq_cnt_interrupt);
  c_fatal_sq_read :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(hq_fatal) && hq_fatal_cause == MDO_FATAL_SQ_READ);
  c_fatal_cq_write :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(hq_fatal) && hq_fatal_cause == MDO_FATAL_CQ_WRITE);
  c_fatal_irq_write :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(hq_fatal) && hq_fatal_cause == MDO_FATAL_IRQ_WRITE);

  // execution
  c_vertex_no_successor :
  cover property (@(posedge clk) disable iff (!rst_n) ldr_vtx_wr_valid && ldr_vtx_wr_edge_count == '0);
  c_vertex_4096_successors :
  cover property (@(posedge clk) disable iff (!rst_n)
      ldr_vtx_wr_valid && ldr_vtx_wr_edge_count == WIDE_FANOUT[MDO_ECOUNT_W-1:0]);
  c_release_walk_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_release_valid && walk_count_q == WIDE_FANOUT[15:0] - 16'd1);
  c_limit_refill_send :
  cover property (@(posedge clk) disable iff (!rst_n) send_opens && refill);
  c_limit_refill_receive :
  cover property (@(posedge clk) disable iff (!rst_n) receive_opens && refill);
  c_send_share :
  cover property (@(posedge clk) disable iff (!rst_n) share_run_ends[0]);
  c_receive_share :
  cover property (@(posedge clk) disable iff (!rst_n) share_run_ends[1]);
  c_rdma_share :
  cover property (@(posedge clk) disable iff (!rst_n) share_run_ends[2]);
  c_local_pick_other_schedule :
  cover property (@(posedge clk) disable iff (!rst_n)
      dsp_local_valid && mov_dsp_ready && local_seen_q &&
      dsp_local_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] != local_sched_q);

  // errors and abort
  c_abort_axi_read :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_AXI_READ);
  c_abort_axi_write :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_AXI_WRITE);
  c_abort_transport :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_TRANSPORT);
  c_abort_wr_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_WR_TIMEOUT);
  c_abort_run_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_RUN_TIMEOUT);
  c_abort_index_full :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_INDEX_FULL);
  c_abort_host :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_HOST_ABORT);
  c_abort_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abt_done_error == MDO_ERR_TRUNCATED);
  c_abort_beside_running :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && (rsv_busy & ~done_bit) != '0);
  c_aborting_with_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) |abt_aborting && reads_q == READ_LIMIT[7:0]);
  c_abort_done_after_read_limit :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid && abort_at_limit_q);
  c_read_slverr_mid_reduction :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && m_axi_rresp == RESP_SLVERR && reducing);
  c_write_slverr_mid_reduction :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && m_axi_bresp == RESP_SLVERR && reducing);

  // FP8 reductions, COE-A only
  generate
    if (VARIANT == MDO_VARIANT_A) begin : g_fp8
      c_reduce_fp8_plain :
      cover property (@(posedge clk) disable iff (!rst_n) fp8_beat && !mov_red_saturate);
      c_reduce_fp8_saturate :
      cover property (@(posedge clk) disable iff (!rst_n) fp8_beat && mov_red_saturate);
    end
  endgenerate

  // reset
  c_reset_with_reads_out :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(reads_q) != 8'd0);
  c_access_at_release :
  cover property (@(posedge clk) rst_n && !$past(rst_n, 2) && (s_axil_awvalid || s_axil_arvalid));

endmodule

bind mdo_coe_top mdo_top_cover #(
    .VARIANT(VARIANT)
) u_top_cover (
    .*
);
