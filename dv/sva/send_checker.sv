// Send engine checkers

module send_checker (
    input logic clk,
    input logic rst_n,
    input logic [1:0] snd_phase_q,
    input logic snd_init_done,
    input logic dsp_snd_valid,
    input logic snd_dsp_ready,
    input logic [279:0] dsp_snd_desc,
    input logic xp_snd_msg_valid,
    input logic snd_msg_ready,
    input logic [511:0] xp_snd_msg_data,
    input logic [15:0] xp_snd_msg_peer,
    input logic snd_ctl_valid,
    input logic xp_snd_ctl_ready,
    input logic [15:0] snd_ctl_peer,
    input logic [5:0] snd_ctl_sched,
    input logic [511:0] snd_ctl_data,
    input logic [7:0] snd_ctl_run,
    input logic [511:0] hq_run_number,
    input logic snd_cpl_valid,
    input logic rsv_snd_cpl_ready,
    input logic [5:0] snd_cpl_sched,
    input logic [14:0] snd_cpl_vertex,
    input logic snd_cnt_stale,
    input logic snd_cnt_unmatched,
    input logic [12:0] stack_count_q,
    input logic [12:0] dr_queue_count,
    input logic iss_pop,
    input logic stack_push,
    input logic [11:0] stack_push_slot,
    input logic [11:0] stack_top,
    input logic dr_free_valid,
    input logic cm_free_valid,
    input logic [11:0] init_index_q,
    input logic cm_cpl_valid,
    input logic cpl_in_ready,
    input logic st_write_valid,
    input logic dr_st_read_valid,
    input logic dr_st_write_valid,
    input logic st_read_valid,
    input logic init_active_q,
    input logic dw_write,
    input logic [11:0] dw_addr,
    input logic [210:0] op_a_desc,
    input logic drain_load,
    input logic [11:0] drain_slot
);

  localparam int SLOTS = 4096;
  localparam int SDW_RUN = 203;

  // FIN_ACK held until taken
  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid && !xp_snd_ctl_ready && snd_ctl_data[3:0] == 4'd5 |=> snd_ctl_valid && $stable(
      snd_ctl_data
  ) && $stable(
      snd_ctl_peer
  ) && $stable(
      snd_ctl_sched
  ) && $stable(
      snd_ctl_run
  ));

  // Every message of a slot is loaded with the run its send was posted in,
  // and the register keeps it until the message leaves.
  logic [7:0] run_of_slot_q[SLOTS];
  logic [7:0] load_run_q;
  always_ff @(posedge clk) begin
    if (dw_write) run_of_slot_q[dw_addr] <= op_a_desc[SDW_RUN+:8];
    if (drain_load) load_run_q <= run_of_slot_q[drain_slot];
  end

  a_ctl_run :
  assert property (@(posedge clk) disable iff (!rst_n) drain_load |=> snd_ctl_run == load_run_q);
  c_ctl_earlier_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid && xp_snd_ctl_ready && snd_ctl_run != hq_run_number[snd_ctl_sched*8+:8]);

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

  // The issue stage samples both ports in the cycle ahead of the issue
  // cycle, so a request must stay unchanged until it is taken.
  a_dsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_snd_valid && !snd_dsp_ready |=> dsp_snd_valid && $stable(
      dsp_snd_desc
  ));
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_snd_msg_valid && !snd_msg_ready |=> xp_snd_msg_valid && $stable(
      xp_snd_msg_data
  ) && $stable(
      xp_snd_msg_peer
  ));

  // ready only for a presented request, one intake per issue phase
  a_msg_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snd_msg_ready |-> xp_snd_msg_valid);
  a_dsp_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snd_dsp_ready |-> dsp_snd_valid);
  a_one_intake :
  assert property (@(posedge clk) disable iff (!rst_n) !(snd_msg_ready && snd_dsp_ready));
  a_intake_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snd_msg_ready || snd_dsp_ready) |-> snd_phase_q == 2'd0);

  // free stack: no overflow or underflow, one change per cycle
  a_stack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stack_count_q <= SLOTS);
  a_stack_pop :
  assert property (@(posedge clk) disable iff (!rst_n) iss_pop |-> stack_count_q != 0);
  a_stack_push :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q)
      stack_push |-> stack_count_q < SLOTS && !iss_pop);

  // The proof of mdo_send_stack takes these rules of the engine as given: a
  // sweep of every slot in order, no pop or push during it, one free at a
  // time, and pops four cycles apart, in phase 0 only.
  a_sweep_step :
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |=> init_index_q == $past(
      init_index_q
  ) + 1'b1);
  a_sweep_end :
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |=> init_active_q == ($past(
      init_index_q
  ) != 12'(SLOTS - 1)));
  a_stack_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |-> !iss_pop && !stack_push);
  a_free_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(dr_free_valid && cm_free_valid));
  a_pop_phase :
  assert property (@(posedge clk) disable iff (!rst_n) iss_pop |-> snd_phase_q == 2'd0);

  // Track the slots in the stack and the slots held by sends. The sweep puts
  // every slot in the stack, a taken slot leaves it and a free returns it.
  logic [SLOTS-1:0] in_stack_q;
  logic [SLOTS-1:0] held_q;
  logic [12:0] held_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stack_q <= '0;
      held_q <= '0;
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_q + 13'(iss_pop) - 13'(stack_push);
      if (init_active_q) in_stack_q[init_index_q] <= 1'b1;
      if (iss_pop) begin
        in_stack_q[stack_top] <= 1'b0;
        held_q[stack_top] <= 1'b1;
      end
      if (stack_push) begin
        in_stack_q[stack_push_slot] <= 1'b1;
        held_q[stack_push_slot] <= 1'b0;
      end
    end
  end

  // a slot is given out only from the stack, never while it is held
  a_pop_from_stack :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_pop |-> in_stack_q[stack_top] && !held_q[stack_top]);

  // a free returns a held slot that is not in the stack
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) stack_push |-> held_q[stack_push_slot]);
  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) stack_push |-> !in_stack_q[stack_push_slot]);
  a_free_push_held :
  assert property (@(posedge clk) disable iff (!rst_n) stack_push |-> held_count_q != '0);

  // after the sweep every slot is held or counted in the stack
  a_stack_held_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_active_q |-> stack_count_q + held_count_q == 13'(SLOTS));

  // pending queue holds each slot at most once
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dr_queue_count <= SLOTS);

  // slot RAM: one user per cycle
  a_state_port :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q) $onehot0(
      {st_write_valid, st_read_valid, dr_st_read_valid, dr_st_write_valid}
  ));

  // a completion is pushed only with room
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cm_cpl_valid |-> cpl_in_ready);

  // control message type is one the sender owns
  a_ctl_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid |-> snd_ctl_data[3:0] inside {4'd1, 4'd3, 4'd5});

  // counter pulses last one cycle
  a_stale_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snd_cnt_stale |=> !snd_cnt_stale);
  a_unmatched_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snd_cnt_unmatched |=> !snd_cnt_unmatched);

