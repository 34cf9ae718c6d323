// Matcher decision latency proof harness

`include "mdo_limits.vh"

module mdo_matcher_latency_formal (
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
    input logic [MDO_SLOT_W-1:0] unpost_slot,
    input logic pick
);

  localparam DECISION_BOUND = 24;
  localparam PIPELINE = 8;
  localparam OP_MATCH = 2'd1;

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
      .SEQ_W(4)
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

  // A match request is held until it is taken. Posts and unposts are free.
  logic match_pending;
  logic [7:0] pending_id;
  logic init_done_q;

  always_ff @(posedge clk) begin
    match_pending <= rst_n && match_valid && !match_ready;
    pending_id <= match_id;
    init_done_q <= rst_n && init_done;
  end

  always_comb begin
    assume (rst_n || !(post_valid || match_valid || unpost_valid));
    if (match_pending) assume (match_valid && match_id == pending_id);
  end

  // Watch one match request, any one, from the cycle it is first presented
  // after initialization until its decision.
  logic watching;
  logic granted;
  logic [5:0] age;
  logic [5:0] grant_age;
  logic [7:0] watch_id;
  wire match_take = match_valid && match_ready;
  wire start = rst_n && !watching && pick && match_valid && init_done
      && (!match_pending || !init_done_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      granted <= 1'b0;
    end else if (start) begin
      watching <= 1'b1;
      granted <= match_take;
      age <= 6'd1;
      grant_age <= 6'd0;
      watch_id <= match_id;
    end else if (watching) begin
      age <= age + 1'b1;
      if (!granted && match_take) begin
        granted <= 1'b1;
        grant_age <= age;
        watch_id <= match_id;
      end
      if (granted && age - grant_age == PIPELINE) begin
        watching <= 1'b0;
        granted <= 1'b0;
      end
    end
  end

  // check the decision
  wire [5:0] since_grant = age - grant_age;

  always_comb begin
    if (rst_n && watching) begin
      assert (age <= DECISION_BOUND);
      if (granted && since_grant == PIPELINE) begin
        assert (decision_valid && decision_id == watch_id);
      end
    end
  end

  // Invariants for the induction step: the request waits at most the bound
  // less the pipeline, and once taken it moves one stage per cycle. Issues
  // are at least 4 cycles apart, and the gap count follows the newest one.
  localparam STAGES = PIPELINE - 1;

  wire [STAGES-1:0] stage_valid = {
    u_matcher.mat_valid_s7,
    u_matcher.mat_valid_s6,
    u_matcher.mat_valid_s5,
    u_matcher.mat_valid_s4,
    u_matcher.mat_valid_s3,
    u_matcher.mat_valid_s2,
    u_matcher.mat_valid_s1
  };
  wire [STAGES-1:0] stage_match = {
    u_matcher.mat_op_s7 == OP_MATCH,
    u_matcher.mat_op_s6 == OP_MATCH,
    u_matcher.mat_op_s5 == OP_MATCH,
    u_matcher.mat_op_s4 == OP_MATCH,
    u_matcher.mat_op_s3 == OP_MATCH,
    u_matcher.mat_op_s2 == OP_MATCH,
    u_matcher.mat_op_s1 == OP_MATCH
  };
  wire [7:0] stage_id[STAGES];
  assign stage_id[0] = u_matcher.mat_id_s1;
  assign stage_id[1] = u_matcher.mat_id_s2;
  assign stage_id[2] = u_matcher.mat_id_s3;
  assign stage_id[3] = u_matcher.mat_id_s4;
  assign stage_id[4] = u_matcher.mat_id_s5;
  assign stage_id[5] = u_matcher.mat_id_s6;
  assign stage_id[6] = u_matcher.mat_id_s7;

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        for (int j = i + 1; j < STAGES && j < i + 4; j++) begin
          assert (!(stage_valid[i] && stage_valid[j]));
        end
      end
      if (stage_valid[0]) assert (u_matcher.mat_gap == 2'd3);
      if (stage_valid[1]) assert (u_matcher.mat_gap == 2'd2);
      if (stage_valid[2]) assert (u_matcher.mat_gap == 2'd1);
      if (!(|stage_valid[2:0])) assert (u_matcher.mat_gap == 2'd0);
      if (!init_done) assert (!(|stage_valid));
    end
    if (rst_n && watching) begin
      assert (init_done);
      if (!granted) begin
        assert (age <= DECISION_BOUND - PIPELINE);
        assert (match_valid && match_id == watch_id);
      end else begin
        assert (grant_age <= DECISION_BOUND - PIPELINE);
        assert (since_grant >= 1 && since_grant <= PIPELINE);
        for (int k = 0; k < STAGES; k++) begin
          if (since_grant == k + 1) begin
            assert (stage_valid[k] && stage_match[k] && stage_id[k] == watch_id);
          end
        end
      end
    end
  end

endmodule
