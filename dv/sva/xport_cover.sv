// Transport interface cover points

module xport_cover (
    clk,
    rst_n,
    m_axis_wr_tvalid,
    m_axis_wr_tready,
    m_axis_wr_tdata,
    s_axis_cpl_tvalid,
    s_axis_cpl_tready,
    s_axis_cpl_tdata,
    s_axis_ctl_tvalid,
    s_axis_ctl_tready,
    s_axis_ctl_tdata,
    s_axis_rxd_tvalid,
    s_axis_rxd_tready,
    s_axis_rxd_tuser,
    csr_credit_load,
    xp_idle,
    xp_abort_valid,
    xp_abort_sched,
    xp_abort_run,
    xp_abort_error,
    xp_cnt_timeout,
    hq_run_number
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic m_axis_wr_tvalid;
  input logic m_axis_wr_tready;
  input logic [255:0] m_axis_wr_tdata;
  input logic s_axis_cpl_tvalid;
  input logic s_axis_cpl_tready;
  input logic [255:0] s_axis_cpl_tdata;
  input logic s_axis_ctl_tvalid;
  input logic s_axis_ctl_tready;
  input logic [511:0] s_axis_ctl_tdata;
  input logic s_axis_rxd_tvalid;
  input logic s_axis_rxd_tready;
  input logic [7:0] s_axis_rxd_tuser;
  input logic csr_credit_load;
  input logic xp_idle;
  input logic xp_abort_valid;
  input logic [MDO_SCHED_W-1:0] xp_abort_sched;
  input logic [MDO_RUN_W-1:0] xp_abort_run;
  input logic [MDO_ERR_W-1:0] xp_abort_error;
  input logic xp_cnt_timeout;
  input logic [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;

  localparam int CONTROL_TAGS = 64;
  localparam int BULK_TAGS = 192;

  wire wr_take = m_axis_wr_tvalid && m_axis_wr_tready;
  wire cpl_take = s_axis_cpl_tvalid && s_axis_cpl_tready;
  wire ctl_in_take = s_axis_ctl_tvalid && s_axis_ctl_tready;
  wire rxd_take = s_axis_rxd_tvalid && s_axis_rxd_tready;
  wire [7:0] wr_tag = m_axis_wr_tdata[MDO_WR_TAG_LSB+:8];
  wire [7:0] cpl_tag = s_axis_cpl_tdata[MDO_CPL_TAG_LSB+:8];
  wire [7:0] cpl_status = s_axis_cpl_tdata[MDO_CPL_STATUS_LSB+:8];
  wire [MDO_MSG_TYPE_W-1:0] in_type = s_axis_ctl_tdata[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];

  // Track outstanding tags
  logic [255:0] tag_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_q <= '0;
    end else begin
      if (cpl_take) tag_out_q[cpl_tag] <= 1'b0;
      if (wr_take) tag_out_q[wr_tag] <= 1'b1;
    end
  end

  wire [6:0] control_out = $countones(tag_out_q[CONTROL_TAGS-1:0]);
  wire [8:0] bulk_out = $countones(tag_out_q[255:CONTROL_TAGS]);

  // tag pools
  c_control_tags_all_out :
  cover property (@(posedge clk) disable iff (!rst_n) control_out == CONTROL_TAGS[6:0]);
  c_bulk_tags_all_out :
  cover property (@(posedge clk) disable iff (!rst_n) bulk_out == BULK_TAGS[8:0]);

  // completions
  c_completion_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && cpl_status != MDO_CPL_STATUS_OK);
  c_completion_not_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && !tag_out_q[cpl_tag]);
  c_completion_beside_request :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && wr_take);

  // incoming streams
  c_message_unknown_type :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in_take && (in_type < MDO_MSG_SND_RDY || in_type > MDO_MSG_RCV_CANCEL));
  c_data_not_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) rxd_take && !tag_out_q[s_axis_rxd_tuser]);

  // credits and timeouts
  c_credit_load_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) csr_credit_load && !xp_idle);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) xp_cnt_timeout);
  c_abort_transport :
  cover property (@(posedge clk) disable iff (!rst_n) xp_abort_valid && xp_abort_error == MDO_ERR_TRANSPORT);

  // error reported for an earlier run of its schedule
  c_report_earlier_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      xp_abort_valid && xp_abort_run != hq_run_number[xp_abort_sched*MDO_RUN_W+:MDO_RUN_W]);

endmodule

bind mdo_xport xport_cover u_xport_cover (.*);