endmodule

module send_commit_checker (
    input logic clk,
    input logic rst_n,
    input logic [1:0] cm_phase,
    input logic op_b_valid,
    input logic op_b_squash,
    input logic is_post,
    input logic is_answer,
    input logic is_take,
    input logic answer_ok,
    input logic take_ok,
    input logic [1:0] word_state,
    input logic word_in_env,
    input logic cm_push_valid,
    input logic cm_walk_valid,
    input logic cm_confirm,
    input logic is_seek,
    input logic [1:0] op_env_seek,
    input logic [1:0] op_peer_seek,
    input logic word_in_peer,
    input logic cross_take,
    input logic cross_leave,
    input logic [12:0] cross_count_q,
    input logic cm_confirm_all
);

  wire commit = (cm_phase == 2'd3) && op_b_valid && !op_b_squash;

  // a post takes a free slot
  a_post_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit && is_post |-> word_state == 2'd0);

  // the head of an envelope list is an unmatched send in that list
  a_answer_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && is_answer && answer_ok |-> word_state == 2'd1 && word_in_env);

  // a take finds the send it was given or looks again
  a_take_result :
  assert property (@(posedge clk) disable iff (!rst_n) commit && is_take |-> answer_ok == take_ok);

  // a take that finds its send already matched by another request
  c_take_matched :
  cover property (@(posedge clk) disable iff (!rst_n) commit && is_take && word_state == 2'd2);

  // A seek places an unmatched send in a list that does not hold it yet,
  // and a send that a request took meanwhile ends its seek.
  a_seek_env_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && is_seek && word_state == 2'd1 && op_env_seek != 2'd0 |-> !word_in_env);

  a_seek_peer_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && is_seek && word_state == 2'd1 && op_peer_seek != 2'd0 |-> !word_in_peer);

  a_seek_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && is_seek && word_state != 2'd1 |-> !cm_push_valid);

  c_seek_taken :
  cover property (@(posedge clk) disable iff (!rst_n) commit && is_seek && word_state != 2'd1);

  // a seek that passes a send posted before the restarted one
  c_seek_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && is_seek && (op_env_seek == 2'd3 || op_peer_seek == 2'd3));

  // A send matched for another peer's request leaves that state only once.
  a_cross_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && cross_leave |-> cross_count_q != 0);

  c_cross_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && cross_count_q != 0 && cm_walk_valid && cm_confirm_all);

  // follow-up work always opens or continues a chain
  a_walk_confirms :
  assert property (@(posedge clk) disable iff (!rst_n) cm_walk_valid |-> cm_confirm);

  // nothing is pushed outside the commit phase
  a_push_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (cm_push_valid || cm_walk_valid) |-> commit);

