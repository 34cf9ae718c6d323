// Transport interface control message inboxes

module mdo_xport_inbox (
    clk,
    rst_n,
    inbox_enable,
    s_axis_ctl_tvalid,
    s_axis_ctl_tready,
    s_axis_ctl_tdata,
    s_axis_ctl_tuser,
    xp_snd_msg_valid,
    snd_msg_ready,
    xp_snd_msg_data,
    xp_snd_msg_peer,
    xp_rcv_msg_valid,
    rcv_msg_ready,
    xp_rcv_msg_data,
    xp_rcv_msg_peer
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam MESSAGE_W = MDO_PEER_W + MDO_CTL_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire inbox_enable;
  input wire s_axis_ctl_tvalid;
  output wire s_axis_ctl_tready;
  input wire [MDO_CTL_DATA_W-1:0] s_axis_ctl_tdata;
  input wire [MDO_PEER_W-1:0] s_axis_ctl_tuser;
  output wire xp_snd_msg_valid;
  input wire snd_msg_ready;
  output wire [MDO_CTL_DATA_W-1:0] xp_snd_msg_data;
  output wire [MDO_PEER_W-1:0] xp_snd_msg_peer;
  output wire xp_rcv_msg_valid;
  input wire rcv_msg_ready;
  output wire [MDO_CTL_DATA_W-1:0] xp_rcv_msg_data;
  output wire [MDO_PEER_W-1:0] xp_rcv_msg_peer;

  reg held_valid_q;
  reg held_send_q;
  reg held_recv_q;
  reg [MESSAGE_W-1:0] held_q;

  wire send_room;
  wire recv_room;
  wire [1:0] send_count_unused;
  wire [1:0] recv_count_unused;

  // Sort by type

  // The held message leaves for its own inbox only, and a message of an
  // unknown type leaves at once and is dropped. Ready comes from flops.
  wire [MDO_MSG_TYPE_W-1:0] in_type = s_axis_ctl_tdata[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W];
  wire in_send = (in_type == MDO_MSG_RCV_RDY) | (in_type == MDO_MSG_FIN) |
      (in_type == MDO_MSG_RCV_CANCEL);
  wire in_recv = (in_type == MDO_MSG_SND_RDY) | (in_type == MDO_MSG_ACK) |
      (in_type == MDO_MSG_FIN_ACK);
  wire held_leave = held_valid_q & (held_send_q ? send_room : (held_recv_q ? recv_room : 1'b1));
  wire take_ready = inbox_enable & (!held_valid_q | held_leave);
  wire take = s_axis_ctl_tvalid & take_ready;

  assign s_axis_ctl_tready = take_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_send_q  <= 1'b0;
      held_recv_q  <= 1'b0;
    end else if (take || held_leave) begin
      held_valid_q <= take;
      held_send_q  <= take & in_send;
      held_recv_q  <= take & in_recv;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      held_q <= {s_axis_ctl_tuser, s_axis_ctl_tdata};
    end
  end

  // Inboxes

  mdo_fifo #(
      .WIDTH (MESSAGE_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_send_inbox (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(held_leave & held_send_q),
      .fifo_in_ready(send_room),
      .fifo_in_data(held_q),
      .fifo_out_valid(xp_snd_msg_valid),
      .fifo_out_ready(snd_msg_ready),
      .fifo_out_data({xp_snd_msg_peer, xp_snd_msg_data}),
      .fifo_count(send_count_unused)
  );

  mdo_fifo #(
      .WIDTH (MESSAGE_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_recv_inbox (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(held_leave & held_recv_q),
      .fifo_in_ready(recv_room),
      .fifo_in_data(held_q),
      .fifo_out_valid(xp_rcv_msg_valid),
      .fifo_out_ready(rcv_msg_ready),
      .fifo_out_data({xp_rcv_msg_peer, xp_rcv_msg_data}),
      .fifo_count(recv_count_unused)
  );

endmodule
