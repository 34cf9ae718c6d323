// Send protocol engine, placeholder

module mdo_send (
    clk,
    rst_n,
    csr_incarnation,
    snd_init_done,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_snd_msg_peer,
    snd_ctl_valid,
    xp_snd_ctl_ready,
    snd_ctl_peer,
    snd_ctl_sched,
    snd_ctl_data,
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    snd_cpl_sched,
    snd_cpl_vertex,
    abt_aborting,
    snd_busy,
    snd_abort_valid,
    snd_abort_sched,
    snd_abort_error,
    snd_cnt_stale,
    snd_cnt_unmatched
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  output wire snd_init_done;
  input wire dsp_snd_valid;
  output wire snd_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_snd_desc;
  input wire xp_snd_msg_valid;
  output wire snd_msg_ready;
  input wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  input wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  output wire snd_ctl_valid;
  input wire xp_snd_ctl_ready;
  output wire [MDO_PEER_W-1:0] snd_ctl_peer;
  output wire [MDO_SCHED_W-1:0] snd_ctl_sched;
  output wire [MDO_CTL_DATA_W-1:0] snd_ctl_data;
  output wire snd_cpl_valid;
  input wire rsv_snd_cpl_ready;
  output wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] snd_busy;
  output wire snd_abort_valid;
  output wire [MDO_SCHED_W-1:0] snd_abort_sched;
  output wire [MDO_ERR_W-1:0] snd_abort_error;
  output wire snd_cnt_stale;
  output wire snd_cnt_unmatched;

  // Not built yet: every output is tied off and no request is accepted.
  assign snd_init_done = 1'b1;
  assign snd_dsp_ready = 0;
  assign snd_msg_ready = 0;
  assign snd_ctl_valid = 0;
  assign snd_ctl_peer = 0;
  assign snd_ctl_sched = 0;
  assign snd_ctl_data = 0;
  assign snd_cpl_valid = 0;
  assign snd_cpl_sched = 0;
  assign snd_cpl_vertex = 0;
  assign snd_busy = 0;
  assign snd_abort_valid = 0;
  assign snd_abort_sched = 0;
  assign snd_abort_error = 0;
  assign snd_cnt_stale = 0;
  assign snd_cnt_unmatched = 0;

endmodule