endmodule

module send_issue_checker (
    input logic clk,
    input logic rst_n,
    input logic fu_in_valid,
    input logic fu_in_ready,
    input logic squash_a,
    input logic replay_valid_q,
    input logic take_replay,
    input logic walk_read,
    input logic [1:0] iss_phase,
    input logic chain_q,
    input logic chain_all_q,
    input logic cm_confirm,
    input logic cm_confirm_all
);

  // the follow-up queue never overflows
  a_followup_room :
  assert property (@(posedge clk) disable iff (!rst_n) fu_in_valid |-> fu_in_ready);

  // the replay register is free when an op is squashed
  a_replay_free :
  assert property (@(posedge clk) disable iff (!rst_n) squash_a |-> !replay_valid_q || take_replay);

  // the walker reads only in the phases the list leaves free
  a_walk_phase :
  assert property (@(posedge clk) disable iff (!rst_n) walk_read |-> iss_phase inside {2'd0, 2'd1});

  // a chain that holds every peer keeps that hold until it ends
  a_chain_all_kept :
  assert property (@(posedge clk) disable iff (!rst_n) chain_q && chain_all_q |=> !chain_q || chain_all_q);

  // a confirm for one peer inside a chain that holds every peer
  c_chain_all_confirm_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      iss_phase == 2'd3 && cm_confirm && !cm_confirm_all && chain_q && chain_all_q);

endmodule

module send_list_checker (
    input logic clk,
    input logic rst_n,
    input logic lst_init_done,
    input logic lst_index_stall,
    input logic [1:0] lst_phase,
    input logic commit_append,
    input logic commit_unlink,
    input logic commit_insert,
    input logic own_prev_write,
    input logic own_next_write,
    input logic lst_walk_valid,
    input logic [11:0] lst_commit_slot,
    input logic prev_en,
    input logic prev_we,
    input logic [11:0] prev_addr,
    input logic [12:0] prev_wdata,
    input logic next_en,
    input logic next_we,
    input logic [11:0] next_addr
);

  // the fixed phases never meet a blocked index
  a_index_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !lst_init_done) !lst_index_stall);

  // Track which slots are linked in a list of this kind. Every list is empty
  // after reset, and a slot joins by an append commit and leaves by an unlink.
  logic [4095:0] linked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_q <= '0;
    end else if (commit_append || commit_insert) begin
      linked_q[lst_commit_slot] <= 1'b1;
    end else if (commit_unlink) begin
      linked_q[lst_commit_slot] <= 1'b0;
    end
  end

  // a slot is appended only while unlinked, and unlinked only while linked
  a_append_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_append || commit_insert |-> !linked_q[lst_commit_slot]);

  a_unlink_linked :
  assert property (@(posedge clk) disable iff (!rst_n) commit_unlink |-> linked_q[lst_commit_slot]);

  // The links of a linked slot change only as a commit of this list patches
  // them, or in the phase after an insert, which writes the new slot's own
  // links. An op that appends nothing must leave them alone.
  a_linked_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prev_en && prev_we && linked_q[prev_addr]) || (next_en && next_we && linked_q[next_addr])
      |-> (lst_phase == 2'd3 && (commit_append || commit_unlink || commit_insert))
      || (own_prev_write && own_next_write));

  // the own links of an inserted slot never meet a walker read
  a_own_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) own_next_write |-> !lst_walk_valid);

  c_insert :
  cover property (@(posedge clk) disable iff (!rst_n) commit_insert);

  // An unlinked slot gets its prev link as it is appended, and no next link.
  // The phase after its unlink clears its prev link.
  a_unlinked_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_en && prev_we && !linked_q[prev_addr]
      |-> (commit_append && prev_addr == lst_commit_slot) || (own_prev_write && !own_next_write && !prev_wdata[12]));

  a_unlinked_next :
  assert property (@(posedge clk) disable iff (!rst_n) next_en && next_we |-> linked_q[next_addr]);

