// Error and abort, placeholder

module mdo_abort (
    clk,
    rst_n,
    csr_run_timeout,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    rsv_run_done_handle,
    hq_abort_valid,
    hq_abort_handle,
    snd_abort_valid,
    snd_abort_sched,
    snd_abort_error,
    rcv_abort_valid,
    rcv_abort_sched,
    rcv_abort_error,
    xp_abort_valid,
    xp_abort_sched,
    xp_abort_error,
    mov_abort_valid,
    mov_abort_sched,
    mov_abort_error,
    rsv_busy,
    dsp_busy,
    snd_busy,
    rcv_busy,
    xp_busy,
    mov_busy,
    abt_aborting,
    abt_done_valid,
    abt_done_sched,
    abt_done_error,
    abt_cnt_abort
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [31:0] csr_run_timeout;
  input wire hq_run_valid;
  input wire rsv_run_ready;
  input wire [MDO_SCHED_W-1:0] hq_run_handle;
  input wire rsv_run_done_valid;
  input wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  input wire hq_abort_valid;
  input wire [MDO_SCHED_W-1:0] hq_abort_handle;
  input wire snd_abort_valid;
  input wire [MDO_SCHED_W-1:0] snd_abort_sched;
  input wire [MDO_ERR_W-1:0] snd_abort_error;
  input wire rcv_abort_valid;
  input wire [MDO_SCHED_W-1:0] rcv_abort_sched;
  input wire [MDO_ERR_W-1:0] rcv_abort_error;
  input wire xp_abort_valid;
  input wire [MDO_SCHED_W-1:0] xp_abort_sched;
  input wire [MDO_ERR_W-1:0] xp_abort_error;
  input wire mov_abort_valid;
  input wire [MDO_SCHED_W-1:0] mov_abort_sched;
  input wire [MDO_ERR_W-1:0] mov_abort_error;
  input wire [MDO_SCHED_COUNT-1:0] rsv_busy;
  input wire [MDO_SCHED_COUNT-1:0] dsp_busy;
  input wire [MDO_SCHED_COUNT-1:0] snd_busy;
  input wire [MDO_SCHED_COUNT-1:0] rcv_busy;
  input wire [MDO_SCHED_COUNT-1:0] xp_busy;
  input wire [MDO_SCHED_COUNT-1:0] mov_busy;
  output wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire abt_done_valid;
  output wire [MDO_SCHED_W-1:0] abt_done_sched;
  output wire [MDO_ERR_W-1:0] abt_done_error;
  output wire abt_cnt_abort;

  // Not built yet: every output is tied off and no request is accepted.
  assign abt_aborting = 0;
  assign abt_done_valid = 0;
  assign abt_done_sched = 0;
  assign abt_done_error = 0;
  assign abt_cnt_abort = 0;

endmodule
