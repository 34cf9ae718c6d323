// Engine feature cover points

module mdo_engine_cover (
    clk,
    rst_n,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awid,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arid,
    m_axi_arlen,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rlast,
    m_axis_wr_tvalid,
    m_axis_wr_tready,
    m_axis_wr_tdata,
    s_axis_cpl_tvalid,
    s_axis_cpl_tready,
    s_axis_cpl_tdata,
    s_axis_ctl_tvalid,
    s_axis_ctl_tready,
    s_axis_ctl_tdata,
    s_axis_rxd_tvalid,
    s_axis_rxd_tready,
    s_axis_rxd_tuser,
    csr_enable,
    csr_incarnation,
    csr_sq_base,
    csr_sq_size,
    csr_sq_tail,
    csr_cq_base,
    csr_cq_size,
    csr_cq_head,
    csr_irq_enable,
    csr_irq_count,
    csr_credit_load,
    csr_bulk_credits,
    hq_sq_head,
    hq_cq_tail,
    hq_fatal,
    hq_cnt_interrupt,
    hq_sched_cfg_valid,
    hq_sched_cfg_handle,
    hq_sched_cfg_weight,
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
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [63:0] m_axi_awaddr;
  input logic [5:0] m_axi_awid;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [5:0] m_axi_bid;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [63:0] m_axi_araddr;
  input logic [5:0] m_axi_arid;
  input logic [7:0] m_axi_arlen;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [5:0] m_axi_rid;
  input logic m_axi_rlast;
  input logic m_axis_wr_tvalid;
  input logic m_axis_wr_tready;
  input logic [255:0] m_axis_wr_tdata;
  input logic s_axis_cpl_tvalid;
  input logic s_axis_cpl_tready;
  input logic [255:0] s_axis_cpl_tdata;
  input logic s_axis_ctl_tvalid;
  input logic s_axis_ctl_tready;
  input logic [511:0] s_axis_ctl_tdata;
  input logic s_axis_rxd_tvalid;
  input logic s_axis_rxd_tready;
  input logic [7:0] s_axis_rxd_tuser;
  input logic csr_enable;
  input logic [3:0] csr_incarnation;
  input logic [63:0] csr_sq_base;
  input logic [3:0] csr_sq_size;
  input logic [15:0] csr_sq_tail;
  input logic [63:0] csr_cq_base;
  input logic [3:0] csr_cq_size;
  input logic [15:0] csr_cq_head;
  input logic csr_irq_enable;
  input logic [7:0] csr_irq_count;
  input logic csr_credit_load;
  input logic [8:0] csr_bulk_credits;
  input logic [15:0] hq_sq_head;
  input logic [15:0] hq_cq_tail;
  input logic hq_fatal;
  input logic hq_cnt_interrupt;
  input logic hq_sched_cfg_valid;
  input logic [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  input logic [MDO_SQE_WEIGHT_W-1:0] hq_sched_cfg_weight;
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
  input logic rsv_cpl_taken_valid;
  input logic [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input logic [MDO_SCHED_COUNT-1:0] abt_aborting;

  localparam int CONTROL_TAGS = 64;
  localparam int BULK_TAGS = 192;
  localparam int FULL_LIMIT = 4096;

  // handshakes
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire wr_take = m_axis_wr_tvalid && m_axis_wr_tready;
  wire cpl_take = s_axis_cpl_tvalid && s_axis_cpl_tready;
  wire ctl_in_take = s_axis_ctl_tvalid && s_axis_ctl_tready;
  wire rxd_take = s_axis_rxd_tvalid && s_axis_rxd_tready;
  wire snd_take = dsp_snd_valid && snd_dsp_ready;
  wire rcv_take = dsp_rcv_valid && rcv_dsp_ready;
  wire rdma_take = dsp_rdma_valid && xp_dsp_ready;
  wire local_take = dsp_local_valid && mov_dsp_ready;

  wire [7:0] wr_opcode = m_axis_wr_tdata[MDO_WR_OPCODE_LSB+:8];
  wire [7:0] wr_tag = m_axis_wr_tdata[MDO_WR_TAG_LSB+:8];
  wire [7:0] cpl_tag = s_axis_cpl_tdata[MDO_CPL_TAG_LSB+:8];
  wire [MDO_MSG_TYPE_W-1:0] in_type = s_axis_ctl_tdata[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire [MDO_GEN_W-1:0] in_snd_gen = s_axis_ctl_tdata[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
  wire [MDO_GEN_W-1:0] in_rcv_gen = s_axis_ctl_tdata[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];

  // Track outstanding work request tags and the bulk credit in use
  logic [255:0] tag_out_q;
  logic [8:0] bulk_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_q <= '0;
      bulk_limit_q <= '0;
    end else begin
      if (cpl_take) tag_out_q[cpl_tag] <= 1'b0;
      if (wr_take) tag_out_q[wr_tag] <= 1'b1;
      if (csr_credit_load) bulk_limit_q <= (csr_bulk_credits > BULK_TAGS[8:0]) ? BULK_TAGS[8:0] : csr_bulk_credits;
    end
  end

  wire [8:0] bulk_tags_out = $countones(tag_out_q[255:CONTROL_TAGS]);

  // Keep the weight and limit of each schedule, and count its transfers
  // handed out and not yet completed or handed back
  logic [MDO_SQE_WEIGHT_W-1:0] weight_q[MDO_SCHED_COUNT];
  logic [MDO_SQE_LIMIT_W-1:0] limit_q[MDO_SCHED_COUNT];
  logic [13:0] transfers_q[MDO_SCHED_COUNT];
  logic [MDO_SCHED_COUNT-1:0] aborting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= '0;
      for (int s = 0; s < MDO_SCHED_COUNT; s++) begin
        weight_q[s] <= '0;
        limit_q[s] <= '0;
        transfers_q[s] <= '0;
      end
    end else begin
      aborting_q <= abt_aborting;
      for (int s = 0; s < MDO_SCHED_COUNT; s++) begin
        automatic int count = int'(transfers_q[s]);
        if (snd_take && dsp_snd_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] == s) count++;
        if (rcv_take && dsp_rcv_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] == s) count++;
        if (rdma_take && dsp_rdma_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] == s) count++;
        if (local_take && dsp_local_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] == s) count++;
        if (rsv_cpl_taken_valid && rsv_cpl_taken_sched == s) count--;
        if (rcv_back_valid && rcv_back_sched == s) count--;
        if (aborting_q[s] && !abt_aborting[s]) transfers_q[s] <= '0;
        else transfers_q[s] <= (count < 0) ? '0 : 14'(count);
        if (hq_sched_cfg_valid && hq_sched_cfg_handle == s) begin
          weight_q[s] <= hq_sched_cfg_weight;
          limit_q[s] <= hq_sched_cfg_limit;
        end
      end
    end
  end

  logic at_limit;

  always_comb begin
    at_limit = 1'b0;
    for (int s = 0; s < MDO_SCHED_COUNT; s++) begin
      if (limit_q[s] != '0 && limit_q[s] < FULL_LIMIT[MDO_SQE_LIMIT_W-1:0] &&
          transfers_q[s] == {1'b0, limit_q[s]})
        at_limit = 1'b1;
    end
  end

  // Follow runs of copies handed to the mover by one schedule
  wire [MDO_SCHED_W-1:0] local_sched = dsp_local_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  logic local_seen_q;
  logic [MDO_SCHED_W-1:0] streak_sched_q;
  logic [3:0] streak_length_q;
  logic streak_after_other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_seen_q <= 1'b0;
      streak_sched_q <= '0;
      streak_length_q <= '0;
      streak_after_other_q <= 1'b0;
    end else if (local_take) begin
      local_seen_q <= 1'b1;
      if (local_seen_q && local_sched == streak_sched_q) begin
        if (streak_length_q != 4'hF) streak_length_q <= streak_length_q + 4'd1;
      end else begin
        streak_sched_q <= local_sched;
        streak_length_q <= 4'd1;
        streak_after_other_q <= local_seen_q;
      end
    end
  end

  wire weighted_streak_ends = local_take && local_seen_q && local_sched != streak_sched_q &&
      streak_after_other_q && streak_length_q >= 4'd2 && weight_q[streak_sched_q] >= 4'd2;

  // Count completions reported to the ring since the last interrupt message
  logic [15:0] unreported_q;
  logic [15:0] cq_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreported_q <= '0;
      cq_tail_q <= '0;
    end else begin
      cq_tail_q <= hq_cq_tail;
      if (hq_cnt_interrupt || !csr_irq_enable) unreported_q <= '0;
      else unreported_q <= unreported_q + (hq_cq_tail - cq_tail_q);
    end
  end

  wire [15:0] irq_threshold = (csr_irq_count == 8'd0) ? 16'd1 : {8'd0, csr_irq_count};

  // Remember where the last completed read of the submission ring ended
  wire [15:0] sq_mask = (16'd1 << csr_sq_size) - 16'd1;
  wire [15:0] cq_mask = (16'd1 << csr_cq_size) - 16'd1;
  wire [63:0] sq_offset = m_axi_araddr - csr_sq_base;
  wire ar_in_sq = csr_sq_size != 4'd0 && m_axi_araddr >= csr_sq_base &&
      sq_offset < (64'd64 << csr_sq_size);
  logic [63:0] sq_read_q;
  logic [15:0] sq_read_end_q[64];
  logic sq_fetched_q;
  logic [15:0] sq_fetch_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_read_q <= '0;
      sq_fetched_q <= 1'b0;
      sq_fetch_end_q <= '0;
    end else begin
      if (r_take && m_axi_rlast && sq_read_q[m_axi_rid]) begin
        sq_read_q[m_axi_rid] <= 1'b0;
        sq_fetched_q <= 1'b1;
        sq_fetch_end_q <= sq_read_end_q[m_axi_rid];
      end
      if (ar_take) begin
        sq_read_q[m_axi_arid] <= ar_in_sq;
        sq_read_end_q[m_axi_arid] <= sq_offset[21:6] + {7'd0, m_axi_arlen, 1'b0} + 16'd2;
      end
    end
  end

  // Note the completion writes waiting for their responses
  wire [63:0] cq_offset = m_axi_awaddr - csr_cq_base;
  wire aw_in_cq = csr_cq_size != 4'd0 && m_axi_awaddr >= csr_cq_base &&
      cq_offset < (64'd32 << csr_cq_size);
  logic [63:0] cq_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_write_q <= '0;
    end else begin
      if (b_take) cq_write_q[m_axi_bid] <= 1'b0;
      if (aw_take) cq_write_q[m_axi_awid] <= aw_in_cq;
    end
  end

  // The host can take an entry and move CQ_HEAD before its write response
  // moves CQ_TAIL, so the ring counts as full only with no completion write
  // outstanding, for 4 cycles in a row to allow for the tail update.
  wire cq_full = csr_cq_size != 4'd0 && cq_write_q == '0 &&
      ((hq_cq_tail + 16'd1) & cq_mask) == (csr_cq_head & cq_mask);
  logic [2:0] cq_full_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cq_full_cycles_q <= '0;
    else if (!cq_full) cq_full_cycles_q <= '0;
    else if (cq_full_cycles_q != 3'd7) cq_full_cycles_q <= cq_full_cycles_q + 3'd1;
  end

  wire [15:0] sq_fetched_ahead = (sq_fetch_end_q - hq_sq_head) & sq_mask;
  wire [15:0] sq_pending = (csr_sq_tail - hq_sq_head) & sq_mask;

  // scheduling
  c_weighted_share :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_streak_ends);
  c_schedule_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) at_limit);

  // host rings and interrupts
  c_interrupt_by_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      hq_cnt_interrupt && !hq_fatal && unreported_q < irq_threshold);
  c_cq_full :
  cover property (@(posedge clk) disable iff (!rst_n) cq_full_cycles_q >= 3'd4);
  c_enable_cleared_with_fetched :
  cover property (@(posedge clk) disable iff (!rst_n)
      !csr_enable && sq_fetched_q && sq_fetched_ahead != '0 && sq_pending != '0);

  // generations of an earlier incarnation
  c_stale_incarnation :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in_take && ((in_type == MDO_MSG_FIN && in_snd_gen[MDO_GEN_W-1-:4] != csr_incarnation) ||
      (in_type == MDO_MSG_FIN_ACK && in_rcv_gen[MDO_GEN_W-1-:4] != csr_incarnation)));

  // transport
  c_control_while_bulk_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_opcode == MDO_WR_SEND_INLINE && bulk_limit_q != '0 && bulk_tags_out >= bulk_limit_q);
  c_rxd_not_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) rxd_take && !tag_out_q[s_axis_rxd_tuser]);

endmodule

bind mdo_coe_top mdo_engine_cover u_engine_cover (.*);
