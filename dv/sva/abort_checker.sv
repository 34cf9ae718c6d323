// Error and abort checker

module abort_checker (
    clk,
    rst_n,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    rsv_run_done_handle,
    rsv_busy,
    dsp_busy,
    snd_busy,
    rcv_busy,
    xp_busy,
    mov_busy,
    abt_aborting,
    abt_done_valid,
    abt_done_sched,
    abt_cnt_abort
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic hq_run_valid;
  input logic rsv_run_ready;
  input logic [MDO_SCHED_W-1:0] hq_run_handle;
  input logic rsv_run_done_valid;
  input logic [MDO_SCHED_W-1:0] rsv_run_done_handle;
  input logic [MDO_SCHED_COUNT-1:0] rsv_busy;
  input logic [MDO_SCHED_COUNT-1:0] dsp_busy;
  input logic [MDO_SCHED_COUNT-1:0] snd_busy;
  input logic [MDO_SCHED_COUNT-1:0] rcv_busy;
  input logic [MDO_SCHED_COUNT-1:0] xp_busy;
  input logic [MDO_SCHED_COUNT-1:0] mov_busy;
  input logic [MDO_SCHED_COUNT-1:0] abt_aborting;
  input logic abt_done_valid;
  input logic [MDO_SCHED_W-1:0] abt_done_sched;
  input logic abt_cnt_abort;

  wire [MDO_SCHED_COUNT-1:0] busy_any = rsv_busy | dsp_busy | snd_busy | rcv_busy | xp_busy | mov_busy;
  logic [MDO_SCHED_COUNT-1:0] busy_d1;
  logic [MDO_SCHED_COUNT-1:0] busy_d2;
  logic [MDO_SCHED_COUNT-1:0] running;
  logic [MDO_SCHED_COUNT-1:0] aborting_d1;

  // shadow of the running schedules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d1 <= '1;
      busy_d2 <= '1;
      running <= '0;
      aborting_d1 <= '0;
    end else begin
      aborting_d1 <= abt_aborting;
      busy_d1 <= busy_any;
      busy_d2 <= busy_d1;
      for (int s = 0; s < MDO_SCHED_COUNT; s++) begin
        if (hq_run_valid && rsv_run_ready && hq_run_handle == MDO_SCHED_W'(s)) running[s] <= 1'b1;
        else if (rsv_run_done_valid && rsv_run_done_handle == MDO_SCHED_W'(s) && !abt_aborting[s])
          running[s] <= 1'b0;
        else if (abt_done_valid && abt_done_sched == MDO_SCHED_W'(s)) running[s] <= 1'b0;
      end
    end
  end

  // a done pulse ends the abort of a drained schedule in the same cycle
  a_done_ends_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abt_done_valid |-> !abt_aborting[abt_done_sched] && aborting_d1[abt_done_sched]);
  a_done_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      abt_done_valid |-> !busy_d1[abt_done_sched] && !busy_d2[abt_done_sched]);
  a_count_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abt_cnt_abort == abt_done_valid);

  for (genvar s = 0; s < MDO_SCHED_COUNT; s++) begin : g_sched
    a_fall_with_done :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        abt_aborting[s]
    ) |-> abt_done_valid && abt_done_sched == MDO_SCHED_W'(s));
    a_rise_while_running :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        abt_aborting[s]
    ) |-> $past(
        running[s]
    ));
    a_rise_no_done :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        abt_aborting[s]
    ) |-> !(abt_done_valid && abt_done_sched == MDO_SCHED_W'(s)));
  end

  c_two_done :
  cover property (@(posedge clk) disable iff (!rst_n) abt_done_valid ##1 abt_done_valid);

endmodule

bind mdo_abort abort_checker u_abort_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hq_run_valid(hq_run_valid),
    .rsv_run_ready(rsv_run_ready),
    .hq_run_handle(hq_run_handle),
    .rsv_run_done_valid(rsv_run_done_valid),
    .rsv_run_done_handle(rsv_run_done_handle),
    .rsv_busy(rsv_busy),
    .dsp_busy(dsp_busy),
    .snd_busy(snd_busy),
    .rcv_busy(rcv_busy),
    .xp_busy(xp_busy),
    .mov_busy(mov_busy),
    .abt_aborting(abt_aborting),
    .abt_done_valid(abt_done_valid),
    .abt_done_sched(abt_done_sched),
    .abt_cnt_abort(abt_cnt_abort)
);
