// Matcher decision order proof harness

`include "mdo_limits.vh"

module mdo_matcher_order_formal #(
    parameter SEQ_W = 4
) (
    input logic clk,
    input logic post_valid,
    input logic [MDO_SLOT_W-1:0] post_slot,
    input logic [MDO_SCHED_W-1:0] post_sched,
    input logic [MDO_COMM_W-1:0] post_comm,
    input logic [MDO_RANK_W-1:0] post_rank,
    input logic [MDO_TAG_W-1:0] post_tag,
    input logic post_any_source,
    input logic post_any_tag,
    input logic match_valid,
    input logic [MDO_COMM_W-1:0] match_comm,
    input logic [MDO_RANK_W-1:0] match_rank,
    input logic [MDO_TAG_W-1:0] match_tag,
    input logic [7:0] match_id,
    input logic unpost_valid,
    input logic [MDO_SLOT_W-1:0] unpost_slot
);

  localparam WATCHED = 2;
  localparam PIPELINE = 8;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic init_done;
  logic post_ready;
  logic post_done_valid;
  logic post_done_ok;
  logic [MDO_SLOT_W-1:0] post_done_slot;
  logic match_ready;
  logic decision_valid;
  logic decision_found;
  logic [MDO_SLOT_W-1:0] decision_slot;
  logic [7:0] decision_id;
  logic unpost_ready;

  mdo_matcher #(
      .SEQ_W(SEQ_W)
  ) u_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .mat_init_done(init_done),
      .rcv_post_valid(post_valid),
      .mat_post_ready(post_ready),
      .rcv_post_slot(post_slot),
      .rcv_post_sched(post_sched),
      .rcv_post_comm(post_comm),
      .rcv_post_rank(post_rank),
      .rcv_post_tag(post_tag),
      .rcv_post_any_source(post_any_source),
      .rcv_post_any_tag(post_any_tag),
      .mat_post_done_valid(post_done_valid),
      .mat_post_done_ok(post_done_ok),
      .mat_post_done_slot(post_done_slot),
      .rcv_match_valid(match_valid),
      .mat_match_ready(match_ready),
      .rcv_match_comm(match_comm),
      .rcv_match_rank(match_rank),
      .rcv_match_tag(match_tag),
      .rcv_match_id(match_id),
      .mat_decision_valid(decision_valid),
      .mat_decision_found(decision_found),
      .mat_decision_slot(decision_slot),
      .mat_decision_id(decision_id),
      .rcv_unpost_valid(unpost_valid),
      .mat_unpost_ready(unpost_ready),
      .rcv_unpost_slot(unpost_slot)
  );

  wire post_take = post_valid && post_ready;
  wire match_take = match_valid && match_ready;
  wire unpost_take = unpost_valid && unpost_ready;

  // Slots posted and not yet matched or unposted, and posts in flight
  logic [MDO_SLOT_COUNT-1:0] live;
  logic [MDO_SLOT_COUNT-1:0] posting;
  logic [PIPELINE-1:0] unpost_stage;
  logic [MDO_SLOT_W-1:0] unpost_slot_stage[PIPELINE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      posting <= '0;
      unpost_stage <= '0;
    end else begin
      if (post_take) posting[post_slot] <= 1'b1;
      if (post_done_valid) begin
        posting[post_done_slot] <= 1'b0;
        if (post_done_ok) live[post_done_slot] <= 1'b1;
      end
      if (decision_valid && decision_found) live[decision_slot] <= 1'b0;
      if (unpost_stage[PIPELINE-1]) live[unpost_slot_stage[PIPELINE-1]] <= 1'b0;
      unpost_stage <= {unpost_stage[PIPELINE-2:0], unpost_take};
    end
    unpost_slot_stage[0] <= unpost_slot;
    for (int k = 1; k < PIPELINE; k++) unpost_slot_stage[k] <= unpost_slot_stage[k-1];
  end

  // The receive engine posts a slot only while it is neither posted nor
  // on its way.
  always_comb begin
    assume (rst_n || !(post_valid || match_valid || unpost_valid));
    if (post_valid) assume (!live[post_slot] && !posting[post_slot]);
  end

  // Match envelopes in flight, in step with the decision
  logic [MDO_COMM_W-1:0] match_comm_stage[PIPELINE];
  logic [MDO_RANK_W-1:0] match_rank_stage[PIPELINE];
  logic [MDO_TAG_W-1:0] match_tag_stage[PIPELINE];

  always_ff @(posedge clk) begin
    match_comm_stage[0] <= match_comm;
    match_rank_stage[0] <= match_rank;
    match_tag_stage[0] <= match_tag;
    for (int k = 1; k < PIPELINE; k++) begin
      match_comm_stage[k] <= match_comm_stage[k-1];
      match_rank_stage[k] <= match_rank_stage[k-1];
      match_tag_stage[k] <= match_tag_stage[k-1];
    end
  end

  wire [MDO_COMM_W-1:0] decision_comm = match_comm_stage[PIPELINE-1];
  wire [MDO_RANK_W-1:0] decision_rank = match_rank_stage[PIPELINE-1];
  wire [MDO_TAG_W-1:0] decision_tag = match_tag_stage[PIPELINE-1];

  // Two watched slots, any values, with their envelopes and posting order
  logic [MDO_SLOT_W-1:0] watch_slot[WATCHED];
  logic [MDO_COMM_W-1:0] watch_comm[WATCHED];
  logic [MDO_RANK_W-1:0] watch_rank[WATCHED];
  logic [MDO_TAG_W-1:0] watch_tag[WATCHED];
  logic watch_any_source[WATCHED];
  logic watch_any_tag[WATCHED];
  logic [WATCHED-1:0] eligible;
  logic first_older;

  always_comb assume (watch_slot[0] != watch_slot[1]);

  for (genvar w = 0; w < WATCHED; w++) begin : g_watch
    logic [31:0] free_slot;
    mdo_formal_const u_slot (.value(free_slot));
    assign watch_slot[w] = free_slot[MDO_SLOT_W-1:0];

    always_ff @(posedge clk) begin
      if (post_take && post_slot == watch_slot[w]) begin
        watch_comm[w] <= post_comm;
        watch_rank[w] <= post_rank;
        watch_tag[w] <= post_tag;
        watch_any_source[w] <= post_any_source;
        watch_any_tag[w] <= post_any_tag;
      end
    end

    wire rank_ok = watch_any_source[w] || watch_rank[w] == decision_rank;
    wire tag_ok = watch_any_tag[w] || watch_tag[w] == decision_tag;
    assign eligible[w] = live[watch_slot[w]] && watch_comm[w] == decision_comm && rank_ok && tag_ok;
  end

  always_ff @(posedge clk) begin
    if (post_done_valid && post_done_ok) begin
      if (post_done_slot == watch_slot[1] && live[watch_slot[0]]) first_older <= 1'b1;
      if (post_done_slot == watch_slot[0] && live[watch_slot[1]]) first_older <= 1'b0;
    end
  end

  // check each decision against the receives posted ahead of it
  always_comb begin
    if (rst_n && decision_valid) begin
      for (int w = 0; w < WATCHED; w++) begin
        if (eligible[w]) assert (decision_found);
        if (decision_found && decision_slot == watch_slot[w]) assert (eligible[w]);
      end
      if (&eligible) assert (decision_slot != watch_slot[first_older ? 1 : 0]);
    end
  end

endmodule
