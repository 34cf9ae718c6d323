// Receive engine output queues

module mdo_recv_out (
    clk,
    rst_n,
    ctl_push,
    ctl_word,
    ctl_in_ready,
    ctl_count,
    rcv_ctl_valid,
    xp_rcv_ctl_ready,
    rcv_ctl_peer,
    rcv_ctl_sched,
    rcv_ctl_data,
    rcv_ctl_run,
    ctl_done,
    withdraw_count,
    withdraw_valid,
    withdraw_slot,
    withdraw_gen,
    withdraw_found,
    withdraw_rank,
    withdraw_first,
    withdraw_cancel,
    withdraw_past_first,
    withdraw_past_cancel,
    hold_valid,
    hold_slot,
    rcv_rankmap_rd_valid,
    rcv_rankmap_rd_index,
    ldr_rankmap_rd_valid,
    csr_rankmap_rd_peer,
    cpl_push,
    cpl_word,
    cpl_in_ready,
    cpl_count,
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    rcv_cpl_sched,
    rcv_cpl_vertex,
    index_push,
    index_in_word,
    index_in_ready,
    index_count,
    index_valid,
    index_ready,
    index_word,
    unpost_push,
    unpost_word,
    unpost_in_ready,
    unpost_count,
    rcv_unpost_valid,
    mat_unpost_ready,
    rcv_unpost_slot,
    rcv_match_valid,
    mat_match_ready,
    mat_decision_valid,
    fence_due,
    fence_ready,
    fence_word,
    fence_count,
    match_count,
    decision_count
);

  `include "mdo_limits.vh"
  `include "mdo_msg.vh"

  localparam KEY_W = MDO_PEER_W + MDO_SLOT_W + MDO_GEN_W;
  localparam INDEX_W = 2 + KEY_W + MDO_SLOT_W + MDO_GEN_W + 3;
  localparam CTL_W = 1 + MDO_RANKMAP_W + MDO_RUN_W + MDO_PEER_W + MDO_SCHED_W + 256;
  localparam CPL_W = MDO_SCHED_W + MDO_VERTEX_W;
  localparam UNPOST_W = MDO_SLOT_W + MDO_GEN_W;
  localparam FENCE_W = MDO_SLOT_W + MDO_GEN_W + 8;

  input wire clk;
  input wire rst_n;
  input wire ctl_push;
  input wire [CTL_W-1:0] ctl_word;
  output wire ctl_in_ready;
  output wire [3:0] ctl_count;
  output wire rcv_ctl_valid;
  input wire xp_rcv_ctl_ready;
  output wire [MDO_PEER_W-1:0] rcv_ctl_peer;
  output wire [MDO_SCHED_W-1:0] rcv_ctl_sched;
  output wire [MDO_CTL_DATA_W-1:0] rcv_ctl_data;
  output wire [MDO_RUN_W-1:0] rcv_ctl_run;
  output wire ctl_done;
  output wire [3:0] withdraw_count;
  input wire withdraw_valid;
  input wire [MDO_SLOT_W-1:0] withdraw_slot;
  input wire [MDO_GEN_W-1:0] withdraw_gen;
  output wire withdraw_found;
  output wire [MDO_RANK_W-1:0] withdraw_rank;
  input wire [MDO_RANK_W-1:0] withdraw_first;
  input wire [MDO_RANK_W-1:0] withdraw_cancel;
  output wire withdraw_past_first;
  output wire withdraw_past_cancel;
  input wire hold_valid;
  input wire [MDO_SLOT_W-1:0] hold_slot;
  output wire rcv_rankmap_rd_valid;
  output wire [MDO_RANKMAP_W-1:0] rcv_rankmap_rd_index;
  input wire ldr_rankmap_rd_valid;
  input wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;
  input wire cpl_push;
  input wire [CPL_W-1:0] cpl_word;
  output wire cpl_in_ready;
  output wire [3:0] cpl_count;
  output wire rcv_cpl_valid;
  input wire rsv_rcv_cpl_ready;
  output wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  input wire index_push;
  input wire [INDEX_W-1:0] index_in_word;
  output wire index_in_ready;
  output wire [3:0] index_count;
  output wire index_valid;
  input wire index_ready;
  output wire [INDEX_W-1:0] index_word;
  input wire unpost_push;
  input wire [UNPOST_W-1:0] unpost_word;
  output wire unpost_in_ready;
  output wire [3:0] unpost_count;
  output wire rcv_unpost_valid;
  input wire mat_unpost_ready;
  output wire [MDO_SLOT_W-1:0] rcv_unpost_slot;
  input wire rcv_match_valid;
  input wire mat_match_ready;
  input wire mat_decision_valid;
  output wire fence_due;
  input wire fence_ready;
  output wire [FENCE_W-1:0] fence_word;
  output wire [2:0] fence_count;
  output wire [7:0] match_count;
  output wire [7:0] decision_count;

  reg [7:0] match_count_q;
  reg [7:0] decision_count_q;
  wire fence_valid;

  // Outgoing control messages

  wire ctl_out_valid;
  wire [CTL_W-1:0] ctl_out;
  wire ctl_take;

  mdo_fifo #(
      .WIDTH (CTL_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(ctl_push),
      .fifo_in_ready(ctl_in_ready),
      .fifo_in_data(ctl_word),
      .fifo_out_valid(ctl_out_valid),
      .fifo_out_ready(ctl_take),
      .fifo_out_data(ctl_out),
      .fifo_count(ctl_count)
  );

  // Track every RCV_RDY and ANY_SOURCE copy in the queue. A start or an
  // unpost withdraws those of its receive, because they can wait here for
  // control credit long after it, and learns the rank of the first one.
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_W = 3;

  wire ctl_in_push = ctl_push & ctl_in_ready;
  wire [MDO_MSG_TYPE_W-1:0] in_type = ctl_word[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire in_ready_msg = (in_type == MDO_MSG_RCV_RDY);
  wire [MDO_SLOT_W-1:0] in_slot = ctl_word[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] in_gen = ctl_word[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W];
  wire [MDO_RANK_W-1:0] in_rank = ctl_word[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W];
  wire in_match = in_ready_msg & (in_slot == withdraw_slot) & (in_gen == withdraw_gen);
  wire in_hit = withdraw_valid & in_match;
  reg [QUEUE_W-1:0] key_write_q;
  reg [QUEUE_W-1:0] key_read_q;
  reg [QUEUE_DEPTH-1:0] key_live_q;
  reg [QUEUE_DEPTH-1:0] key_ready_q;
  reg [MDO_SLOT_W-1:0] key_slot_q[0:QUEUE_DEPTH-1];
  reg [MDO_GEN_W-1:0] key_gen_q[0:QUEUE_DEPTH-1];
  reg [MDO_RANK_W-1:0] key_rank_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] key_match;
  reg [QUEUE_DEPTH-1:0] key_hit;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      key_match[entry] = key_live_q[entry] & key_ready_q[entry]
          & (key_slot_q[entry] == withdraw_slot) & (key_gen_q[entry] == withdraw_gen);
      key_hit[entry] = withdraw_valid & key_match[entry];
    end
  end

  // entries stay ordered with the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_write_q <= {QUEUE_W{1'b0}};
      key_read_q  <= {QUEUE_W{1'b0}};
      key_live_q  <= {QUEUE_DEPTH{1'b0}};
      key_ready_q <= {QUEUE_DEPTH{1'b0}};
    end else begin
      key_live_q <= key_live_q & ~key_hit;
      if (ctl_take) begin
        key_read_q <= key_read_q + 1'b1;
        key_live_q[key_read_q] <= 1'b0;
      end
      if (ctl_in_push) begin
        key_write_q <= key_write_q + 1'b1;
        key_live_q[key_write_q] <= ~in_hit;
        key_ready_q[key_write_q] <= in_ready_msg;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_in_push) begin
      key_slot_q[key_write_q] <= in_slot;
      key_gen_q[key_write_q]  <= in_gen;
      key_rank_q[key_write_q] <= in_rank;
    end
  end

  wire head_live = key_live_q[key_read_q] & ~key_hit[key_read_q];
  wire head_ready_msg = key_ready_q[key_read_q];

  // Look up the peer of an ANY_SOURCE copy or cancel as it leaves the queue.
  // The loader keeps the rank map port first, and the peer comes one cycle
  // after the read.
  reg out_valid_q;
  reg out_wait_q;
  reg out_live_q;
  reg out_ready_msg_q;
  reg [MDO_SLOT_W-1:0] out_slot_q;
  reg [MDO_GEN_W-1:0] out_gen_q;
  reg [MDO_PEER_W-1:0] out_peer_q;
  reg [MDO_SCHED_W-1:0] out_sched_q;
  reg [MDO_RUN_W-1:0] out_run_q;
  reg [255:0] out_data_q;
  // an entry withdrawn before this cycle needs no peer
  wire head_lookup = ctl_out[CTL_W-1] & key_live_q[key_read_q];

  // Offer no RCV_RDY in the cycle that its receive starts, and drop one
  // that was withdrawn without an offer.
  wire out_hold = hold_valid & out_ready_msg_q & (hold_slot == out_slot_q);
  wire out_withdraw = withdraw_valid & out_ready_msg_q & (withdraw_slot == out_slot_q)
      & (withdraw_gen == out_gen_q);
  wire out_taken = rcv_ctl_valid & xp_rcv_ctl_ready;
  wire out_drop = out_valid_q & ~out_wait_q & ~out_live_q;
  wire out_free = ~out_valid_q | out_taken | out_drop;
  assign ctl_take = ctl_out_valid & out_free & (~head_lookup | ~ldr_rankmap_rd_valid);
  assign ctl_done = out_taken;

  // Count the messages withdrawn in this cycle, which leave their
  // schedule's holdings at once, because a withdrawn message may wait here
  // behind others while control credit is exhausted.
  wire out_kill = out_withdraw & out_valid_q & out_live_q;
  reg [3:0] kill_count;
  always @(*) begin
    kill_count = {3'd0, out_kill} + {3'd0, in_hit & ctl_in_push};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      kill_count = kill_count + {3'd0, key_hit[entry]};
    end
  end
  assign withdraw_count = kill_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_wait_q <= 1'b0;
      out_live_q <= 1'b0;
      out_ready_msg_q <= 1'b0;
    end else begin
      if (ctl_take) begin
        out_valid_q <= 1'b1;
        out_live_q <= head_live;
        out_ready_msg_q <= head_ready_msg;
      end else if (out_free) begin
        out_valid_q <= 1'b0;
        out_live_q <= 1'b0;
        out_ready_msg_q <= 1'b0;
      end else if (out_withdraw) begin
        out_live_q <= 1'b0;
      end
      out_wait_q <= ctl_take & head_lookup;
    end
  end

  always @(posedge clk) begin
    if (ctl_take) begin
      out_peer_q  <= ctl_out[256+MDO_SCHED_W+:MDO_PEER_W];
      out_sched_q <= ctl_out[256+:MDO_SCHED_W];
      out_run_q   <= ctl_out[256+MDO_SCHED_W+MDO_PEER_W+:MDO_RUN_W];
      out_data_q  <= ctl_out[255:0];
      out_slot_q  <= key_slot_q[key_read_q];
      out_gen_q   <= key_gen_q[key_read_q];
    end else if (out_wait_q) begin
      out_peer_q <= csr_rankmap_rd_peer;
    end
  end

  // Find the oldest withdrawn RCV_RDY: the one in the output register, then
  // the queue from its head, then the one that enters the queue now.
  wire out_match = out_valid_q & out_live_q & out_ready_msg_q & (out_slot_q == withdraw_slot)
      & (out_gen_q == withdraw_gen);

  // The first match from the head is the lowest matching entry at or above
  // the head, or else the lowest one below it. Split that way, the pick is a
  // balanced priority tree rather than a chain around the ring.
  reg [QUEUE_DEPTH-1:0] from_head;
  reg [QUEUE_DEPTH-1:0] pick;
  reg [QUEUE_DEPTH-1:0] lower_seen;
  reg [MDO_RANK_W-1:0] queue_rank;
  reg [QUEUE_DEPTH-1:0] entry_past_first;
  reg [QUEUE_DEPTH-1:0] entry_past_cancel;

  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      from_head[entry] = (entry[QUEUE_W-1:0] >= key_read_q);
    end
  end

  wire [QUEUE_DEPTH-1:0] match_upper = key_match & from_head;
  wire [QUEUE_DEPTH-1:0] match_lower = key_match & ~from_head;
  wire [QUEUE_DEPTH-1:0] match_side = (|match_upper) ? match_upper : match_lower;
  wire queue_found = |key_match;

  // pick the lowest entry of that side and its rank
  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      lower_seen[entry] = |(match_side & ({QUEUE_DEPTH{1'b1}} >> (QUEUE_DEPTH - entry)));
      pick[entry] = match_side[entry] & ~lower_seen[entry];
    end
    queue_rank = queue_found ? {MDO_RANK_W{1'b0}} : in_rank;
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      queue_rank = queue_rank | ({MDO_RANK_W{pick[entry]}} & key_rank_q[entry]);
    end
  end

  // Compare every candidate rank with the first copy and the cancel start
  // of stage 4 ahead of the pick, so the rank compares of stage 4 do not
  // wait for the lookup.
  always @(*) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      entry_past_first[entry]  = (key_rank_q[entry] != withdraw_first);
      entry_past_cancel[entry] = (withdraw_cancel < key_rank_q[entry]);
    end
  end

  wire [MDO_RANK_W-1:0] out_rank = out_data_q[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W];
  wire queue_past_first = queue_found ? |(pick & entry_past_first) : (in_rank != withdraw_first);
  wire queue_past_cancel = queue_found ? |(pick & entry_past_cancel) : (withdraw_cancel < in_rank);

  assign withdraw_found = out_match | queue_found | (ctl_push & in_match);
  assign withdraw_past_first = out_match ? (out_rank != withdraw_first) : queue_past_first;
  assign withdraw_past_cancel = out_match ? (withdraw_cancel < out_rank) : queue_past_cancel;
  assign withdraw_rank = out_match ? out_rank : queue_rank;

  assign rcv_rankmap_rd_valid = ctl_take & head_lookup;
  assign rcv_rankmap_rd_index = ctl_out[CTL_W-2-:MDO_RANKMAP_W];
  assign rcv_ctl_valid = out_valid_q & ~out_wait_q & out_live_q & ~out_hold;
  assign rcv_ctl_peer = out_peer_q;
  assign rcv_ctl_sched = out_sched_q;
  assign rcv_ctl_run = out_run_q;
  assign rcv_ctl_data = {{(MDO_CTL_DATA_W - 256) {1'b0}}, out_data_q};

  // Completions to the resolver

  wire cpl_out_valid;
  wire [CPL_W-1:0] cpl_out;

  mdo_fifo #(
      .WIDTH (CPL_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(cpl_push),
      .fifo_in_ready(cpl_in_ready),
      .fifo_in_data(cpl_word),
      .fifo_out_valid(cpl_out_valid),
      .fifo_out_ready(rsv_rcv_cpl_ready),
      .fifo_out_data(cpl_out),
      .fifo_count(cpl_count)
  );

  assign rcv_cpl_valid  = cpl_out_valid;
  assign rcv_cpl_sched  = cpl_out[CPL_W-1-:MDO_SCHED_W];
  assign rcv_cpl_vertex = cpl_out[MDO_VERTEX_W-1:0];

  // Started index updates

  mdo_fifo #(
      .WIDTH (INDEX_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(index_push),
      .fifo_in_ready(index_in_ready),
      .fifo_in_data(index_in_word),
      .fifo_out_valid(index_valid),
      .fifo_out_ready(index_ready),
      .fifo_out_data(index_word),
      .fifo_count(index_count)
  );

  // Unposts and their fence behind earlier match requests

  wire unpost_out_valid;
  wire [UNPOST_W-1:0] unpost_out;
  wire fence_in_ready;

  mdo_fifo #(
      .WIDTH (UNPOST_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_unpost (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(unpost_push),
      .fifo_in_ready(unpost_in_ready),
      .fifo_in_data(unpost_word),
      .fifo_out_valid(unpost_out_valid),
      .fifo_out_ready(rcv_unpost_valid & mat_unpost_ready),
      .fifo_out_data(unpost_out),
      .fifo_count(unpost_count)
  );

  assign rcv_unpost_valid = unpost_out_valid & fence_in_ready;
  assign rcv_unpost_slot  = unpost_out[UNPOST_W-1-:MDO_SLOT_W];

  // A decision for a match request taken before the unpost may still start
  // the receive, so the slot is settled only after those decisions.
  wire match_take = rcv_match_valid & mat_match_ready;
  wire unpost_take = rcv_unpost_valid & mat_unpost_ready;

  mdo_fifo #(
      .WIDTH (FENCE_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_fence (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(unpost_take),
      .fifo_in_ready(fence_in_ready),
      .fifo_in_data({unpost_out, match_count + {7'd0, match_take}}),
      .fifo_out_valid(fence_valid),
      .fifo_out_ready(fence_ready),
      .fifo_out_data(fence_word),
      .fifo_count(fence_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_count_q <= 8'd0;
      decision_count_q <= 8'd0;
    end else begin
      match_count_q <= match_count_q + {7'd0, match_take};
      decision_count_q <= decision_count_q + {7'd0, mat_decision_valid};
    end
  end

  assign match_count = match_count_q;
  assign decision_count = decision_count_q;
  wire [7:0] fence_wait = fence_word[7:0] - decision_count_q;
  assign fence_due = fence_valid & (fence_wait == 8'd0 | fence_wait[7]);

endmodule
