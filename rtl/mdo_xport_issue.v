// Transport interface work request issue

module mdo_xport_issue (
    clk,
    rst_n,
    issue_enable,
    csr_ctl_credits,
    csr_bulk_credits,
    csr_credit_load,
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
    piece_valid,
    piece_ready,
    piece_write,
    piece_peer,
    piece_sched,
    piece_run,
    piece_context,
    piece_length,
    piece_local_addr,
    piece_remote_addr,
    credit_valid,
    credit_tag,
    free_valid,
    free_tag,
    alloc_valid,
    alloc_tag,
    alloc_owner,
    alloc_sched,
    alloc_run,
    alloc_id,
    alloc_context,
    accept_valid,
    accept_tag,
    accept_owner,
    accept_sched,
    accept_id,
    issue_idle,
    m_axis_wr_tvalid,
    m_axis_wr_tready,
    m_axis_wr_tdata,
    m_axis_ctl_tvalid,
    m_axis_ctl_tready,
    m_axis_ctl_tdata
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam OWNER_RECV = 2'd0;
  localparam OWNER_GET = 2'd1;
  localparam OWNER_PUT = 2'd2;
  localparam OWNER_CTL = 2'd3;
  localparam CTL_POOL = 64;
  localparam BULK_POOL = 192;
  localparam CTL_TAG_W = 6;
  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam CONTEXT_W = MDO_ADDR_W + BYTES_W + 1 + MDO_CHUNK_W + MDO_FMT_W + MDO_ROP_W + 1;
  localparam RDMA_CONTEXT_W = 4;
  localparam WR_BODY_W = 192;
  localparam WR_ENTRY_W = 2 + MDO_SCHED_W + MDO_SLOT_W + WR_BODY_W;

  input wire clk;
  input wire rst_n;
  input wire issue_enable;
  input wire [MDO_CREDIT_W-1:0] csr_ctl_credits;
  input wire [MDO_CREDIT_W-1:0] csr_bulk_credits;
  input wire csr_credit_load;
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
  input wire piece_valid;
  output wire piece_ready;
  input wire piece_write;
  input wire [MDO_PEER_W-1:0] piece_peer;
  input wire [MDO_SCHED_W-1:0] piece_sched;
  input wire [MDO_RUN_W-1:0] piece_run;
  input wire [RDMA_CONTEXT_W-1:0] piece_context;
  input wire [MDO_LEN_W-1:0] piece_length;
  input wire [63:0] piece_local_addr;
  input wire [63:0] piece_remote_addr;
  input wire credit_valid;
  input wire [MDO_WR_TAG_W-1:0] credit_tag;
  input wire free_valid;
  input wire [MDO_WR_TAG_W-1:0] free_tag;
  output wire alloc_valid;
  output wire [MDO_WR_TAG_W-1:0] alloc_tag;
  output wire [1:0] alloc_owner;
  output wire [MDO_SCHED_W-1:0] alloc_sched;
  output wire [MDO_RUN_W-1:0] alloc_run;
  output wire [MDO_SLOT_W-1:0] alloc_id;
  output wire [CONTEXT_W-1:0] alloc_context;
  output wire accept_valid;
  output wire [MDO_WR_TAG_W-1:0] accept_tag;
  output wire [1:0] accept_owner;
  output wire [MDO_SCHED_W-1:0] accept_sched;
  output wire [MDO_SLOT_W-1:0] accept_id;
  output wire issue_idle;
  output wire m_axis_wr_tvalid;
  input wire m_axis_wr_tready;
  output wire [MDO_WR_DATA_W-1:0] m_axis_wr_tdata;
  output wire m_axis_ctl_tvalid;
  input wire m_axis_ctl_tready;
  output wire [MDO_CTL_DATA_W-1:0] m_axis_ctl_tdata;

  reg [6:0] ctl_credit_q;
  reg [6:0] ctl_load_q;
  reg [7:0] bulk_credit_q;
  reg [7:0] bulk_load_q;
  reg [6:0] ctl_fresh_q;
  reg [7:0] bulk_fresh_q;
  reg ctl_last_rcv_q;
  reg bulk_last_rdma_q;
  reg load_q;
  reg [6:0] ctl_clamp_q;
  reg [7:0] bulk_clamp_q;

  wire wr_room;
  wire ctl_room;
  wire wr_out_valid;
  wire [WR_ENTRY_W-1:0] wr_out_entry;
  wire [1:0] wr_count_unused;
  wire [1:0] ctl_count_unused;
  wire ctl_free_valid;
  wire [CTL_TAG_W-1:0] ctl_free_head;
  wire ctl_free_in_ready_unused;
  wire [CTL_TAG_W:0] ctl_free_count_unused;
  wire bulk_free_valid;
  wire [MDO_WR_TAG_W-1:0] bulk_free_head;
  wire bulk_free_in_ready_unused;
  wire [MDO_WR_TAG_W:0] bulk_free_count_unused;
  wire ctl_tag_ready;
  wire bulk_tag_ready;

  // Credits and arbitration

  // The load is applied from a register a cycle after csr_credit_load, so
  // that no ready of the engines depends on it. That cycle issues nothing,
  // so the loaded count is exact.
  assign issue_idle = (ctl_credit_q == ctl_load_q) && (bulk_credit_q == bulk_load_q);
  wire credit_load = load_q & issue_idle;
  wire can_issue = issue_enable & !load_q & wr_room;
  wire can_ctl = can_issue & ctl_room & (ctl_credit_q != 7'd0) & ctl_tag_ready;
  wire can_bulk = can_issue & (bulk_credit_q != 8'd0) & bulk_tag_ready;

  // Steer the payload with selects that agree with the picks whenever one
  // is made but leave out the credit and room terms, so that the readies
  // need not wait for the wide payload fan-out.
  wire select_ctl = can_ctl & (snd_ctl_valid | rcv_ctl_valid);
  wire select_rcv = rcv_ctl_valid & (!snd_ctl_valid | !ctl_last_rcv_q);
  wire select_rd = rcv_rd_valid & (!piece_valid | bulk_last_rdma_q);

  // control ahead of bulk, round-robin inside each class
  wire pick_snd = can_ctl & snd_ctl_valid & !select_rcv;
  wire pick_rcv = can_ctl & select_rcv;
  wire pick_ctl = pick_snd | pick_rcv;
  wire bulk_open = can_bulk & !select_ctl;
  wire pick_rd = bulk_open & select_rd;
  wire pick_piece = bulk_open & piece_valid & !select_rd;
  wire pick_bulk = pick_rd | pick_piece;

  assign xp_snd_ctl_ready = pick_snd;
  assign xp_rcv_ctl_ready = pick_rcv;
  assign xp_rcv_rd_ready = pick_rd;
  assign piece_ready = pick_piece;

  wire [6:0] ctl_clamp = (csr_ctl_credits > CTL_POOL[MDO_CREDIT_W-1:0]) ? CTL_POOL[6:0] : csr_ctl_credits[6:0];
  wire [7:0] bulk_clamp = (csr_bulk_credits > BULK_POOL[MDO_CREDIT_W-1:0]) ? BULK_POOL[7:0] : csr_bulk_credits[7:0];
  wire ctl_return = credit_valid & (credit_tag < CTL_POOL[MDO_WR_TAG_W-1:0]);
  wire bulk_return = credit_valid & !(credit_tag < CTL_POOL[MDO_WR_TAG_W-1:0]);
  wire ctl_free = free_valid & (free_tag < CTL_POOL[MDO_WR_TAG_W-1:0]);
  wire bulk_free = free_valid & !(free_tag < CTL_POOL[MDO_WR_TAG_W-1:0]);

  // update credit counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_credit_q <= 7'd0;
      ctl_load_q <= 7'd0;
      bulk_credit_q <= 8'd0;
      bulk_load_q <= 8'd0;
      ctl_last_rcv_q <= 1'b0;
      bulk_last_rdma_q <= 1'b0;
      load_q <= 1'b0;
      ctl_clamp_q <= 7'd0;
      bulk_clamp_q <= 8'd0;
    end else begin
      load_q <= csr_credit_load;
      if (csr_credit_load) begin
        ctl_clamp_q  <= ctl_clamp;
        bulk_clamp_q <= bulk_clamp;
      end
      if (credit_load) begin
        ctl_credit_q <= ctl_clamp_q;
        ctl_load_q <= ctl_clamp_q;
        bulk_credit_q <= bulk_clamp_q;
        bulk_load_q <= bulk_clamp_q;
      end else begin
        ctl_credit_q  <= ctl_credit_q - {6'd0, pick_ctl} + {6'd0, ctl_return};
        bulk_credit_q <= bulk_credit_q - {7'd0, pick_bulk} + {7'd0, bulk_return};
      end
      if (pick_ctl) begin
        ctl_last_rcv_q <= pick_rcv;
      end
      if (pick_bulk) begin
        bulk_last_rdma_q <= pick_piece;
      end
    end
  end

  // Tag pools

  // Tags are handed out fresh from a counter until each pool has used all of
  // its tags once, then from a queue of returned tags. A completion returns
  // its credit at once, but a deferred completion returns its tag later, so
  // a credit can be left without a tag for a while and the pick waits.
  wire ctl_fresh = (ctl_fresh_q != CTL_POOL[6:0]);
  wire bulk_fresh = (bulk_fresh_q != BULK_POOL[7:0]);
  assign ctl_tag_ready  = ctl_fresh | ctl_free_valid;
  assign bulk_tag_ready = bulk_fresh | bulk_free_valid;

  wire [MDO_WR_TAG_W-1:0] ctl_tag = ctl_fresh ? {1'b0, ctl_fresh_q} : {2'b00, ctl_free_head};
  wire [MDO_WR_TAG_W-1:0] bulk_tag = bulk_fresh ? (bulk_fresh_q + CTL_POOL[7:0]) : bulk_free_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_fresh_q  <= 7'd0;
      bulk_fresh_q <= 8'd0;
    end else begin
      if (pick_ctl && ctl_fresh) begin
        ctl_fresh_q <= ctl_fresh_q + 7'd1;
      end
      if (pick_bulk && bulk_fresh) begin
        bulk_fresh_q <= bulk_fresh_q + 8'd1;
      end
    end
  end

  mdo_fifo #(
      .WIDTH (CTL_TAG_W),
      .DEPTH (CTL_POOL),
      .ADDR_W(CTL_TAG_W)
  ) u_ctl_free (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(ctl_free),
      .fifo_in_ready(ctl_free_in_ready_unused),
      .fifo_in_data(free_tag[CTL_TAG_W-1:0]),
      .fifo_out_valid(ctl_free_valid),
      .fifo_out_ready(pick_ctl & !ctl_fresh),
      .fifo_out_data(ctl_free_head),
      .fifo_count(ctl_free_count_unused)
  );

  mdo_fifo #(
      .WIDTH (MDO_WR_TAG_W),
      .DEPTH (BULK_POOL),
      .ADDR_W(MDO_WR_TAG_W)
  ) u_bulk_free (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(bulk_free),
      .fifo_in_ready(bulk_free_in_ready_unused),
      .fifo_in_data(free_tag),
      .fifo_out_valid(bulk_free_valid),
      .fifo_out_ready(pick_bulk & !bulk_fresh),
      .fifo_out_data(bulk_free_head),
      .fifo_count(bulk_free_count_unused)
  );

  // Work request build

  reg [1:0] owner;
  reg [MDO_SCHED_W-1:0] sched;
  reg [MDO_RUN_W-1:0] run;
  reg [MDO_SLOT_W-1:0] id;
  reg [MDO_WR_TAG_W-1:0] tag;
  reg [7:0] opcode;
  reg [MDO_PEER_W-1:0] peer;
  reg [MDO_LEN_W-1:0] length;
  reg [63:0] local_addr;
  reg [63:0] remote_addr;
  reg [CONTEXT_W-1:0] read_context;

  always @(*) begin
    owner = OWNER_CTL;
    sched = snd_ctl_sched;
    run = snd_ctl_run;
    id = {MDO_SLOT_W{1'b0}};
    tag = ctl_tag;
    opcode = MDO_WR_SEND_INLINE;
    peer = snd_ctl_peer;
    length = MDO_WR_INLINE_BYTES;
    local_addr = 64'd0;
    remote_addr = 64'd0;
    read_context = {CONTEXT_W{1'b0}};
    if (select_ctl) begin
      if (select_rcv) begin
        sched = rcv_ctl_sched;
        run   = rcv_ctl_run;
        peer  = rcv_ctl_peer;
      end
    end else if (select_rd) begin
      owner = OWNER_RECV;
      sched = rcv_rd_sched;
      run = rcv_rd_run;
      id = rcv_rd_slot;
      tag = bulk_tag;
      opcode = MDO_WR_RDMA_READ;
      peer = rcv_rd_peer;
      length = {{(MDO_LEN_W - BYTES_W) {1'b0}}, rcv_rd_bytes};
      local_addr = rcv_rd_local_addr;
      remote_addr = rcv_rd_remote_addr;
      read_context = {
        rcv_rd_local_addr,
        rcv_rd_bytes,
        rcv_rd_reduce,
        rcv_rd_chunk,
        rcv_rd_format,
        rcv_rd_operator,
        rcv_rd_saturate
      };
    end else begin
      owner = piece_write ? OWNER_PUT : OWNER_GET;
      sched = piece_sched;
      run = piece_run;
      id = {{(MDO_SLOT_W - RDMA_CONTEXT_W) {1'b0}}, piece_context};
      tag = bulk_tag;
      opcode = piece_write ? MDO_WR_RDMA_WRITE : MDO_WR_RDMA_READ;
      peer = piece_peer;
      length = piece_length;
      local_addr = piece_local_addr;
      remote_addr = piece_remote_addr;
      read_context = {
        piece_local_addr,
        piece_length[BYTES_W-1:0],
        1'b0,
        {MDO_CHUNK_W{1'b0}},
        {MDO_FMT_W{1'b0}},
        {MDO_ROP_W{1'b0}},
        1'b0
      };
    end
  end

  assign alloc_valid = pick_ctl | pick_bulk;
  assign alloc_tag = tag;
  assign alloc_owner = owner;
  assign alloc_sched = sched;
  assign alloc_run = run;
  assign alloc_id = id;
  assign alloc_context = read_context;

  wire [WR_BODY_W-1:0] wr_body = {remote_addr, local_addr, length, peer, tag, opcode};

  // Output queues

  // A control message enters both queues in one cycle, so the n-th
  // SEND_INLINE and the n-th payload beat leave in the same order.
  mdo_fifo #(
      .WIDTH (WR_ENTRY_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_wr_out (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(alloc_valid),
      .fifo_in_ready(wr_room),
      .fifo_in_data({owner, sched, id, wr_body}),
      .fifo_out_valid(wr_out_valid),
      .fifo_out_ready(m_axis_wr_tready),
      .fifo_out_data(wr_out_entry),
      .fifo_count(wr_count_unused)
  );

  mdo_fifo #(
      .WIDTH (MDO_CTL_DATA_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_ctl_out (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(pick_ctl),
      .fifo_in_ready(ctl_room),
      .fifo_in_data(select_rcv ? rcv_ctl_data : snd_ctl_data),
      .fifo_out_valid(m_axis_ctl_tvalid),
      .fifo_out_ready(m_axis_ctl_tready),
      .fifo_out_data(m_axis_ctl_tdata),
      .fifo_count(ctl_count_unused)
  );

  assign m_axis_wr_tvalid = wr_out_valid;
  assign m_axis_wr_tdata = {{(MDO_WR_DATA_W - WR_BODY_W) {1'b0}}, wr_out_entry[WR_BODY_W-1:0]};

  // acceptance record for the table
  assign accept_valid = wr_out_valid & m_axis_wr_tready;
  assign accept_tag = wr_out_entry[MDO_WR_TAG_LSB+:MDO_WR_TAG_W];
  assign accept_owner = wr_out_entry[WR_ENTRY_W-1-:2];
  assign accept_sched = wr_out_entry[WR_ENTRY_W-3-:MDO_SCHED_W];
  assign accept_id = wr_out_entry[WR_BODY_W+:MDO_SLOT_W];

  wire unused_issue = OWNER_CTL[0] | OWNER_GET[0];

endmodule
