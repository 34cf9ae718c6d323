// Dispatcher transfer count of one schedule

module mdo_dispatch_limit (
    clk,
    rst_n,
    lim_limit,
    lim_pick,
    lim_complete,
    lim_back,
    lim_drop,
    lim_abort_end,
    lim_room
);

  `include "mdo_formats.vh"

  localparam COUNT_W = MDO_SQE_LIMIT_W;
  localparam HEAD_W = COUNT_W + 2;
  localparam STEP_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [COUNT_W:0] lim_limit;
  input wire lim_pick;
  input wire lim_complete;
  input wire lim_back;
  input wire lim_drop;
  input wire lim_abort_end;
  output wire lim_room;

  reg [COUNT_W-1:0] count_q;
  reg room_one_q;
  reg room_two_q;
  reg complete_q;

  // Take a completion a cycle after the port, which only delays the room
  // it gives. The count never goes below zero, so a cycle can take back
  // no more than the count holds.
  wire [1:0] taken_back = {1'b0, complete_q} + {1'b0, lim_back} + {1'b0, lim_drop};
  wire count_small = (count_q[COUNT_W-1:2] == {(COUNT_W - 2) {1'b0}});
  wire [1:0] give_back = (count_small && (count_q[1:0] < taken_back)) ? count_q[1:0] : taken_back;

  // step of the count, from -3 to 1
  wire [STEP_W-1:0] step = {2'b00, lim_pick} - {1'b0, give_back};
  wire [STEP_W-1:0] step_index = step + 3'd3;
  wire [COUNT_W-1:0] count_next = count_q + {{(COUNT_W - STEP_W) {step[STEP_W-1]}}, step};

  // Compare the room left before this cycle's events with every step at
  // once, so only the choice of step follows the events. over[i] is set
  // when the count plus i - 3 is below the limit.
  wire [HEAD_W-1:0] headroom = {1'b0, lim_limit} - {2'b00, count_q};
  wire head_negative = headroom[HEAD_W-1];
  wire [HEAD_W-2:0] head_size = headroom[HEAD_W-2:0];
  wire [7:0] over;

  assign over[0]   = !head_negative | (headroom[HEAD_W-1:1] == {(HEAD_W - 1) {1'b1}});
  assign over[1]   = !head_negative | (headroom == {HEAD_W{1'b1}});
  assign over[2]   = !head_negative;
  assign over[3]   = !head_negative & (head_size > {{(HEAD_W - 2) {1'b0}}, 1'b0});
  assign over[4]   = !head_negative & (head_size > {{(HEAD_W - 2) {1'b0}}, 1'b1});
  assign over[5]   = !head_negative & (head_size > {{(HEAD_W - 3) {1'b0}}, 2'd2});
  assign over[7:6] = 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      room_one_q <= 1'b1;
      room_two_q <= 1'b1;
      complete_q <= 1'b0;
    end else begin
      complete_q <= lim_complete & !lim_abort_end;
      if (lim_abort_end) begin
        count_q <= {COUNT_W{1'b0}};
        room_one_q <= 1'b1;
        room_two_q <= lim_limit > {{COUNT_W{1'b0}}, 1'b1};
      end else begin
        count_q <= count_next;
        room_one_q <= over[step_index];
        room_two_q <= over[step_index+1'b1];
      end
    end
  end

  // A pick in P1 is not in the count yet, so a pick now must leave room
  // for it as well.
  assign lim_room = lim_pick ? room_two_q : room_one_q;

endmodule
