// Host queue interface checker

module hostq_checker (
    input wire clk,
    input wire rst_n,
    input wire hq_rd_req_valid,
    input wire mov_hq_rd_req_ready,
    input wire [63:0] hq_rd_req_addr,
    input wire [12:0] hq_rd_req_bytes,
    input wire mov_hq_rd_valid,
    input wire hq_rd_ready,
    input wire hq_wr_req_valid,
    input wire mov_hq_wr_req_ready,
    input wire [63:0] hq_wr_req_addr,
    input wire [12:0] hq_wr_req_bytes,
    input wire hq_wr_valid,
    input wire mov_hq_wr_ready,
    input wire [1023:0] hq_wr_data,
    input wire [127:0] hq_wr_strb,
    input wire hq_wr_last,
    input wire hq_load_valid,
    input wire ldr_load_ready,
    input wire [5:0] hq_load_handle,
    input wire [63:0] hq_load_addr,
    input wire [31:0] hq_load_bytes,
    input wire hq_unload_valid,
    input wire ldr_unload_ready,
    input wire [5:0] hq_unload_handle,
    input wire hq_run_valid,
    input wire rsv_run_ready,
    input wire [5:0] hq_run_handle,
    input wire hq_sched_cfg_valid,
    input wire [5:0] hq_sched_cfg_handle,
    input wire hq_fatal,
    input wire [7:0] hq_fatal_cause,
    input wire fatal_raise,
    input wire hq_cnt_command,
    input wire [15:0] csr_cq_head,
    input wire [3:0] csr_cq_size,
    input wire rsv_run_done_valid,
    input wire [5:0] rsv_run_done_handle,
    input wire [63:0] run_live,
    input wire [63:0] handle_running,
    input wire [63:0] run_pending_q,
    input wire load_busy_q,
    input wire load_pending_q,
    input wire ldr_load_done_valid,
    input wire hq_cnt_abort,
    input wire abt_done_valid,
    input wire [5:0] abt_done_sched,
    input wire [63:0] abt_aborting,
    input wire [63:0] run_aborted_q,
    input wire csr_enable,
    input wire [511:0] hq_run_number,
    input wire [15:0] hq_cq_tail,
    input wire hq_cnt_completion,
    input wire [15:0] hq_sq_head
);

  // read requests
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_req_valid && !mov_hq_rd_req_ready |=> hq_rd_req_valid && $stable(hq_rd_req_addr) && $stable(hq_rd_req_bytes));
  a_rd_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_req_valid |-> hq_rd_req_addr[6:0] == 0 && hq_rd_req_bytes != 0 && hq_rd_req_bytes <= 2048
          && {1'b0, hq_rd_req_addr[10:0]} + {1'b0, hq_rd_req_bytes[11:0]} <= 13'd2048);
  a_rd_always_ready : assert property (@(posedge clk) disable iff (!rst_n) mov_hq_rd_valid |-> hq_rd_ready);

  // write requests and beats
  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_req_valid && !mov_hq_wr_req_ready |=> hq_wr_req_valid && $stable(hq_wr_req_addr) && $stable(hq_wr_req_bytes));
  a_wr_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_req_valid |-> hq_wr_req_addr[6:0] == 0 && hq_wr_req_bytes == 13'd128);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_valid && !mov_hq_wr_ready |=> hq_wr_valid && $stable(hq_wr_data) && $stable(hq_wr_strb) && $stable(hq_wr_last));
  a_wr_single_beat : assert property (@(posedge clk) disable iff (!rst_n) hq_wr_valid |-> hq_wr_last && hq_wr_strb != 0);

  // one beat follows each request
  reg [2:0] wr_beats_owed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beats_owed_q <= 3'd0;
    end else begin
      wr_beats_owed_q <= wr_beats_owed_q + {2'd0, hq_wr_req_valid && mov_hq_wr_req_ready}
          - {2'd0, hq_wr_valid && mov_hq_wr_ready};
    end
  end

  a_wr_beat_after_req : assert property (@(posedge clk) disable iff (!rst_n) hq_wr_valid |-> wr_beats_owed_q != 0);
  a_wr_owed_bound : assert property (@(posedge clk) disable iff (!rst_n) wr_beats_owed_q <= 3'd1);

  // unit requests
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_load_valid && !ldr_load_ready |=> hq_load_valid && $stable(hq_load_handle) && $stable(hq_load_addr)
          && $stable(hq_load_bytes));
  a_unload_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_unload_valid && !ldr_unload_ready |=> hq_unload_valid && $stable(hq_unload_handle));
  a_run_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_run_valid && !rsv_run_ready |=> hq_run_valid && $stable(hq_run_handle));

  // configuration goes out the cycle before a load is offered
  a_config_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_load_valid && !$past(hq_load_valid) |-> $past(hq_sched_cfg_valid) && $past(hq_sched_cfg_handle) == hq_load_handle);
  a_config_load :
  assert property (@(posedge clk) disable iff (!rst_n) hq_sched_cfg_valid |=> hq_load_valid);

  // one load at a time, and its end comes only while one is open
  a_load_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_load_done_valid |-> load_busy_q && !load_pending_q);

  // run ends only for live runs, and each is held until posted
  a_run_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_run_done_valid |-> run_live[rsv_run_done_handle]);
  a_pending_running : assert property (@(posedge clk) disable iff (!rst_n) (run_pending_q & ~handle_running) == 64'd0);

  // a run starts only once the abort of its handle has drained
  a_run_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n) hq_run_valid && rsv_run_ready |-> !abt_aborting[hq_run_handle]);

  // an abort is counted in the cycle after it ends a run, which then completes ABORTED
  a_abort_count_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_cnt_abort |-> $past(abt_done_valid) && run_pending_q[$past(abt_done_sched)] && run_aborted_q[$past(abt_done_sched)]);
  a_abort_count_when_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      abt_done_valid && run_live[abt_done_sched] && !(rsv_run_done_valid && rsv_run_done_handle == abt_done_sched)
      |=> hq_cnt_abort);

  // fatal state is sticky with a known cause
  a_fatal_sticky : assert property (@(posedge clk) disable iff (!rst_n) hq_fatal |=> hq_fatal && $stable(hq_fatal_cause));
  a_fatal_cause :
  assert property (@(posedge clk) disable iff (!rst_n) hq_fatal |-> hq_fatal_cause >= 8'd1 && hq_fatal_cause <= 8'd3);

  // No command is taken from the cycle of a fatal error on. A take is
  // counted in the cycle after it.
  a_no_take_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) hq_fatal || fatal_raise |=> !hq_cnt_command);

  // nothing is taken while ENABLE is clear
  a_no_take_disabled : assert property (@(posedge clk) disable iff (!rst_n) !csr_enable |=> !hq_cnt_command);

  // SQ_HEAD moves in the cycle after the take is counted
  a_head_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(hq_sq_head) |-> $past(hq_cnt_command));

  // the tail and the completion count stop at a fatal error and move together
  a_tail_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) hq_fatal |=> $stable(hq_cq_tail));
  a_tail_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(hq_cq_tail) |-> $past(hq_cnt_completion));
  a_no_count_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) hq_fatal || fatal_raise |=> !hq_cnt_completion);

  // a run number moves by one, and only when its handle starts a run
  for (genvar h = 0; h < 64; h++) begin : g_run_number
    a_run_number_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(hq_run_number[h*8+:8]) |-> $past(hq_run_valid && rsv_run_ready && hq_run_handle == 6'(h))
            && hq_run_number[h*8+:8] == $past(hq_run_number[h*8+:8]) + 8'd1);
  end

endmodule

bind mdo_hostq hostq_checker u_hostq_checker (.*);

// completion ring never overruns software's head
module hostq_cpl_checker (
    input wire clk,
    input wire rst_n,
    input wire start_entry,
    input wire ring_full,
    input wire [3:0] kind_count,
    input wire mov_hq_wr_done_valid,
    input wire kind_out_valid,
    input wire fatal_raise,
    input wire cpl_valid,
    input wire cpl_ready,
    input wire start_irq,
    input wire fatal_pending_q,
    input wire [2:0] owed_q,
    input wire [1:0] wr_state_q,
    input wire wr_kind_q,
    input wire request_fire,
    input wire irq_due,
    input wire irq_done
);

  localparam WR_IDLE = 2'd0;
  localparam KIND_IRQ = 1'b1;

  a_no_overrun : assert property (@(posedge clk) disable iff (!rst_n) start_entry |-> !ring_full);
  a_kind_bound : assert property (@(posedge clk) disable iff (!rst_n) kind_count <= 4'd5);
  a_done_expected : assert property (@(posedge clk) disable iff (!rst_n) mov_hq_wr_done_valid |-> kind_out_valid);

  // remember the first fatal error
  reg fatal_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_seen_q <= 1'b0;
    end else if (fatal_raise) begin
      fatal_seen_q <= 1'b1;
    end
  end

  // no completion write starts after a fatal error, and entries still drain
  a_no_entry_after_fatal : assert property (@(posedge clk) disable iff (!rst_n) fatal_seen_q |-> !start_entry);
  a_drop_after_fatal : assert property (@(posedge clk) disable iff (!rst_n) fatal_seen_q && cpl_valid |-> cpl_ready);

  // the forced message is the last interrupt after a fatal error
  a_no_irq_after_forced :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_seen_q && !fatal_pending_q |-> !start_irq);

  // Entries wait while a message is owed, so only the writes in flight can add to it.
  a_owed_bound : assert property (@(posedge clk) disable iff (!rst_n) owed_q <= 3'd5);

  // count messages between their request and their done
  reg [2:0] messages_in_flight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      messages_in_flight_q <= 3'd0;
    end else begin
      messages_in_flight_q <= messages_in_flight_q + {2'd0, request_fire && wr_kind_q == KIND_IRQ} - {2'd0, irq_done};
    end
  end

  // A due message waits only for the write in progress or for another message,
  // never for entry writes alone.
  a_message_behind_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_due && !start_irq |-> wr_state_q != WR_IDLE || messages_in_flight_q != 3'd0);
  a_messages_bound : assert property (@(posedge clk) disable iff (!rst_n) messages_in_flight_q <= 3'd5);

endmodule

bind mdo_hostq_cpl hostq_cpl_checker u_hostq_cpl_checker (.*);

// command buffer bounds of the ring fetch
module hostq_fetch_checker (
    input wire clk,
    input wire rst_n,
    input wire [3:0] buffer_count_q,
    input wire [3:0] reserved_q,
    input wire mov_hq_rd_valid,
    input wire info_out_valid,
    input wire stage_request,
    input wire info_in_ready
);

  a_buffer_bound : assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q + reserved_q <= 4'd8);
  a_beat_expected : assert property (@(posedge clk) disable iff (!rst_n) mov_hq_rd_valid |-> info_out_valid);
  a_info_room : assert property (@(posedge clk) disable iff (!rst_n) stage_request |-> info_in_ready);

endmodule

bind mdo_hostq_fetch hostq_fetch_checker u_hostq_fetch_checker (.*);