endmodule

bind mdo_send send_checker u_send_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snd_phase_q(snd_phase_q),
    .snd_init_done(snd_init_done),
    .dsp_snd_valid(dsp_snd_valid),
    .snd_dsp_ready(snd_dsp_ready),
    .dsp_snd_desc(dsp_snd_desc),
    .xp_snd_msg_valid(xp_snd_msg_valid),
    .snd_msg_ready(snd_msg_ready),
    .xp_snd_msg_data(xp_snd_msg_data),
    .xp_snd_msg_peer(xp_snd_msg_peer),
    .snd_ctl_valid(snd_ctl_valid),
    .xp_snd_ctl_ready(xp_snd_ctl_ready),
    .snd_ctl_peer(snd_ctl_peer),
    .snd_ctl_sched(snd_ctl_sched),
    .snd_ctl_data(snd_ctl_data),
    .snd_ctl_run(snd_ctl_run),
    .hq_run_number(hq_run_number),
    .snd_cpl_valid(snd_cpl_valid),
    .rsv_snd_cpl_ready(rsv_snd_cpl_ready),
    .snd_cpl_sched(snd_cpl_sched),
    .snd_cpl_vertex(snd_cpl_vertex),
    .snd_cnt_stale(snd_cnt_stale),
    .snd_cnt_unmatched(snd_cnt_unmatched),
    .stack_count_q(stack_count_q),
    .dr_queue_count(dr_queue_count),
    .iss_pop(iss_pop),
    .stack_push(stack_push),
    .stack_push_slot(stack_push_slot),
    .stack_top(stack_top),
    .dr_free_valid(dr_free_valid),
    .cm_free_valid(cm_free_valid),
    .init_index_q(init_index_q),
    .cm_cpl_valid(cm_cpl_valid),
    .cpl_in_ready(cpl_in_ready),
    .st_write_valid(st_write_valid),
    .dr_st_read_valid(dr_st_read_valid),
    .dr_st_write_valid(dr_st_write_valid),
    .st_read_valid(st_read_valid),
    .init_active_q(init_active_q),
    .dw_write(desc_en_q && desc_we_q),
    .dw_addr(desc_addr_q),
    .op_a_desc(op_a_desc),
    .drain_load(u_drain.phase_send && u_drain.send_q),
    .drain_slot(u_drain.slot_q)
);

// Posting order of the unmatched lists. Every link written in the envelope
// and peer lists points from an earlier-posted send to a later-posted one, so
// each list runs in posting order and its head is its earliest send.
module send_order_checker (
    input logic clk,
    input logic rst_n,
    input logic post_valid,
    input logic [11:0] post_slot,
    input logic env_prev_write,
    input logic [11:0] env_prev_addr,
    input logic [12:0] env_prev_wdata,
    input logic env_next_write,
    input logic [11:0] env_next_addr,
    input logic [12:0] env_next_wdata,
    input logic peer_prev_write,
    input logic [11:0] peer_prev_addr,
    input logic [12:0] peer_prev_wdata,
    input logic peer_next_write,
    input logic [11:0] peer_next_addr,
    input logic [12:0] peer_next_wdata
);

  // the posting count of each slot, from the commit of its post
  logic [31:0] count_q;
  logic [31:0] order_q[4096];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (post_valid) begin
      count_q <= count_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid) order_q[post_slot] <= count_q;
  end

  // a post links its slot in the cycle in which it takes its count
  function automatic logic [31:0] order_of(logic [11:0] slot);
    return (post_valid && slot == post_slot) ? count_q : order_q[slot];
  endfunction

  a_env_prev_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      env_prev_write && env_prev_wdata[12] |-> order_of(env_prev_wdata[11:0]) < order_of(env_prev_addr));

  a_env_next_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      env_next_write && env_next_wdata[12] |-> order_of(env_next_addr) < order_of(env_next_wdata[11:0]));

  a_peer_prev_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_prev_write && peer_prev_wdata[12] |-> order_of(peer_prev_wdata[11:0]) < order_of(peer_prev_addr));

  a_peer_next_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_next_write && peer_next_wdata[12] |-> order_of(peer_next_addr) < order_of(peer_next_wdata[11:0]));

