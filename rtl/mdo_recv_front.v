// Receive engine inbound checks and matcher requests

module mdo_recv_front (
    clk,
    rst_n,
    front_enable,
    front_init_done,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rcv_msg_peer,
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
    start_valid,
    start_ready,
    start_slot,
    start_entry,
    start_peer,
    start_send_slot,
    start_send_gen,
    start_src_rank,
    start_tag,
    start_dst_rank,
    start_length,
    start_addr,
    finack_valid,
    finack_ready,
    finack_slot,
    finack_gen,
    finack_send_slot,
    finack_send_gen,
    index_valid,
    index_ready,
    index_op,
    index_key,
    index_slot,
    index_gen,
    index_entry,
    full_valid,
    full_slot,
    full_gen,
    front_busy,
    front_cnt_unmatched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam ENTRY_COUNT = 8;
  localparam ENTRY_W = 3;
  localparam KEY_W = MDO_PEER_W + MDO_SLOT_W + MDO_GEN_W;
  localparam RETIRE_CYCLES = 3'd7;

  // index operations from the slot pipeline
  localparam IDX_INSERT = 2'd1;
  localparam IDX_DELETE = 2'd2;
  localparam IDX_RETIRE = 2'd3;

  // hashed index operations and response tags
  localparam HIX_LOOKUP = 2'd0;
  localparam HIX_INSERT = 2'd1;
  localparam HIX_DELETE = 2'd2;
  localparam HIX_TAG_W = 2 + MDO_GEN_W + MDO_SLOT_W;

  // entry states
  localparam ENT_FREE = 2'd0;
  localparam ENT_WAIT = 2'd1;
  localparam ENT_RETIRE = 2'd2;

  // queued lookup {peer, sslot, sgen, comm, rank, dst, tag, length, addr}
  localparam LOOK_W = KEY_W + MDO_COMM_W + 2 * MDO_RANK_W + MDO_TAG_W + MDO_LEN_W + MDO_ADDR_W;
  localparam MATCH_W = ENTRY_W + MDO_COMM_W + MDO_RANK_W + MDO_TAG_W;
  localparam START_W = MDO_SLOT_W + ENTRY_W;
  localparam FINACK_W = MDO_SLOT_W + MDO_GEN_W + MDO_SLOT_W + MDO_GEN_W;

  input wire clk;
  input wire rst_n;
  input wire front_enable;
  output wire front_init_done;
  input wire xp_rcv_msg_valid;
  output wire rcv_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  input wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;
  output wire rcv_match_valid;
  input wire mat_match_ready;
  output wire [MDO_COMM_W-1:0] rcv_match_comm;
  output wire [MDO_RANK_W-1:0] rcv_match_rank;
  output wire [MDO_TAG_W-1:0] rcv_match_tag;
  output wire [7:0] rcv_match_id;
  input wire mat_decision_valid;
  input wire mat_decision_found;
  input wire [MDO_SLOT_W-1:0] mat_decision_slot;
  input wire [7:0] mat_decision_id;
  output wire start_valid;
  input wire start_ready;
  output wire [MDO_SLOT_W-1:0] start_slot;
  output wire [ENTRY_W-1:0] start_entry;
  output wire [MDO_PEER_W-1:0] start_peer;
  output wire [MDO_SLOT_W-1:0] start_send_slot;
  output wire [MDO_GEN_W-1:0] start_send_gen;
  output wire [MDO_RANK_W-1:0] start_src_rank;
  output wire [MDO_TAG_W-1:0] start_tag;
  output wire [MDO_RANK_W-1:0] start_dst_rank;
  output wire [MDO_LEN_W-1:0] start_length;
  output wire [MDO_ADDR_W-1:0] start_addr;
  output wire finack_valid;
  input wire finack_ready;
  output wire [MDO_SLOT_W-1:0] finack_slot;
  output wire [MDO_GEN_W-1:0] finack_gen;
  output wire [MDO_SLOT_W-1:0] finack_send_slot;
  output wire [MDO_GEN_W-1:0] finack_send_gen;
  input wire index_valid;
  output wire index_ready;
  input wire [1:0] index_op;
  input wire [KEY_W-1:0] index_key;
  input wire [MDO_SLOT_W-1:0] index_slot;
  input wire [MDO_GEN_W-1:0] index_gen;
  input wire [ENTRY_W-1:0] index_entry;
  output reg full_valid;
  output reg [MDO_SLOT_W-1:0] full_slot;
  output reg [MDO_GEN_W-1:0] full_gen;
  output wire front_busy;
  output reg front_cnt_unmatched;

  // Decode the inbound message
  wire [MDO_MSG_TYPE_W-1:0] msg_type = xp_rcv_msg_data[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire msg_announce = (msg_type == MDO_MSG_SND_RDY) | (msg_type == MDO_MSG_ACK);
  wire msg_finack = (msg_type == MDO_MSG_FIN_ACK);
  wire [MDO_COMM_W-1:0] msg_comm = xp_rcv_msg_data[MDO_MSG_COMM_LSB+:MDO_COMM_W];
  wire [MDO_RANK_W-1:0] msg_src = xp_rcv_msg_data[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] msg_dst = xp_rcv_msg_data[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W];
  wire [MDO_TAG_W-1:0] msg_tag = xp_rcv_msg_data[MDO_MSG_TAG_LSB+:MDO_TAG_W];
  wire [MDO_SLOT_W-1:0] msg_send_slot = xp_rcv_msg_data[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] msg_send_gen = xp_rcv_msg_data[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W];
  wire [MDO_SLOT_W-1:0] msg_recv_slot = xp_rcv_msg_data[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] msg_recv_gen = xp_rcv_msg_data[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
  wire [MDO_LEN_W-1:0] msg_length = xp_rcv_msg_data[MDO_MSG_LENGTH_LSB+:MDO_LEN_W];
  wire [MDO_ADDR_W-1:0] msg_addr = xp_rcv_msg_data[MDO_MSG_ADDR_LSB+:MDO_ADDR_W];

  // entry table
  reg [1:0] entry_state_q[0:ENTRY_COUNT-1];
  reg [2:0] entry_timer_q[0:ENTRY_COUNT-1];
  reg [KEY_W-1:0] entry_key_q[0:ENTRY_COUNT-1];
  reg [MDO_RANK_W-1:0] entry_src_q[0:ENTRY_COUNT-1];
  reg [MDO_TAG_W-1:0] entry_tag_q[0:ENTRY_COUNT-1];
  reg [MDO_RANK_W-1:0] entry_dst_q[0:ENTRY_COUNT-1];
  reg [MDO_LEN_W-1:0] entry_length_q[0:ENTRY_COUNT-1];
  reg [MDO_ADDR_W-1:0] entry_addr_q[0:ENTRY_COUNT-1];

  // hashed index of started receives
  wire hix_req_valid;
  wire hix_req_ready;
  wire [1:0] hix_req_op;
  wire [KEY_W-1:0] hix_req_key;
  wire [HIX_TAG_W-1:0] hix_req_tag;
  wire hix_rsp_valid;
  wire [HIX_TAG_W-1:0] hix_rsp_tag;
  wire hix_rsp_hit;
  wire hix_rsp_full;
  wire hix_rsp_duplicate;
  wire [MDO_SLOT_W-1:0] hix_rsp_value;

  mdo_hash_index #(
      .KEY_W  (KEY_W),
      .VALUE_W(MDO_SLOT_W),
      .TAG_W  (HIX_TAG_W)
  ) u_started (
      .clk(clk),
      .rst_n(rst_n),
      .hix_init_done(front_init_done),
      .hix_req_valid(hix_req_valid),
      .hix_req_ready(hix_req_ready),
      .hix_req_op(hix_req_op),
      .hix_req_key(hix_req_key),
      .hix_req_value(index_slot),
      .hix_req_tag(hix_req_tag),
      .hix_rsp_valid(hix_rsp_valid),
      .hix_rsp_tag(hix_rsp_tag),
      .hix_rsp_hit(hix_rsp_hit),
      .hix_rsp_full(hix_rsp_full),
      .hix_rsp_duplicate(hix_rsp_duplicate),
      .hix_rsp_value(hix_rsp_value)
  );

  reg [3:0] entries_live;
  wire look_out_valid;
  wire [1:0] rsp_kind = hix_rsp_tag[HIX_TAG_W-1-:2];
  wire look_done;
  wire [LOOK_W-1:0] look_out;
  wire [3:0] look_count;
  wire look_in_ready;

  // Index updates from the slot pipeline go ahead of lookups.
  wire index_retire = index_valid & (index_op == IDX_RETIRE);
  wire index_to_hix = index_valid & (index_op != IDX_RETIRE);
  assign index_ready = index_retire | (index_to_hix & hix_req_ready);

  wire announce_take;
  wire finack_in_ready;
  // Count entries in use plus lookups in flight, so that every passing
  // lookup finds a free entry when its response comes back.
  wire [4:0] reserved = {1'b0, entries_live} + {1'b0, look_count};
  wire announce_room = (reserved < ENTRY_COUNT) & look_in_ready;
  wire announce_go = front_enable & ~index_to_hix & hix_req_ready & announce_room;
  assign rcv_msg_ready = front_enable & (msg_announce ? announce_go :
      msg_finack ? finack_in_ready : 1'b1);
  assign announce_take = xp_rcv_msg_valid & rcv_msg_ready & msg_announce;

  assign hix_req_valid = index_to_hix | announce_take;
  assign hix_req_op = index_to_hix ? ((index_op == IDX_INSERT) ? HIX_INSERT : HIX_DELETE) :
      HIX_LOOKUP;
  assign hix_req_key = index_to_hix ? index_key : {xp_rcv_msg_peer, msg_send_slot, msg_send_gen};
  assign hix_req_tag = index_to_hix ? {index_op, index_gen, index_slot} :
      {HIX_LOOKUP, {MDO_GEN_W{1'b0}}, {MDO_SLOT_W{1'b0}}};

  // lookups in arrival order
  mdo_fifo #(
      .WIDTH (LOOK_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_look (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(announce_take),
      .fifo_in_ready(look_in_ready),
      .fifo_in_data({
        xp_rcv_msg_peer,
        msg_send_slot,
        msg_send_gen,
        msg_comm,
        msg_src,
        msg_dst,
        msg_tag,
        msg_length,
        msg_addr
      }),
      .fifo_out_valid(look_out_valid),
      .fifo_out_ready(look_done),
      .fifo_out_data(look_out),
      .fifo_count(look_count)
  );

  assign look_done = hix_rsp_valid & (rsp_kind == HIX_LOOKUP);
  wire [KEY_W-1:0] look_key = look_out[LOOK_W-1-:KEY_W];
  wire [MDO_COMM_W-1:0] look_comm = look_out[LOOK_W-KEY_W-1-:MDO_COMM_W];
  wire [MDO_RANK_W-1:0] look_src = look_out[LOOK_W-KEY_W-MDO_COMM_W-1-:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] look_dst = look_out[LOOK_W-KEY_W-MDO_COMM_W-MDO_RANK_W-1-:MDO_RANK_W];
  wire [MDO_TAG_W-1:0] look_tag = look_out[MDO_TAG_W+MDO_LEN_W+MDO_ADDR_W-1-:MDO_TAG_W];
  wire [MDO_LEN_W-1:0] look_length = look_out[MDO_LEN_W+MDO_ADDR_W-1-:MDO_LEN_W];
  wire [MDO_ADDR_W-1:0] look_addr = look_out[MDO_ADDR_W-1:0];

  // Forward from announcements that passed but whose insert may not be
  // visible to this lookup yet. An entry stays comparable for seven cycles
  // after its insert was accepted, longer than a lookup takes.
  reg look_forward_hit;
  reg [ENTRY_W-1:0] free_entry;
  reg free_found;
  integer e;
  always @(*) begin
    look_forward_hit = 1'b0;
    free_entry = {ENTRY_W{1'b0}};
    free_found = 1'b0;
    for (e = ENTRY_COUNT - 1; e >= 0; e = e - 1) begin
      if ((entry_state_q[e] != ENT_FREE) && (entry_key_q[e] == look_key)) begin
        look_forward_hit = 1'b1;
      end
      if (entry_state_q[e] == ENT_FREE) begin
        free_entry = e[ENTRY_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  wire look_pass = look_done & ~hix_rsp_hit & ~look_forward_hit;

  // matcher requests
  wire match_in_ready;
  wire match_out_valid;
  wire [MATCH_W-1:0] match_out;
  wire [3:0] match_count;

  mdo_fifo #(
      .WIDTH (MATCH_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(look_pass),
      .fifo_in_ready(match_in_ready),
      .fifo_in_data({free_entry, look_comm, look_src, look_tag}),
      .fifo_out_valid(match_out_valid),
      .fifo_out_ready(mat_match_ready),
      .fifo_out_data(match_out),
      .fifo_count(match_count)
  );

  assign rcv_match_valid = match_out_valid;
  assign rcv_match_id = {5'd0, match_out[MATCH_W-1-:ENTRY_W]};
  assign rcv_match_comm = match_out[MDO_COMM_W+MDO_RANK_W+MDO_TAG_W-1-:MDO_COMM_W];
  assign rcv_match_rank = match_out[MDO_RANK_W+MDO_TAG_W-1-:MDO_RANK_W];
  assign rcv_match_tag = match_out[MDO_TAG_W-1:0];

  // decisions that found a receive
  wire [ENTRY_W-1:0] decision_entry = mat_decision_id[ENTRY_W-1:0];
  wire decision_start = mat_decision_valid & mat_decision_found;
  wire decision_miss = mat_decision_valid & ~mat_decision_found;
  wire start_in_ready;
  wire [START_W-1:0] start_out;
  wire [3:0] start_count;

  mdo_fifo #(
      .WIDTH (START_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(decision_start),
      .fifo_in_ready(start_in_ready),
      .fifo_in_data({mat_decision_slot, decision_entry}),
      .fifo_out_valid(start_valid),
      .fifo_out_ready(start_ready),
      .fifo_out_data(start_out),
      .fifo_count(start_count)
  );

  assign start_slot = start_out[START_W-1-:MDO_SLOT_W];
  assign start_entry = start_out[ENTRY_W-1:0];
  assign {start_peer, start_send_slot, start_send_gen} = entry_key_q[start_entry];
  assign start_src_rank = entry_src_q[start_entry];
  assign start_tag = entry_tag_q[start_entry];
  assign start_dst_rank = entry_dst_q[start_entry];
  assign start_length = entry_length_q[start_entry];
  assign start_addr = entry_addr_q[start_entry];

  // FIN_ACK messages
  wire finack_take = xp_rcv_msg_valid & rcv_msg_ready & msg_finack;
  wire [FINACK_W-1:0] finack_out;
  wire [2:0] finack_count;

  mdo_fifo #(
      .WIDTH (FINACK_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_finack (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(finack_take),
      .fifo_in_ready(finack_in_ready),
      .fifo_in_data({msg_recv_slot, msg_recv_gen, msg_send_slot, msg_send_gen}),
      .fifo_out_valid(finack_valid),
      .fifo_out_ready(finack_ready),
      .fifo_out_data(finack_out),
      .fifo_count(finack_count)
  );

  assign {finack_slot, finack_gen, finack_send_slot, finack_send_gen} = finack_out;

  // Retire the entry of a start once its insert is in the index
  wire index_insert_take = index_valid & index_ready & (index_op == IDX_INSERT);
  wire retire_valid = index_retire | index_insert_take;

  // update entries
  integer u;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (u = 0; u < ENTRY_COUNT; u = u + 1) begin
        entry_state_q[u] <= ENT_FREE;
        entry_timer_q[u] <= 3'd0;
      end
    end else begin
      for (u = 0; u < ENTRY_COUNT; u = u + 1) begin
        if (entry_state_q[u] == ENT_RETIRE) begin
          entry_timer_q[u] <= entry_timer_q[u] - 3'd1;
          if (entry_timer_q[u] == 3'd1) begin
            entry_state_q[u] <= ENT_FREE;
          end
        end
      end
      if (look_pass) begin
        entry_state_q[free_entry] <= ENT_WAIT;
      end
      if (decision_miss) begin
        entry_state_q[decision_entry] <= ENT_FREE;
      end
      if (retire_valid) begin
        entry_state_q[index_entry] <= ENT_RETIRE;
        entry_timer_q[index_entry] <= RETIRE_CYCLES;
      end
    end
  end

  always @(posedge clk) begin
    if (look_pass) begin
      entry_key_q[free_entry] <= look_key;
      entry_src_q[free_entry] <= look_src;
      entry_tag_q[free_entry] <= look_tag;
      entry_dst_q[free_entry] <= look_dst;
      entry_length_q[free_entry] <= look_length;
      entry_addr_q[free_entry] <= look_addr;
    end
  end

  // count entries in use

  integer c;
  always @(*) begin
    entries_live = 4'd0;
    for (c = 0; c < ENTRY_COUNT; c = c + 1) begin
      entries_live = entries_live + {3'd0, entry_state_q[c] != ENT_FREE};
    end
  end

  // report full inserts and misses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_valid <= 1'b0;
      full_slot <= {MDO_SLOT_W{1'b0}};
      full_gen <= {MDO_GEN_W{1'b0}};
      front_cnt_unmatched <= 1'b0;
    end else begin
      full_valid <= hix_rsp_valid & (rsp_kind == HIX_INSERT) & hix_rsp_full;
      full_slot <= hix_rsp_tag[MDO_SLOT_W-1:0];
      full_gen <= hix_rsp_tag[MDO_SLOT_W+:MDO_GEN_W];
      front_cnt_unmatched <= decision_miss;
    end
  end

  assign front_busy = look_out_valid | match_out_valid | start_valid | (entries_live != 4'd0);

  wire unused_front = (|xp_rcv_msg_data) | (|mat_decision_id[7:ENTRY_W]) |
      hix_rsp_duplicate | (|hix_rsp_value) | (|match_count) |
      (|start_count) | (|finack_count) | match_in_ready | start_in_ready | free_found |
      (|look_count);

endmodule
