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

  // The settle window is three cycles of the raw busy inputs, taken while the
  // schedule is aborting. The unit registers them once on entry and posts the
  // completion two cycles after the last sample, so a done in cycle y stands
  // on the busy bits of cycles y-5 to y-3 and on the flag of cycle y-4.
  localparam int SETTLE_CYCLES = 3;
  localparam int DONE_LATENCY = 3;
  localparam int HISTORY = SETTLE_CYCLES + DONE_LATENCY;

  wire [MDO_SCHED_COUNT-1:0] busy_any = rsv_busy | dsp_busy | snd_busy | rcv_busy | xp_busy | mov_busy;
  logic [MDO_SCHED_COUNT-1:0] busy_past[HISTORY];
  logic [MDO_SCHED_COUNT-1:0] aborting_past[HISTORY];
  logic [MDO_SCHED_COUNT-1:0] running;
  logic [MDO_SCHED_COUNT-1:0] settle_busy;

  // busy bits seen inside the window of a done in this cycle
  always_comb begin
    settle_busy = '0;
    for (int k = DONE_LATENCY; k < HISTORY; k++) begin
      settle_busy = settle_busy | busy_past[k-1];
    end
  end

  // shadow of the running schedules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY; k++) begin
        busy_past[k] <= '1;
        aborting_past[k] <= '0;
      end
      running <= '0;
    end else begin
      busy_past[0] <= busy_any;
      aborting_past[0] <= abt_aborting;
      for (int k = 1; k < HISTORY; k++) begin
        busy_past[k] <= busy_past[k-1];
        aborting_past[k] <= aborting_past[k-1];
      end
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
      abt_done_valid |-> !abt_aborting[abt_done_sched] && aborting_past[0][abt_done_sched]);

  // no error completion while a busy bit of its schedule is set in the window
  a_done_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      abt_done_valid |-> !settle_busy[abt_done_sched] &&
                         aborting_past[DONE_LATENCY][abt_done_sched]);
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