endmodule

bind mdo_send send_order_checker u_send_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .post_valid(cm_post_valid),
    .post_slot(st_write_slot),
    .env_prev_write(u_env_list.prev_en && u_env_list.prev_we),
    .env_prev_addr(u_env_list.prev_addr),
    .env_prev_wdata(u_env_list.prev_wdata),
    .env_next_write(u_env_list.next_en && u_env_list.next_we),
    .env_next_addr(u_env_list.next_addr),
    .env_next_wdata(u_env_list.next_wdata),
    .peer_prev_write(u_peer_list.prev_en && u_peer_list.prev_we),
    .peer_prev_addr(u_peer_list.prev_addr),
    .peer_prev_wdata(u_peer_list.prev_wdata),
    .peer_next_write(u_peer_list.next_en && u_peer_list.next_we),
    .peer_next_addr(u_peer_list.next_addr),
    .peer_next_wdata(u_peer_list.next_wdata)
);

// Send engine control message register
module send_drain_checker (
    input logic clk,
    input logic rst_n,
    input logic ctl_valid_q,
    input logic ctl_announce_q,
    input logic ctl_held,
    input logic ctl_taken,
    input logic ctl_withdraw,
    input logic snd_ctl_valid,
    input logic [511:0] snd_ctl_data,
    input logic [15:0] snd_ctl_peer,
    input logic [5:0] snd_ctl_sched,
    input logic [7:0] snd_ctl_run,
    input logic ctl_load,
    input logic reply,
    input logic [15:0] reply_peer,
    input logic [15:0] own_peer
);

  // loaded message kept until taken or withdrawn
  a_ctl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid_q && !ctl_taken && !ctl_withdraw |=> ctl_valid_q && $stable(
      snd_ctl_data
  ) && $stable(
      snd_ctl_peer
  ) && $stable(
      snd_ctl_sched
  ) && $stable(
      snd_ctl_run
  ));

  // only SND_RDY and ACK are held or withdrawn
  a_ctl_announce :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid_q |-> ctl_announce_q == (snd_ctl_data[3:0] != 4'd5));

  a_ctl_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_ctl_valid == (ctl_valid_q && !ctl_held));

  a_ctl_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_withdraw |-> ctl_valid_q && ctl_announce_q && !ctl_taken);

  c_ctl_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_withdraw);

  // an ACK or FIN_ACK loaded for another peer than the send's own
  c_reply_other_peer :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_load && reply && reply_peer != own_peer);

endmodule

bind mdo_send_drain send_drain_checker u_send_drain_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_valid_q(ctl_valid_q),
    .ctl_announce_q(ctl_announce_q),
    .ctl_held(ctl_held),
    .ctl_taken(ctl_taken),
    .ctl_withdraw(ctl_withdraw),
    .snd_ctl_valid(snd_ctl_valid),
    .snd_ctl_data(snd_ctl_data),
    .snd_ctl_peer(snd_ctl_peer),
    .snd_ctl_sched(snd_ctl_sched),
    .snd_ctl_run(snd_ctl_run),
    .ctl_load(phase_send && send_q),
    .reply(reply_q),
    .reply_peer(reply_peer_q),
    .own_peer(dr_desc_rdata[MDO_SDW_PEER_LSB+:MDO_PEER_W])
);

bind mdo_send_commit send_commit_checker u_send_commit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cm_phase(cm_phase),
    .op_b_valid(op_b_valid),
    .op_b_squash(op_b_squash),
    .is_post(is_post),
    .is_answer(is_answer),
    .is_take(is_take),
    .answer_ok(answer_ok),
    .take_ok(take_ok),
    .word_state(word_state),
    .word_in_env(word_in_env),
    .cm_push_valid(cm_push_valid),
    .cm_walk_valid(cm_walk_valid),
    .cm_confirm(cm_confirm),
    .is_seek(is_seek),
    .op_env_seek(op_env_seek),
    .op_peer_seek(op_peer_seek),
    .word_in_peer(word_in_peer),
    .cross_take(cross_take),
    .cross_leave(cross_leave),
    .cross_count_q(cross_count_q),
    .cm_confirm_all(cm_confirm_all)
);

