// Operand mover in-order read stream

module mdo_mover_stream (
    clk,
    rst_n,
    str_push_valid,
    str_push_ready,
    str_push_chunk,
    str_push_len,
    str_chunk_done,
    str_chunk_error,
    str_rd_valid,
    str_rd_chunk,
    str_rd_beat,
    str_rd_grant,
    str_data,
    str_release_valid,
    str_release_chunk,
    str_out_valid,
    str_out_ready,
    str_out_data,
    str_out_last,
    str_out_error
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam ORDER_W = MDO_CHUNK_W + MDO_CHUNK_BEAT_W;
  localparam OUT_W = MDO_BEAT_W + 2;
  localparam OUT_DEPTH = 8;
  localparam OUT_ADDR_W = 3;
  localparam FLIGHT = MDO_ROB_READ_LATENCY;

  input wire clk;
  input wire rst_n;
  input wire str_push_valid;
  output wire str_push_ready;
  input wire [MDO_CHUNK_W-1:0] str_push_chunk;
  input wire [MDO_CHUNK_BEAT_W-1:0] str_push_len;
  input wire [MDO_CHUNK_COUNT-1:0] str_chunk_done;
  input wire [MDO_CHUNK_COUNT-1:0] str_chunk_error;
  output wire str_rd_valid;
  output wire [MDO_CHUNK_W-1:0] str_rd_chunk;
  output wire [MDO_CHUNK_BEAT_W-1:0] str_rd_beat;
  input wire str_rd_grant;
  input wire [MDO_BEAT_W-1:0] str_data;
  output reg str_release_valid;
  output reg [MDO_CHUNK_W-1:0] str_release_chunk;
  output wire str_out_valid;
  input wire str_out_ready;
  output wire [MDO_BEAT_W-1:0] str_out_data;
  output wire str_out_last;
  output wire str_out_error;

  wire [MDO_CHUNK_W:0] order_count_unused;
  wire out_ready_unused;

  wire order_valid;
  wire [ORDER_W-1:0] order_head;
  wire [MDO_CHUNK_W-1:0] head_chunk = order_head[ORDER_W-1:MDO_CHUNK_BEAT_W];
  wire [MDO_CHUNK_BEAT_W-1:0] head_len = order_head[MDO_CHUNK_BEAT_W-1:0];
  wire head_last;
  wire [OUT_ADDR_W:0] out_count;
  wire [OUT_W-1:0] out_word;
  wire out_push;
  wire fifo_valid;
  wire slice_ready;
  wire [OUT_W-1:0] fifo_word;

  reg [MDO_CHUNK_BEAT_W-1:0] beat_q;
  reg [FLIGHT-1:0] flight_q;
  reg [FLIGHT-1:0] flight_last_q;
  reg [FLIGHT-1:0] flight_error_q;
  reg [OUT_ADDR_W:0] flight_count;

  integer i;

  // chunks in request order
  mdo_fifo #(
      .WIDTH (ORDER_W),
      .DEPTH (MDO_CHUNK_COUNT),
      .ADDR_W(MDO_CHUNK_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(str_push_valid),
      .fifo_in_ready(str_push_ready),
      .fifo_in_data({str_push_chunk, str_push_len}),
      .fifo_out_valid(order_valid),
      .fifo_out_ready(str_rd_grant && head_last),
      .fifo_out_data(order_head),
      .fifo_count(order_count_unused)
  );

  // count the reads in flight
  always @(*) begin
    flight_count = {(OUT_ADDR_W + 1) {1'b0}};
    for (i = 0; i < FLIGHT; i = i + 1) begin
      flight_count = flight_count + {{OUT_ADDR_W{1'b0}}, flight_q[i]};
    end
  end

  // Deliver a chunk only once complete, so its error flag covers every beat.
  assign head_last = (beat_q == head_len);
  assign str_rd_valid = order_valid && str_chunk_done[head_chunk] &&
      ({1'b0, out_count} + {1'b0, flight_count} < OUT_DEPTH[OUT_ADDR_W+1:0]);
  assign str_rd_chunk = head_chunk;
  assign str_rd_beat = beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      flight_q <= {FLIGHT{1'b0}};
      flight_last_q <= {FLIGHT{1'b0}};
      flight_error_q <= {FLIGHT{1'b0}};
      str_release_valid <= 1'b0;
      str_release_chunk <= {MDO_CHUNK_W{1'b0}};
    end else begin
      flight_q <= {flight_q[FLIGHT-2:0], str_rd_grant};
      flight_last_q <= {flight_last_q[FLIGHT-2:0], head_last};
      flight_error_q <= {flight_error_q[FLIGHT-2:0], str_chunk_error[head_chunk]};
      str_release_valid <= str_rd_grant && head_last;
      str_release_chunk <= head_chunk;
      if (str_rd_grant) begin
        beat_q <= head_last ? {MDO_CHUNK_BEAT_W{1'b0}} : beat_q + 1'b1;
      end
    end
  end

  // The out FIFO holds every read in flight besides the beats waiting, so a
  // client that takes one beat a cycle is never held back. Its depth is past
  // the flow's limit for flops and it is kept in a RAM.
  assign out_push = flight_q[FLIGHT-1];

  mdo_fifo_ram #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(out_push),
      .fifo_in_ready(out_ready_unused),
      .fifo_in_data({flight_error_q[FLIGHT-1], flight_last_q[FLIGHT-1], str_data}),
      .fifo_out_valid(fifo_valid),
      .fifo_out_ready(slice_ready),
      .fifo_out_data(fifo_word),
      .fifo_count(out_count)
  );

  // A register slice keeps the client's ready off the RAM's read enable.
  mdo_mover_slice #(
      .WIDTH(OUT_W)
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(fifo_valid),
      .slice_in_ready(slice_ready),
      .slice_in_data(fifo_word),
      .slice_out_valid(str_out_valid),
      .slice_out_ready(str_out_ready),
      .slice_out_data(out_word)
  );

  assign str_out_data  = out_word[MDO_BEAT_W-1:0];
  assign str_out_last  = out_word[MDO_BEAT_W];
  assign str_out_error = out_word[MDO_BEAT_W+1];

endmodule
