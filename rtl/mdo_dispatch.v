// mdo_dispatch, placeholder

module mdo_dispatch (
    clk,
    rst_n,
    rsv_release_valid,
    rsv_release_sched,
    rsv_release_vertex,
    ldr_op_wr_valid,
    dsp_op_wr_ready,
    ldr_op_wr_vertex,
    ldr_op_wr_data,
    hq_sched_cfg_valid,
    hq_sched_cfg_handle,
    hq_sched_cfg_weight,
    hq_sched_cfg_limit,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    dsp_rcv_valid,
    rcv_dsp_ready,
    dsp_rcv_desc,
    dsp_rdma_valid,
    xp_dsp_ready,
    dsp_rdma_desc,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    rcv_back_valid,
    rcv_back_sched,
    rcv_back_vertex,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    dsp_cpl_sched,
    dsp_cpl_vertex,
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting,
    dsp_busy
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire rsv_release_valid;
  input wire [MDO_SCHED_W-1:0] rsv_release_sched;
  input wire [MDO_VERTEX_W-1:0] rsv_release_vertex;
  input wire ldr_op_wr_valid;
  output wire dsp_op_wr_ready;
  input wire [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  input wire [MDO_OPR_W-1:0] ldr_op_wr_data;
  input wire hq_sched_cfg_valid;
  input wire [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  input wire [MDO_SQE_WEIGHT_W-1:0] hq_sched_cfg_weight;
  input wire [MDO_SQE_LIMIT_W-1:0] hq_sched_cfg_limit;
  output wire dsp_snd_valid;
  input wire snd_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_snd_desc;
  output wire dsp_rcv_valid;
  input wire rcv_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_rcv_desc;
  output wire dsp_rdma_valid;
  input wire xp_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_rdma_desc;
  output wire dsp_local_valid;
  input wire mov_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_local_desc;
  input wire rcv_back_valid;
  input wire [MDO_SCHED_W-1:0] rcv_back_sched;
  input wire [MDO_VERTEX_W-1:0] rcv_back_vertex;
  output wire dsp_cpl_valid;
  input wire rsv_dsp_cpl_ready;
  output wire [MDO_SCHED_W-1:0] dsp_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  input wire rsv_cpl_taken_valid;
  input wire [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] dsp_busy;

  // Not built yet: every output is tied off and no request is accepted.
  assign dsp_op_wr_ready = 0;
  assign dsp_snd_valid = 0;
  assign dsp_snd_desc = 0;
  assign dsp_rcv_valid = 0;
  assign dsp_rcv_desc = 0;
  assign dsp_rdma_valid = 0;
  assign dsp_rdma_desc = 0;
  assign dsp_local_valid = 0;
  assign dsp_local_desc = 0;
  assign dsp_cpl_valid = 0;
  assign dsp_cpl_sched = 0;
  assign dsp_cpl_vertex = 0;
  assign dsp_busy = 0;

endmodule