bind mdo_send_issue send_issue_checker u_send_issue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fu_in_valid(fu_in_valid),
    .fu_in_ready(fu_in_ready),
    .squash_a(squash_a),
    .replay_valid_q(replay_valid_q),
    .take_replay(take_replay),
    .walk_read(walk_read),
    .iss_phase(iss_phase),
    .chain_q(chain_q),
    .chain_all_q(chain_all_q),
    .cm_confirm(cm_confirm),
    .cm_confirm_all(cm_confirm_all)
);

bind mdo_send_list send_list_checker u_send_list_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lst_init_done(lst_init_done),
    .lst_index_stall(lst_index_stall),
    .lst_phase(lst_phase),
    .commit_append(commit_append),
    .commit_unlink(commit_unlink),
    .commit_insert(commit_insert),
    .own_prev_write(own_prev_write),
    .own_next_write(own_next_write),
    .lst_walk_valid(lst_walk_valid),
    .lst_commit_slot(lst_commit_slot),
    .prev_en(prev_en),
    .prev_we(prev_we),
    .prev_addr(prev_addr),
    .prev_wdata(prev_wdata),
    .next_en(next_en),
    .next_we(next_we),
    .next_addr(next_addr)
);

// Send engine arrays behind registered ports
module send_array_checker (
    input logic clk,
    input logic rst_n,
    input logic [1:0] snd_phase_q,
    input logic init_active_q,
    input logic [11:0] init_index_q,
    input logic desc_post,
    input logic dr_desc_read_valid,
    input logic iss_prefetch_valid,
    input logic dw_write,
    input logic [11:0] dw_addr,
    input logic [210:0] op_a_desc,
    input logic op_a_valid,
    input logic [132:0] op_a_rec,
    input logic [210:0] iss_a_desc,
    input logic replay_valid_q,
    input logic [132:0] replay_rec_q,
    input logic [210:0] replay_desc_q,
    input logic drain_load,
    input logic [11:0] drain_slot,
    input logic [210:0] desc_data_q,
    input logic [12:0] stack_count_q,
    input logic [12:0] stored_count_q,
    input logic stored_some_q,
    input logic top_valid_q,
    input logic stack_read_q,
    input logic stack_fill_q,
    input logic iss_pop,
    input logic [11:0] stack_top,
    input logic stack_push,
    input logic [11:0] stack_push_slot,
    input logic [12:0] dr_queue_count,
    input logic [12:0] queue_stored_count_q,
    input logic queue_first_valid_q,
    input logic queue_read_q,
    input logic queue_fill_q,
    input logic queue_pop,
    input logic [11:0] queue_first_slot,
    input logic queue_push,
    input logic [11:0] queue_push_slot,
    input logic queue_requeue,
    input logic [11:0] queue_requeue_slot
);

  localparam int SLOTS = 4096;

  // ops that name their slot when issued
  function automatic logic names_slot(logic [132:0] rec);
    return rec[3:0] inside {4'd4, 4'd5, 4'd7, 4'd8, 4'd10, 4'd11};
  endfunction

  // one descriptor request a cycle, each in its own phase
  a_desc_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {desc_post, dr_desc_read_valid, iss_prefetch_valid}
  ));

  a_desc_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!desc_post || snd_phase_q == 2'd0) && (!iss_prefetch_valid || snd_phase_q inside {2'd1, 2'd2})
      && (!dr_desc_read_valid || snd_phase_q == 2'd3));

  // Keep the last word written to every slot, to compare what the
  // registered reads and the held copies deliver.
  logic [210:0] desc_shadow_q[SLOTS];
  logic [SLOTS-1:0] desc_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_written_q <= '0;
    end else if (dw_write) begin
      desc_written_q[dw_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dw_write) desc_shadow_q[dw_addr] <= op_a_desc;
  end

  wire [11:0] a_slot = op_a_rec[15:4];
  wire [11:0] replay_slot = replay_rec_q[15:4];

  // an op that names a slot sends the keys of that slot's last descriptor
  a_desc_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_phase_q == 2'd1 && op_a_valid && names_slot(op_a_rec) && desc_written_q[a_slot]
      |-> iss_a_desc == desc_shadow_q[a_slot]);

  // a held op's copy follows every later write to its slot
  a_desc_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid_q && names_slot(replay_rec_q) && desc_written_q[replay_slot]
      |-> replay_desc_q == desc_shadow_q[replay_slot]);

  // the drain builds its message from the slot's last descriptor
  a_desc_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_load && desc_written_q[drain_slot] |-> desc_data_q == desc_shadow_q[drain_slot]);

  // the held copy is never written again, so no write may reach its slot
  a_desc_replay_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid_q && names_slot(replay_rec_q) |-> !(dw_write && dw_addr == replay_slot));

  c_desc_replay_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      replay_valid_q && names_slot(replay_rec_q) && desc_written_q[replay_slot]);

  // Free slot stack: every slot counted once, the top ready for each issue
  a_stack_count :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q)
      stack_count_q == stored_count_q + top_valid_q + stack_read_q + stack_fill_q);

  // the pop reads a flag instead of comparing the stored count
  a_stack_stored_some :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q)
      stored_some_q == (stored_count_q != 0));

  a_stack_top_ready :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q)
      snd_phase_q == 2'd0 && stack_count_q != 0 |-> top_valid_q);

  logic [SLOTS-1:0] free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else if (init_active_q) begin
      free_q[init_index_q] <= 1'b1;
    end else begin
      if (iss_pop) free_q[stack_top] <= 1'b0;
      if (stack_push) free_q[stack_push_slot] <= 1'b1;
    end
  end

  // a pop hands out a free slot, and a push returns a slot in use
  a_stack_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q) iss_pop |-> free_q[stack_top]);

  a_stack_push_used :
  assert property (@(posedge clk) disable iff (!rst_n || init_active_q)
      stack_push |-> !free_q[stack_push_slot]);

  // Pending queue: every slot counted once, popped in the order pushed
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_queue_count == queue_stored_count_q + queue_first_valid_q + queue_read_q + queue_fill_q);

  a_queue_first_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      snd_phase_q == 2'd3 && dr_queue_count != 0 |-> queue_first_valid_q);

  logic [11:0] order_q[$];
  logic [11:0] expect_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (queue_pop && order_q.size() != 0) void'(order_q.pop_front());
      if (queue_push) order_q.push_back(queue_push_slot);
      if (queue_requeue) order_q.push_back(queue_requeue_slot);
    end
  end

  assign expect_slot = (order_q.size() != 0) ? order_q[0] : 12'd0;

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> order_q.size() != 0 && queue_first_slot == expect_slot);

