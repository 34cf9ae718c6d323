// Send engine pending work and control messages

module mdo_send_drain (
    clk,
    rst_n,
    dr_phase,
    dr_enable,
    dr_queue_valid,
    dr_queue_slot,
    dr_st_read_valid,
    dr_st_write_valid,
    dr_slot,
    dr_st_rdata,
    dr_st_wdata,
    dr_desc_read_valid,
    dr_desc_slot,
    dr_desc_rdata,
    dr_free_valid,
    dr_free_sched,
    dr_hold_slot_valid,
    dr_hold_slot,
    dr_hold_ack,
    dr_hold_announce,
    dr_cancel_valid,
    dr_cancel_slot,
    dr_ctl_loaded,
    snd_ctl_valid,
    xp_snd_ctl_ready,
    snd_ctl_peer,
    snd_ctl_sched,
    snd_ctl_data,
    snd_ctl_run,
    dr_queue_count
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam DW_W = MDO_SDW_W;
  localparam SW_W = MDO_SSW_W;
  localparam HOLD_COUNT = 3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] dr_phase;
  input wire dr_enable;
  input wire dr_queue_valid;
  input wire [MDO_SLOT_W-1:0] dr_queue_slot;
  output wire dr_st_read_valid;
  output wire dr_st_write_valid;
  output wire [MDO_SLOT_W-1:0] dr_slot;
  input wire [SW_W-1:0] dr_st_rdata;
  output reg [SW_W-1:0] dr_st_wdata;
  output wire dr_desc_read_valid;
  output wire [MDO_SLOT_W-1:0] dr_desc_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW_W-1:0] dr_desc_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dr_free_valid;
  output wire [MDO_SCHED_W-1:0] dr_free_sched;
  input wire [HOLD_COUNT-1:0] dr_hold_slot_valid;
  input wire [HOLD_COUNT*MDO_SLOT_W-1:0] dr_hold_slot;
  input wire dr_hold_ack;
  input wire dr_hold_announce;
  input wire dr_cancel_valid;
  input wire [MDO_SLOT_W-1:0] dr_cancel_slot;
  output wire dr_ctl_loaded;
  output wire snd_ctl_valid;
  input wire xp_snd_ctl_ready;
  output wire [MDO_PEER_W-1:0] snd_ctl_peer;
  output wire [MDO_SCHED_W-1:0] snd_ctl_sched;
  output wire [MDO_CTL_DATA_W-1:0] snd_ctl_data;
  output wire [MDO_RUN_W-1:0] snd_ctl_run;
  output wire [MDO_SLOT_W:0] dr_queue_count;

  wire phase_issue = (dr_phase == 2'd0);
  wire phase_desc = (dr_phase == 2'd1);
  wire phase_send = (dr_phase == 2'd2);
  wire phase_start = (dr_phase == 2'd3);

  // ---------------------------------------------------------------
  // Pending queue of slots, one entry per slot that owes a message
  // ---------------------------------------------------------------

  reg [MDO_SLOT_W-1:0] head_q;
  reg [MDO_SLOT_W-1:0] tail_q;
  reg [MDO_SLOT_W:0] count_q;
  reg ctl_valid_q;
  reg start_q;
  reg read_q;
  reg send_q;
  reg requeue_q;
  wire ctl_taken;

  // The RAM spans two macros, so its port is driven from flops and the
  // oldest entry waits in flops ahead of it. A push goes straight to that
  // entry when nothing else is queued. A pop in phase 0 refills it from the
  // RAM in phase 1, in time for the next start. Pushes of the commit stage
  // are written in phase 2 and requeued slots in phase 3.
  reg first_valid_q;
  reg first_from_ram_q;
  reg [MDO_SLOT_W-1:0] first_slot_q;
  reg [MDO_SLOT_W:0] stored_count_q;
  reg defer_push_q;
  reg [MDO_SLOT_W-1:0] defer_slot_q;
  reg queue_en_q;
  reg queue_we_q;
  reg [MDO_SLOT_W-1:0] queue_addr_q;
  reg [MDO_SLOT_W-1:0] queue_wdata_q;
  reg queue_read_q;
  reg queue_fill_q;
  reg [MDO_SLOT_W-1:0] queue_data_q;

  wire [MDO_SLOT_W-1:0] queue_rdata;
  wire [MDO_SLOT_W-1:0] first_slot = first_from_ram_q ? queue_data_q : first_slot_q;

  wire requeue = phase_send & requeue_q;
  wire queue_push = phase_issue & dr_queue_valid;
  wire push = queue_push | requeue;
  wire ctl_free = ~ctl_valid_q | ctl_taken;
  wire start = phase_start & dr_enable & first_valid_q & ctl_free;
  wire pop = phase_issue & start_q;

  // where each push goes
  wire refill_busy = queue_read_q | queue_fill_q;
  wire stored_empty = (stored_count_q == {(MDO_SLOT_W + 1) {1'b0}});
  wire refill = pop & ~stored_empty;
  wire push_first = (queue_push & (~first_valid_q | pop) & stored_empty & ~refill_busy)
      | (requeue & ~first_valid_q & stored_empty & ~refill_busy);
  wire defer_push = queue_push & ~push_first;
  wire write_deferred = defer_push_q;
  wire write_requeue = requeue & ~push_first;
  wire queue_store = defer_push | write_requeue;

  // RAM port, one access a cycle in fixed phases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_push_q <= 1'b0;
      queue_en_q   <= 1'b0;
      queue_we_q   <= 1'b0;
      queue_read_q <= 1'b0;
      queue_fill_q <= 1'b0;
    end else begin
      defer_push_q <= defer_push;
      queue_en_q   <= refill | write_deferred | write_requeue;
      queue_we_q   <= write_deferred | write_requeue;
      queue_read_q <= refill;
      queue_fill_q <= queue_read_q;
    end
  end

  always @(posedge clk) begin
    if (defer_push) begin
      defer_slot_q <= dr_queue_slot;
    end
    queue_addr_q  <= refill ? head_q : tail_q;
    queue_wdata_q <= write_deferred ? defer_slot_q : dr_slot;
    if (queue_fill_q) begin
      queue_data_q <= queue_rdata;
    end
  end

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_queue (
      .clk(clk),
      .ram_en(queue_en_q),
      .ram_we(queue_we_q),
      .ram_addr(queue_addr_q),
      .ram_wdata(queue_wdata_q),
      .ram_rdata(queue_rdata)
  );

  // oldest entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_from_ram_q <= 1'b0;
    end else if (queue_fill_q) begin
      first_valid_q <= 1'b1;
      first_from_ram_q <= 1'b1;
    end else if (push_first) begin
      first_valid_q <= 1'b1;
      first_from_ram_q <= 1'b0;
    end else if (pop) begin
      first_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      first_slot_q <= requeue ? dr_slot : dr_queue_slot;
    end
  end

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {MDO_SLOT_W{1'b0}};
      tail_q <= {MDO_SLOT_W{1'b0}};
      stored_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      count_q <= {(MDO_SLOT_W + 1) {1'b0}};
    end else begin
      if (write_deferred || write_requeue) begin
        tail_q <= tail_q + 1'b1;
      end
      if (refill) begin
        head_q <= head_q + 1'b1;
      end
      if (queue_store && !refill) begin
        stored_count_q <= stored_count_q + 1'b1;
      end else if (refill && !queue_store) begin
        stored_count_q <= stored_count_q - 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign dr_queue_count = count_q;

  // ---------------------------------------------------------------
  // Slot read, message choice and slot write
  // ---------------------------------------------------------------

  reg [MDO_SLOT_W-1:0] slot_q;
  reg [MDO_SLOT_W-1:0] ctl_slot_q;
  reg ctl_announce_q;
  always @(posedge clk) begin
    if (pop) begin
      slot_q <= first_slot;
    end
  end

  assign dr_slot = pop ? first_slot : slot_q;
  assign dr_st_read_valid = pop;

  // read the descriptor at the start, in time for the message register
  assign dr_desc_read_valid = start;
  assign dr_desc_slot = first_slot;

  wire [1:0] word_state = dr_st_rdata[MDO_SSW_STATE_LSB+:2];
  wire [2:0] word_pend = dr_st_rdata[MDO_SSW_PEND_LSB+:3];
  wire word_matched = (word_state == MDO_SST_MATCHED);
  wire word_unmatched = (word_state == MDO_SST_UNMATCHED);

  // Hold back a slot that an op in flight is about to cancel, every matched
  // send while a finish or a walk could still restart it, and every
  // unmatched send while a wildcard answer could still pick it. No message
  // then leaves after the request that cancels or merges it was accepted.
  reg hold_slot;
  reg hold_ctl_slot;
  integer hold_index;
  always @(*) begin
    hold_slot = 1'b0;
    hold_ctl_slot = 1'b0;
    for (hold_index = 0; hold_index < HOLD_COUNT; hold_index = hold_index + 1) begin
      if (dr_hold_slot_valid[hold_index]
          && (dr_hold_slot[hold_index*MDO_SLOT_W+:MDO_SLOT_W] == slot_q)) begin
        hold_slot = 1'b1;
      end
      if (dr_hold_slot_valid[hold_index]
          && (dr_hold_slot[hold_index*MDO_SLOT_W+:MDO_SLOT_W] == ctl_slot_q)) begin
        hold_ctl_slot = 1'b1;
      end
    end
  end

  wire hold = hold_slot | (dr_hold_ack & word_matched) | (dr_hold_announce & word_unmatched);

  // FIN_ACK first
  wire [2:0] pick = hold ? 3'b000 : word_pend[2] ? MDO_SPEND_FIN_ACK :
      word_pend[1] ? MDO_SPEND_ACK : word_pend[0] ? MDO_SPEND_SND_RDY : 3'b000;
  wire [2:0] rest = word_pend & ~pick;
  // A finished send still linked in a matched list is freed by the op that unlinks it.
  wire free = pick[2] & (rest == 3'b000) & (word_state == MDO_SST_DONE)
      & ~dr_st_rdata[MDO_SSW_IN_MATCH_BIT];

  always @(*) begin
    if (free) begin
      dr_st_wdata = {SW_W{1'b0}};
      dr_st_wdata[MDO_SSW_STATE_LSB+:2] = MDO_SST_FREE;
      dr_st_wdata[MDO_SSW_GEN_LSB+8+:MDO_INCARNATION_W] =
          dr_st_rdata[MDO_SSW_GEN_LSB+8+:MDO_INCARNATION_W];
      dr_st_wdata[MDO_SSW_GEN_LSB+:MDO_GEN_COUNT_W] =
          dr_st_rdata[MDO_SSW_GEN_LSB+:MDO_GEN_COUNT_W] + 1'b1;
    end else begin
      dr_st_wdata = dr_st_rdata;
      dr_st_wdata[MDO_SSW_PEND_LSB+:3] = rest;
      dr_st_wdata[MDO_SSW_QUEUED_BIT] = (rest != 3'b000);
    end
  end

  assign dr_st_write_valid = phase_desc & read_q;
  assign dr_free_valid = phase_desc & read_q & free;
  assign dr_free_sched = dr_st_rdata[MDO_SSW_SCHED_LSB+:MDO_SCHED_W];

  // Send ACK and FIN_ACK to the peer in the slot word, which is the
  // requesting peer of a matched send or the peer of a FIN. Under a rank map
  // that changed between loads it can differ from the send's own peer, which
  // gets every SND_RDY.
  wire reply = pick[2] | pick[1];

  // hold the word fields for the message
  reg [2:0] pick_q;
  reg [MDO_GEN_W-1:0] gen_q;
  reg [MDO_SLOT_W-1:0] rslot_q;
  reg [MDO_GEN_W-1:0] rgen_q;
  reg reply_q;
  reg [MDO_PEER_W-1:0] reply_peer_q;
  always @(posedge clk) begin
    if (phase_desc) begin
      pick_q <= pick;
      gen_q <= dr_st_rdata[MDO_SSW_GEN_LSB+:MDO_GEN_W];
      rslot_q <= dr_st_rdata[MDO_SSW_RSLOT_LSB+:MDO_SLOT_W];
      rgen_q <= dr_st_rdata[MDO_SSW_RGEN_LSB+:MDO_GEN_W];
      reply_q <= reply;
      reply_peer_q <= dr_st_rdata[MDO_SSW_PEER_LSB+:MDO_PEER_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      read_q <= 1'b0;
      send_q <= 1'b0;
      requeue_q <= 1'b0;
    end else begin
      start_q <= start;
      read_q  <= pop;
      if (phase_desc) begin
        send_q <= read_q & (pick != 3'b000);
        requeue_q <= read_q & ((rest != 3'b000) & ~free);
      end
    end
  end

  // ---------------------------------------------------------------
  // Control message register
  // ---------------------------------------------------------------

  reg [MDO_CTL_DATA_W-1:0] message;
  always @(*) begin
    message = {MDO_CTL_DATA_W{1'b0}};
    message[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W] = pick_q[2] ? MDO_MSG_FIN_ACK :
        pick_q[1] ? MDO_MSG_ACK : MDO_MSG_SND_RDY;
    message[MDO_MSG_COMM_LSB+:MDO_COMM_W] = dr_desc_rdata[MDO_SDW_COMM_LSB+:MDO_COMM_W];
    message[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W] = dr_desc_rdata[MDO_SDW_SRC_RANK_LSB+:MDO_RANK_W];
    message[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W] = dr_desc_rdata[MDO_SDW_RANK_LSB+:MDO_RANK_W];
    message[MDO_MSG_TAG_LSB+:MDO_TAG_W] = dr_desc_rdata[MDO_SDW_TAG_LSB+:MDO_TAG_W];
    message[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W] = slot_q;
    message[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W] = gen_q;
    if (!pick_q[0]) begin
      message[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W] = rslot_q;
      message[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W]   = rgen_q;
    end
    if (!pick_q[2]) begin
      message[MDO_MSG_LENGTH_LSB+:MDO_LEN_W] = dr_desc_rdata[MDO_SDW_LENGTH_LSB+:MDO_LEN_W];
      message[MDO_MSG_ADDR_LSB+:MDO_ADDR_W]  = dr_desc_rdata[MDO_SDW_ADDR_LSB+:MDO_ADDR_W];
    end
  end

  reg [MDO_PEER_W-1:0] ctl_peer_q;
  reg [MDO_SCHED_W-1:0] ctl_sched_q;
  reg [MDO_RUN_W-1:0] ctl_run_q;
  reg [MDO_CTL_DATA_W-1:0] ctl_data_q;

  // A SND_RDY or ACK in the register is still owed until the transport
  // takes it, because it waits there for control credit. It is offered only
  // while no op in flight could cancel or merge it, and it is withdrawn when
  // a commit cancels it or records it again in the slot word.
  wire ctl_held = ctl_announce_q & (hold_ctl_slot | dr_hold_ack | dr_hold_announce);
  assign ctl_taken = snd_ctl_valid & xp_snd_ctl_ready;
  wire ctl_withdraw = ctl_valid_q & ctl_announce_q & dr_cancel_valid & (dr_cancel_slot == ctl_slot_q)
      & ~ctl_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_q <= 1'b0;
      ctl_announce_q <= 1'b0;
    end else if (phase_send && send_q) begin
      ctl_valid_q <= 1'b1;
      ctl_announce_q <= ~pick_q[2];
    end else if (ctl_taken || ctl_withdraw) begin
      ctl_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (phase_send && send_q) begin
      ctl_data_q  <= message;
      ctl_peer_q  <= reply_q ? reply_peer_q : dr_desc_rdata[MDO_SDW_PEER_LSB+:MDO_PEER_W];
      ctl_sched_q <= dr_desc_rdata[MDO_SDW_SCHED_LSB+:MDO_SCHED_W];
      ctl_run_q   <= dr_desc_rdata[MDO_SDW_RUN_LSB+:MDO_RUN_W];
      ctl_slot_q  <= slot_q;
    end
  end

  assign snd_ctl_valid = ctl_valid_q & ~ctl_held;
  assign dr_ctl_loaded = ctl_valid_q;
  assign snd_ctl_peer  = ctl_peer_q;
  assign snd_ctl_sched = ctl_sched_q;
  assign snd_ctl_data  = ctl_data_q;
  assign snd_ctl_run   = ctl_run_q;

endmodule
