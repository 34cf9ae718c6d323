// Receive transfer words, piece sequencer and operand prefetch

module mdo_recv_xfer (
    clk,
    rst_n,
    abt_aborting,
    xfer_post_valid,
    xfer_post_slot,
    xfer_post_run,
    dsp_rcv_desc,
    xfer_write,
    xfer_slot,
    xfer_addr,
    xfer_length,
    xfer_peer,
    issue_pick_valid,
    issue_pick_slot,
    issue_pick_take,
    drop_valid,
    drop_chunk,
    release_valid,
    release_slot,
    end_valid,
    end_ready,
    end_slot,
    end_issued,
    issue_active,
    issue_sched,
    issue_chunk_req,
    issue_free_valid,
    pf_free_valid,
    pf_req_room,
    pf_busy,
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
    rcv_chunk_valid,
    mov_chunk_ready,
    mov_chunk_id,
    rcv_chunk_sched,
    rcv_chunk_addr,
    rcv_chunk_bytes,
    rcv_chunk_free_valid,
    rcv_chunk_free_id,
    mov_chunk_open,
    rcv_chunk_hold
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam DESC_BODY_W = MDO_SCHED_W + 1 + MDO_FMT_W + MDO_ROP_W + 1 + 2 * MDO_ADDR_W;
  localparam DESC_WORD_W = MDO_RUN_W + DESC_BODY_W;
  localparam XFER_WORD_W = MDO_ADDR_W + MDO_LEN_W + MDO_PEER_W;
  localparam GROUP_COUNT = 4;
  localparam GROUP_W = 2;
  localparam LEAD_WAIT_W = 5;
  localparam LEAD_PATIENCE = 31;

  input wire clk;
  input wire rst_n;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire xfer_post_valid;
  input wire [MDO_SLOT_W-1:0] xfer_post_slot;
  input wire [MDO_RUN_W-1:0] xfer_post_run;
  input wire [MDO_DSC_W-1:0] dsp_rcv_desc;
  input wire xfer_write;
  input wire [MDO_SLOT_W-1:0] xfer_slot;
  input wire [MDO_ADDR_W-1:0] xfer_addr;
  input wire [MDO_LEN_W-1:0] xfer_length;
  input wire [MDO_PEER_W-1:0] xfer_peer;
  input wire issue_pick_valid;
  input wire [MDO_SLOT_W-1:0] issue_pick_slot;
  output wire issue_pick_take;
  input wire drop_valid;
  input wire [MDO_CHUNK_W-1:0] drop_chunk;
  input wire release_valid;
  input wire [MDO_SLOT_W-1:0] release_slot;
  output wire end_valid;
  input wire end_ready;
  output wire [MDO_SLOT_W-1:0] end_slot;
  output wire [MDO_SLOT_W-1:0] end_issued;
  output wire issue_active;
  output wire [MDO_SCHED_W-1:0] issue_sched;
  output wire issue_chunk_req;
  output wire issue_free_valid;
  output wire pf_free_valid;
  output wire pf_req_room;
  output wire [MDO_SCHED_COUNT-1:0] pf_busy;
  output wire rcv_rd_valid;
  input wire xp_rcv_rd_ready;
  output wire [MDO_PEER_W-1:0] rcv_rd_peer;
  output wire [MDO_SCHED_W-1:0] rcv_rd_sched;
  output wire [MDO_SLOT_W-1:0] rcv_rd_slot;
  output wire [63:0] rcv_rd_remote_addr;
  output wire [63:0] rcv_rd_local_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_rd_bytes;
  output wire rcv_rd_reduce;
  output wire [MDO_CHUNK_W-1:0] rcv_rd_chunk;
  output wire [MDO_FMT_W-1:0] rcv_rd_format;
  output wire [MDO_ROP_W-1:0] rcv_rd_operator;
  output wire rcv_rd_saturate;
  output wire [MDO_RUN_W-1:0] rcv_rd_run;
  output wire rcv_chunk_valid;
  input wire mov_chunk_ready;
  input wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  output wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  output wire [63:0] rcv_chunk_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  output wire rcv_chunk_free_valid;
  output wire [MDO_CHUNK_W-1:0] rcv_chunk_free_id;
  input wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open;
  output wire [MDO_CHUNK_COUNT-1:0] rcv_chunk_hold;

  // Descriptor fields kept for the sequencer
  wire [MDO_SCHED_W-1:0] dsc_sched = dsp_rcv_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  wire [MDO_OPC_W-1:0] dsc_opcode = dsp_rcv_desc[MDO_DSC_OPCODE_LSB+:MDO_OPC_W];
  wire [MDO_FMT_W-1:0] dsc_format = dsp_rcv_desc[MDO_DSC_FORMAT_LSB+:MDO_FMT_W];
  wire [MDO_ROP_W-1:0] dsc_operator = dsp_rcv_desc[MDO_DSC_OPERATOR_LSB+:MDO_ROP_W];
  wire dsc_saturate = dsp_rcv_desc[MDO_DSC_SATURATE_BIT];
  wire [MDO_LEN_W-1:0] dsc_length = dsp_rcv_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W];
  wire [MDO_ADDR_W-1:0] dsc_addr_a = dsp_rcv_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W];
  wire [MDO_ADDR_W-1:0] dsc_addr_b = dsp_rcv_desc[MDO_DSC_ADDR_B_LSB+:MDO_ADDR_W];
  wire dsc_reduce = (dsc_opcode == MDO_OPC_RECV_REDUCE);

  // Transfer words

  // Write the descriptor word in the cycle after the post, from flops.
  reg desc_write_q;
  reg [MDO_SLOT_W-1:0] desc_slot_q;
  reg [DESC_WORD_W-1:0] desc_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_write_q <= 1'b0;
    end else begin
      desc_write_q <= xfer_post_valid;
    end
  end

  always @(posedge clk) begin
    if (xfer_post_valid) begin
      desc_slot_q <= xfer_post_slot;
      desc_word_q <= {
        xfer_post_run,
        dsc_sched,
        dsc_reduce,
        dsc_format,
        dsc_operator,
        dsc_saturate,
        dsc_addr_a,
        dsc_addr_b
      };
    end
  end

  wire issue_read;
  wire [MDO_SLOT_W-1:0] issue_read_slot;
  wire issue_grant = issue_read & ~desc_write_q & ~xfer_write;
  wire [DESC_WORD_W-1:0] desc_rdata;
  wire [XFER_WORD_W-1:0] xfer_rdata;

  mdo_ram_sp #(
      .WIDTH (DESC_WORD_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_desc (
      .clk(clk),
      .ram_en(desc_write_q | issue_grant),
      .ram_we(desc_write_q),
      .ram_addr(desc_write_q ? desc_slot_q : issue_read_slot),
      .ram_wdata(desc_word_q),
      .ram_rdata(desc_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (XFER_WORD_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_xfer (
      .clk(clk),
      .ram_en(xfer_write | issue_grant),
      .ram_we(xfer_write),
      .ram_addr(xfer_write ? xfer_slot : issue_read_slot),
      .ram_wdata({xfer_addr, xfer_length, xfer_peer}),
      .ram_rdata(xfer_rdata)
  );

  wire issue_chunk_grant;
  wire [MDO_SCHED_W-1:0] issue_chunk_sched;
  wire [MDO_ADDR_W-1:0] issue_chunk_addr;
  wire [MDO_PIECE_BYTES_W:0] issue_chunk_bytes;
  wire [MDO_CHUNK_W-1:0] issue_free_id;
  wire issue_free_next;
  wire pf_lookup_wait;
  wire pf_lookup_have;
  wire [MDO_CHUNK_W-1:0] pf_lookup_id;
  wire pf_consume;
  wire pf_release;
  wire pf_chunk_req;
  wire pf_chunk_grant;
  wire [MDO_SCHED_W-1:0] pf_chunk_sched;
  wire [MDO_ADDR_W-1:0] pf_chunk_addr;
  wire [MDO_PIECE_BYTES_W:0] pf_chunk_bytes;
  wire [MDO_CHUNK_W-1:0] pf_free_id;

  mdo_recv_issue u_issue_seq (
      .clk(clk),
      .rst_n(rst_n),
      .abt_aborting(abt_aborting),
      .pick_valid(issue_pick_valid),
      .pick_slot(issue_pick_slot),
      .pick_take(issue_pick_take),
      .sw_read(issue_read),
      .sw_read_slot(issue_read_slot),
      .sw_grant(issue_grant),
      .sw_run(desc_rdata[DESC_BODY_W+:MDO_RUN_W]),
      .sw_sched(desc_rdata[DESC_BODY_W-1-:MDO_SCHED_W]),
      .sw_peer(xfer_rdata[MDO_PEER_W-1:0]),
      .sw_reduce(desc_rdata[DESC_BODY_W-MDO_SCHED_W-1]),
      .sw_format(desc_rdata[DESC_BODY_W-MDO_SCHED_W-2-:MDO_FMT_W]),
      .sw_operator(desc_rdata[2*MDO_ADDR_W+1+:MDO_ROP_W]),
      .sw_saturate(desc_rdata[2*MDO_ADDR_W]),
      .sw_operand_addr(desc_rdata[MDO_ADDR_W+:MDO_ADDR_W]),
      .sw_local_addr(desc_rdata[MDO_ADDR_W-1:0]),
      .sw_remote_addr(xfer_rdata[XFER_WORD_W-1-:MDO_ADDR_W]),
      .sw_length(xfer_rdata[MDO_PEER_W+:MDO_LEN_W]),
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
      .rcv_chunk_valid(issue_chunk_req),
      .mov_chunk_ready(issue_chunk_grant),
      .mov_chunk_id(mov_chunk_id),
      .rcv_chunk_sched(issue_chunk_sched),
      .rcv_chunk_addr(issue_chunk_addr),
      .rcv_chunk_bytes(issue_chunk_bytes),
      .rcv_chunk_free_valid(issue_free_valid),
      .rcv_chunk_free_id(issue_free_id),
      .chunk_free_next(issue_free_next),
      .drop_valid(drop_valid),
      .drop_chunk(drop_chunk),
      .pf_lookup_wait(pf_lookup_wait),
      .pf_lookup_have(pf_lookup_have),
      .pf_lookup_id(pf_lookup_id),
      .pf_consume(pf_consume),
      .pf_release(pf_release),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_slot(end_slot),
      .end_issued(end_issued),
      .issue_active(issue_active),
      .issue_sched(issue_sched)
  );

  // Operand prefetch of reduce receives at post

  mdo_recv_prefetch u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .abt_aborting(abt_aborting),
      .pf_req_valid(xfer_post_valid & dsc_reduce),
      .pf_req_room(pf_req_room),
      .pf_req_slot(xfer_post_slot),
      .pf_req_sched(dsc_sched),
      .pf_req_operand_addr(dsc_addr_a),
      .pf_req_local_addr(dsc_addr_b),
      .pf_req_length(dsc_length),
      .pf_chunk_req(pf_chunk_req),
      .pf_chunk_grant(pf_chunk_grant),
      .pf_chunk_sched(pf_chunk_sched),
      .pf_chunk_addr(pf_chunk_addr),
      .pf_chunk_bytes(pf_chunk_bytes),
      .mov_chunk_id(mov_chunk_id),
      .pf_lookup_slot(issue_read_slot),
      .pf_lookup_wait(pf_lookup_wait),
      .pf_lookup_have(pf_lookup_have),
      .pf_lookup_id(pf_lookup_id),
      .pf_consume(pf_consume),
      .pf_release_a_valid(pf_release),
      .pf_release_a_slot(issue_read_slot),
      .pf_release_b_valid(release_valid),
      .pf_release_b_slot(release_slot),
      .pf_free_hold(issue_free_next),
      .pf_free_valid(pf_free_valid),
      .pf_free_id(pf_free_id),
      .pf_busy(pf_busy)
  );

  // Share the chunk port: a request keeps the port until it is taken.
  reg  chunk_owner_q;
  reg  chunk_locked_q;
  wire chunk_owner = chunk_locked_q ? chunk_owner_q : ~issue_chunk_req & pf_chunk_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_locked_q <= 1'b0;
      chunk_owner_q  <= 1'b0;
    end else begin
      chunk_locked_q <= rcv_chunk_valid & ~mov_chunk_ready;
      chunk_owner_q  <= chunk_owner;
    end
  end

  assign rcv_chunk_valid = chunk_owner ? pf_chunk_req : issue_chunk_req;
  assign rcv_chunk_sched = chunk_owner ? pf_chunk_sched : issue_chunk_sched;
  assign rcv_chunk_addr = chunk_owner ? pf_chunk_addr : issue_chunk_addr;
  assign rcv_chunk_bytes = chunk_owner ? pf_chunk_bytes : issue_chunk_bytes;
  assign issue_chunk_grant = ~chunk_owner & mov_chunk_ready;
  assign pf_chunk_grant = chunk_owner & mov_chunk_ready;
  assign rcv_chunk_free_valid = issue_free_valid | pf_free_valid;
  assign rcv_chunk_free_id = issue_free_valid ? issue_free_id : pf_free_id;

  // Lead pieces

  // The pieces that take prefetched chunks are issued at once, while the
  // operand read of the first piece after them starts only now. Their
  // responses are held at the port until that operand (the anchor) is in,
  // because a stream started earlier would stall for most of a memory latency
  // at the anchor. A receive with no anchor, or one whose sequencer makes no
  // progress for LEAD_PATIENCE cycles (no chunk or no bulk credit), drops its
  // hold, so a full buffer or an empty credit pool never waits on a hold.
  reg [MDO_CHUNK_COUNT-1:0] lead_pending_q;
  reg [LEAD_WAIT_W-1:0] lead_wait_q;
  reg [GROUP_COUNT-1:0] group_valid_q;
  reg [GROUP_COUNT-1:0] group_settle_q;
  reg [GROUP_COUNT-1:0] group_armed_q;
  reg [MDO_CHUNK_W-1:0] group_anchor_q[0:GROUP_COUNT-1];
  reg [MDO_CHUNK_COUNT-1:0] group_member_q[0:GROUP_COUNT-1];

  wire lead_any = |lead_pending_q;
  wire anchor_take = issue_chunk_grant & lead_any;
  wire lead_progress = pf_consume | issue_chunk_grant | (rcv_rd_valid & xp_rcv_rd_ready);
  wire lead_drop = (end_valid & end_ready) | (lead_wait_q == LEAD_PATIENCE[LEAD_WAIT_W-1:0]);

  // count cycles without progress while lead chunks wait for their anchor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_wait_q <= {LEAD_WAIT_W{1'b0}};
    end else if (!lead_any || lead_progress || lead_drop) begin
      lead_wait_q <= {LEAD_WAIT_W{1'b0}};
    end else begin
      lead_wait_q <= lead_wait_q + 1'b1;
    end
  end

  // pick a free group
  reg [GROUP_W-1:0] group_free;
  reg group_found;
  integer g;
  always @(*) begin
    group_free  = {GROUP_W{1'b0}};
    group_found = 1'b0;
    for (g = GROUP_COUNT - 1; g >= 0; g = g - 1) begin
      if (!group_valid_q[g]) begin
        group_free  = g[GROUP_W-1:0];
        group_found = 1'b1;
      end
    end
  end

  // collect lead chunks and hand them to a group at the anchor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_pending_q <= {MDO_CHUNK_COUNT{1'b0}};
    end else if (anchor_take || lead_drop) begin
      lead_pending_q <= {MDO_CHUNK_COUNT{1'b0}};
    end else if (pf_consume) begin
      lead_pending_q[pf_lookup_id] <= 1'b1;
    end
  end

  // Release a group once its anchor chunk opens. The open flag of a chunk
  // just granted still shows its last use for two cycles, so a new group
  // waits that long before it looks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= {GROUP_COUNT{1'b0}};
      group_settle_q <= {GROUP_COUNT{1'b0}};
      group_armed_q <= {GROUP_COUNT{1'b0}};
    end else begin
      for (g = 0; g < GROUP_COUNT; g = g + 1) begin
        if (group_armed_q[g] && mov_chunk_open[group_anchor_q[g]]) begin
          group_valid_q[g] <= 1'b0;
          group_armed_q[g] <= 1'b0;
        end
        if (group_settle_q[g]) begin
          group_settle_q[g] <= 1'b0;
          group_armed_q[g]  <= 1'b1;
        end
      end
      if (anchor_take && group_found) begin
        group_valid_q[group_free]  <= 1'b1;
        group_settle_q[group_free] <= 1'b1;
        group_armed_q[group_free]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (anchor_take && group_found) begin
      group_anchor_q[group_free] <= mov_chunk_id;
      group_member_q[group_free] <= lead_pending_q;
    end
  end

  // held chunks
  reg [MDO_CHUNK_COUNT-1:0] group_held;
  always @(*) begin
    group_held = {MDO_CHUNK_COUNT{1'b0}};
    for (g = 0; g < GROUP_COUNT; g = g + 1) begin
      if (group_valid_q[g]) begin
        group_held = group_held | group_member_q[g];
      end
    end
  end

  assign rcv_chunk_hold = lead_pending_q | group_held;

endmodule