endmodule

bind mdo_send send_array_checker u_send_array_checker (
    .clk(clk),
    .rst_n(rst_n),
    .snd_phase_q(snd_phase_q),
    .init_active_q(init_active_q),
    .init_index_q(init_index_q),
    .desc_post(desc_post),
    .dr_desc_read_valid(dr_desc_read_valid),
    .iss_prefetch_valid(iss_prefetch_valid),
    .dw_write(desc_en_q && desc_we_q),
    .dw_addr(desc_addr_q),
    .op_a_desc(op_a_desc),
    .op_a_valid(op_a_valid),
    .op_a_rec(op_a_rec),
    .iss_a_desc(iss_a_desc),
    .replay_valid_q(u_issue.replay_valid_q),
    .replay_rec_q(u_issue.replay_rec_q),
    .replay_desc_q(u_issue.replay_desc_q),
    .drain_load(u_drain.phase_send && u_drain.send_q),
    .drain_slot(u_drain.slot_q),
    .desc_data_q(desc_data_q),
    .stack_count_q(stack_count_q),
    .stored_count_q(u_free_stack.stored_count_q),
    .stored_some_q(u_free_stack.stored_some_q),
    .top_valid_q(u_free_stack.top_valid_q),
    .stack_read_q(u_free_stack.read_q),
    .stack_fill_q(u_free_stack.fill_q),
    .iss_pop(iss_pop),
    .stack_top(stack_top),
    .stack_push(stack_push),
    .stack_push_slot(stack_push_slot),
    .dr_queue_count(dr_queue_count),
    .queue_stored_count_q(u_drain.stored_count_q),
    .queue_first_valid_q(u_drain.first_valid_q),
    .queue_read_q(u_drain.queue_read_q),
    .queue_fill_q(u_drain.queue_fill_q),
    .queue_pop(u_drain.pop),
    .queue_first_slot(u_drain.first_slot),
    .queue_push(u_drain.queue_push),
    .queue_push_slot(u_drain.dr_queue_slot),
    .queue_requeue(u_drain.requeue),
    .queue_requeue_slot(u_drain.slot_q)
);
