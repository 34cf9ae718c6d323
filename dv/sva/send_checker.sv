// Send engine checker

module send_checker (
    input logic clk,
    input logic rst_n,
    input logic snd_init_done,
    input logic dsp_snd_valid,
    input logic snd_dsp_ready,
    input logic xp_snd_msg_valid,
    input logic snd_msg_ready,
    input logic snd_ctl_valid,
    input logic xp_snd_ctl_ready,
    input logic [15:0] snd_ctl_peer,
    input logic [5:0] snd_ctl_sched,
    input logic [511:0] snd_ctl_data,
    input logic snd_cpl_valid,
    input logic rsv_snd_cpl_ready,
    input logic [5:0] snd_cpl_sched,
    input logic [14:0] snd_cpl_vertex,
    input logic [63:0] abt_aborting,
    input logic [63:0] snd_busy,
    input logic snd_abort_valid,
    input logic snd_cnt_stale,
    input logic snd_cnt_unmatched,
    input logic [5:0] snd_state_q,
    input logic [12:0] stack_count_q,
    input logic [12:0] pq_count_q,
    input logic pq_en,
    input logic pq_we,
    input logic take_drain,
    input logic post_slot,
    input logic stack_en,
    input logic stack_we,
    input logic env_cmd_valid,
    input logic env_idle,
    input logic peer_cmd_valid,
    input logic peer_idle,
    input logic match_cmd_valid,
    input logic match_idle,
    input logic sched_cmd_valid,
    input logic sched_idle,
    input logic cpl_in_ready
);

  localparam logic [5:0] S_INIT = 6'd0;
  localparam logic [5:0] S_IDLE = 6'd1;
  localparam logic [5:0] S_FIN_WRITE = 6'd18;
  localparam int SLOTS = 4096;

  // control message held until taken
  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid && !xp_snd_ctl_ready |=> snd_ctl_valid && $stable(
      snd_ctl_data
  ) && $stable(
      snd_ctl_peer
  ) && $stable(
      snd_ctl_sched
  ));

  // completion held until taken
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_cpl_valid && !rsv_snd_cpl_ready |=> snd_cpl_valid && $stable(
      snd_cpl_sched
  ) && $stable(
      snd_cpl_vertex
  ));

  // nothing taken or sent before the clearing sweep ends
  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snd_init_done |-> !snd_dsp_ready && !snd_msg_ready && !snd_ctl_valid && !snd_cpl_valid);

  // init_done never falls
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) snd_init_done |=> snd_init_done);

  // ready only for a presented request, and one intake per cycle
  a_msg_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snd_msg_ready |-> xp_snd_msg_valid);
  a_dsp_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snd_dsp_ready |-> dsp_snd_valid);
  a_one_intake :
  assert property (@(posedge clk) disable iff (!rst_n) !(snd_msg_ready && snd_dsp_ready));

  // requests taken only in the idle state
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snd_msg_ready || snd_dsp_ready || take_drain) |-> snd_state_q == S_IDLE);

  // pending queue: no overflow or underflow
  a_pq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pq_count_q <= SLOTS);
  a_pq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pq_en && pq_we |-> pq_count_q < SLOTS || take_drain);
  a_pq_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) take_drain |-> pq_count_q != 0);

  // free stack: no overflow or underflow
  a_stack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stack_count_q <= SLOTS);
  a_stack_pop :
  assert property (@(posedge clk) disable iff (!rst_n) post_slot |-> stack_count_q != 0);
  a_stack_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      stack_en && stack_we && snd_state_q != S_INIT |-> stack_count_q < SLOTS);

  // list commands only to idle lists
  a_env_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) env_cmd_valid |-> env_idle);
  a_peer_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) peer_cmd_valid |-> peer_idle);
  a_match_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) match_cmd_valid |-> match_idle);
  a_sched_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cmd_valid |-> sched_idle);

  // a completion is pushed only with room
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) snd_state_q == S_FIN_WRITE |-> cpl_in_ready);

  // control message type is one the sender owns
  a_ctl_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid |-> snd_ctl_data[3:0] inside {4'd1, 4'd3, 4'd5});

  // counter pulses last one cycle
  a_stale_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snd_cnt_stale |=> !snd_cnt_stale);
  a_unmatched_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snd_cnt_unmatched |=> !snd_cnt_unmatched);

  // the whole pending set is empty when no slot is held
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_init_done && snd_busy == 64'd0 && snd_state_q == S_IDLE |-> stack_count_q == SLOTS);

endmodule

bind mdo_send send_checker u_send_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snd_init_done(snd_init_done),
    .dsp_snd_valid(dsp_snd_valid),
    .snd_dsp_ready(snd_dsp_ready),
    .xp_snd_msg_valid(xp_snd_msg_valid),
    .snd_msg_ready(snd_msg_ready),
    .snd_ctl_valid(snd_ctl_valid),
    .xp_snd_ctl_ready(xp_snd_ctl_ready),
    .snd_ctl_peer(snd_ctl_peer),
    .snd_ctl_sched(snd_ctl_sched),
    .snd_ctl_data(snd_ctl_data),
    .snd_cpl_valid(snd_cpl_valid),
    .rsv_snd_cpl_ready(rsv_snd_cpl_ready),
    .snd_cpl_sched(snd_cpl_sched),
    .snd_cpl_vertex(snd_cpl_vertex),
    .abt_aborting(abt_aborting),
    .snd_busy(snd_busy),
    .snd_abort_valid(snd_abort_valid),
    .snd_cnt_stale(snd_cnt_stale),
    .snd_cnt_unmatched(snd_cnt_unmatched),
    .snd_state_q(snd_state_q),
    .stack_count_q(stack_count_q),
    .pq_count_q(pq_count_q),
    .pq_en(pq_en),
    .pq_we(pq_we),
    .take_drain(take_drain),
    .post_slot(post_slot),
    .stack_en(stack_en),
    .stack_we(stack_we),
    .env_cmd_valid(env_cmd_valid),
    .env_idle(env_idle),
    .peer_cmd_valid(peer_cmd_valid),
    .peer_idle(peer_idle),
    .match_cmd_valid(match_cmd_valid),
    .match_idle(match_idle),
    .sched_cmd_valid(sched_cmd_valid),
    .sched_idle(sched_idle),
    .cpl_in_ready(cpl_in_ready)
);
