// Operand mover write engine

module mdo_mover_write (
    clk,
    rst_n,
    wr_enable,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    rxd_tag_any,
    rxd_tag_id,
    rxd_tag_want,
    rxd_tag_alloc,
    rxd_tag_poison,
    xp_rxd_valid,
    xp_rxd_data,
    xp_rxd_addr,
    xp_rxd_bytes,
    xp_rxd_sched,
    xp_rxd_owner,
    xp_rxd_id,
    rxd_plain_valid,
    rxd_plain_poison,
    rxd_plain_ready,
    red_burst_valid,
    red_burst_take,
    red_burst_tag,
    red_burst_addr,
    red_burst_bytes,
    red_beat_valid,
    red_beat_ready,
    red_beat_data,
    red_beat_poison,
    copy_burst_valid,
    copy_burst_take,
    copy_burst_addr,
    copy_burst_bytes,
    copy_sched,
    copy_beat_valid,
    copy_beat_ready,
    copy_beat_data,
    copy_b_valid,
    copy_b_error,
    hq_wr_req_valid,
    mov_hq_wr_req_ready,
    hq_wr_req_addr,
    hq_wr_req_bytes,
    hq_wr_valid,
    mov_hq_wr_ready,
    hq_wr_data,
    hq_wr_strb,
    mov_hq_wr_done_valid,
    mov_hq_wr_done_error,
    mov_wdone_valid,
    mov_wdone_owner,
    mov_wdone_id,
    mov_wdone_error,
    wr_err_valid,
    wr_err_sched,
    tag_busy,
    tag_owned,
    tag_sched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam TAG_COUNT = 64;
  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam SRC_W = 2;
  localparam SRC_RED = 2'd0;
  localparam SRC_PLAIN = 2'd1;
  localparam SRC_COPY = 2'd2;
  localparam SRC_HQ = 2'd3;
  localparam AW_W = MDO_AXI_ID_W + MDO_ADDR_W + MDO_CHUNK_BEAT_W;
  localparam W_W = MDO_BEAT_W + MDO_STRB_W + 1;
  localparam HQ_REQ_W = MDO_ADDR_W + BYTES_W;
  localparam HQ_DEPTH = 16;

  input wire clk;
  input wire rst_n;
  input wire wr_enable;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [MDO_AXI_ID_W-1:0] m_axi_awid;
  output wire [MDO_ADDR_W-1:0] m_axi_awaddr;
  output wire [MDO_AXI_LEN_W-1:0] m_axi_awlen;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [MDO_BEAT_W-1:0] m_axi_wdata;
  output wire [MDO_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [MDO_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire rxd_tag_any;
  output reg [MDO_AXI_ID_W-1:0] rxd_tag_id;
  input wire rxd_tag_want;
  input wire rxd_tag_alloc;
  input wire rxd_tag_poison;
  input wire xp_rxd_valid;
  input wire [MDO_BEAT_W-1:0] xp_rxd_data;
  input wire [MDO_ADDR_W-1:0] xp_rxd_addr;
  input wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  input wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  input wire xp_rxd_owner;
  input wire [MDO_SLOT_W-1:0] xp_rxd_id;
  input wire rxd_plain_valid;
  input wire rxd_plain_poison;
  output wire rxd_plain_ready;
  input wire red_burst_valid;
  output wire red_burst_take;
  input wire [MDO_AXI_ID_W-1:0] red_burst_tag;
  input wire [MDO_ADDR_W-1:0] red_burst_addr;
  input wire [MDO_PIECE_BYTES_W:0] red_burst_bytes;
  input wire red_beat_valid;
  output wire red_beat_ready;
  input wire [MDO_BEAT_W-1:0] red_beat_data;
  input wire red_beat_poison;
  input wire copy_burst_valid;
  output wire copy_burst_take;
  input wire [MDO_ADDR_W-1:0] copy_burst_addr;
  input wire [MDO_PIECE_BYTES_W:0] copy_burst_bytes;
  input wire [MDO_SCHED_W-1:0] copy_sched;
  input wire copy_beat_valid;
  output wire copy_beat_ready;
  input wire [MDO_BEAT_W-1:0] copy_beat_data;
  output reg copy_b_valid;
  output reg copy_b_error;
  input wire hq_wr_req_valid;
  output wire mov_hq_wr_req_ready;
  input wire [MDO_ADDR_W-1:0] hq_wr_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] hq_wr_req_bytes;
  input wire hq_wr_valid;
  output wire mov_hq_wr_ready;
  input wire [MDO_BEAT_W-1:0] hq_wr_data;
  input wire [MDO_STRB_W-1:0] hq_wr_strb;
  output reg mov_hq_wr_done_valid;
  output reg mov_hq_wr_done_error;
  output reg mov_wdone_valid;
  output reg mov_wdone_owner;
  output reg [MDO_SLOT_W-1:0] mov_wdone_id;
  output reg mov_wdone_error;
  output reg wr_err_valid;
  output reg [MDO_SCHED_W-1:0] wr_err_sched;
  output wire [TAG_COUNT-1:0] tag_busy;
  output wire [TAG_COUNT-1:0] tag_owned;
  output wire [TAG_COUNT*MDO_SCHED_W-1:0] tag_sched;

  wire [1:0] hq_req_count_unused;
  wire [4:0] hq_order_count_unused;

  integer i;
  genvar t;

  // write tags
  reg [TAG_COUNT-1:0] busy_q;
  reg [TAG_COUNT-1:0] owned_q;
  reg [TAG_COUNT-1:0] poison_q;
  reg [TAG_COUNT-1:0] hq_done_q;
  reg [TAG_COUNT-1:0] hq_error_q;
  reg [SRC_W-1:0] src_q[0:TAG_COUNT-1];
  reg [MDO_SCHED_W-1:0] sched_q[0:TAG_COUNT-1];
  reg owner_q[0:TAG_COUNT-1];
  reg [MDO_SLOT_W-1:0] id_q[0:TAG_COUNT-1];

  // free tags on offer
  reg low_valid_q;
  reg [MDO_AXI_ID_W-1:0] low_q;
  reg high_valid_q;
  reg [MDO_AXI_ID_W-1:0] high_q;
  reg [TAG_COUNT-1:0] free_mask;
  reg next_any;
  reg [MDO_AXI_ID_W-1:0] next_low;
  reg [MDO_AXI_ID_W-1:0] next_high;

  // burst in progress
  reg w_busy_q;
  reg [SRC_W-1:0] w_src_q;
  reg [MDO_CHUNK_BEAT_W-1:0] w_count_q;
  reg [MDO_CHUNK_BEAT_W-1:0] w_len_q;
  reg [6:0] w_tail_q;
  reg [MDO_AXI_ID_W-1:0] w_tag_q;
  reg w_poison_q;
  reg rr_q;

  reg grant;
  reg [SRC_W-1:0] grant_src;
  reg [MDO_ADDR_W-1:0] grant_addr;
  reg [MDO_PIECE_BYTES_W:0] grant_bytes;
  reg [MDO_AXI_ID_W-1:0] grant_tag;
  reg grant_poison;
  reg beat_valid;
  reg [MDO_BEAT_W-1:0] beat_data;
  reg [MDO_STRB_W-1:0] beat_strb;
  reg beat_poison;

  wire aw_ready;
  wire w_ready;
  wire [AW_W-1:0] aw_word;
  wire [W_W-1:0] w_word;
  wire hq_req_ready;
  wire hq_req_valid;
  wire [HQ_REQ_W-1:0] hq_req_word;
  wire hq_order_ready;
  wire hq_order_valid;
  wire [MDO_AXI_ID_W-1:0] hq_order_tag;
  wire hq_done_pop = hq_order_valid && hq_done_q[hq_order_tag];
  // Other bursts leave the last free tag to a waiting reduce response, so
  // the two allocations never meet on one tag.
  wire high_any = (low_valid_q && high_valid_q) || (rxd_tag_any && !rxd_tag_want);
  wire [MDO_AXI_ID_W-1:0] high_id = high_valid_q ? high_q : low_q;
  wire [MDO_CHUNK_BEAT_W-1:0] grant_len;
  wire [1:0] grant_len_unused_high;
  wire [6:0] grant_len_unused_low;
  wire active = grant | w_busy_q;
  wire [SRC_W-1:0] cur_src = grant ? grant_src : w_src_q;
  wire [MDO_CHUNK_BEAT_W-1:0] cur_count = grant ? {MDO_CHUNK_BEAT_W{1'b0}} : w_count_q;
  wire [MDO_CHUNK_BEAT_W-1:0] cur_len = grant ? grant_len : w_len_q;
  wire [6:0] cur_tail = grant ? grant_bytes[6:0] : w_tail_q;
  wire [MDO_AXI_ID_W-1:0] cur_tag = grant ? grant_tag : w_tag_q;
  wire cur_poison = grant ? grant_poison : w_poison_q;
  wire cur_last = (cur_count == cur_len);
  wire beat_fire = active && beat_valid && w_ready;
  wire [MDO_STRB_W-1:0] tail_strb;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire b_error = (m_axi_bresp != 2'b00);

  // Offer the lowest free tag to reduce responses and the highest to other
  // bursts. Both offers are picked a cycle ahead from the tags that are
  // neither busy nor on offer, so an allocation takes a registered number.
  assign rxd_tag_any = low_valid_q | high_valid_q;

  always @(*) begin
    rxd_tag_id = low_valid_q ? low_q : high_q;
  end

  always @(*) begin
    free_mask = ~busy_q;
    if (low_valid_q) begin
      free_mask[low_q] = 1'b0;
    end
    if (high_valid_q) begin
      free_mask[high_q] = 1'b0;
    end
    next_any  = |free_mask;
    next_low  = {MDO_AXI_ID_W{1'b0}};
    next_high = {MDO_AXI_ID_W{1'b0}};
    for (i = TAG_COUNT - 1; i >= 0; i = i - 1) begin
      if (free_mask[i]) begin
        next_low = i[MDO_AXI_ID_W-1:0];
      end
    end
    for (i = 0; i < TAG_COUNT; i = i + 1) begin
      if (free_mask[i]) begin
        next_high = i[MDO_AXI_ID_W-1:0];
      end
    end
  end

  // refill the offers that are taken
  wire other_take = grant && (grant_src != SRC_RED);
  wire low_taken = low_valid_q && (rxd_tag_alloc || (other_take && !high_valid_q));
  wire high_taken = high_valid_q && (other_take || (rxd_tag_alloc && !low_valid_q));
  wire low_keep = low_valid_q && !low_taken;
  wire high_keep = high_valid_q && !high_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      low_q <= {MDO_AXI_ID_W{1'b0}};
      high_valid_q <= 1'b0;
      high_q <= {MDO_AXI_ID_W{1'b0}};
    end else begin
      if (!low_keep) begin
        low_valid_q <= next_any;
        low_q <= next_low;
      end
      if (!high_keep) begin
        high_valid_q <= next_any && (low_keep || (next_low != next_high));
        high_q <= next_high;
      end
    end
  end

  // host queue requests
  mdo_fifo #(
      .WIDTH (HQ_REQ_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_hq_req (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(hq_wr_req_valid && wr_enable),
      .fifo_in_ready(hq_req_ready),
      .fifo_in_data({hq_wr_req_addr, hq_wr_req_bytes}),
      .fifo_out_valid(hq_req_valid),
      .fifo_out_ready(grant && (grant_src == SRC_HQ)),
      .fifo_out_data(hq_req_word),
      .fifo_count(hq_req_count_unused)
  );

  assign mov_hq_wr_req_ready = hq_req_ready && wr_enable;

  // Pick the next burst only between bursts. Receive data goes first, and a
  // burst is started only with its first beat at hand. Each source's grant
  // is formed on its own and drives its ready directly, which keeps the
  // readies of the receive and host queue ports short from xp_rxd_valid.
  // A plain response never wants a reduce tag, so any free tag serves it.
  wire grant_open = wr_enable && !w_busy_q && aw_ready && w_ready;
  wire hq_burst_ready = hq_req_valid && hq_wr_valid && hq_order_ready;
  wire plain_take = rxd_plain_valid && rxd_tag_any;
  wire copy_take = copy_burst_valid && high_any && (!rr_q || !hq_burst_ready);
  wire hq_take = hq_burst_ready && high_any;
  wire grant_red = grant_open && red_burst_valid;
  wire grant_plain = grant_open && !red_burst_valid && plain_take;
  wire grant_copy = grant_open && !red_burst_valid && !plain_take && copy_take;
  wire grant_hq = grant_open && !red_burst_valid && !plain_take && !copy_take && hq_take;

  always @(*) begin
    grant = grant_red | grant_plain | grant_copy | grant_hq;
    if (grant_plain) begin
      grant_src = SRC_PLAIN;
    end else if (grant_copy) begin
      grant_src = SRC_COPY;
    end else if (grant_hq) begin
      grant_src = SRC_HQ;
    end else begin
      grant_src = SRC_RED;
    end
  end

  always @(*) begin
    case (grant_src)
      SRC_RED: begin
        grant_addr = red_burst_addr;
        grant_bytes = red_burst_bytes;
        grant_tag = red_burst_tag;
        grant_poison = 1'b0;
      end
      SRC_PLAIN: begin
        grant_addr = xp_rxd_addr;
        grant_bytes = xp_rxd_bytes;
        grant_tag = high_id;
        grant_poison = rxd_plain_poison;
      end
      SRC_COPY: begin
        grant_addr = copy_burst_addr;
        grant_bytes = copy_burst_bytes;
        grant_tag = high_id;
        grant_poison = 1'b0;
      end
      default: begin
        grant_addr = hq_req_word[HQ_REQ_W-1:BYTES_W];
        grant_bytes = hq_req_word[BYTES_W-1:0];
        grant_tag = high_id;
        grant_poison = 1'b0;
      end
    endcase
  end

  assign red_burst_take = grant && (grant_src == SRC_RED);
  assign copy_burst_take = grant && (grant_src == SRC_COPY);

  // current beat
  assign {grant_len_unused_high, grant_len, grant_len_unused_low} = grant_bytes - 1'b1;
  assign tail_strb = (cur_tail == 7'd0) ? {MDO_STRB_W{1'b1}} : ~({MDO_STRB_W{1'b1}} << cur_tail);

  always @(*) begin
    case (cur_src)
      SRC_RED: begin
        beat_valid  = red_beat_valid;
        beat_data   = red_beat_data;
        beat_poison = red_beat_poison | cur_poison;
      end
      SRC_PLAIN: begin
        beat_valid  = xp_rxd_valid;
        beat_data   = xp_rxd_data;
        beat_poison = cur_poison;
      end
      SRC_COPY: begin
        beat_valid  = copy_beat_valid;
        beat_data   = copy_beat_data;
        beat_poison = 1'b0;
      end
      default: begin
        beat_valid  = hq_wr_valid;
        beat_data   = hq_wr_data;
        beat_poison = 1'b0;
      end
    endcase
    if (cur_src == SRC_HQ) begin
      beat_strb = hq_wr_strb;
    end else if (beat_poison) begin
      beat_strb = {MDO_STRB_W{1'b0}};
    end else if (cur_last) begin
      beat_strb = tail_strb;
    end else begin
      beat_strb = {MDO_STRB_W{1'b1}};
    end
  end

  // beat readies, from the burst in progress or the grant
  assign red_beat_ready  = w_ready && (w_busy_q ? (w_src_q == SRC_RED) : grant_red);
  assign rxd_plain_ready = w_ready && (w_busy_q ? (w_src_q == SRC_PLAIN) : grant_plain);
  assign copy_beat_ready = w_ready && (w_busy_q ? (w_src_q == SRC_COPY) : grant_copy);
  assign mov_hq_wr_ready = w_ready && (w_busy_q ? (w_src_q == SRC_HQ) : grant_hq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_busy_q <= 1'b0;
      w_src_q <= SRC_RED;
      w_count_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      w_len_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      w_tail_q <= 7'd0;
      w_tag_q <= {MDO_AXI_ID_W{1'b0}};
      w_poison_q <= 1'b0;
      rr_q <= 1'b0;
    end else begin
      if (grant) begin
        w_src_q <= grant_src;
        w_len_q <= grant_len;
        w_tail_q <= grant_bytes[6:0];
        w_tag_q <= grant_tag;
        w_poison_q <= grant_poison;
        if (grant_src == SRC_COPY) begin
          rr_q <= 1'b1;
        end else if (grant_src == SRC_HQ) begin
          rr_q <= 1'b0;
        end
      end
      if (beat_fire) begin
        w_busy_q  <= !cur_last;
        w_count_q <= cur_count + 1'b1;
      end else if (grant) begin
        w_busy_q  <= 1'b1;
        w_count_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      end
    end
  end

  // address and data channels
  mdo_mover_slice #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(grant),
      .slice_in_ready(aw_ready),
      .slice_in_data({grant_tag, grant_addr, grant_len}),
      .slice_out_valid(m_axi_awvalid),
      .slice_out_ready(m_axi_awready),
      .slice_out_data(aw_word)
  );

  assign m_axi_awid = aw_word[AW_W-1:AW_W-MDO_AXI_ID_W];
  assign m_axi_awaddr = aw_word[MDO_CHUNK_BEAT_W+:MDO_ADDR_W];
  assign m_axi_awlen = {{(MDO_AXI_LEN_W - MDO_CHUNK_BEAT_W) {1'b0}}, aw_word[MDO_CHUNK_BEAT_W-1:0]};

  mdo_mover_slice #(
      .WIDTH(W_W)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(beat_fire),
      .slice_in_ready(w_ready),
      .slice_in_data({cur_last, beat_strb, beat_data}),
      .slice_out_valid(m_axi_wvalid),
      .slice_out_ready(m_axi_wready),
      .slice_out_data(w_word)
  );

  assign m_axi_wlast = w_word[W_W-1];
  assign m_axi_wstrb = w_word[MDO_BEAT_W+:MDO_STRB_W];
  assign m_axi_wdata = w_word[MDO_BEAT_W-1:0];

  // host queue completions in request order
  mdo_fifo #(
      .WIDTH (MDO_AXI_ID_W),
      .DEPTH (HQ_DEPTH),
      .ADDR_W(4)
  ) u_hq_order (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(grant && (grant_src == SRC_HQ)),
      .fifo_in_ready(hq_order_ready),
      .fifo_in_data(grant_tag),
      .fifo_out_valid(hq_order_valid),
      .fifo_out_ready(hq_done_pop),
      .fifo_out_data(hq_order_tag),
      .fifo_count(hq_order_count_unused)
  );

  // tag table
  generate
    for (t = 0; t < TAG_COUNT; t = t + 1) begin : g_tag
      wire alloc_rxd = rxd_tag_alloc && (rxd_tag_id == t);
      wire alloc_grant = grant && (grant_src != SRC_RED) && (grant_tag == t);
      wire b_hit = b_fire && (m_axi_bid == t);
      wire hq_pop = hq_done_pop && (hq_order_tag == t);
      wire poison_hit = beat_fire && beat_poison && (cur_tag == t);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[t] <= 1'b0;
          owned_q[t] <= 1'b0;
          poison_q[t] <= 1'b0;
          hq_done_q[t] <= 1'b0;
          hq_error_q[t] <= 1'b0;
          src_q[t] <= SRC_RED;
          sched_q[t] <= {MDO_SCHED_W{1'b0}};
          owner_q[t] <= 1'b0;
          id_q[t] <= {MDO_SLOT_W{1'b0}};
        end else if (alloc_rxd || alloc_grant) begin
          busy_q[t] <= 1'b1;
          owned_q[t] <= alloc_rxd || (grant_src != SRC_HQ);
          poison_q[t] <= alloc_rxd ? rxd_tag_poison : grant_poison;
          hq_done_q[t] <= 1'b0;
          hq_error_q[t] <= 1'b0;
          src_q[t] <= alloc_rxd ? SRC_RED : grant_src;
          sched_q[t] <= (alloc_rxd || (grant_src == SRC_PLAIN)) ? xp_rxd_sched : copy_sched;
          owner_q[t] <= xp_rxd_owner;
          id_q[t] <= xp_rxd_id;
        end else begin
          if (poison_hit) begin
            poison_q[t] <= 1'b1;
          end
          if (b_hit) begin
            if (src_q[t] == SRC_HQ) begin
              hq_done_q[t]  <= 1'b1;
              hq_error_q[t] <= b_error;
            end else begin
              busy_q[t] <= 1'b0;
            end
          end
          if (hq_pop) begin
            busy_q[t] <= 1'b0;
            hq_done_q[t] <= 1'b0;
          end
        end
      end

      assign tag_sched[t*MDO_SCHED_W+:MDO_SCHED_W] = sched_q[t];
    end
  endgenerate

  assign tag_busy = busy_q;
  assign tag_owned = owned_q;

  // write responses
  assign m_axi_bready = wr_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mov_wdone_valid <= 1'b0;
      mov_wdone_owner <= 1'b0;
      mov_wdone_id <= {MDO_SLOT_W{1'b0}};
      mov_wdone_error <= 1'b0;
      copy_b_valid <= 1'b0;
      copy_b_error <= 1'b0;
      wr_err_valid <= 1'b0;
      wr_err_sched <= {MDO_SCHED_W{1'b0}};
      mov_hq_wr_done_valid <= 1'b0;
      mov_hq_wr_done_error <= 1'b0;
    end else begin
      mov_wdone_valid <= b_fire && ((src_q[m_axi_bid] == SRC_RED) || (src_q[m_axi_bid] == SRC_PLAIN));
      mov_wdone_owner <= owner_q[m_axi_bid];
      mov_wdone_id <= id_q[m_axi_bid];
      mov_wdone_error <= b_error || poison_q[m_axi_bid];
      copy_b_valid <= b_fire && (src_q[m_axi_bid] == SRC_COPY);
      copy_b_error <= b_error;
      wr_err_valid <= b_fire && b_error && owned_q[m_axi_bid];
      wr_err_sched <= sched_q[m_axi_bid];
      mov_hq_wr_done_valid <= hq_done_pop;
      mov_hq_wr_done_error <= hq_error_q[hq_order_tag];
    end
  end

endmodule
