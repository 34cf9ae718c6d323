// Operand mover receive data path

module mdo_mover_rxd (
    clk,
    rst_n,
    rxd_enable,
    xp_rxd_valid,
    xp_rxd_data,
    xp_rxd_last,
    xp_rxd_addr,
    xp_rxd_bytes,
    xp_rxd_sched,
    xp_rxd_reduce,
    xp_rxd_chunk,
    xp_rxd_format,
    xp_rxd_operator,
    xp_rxd_saturate,
    rxd_accept,
    abt_aborting,
    rxd_chunk_count,
    rxd_chunk_done,
    rxd_chunk_error,
    rxd_chunk_sched,
    rcv_chunk_hold,
    mov_chunk_open_next,
    mov_chunk_open,
    rxd_rob_valid,
    rxd_rob_chunk,
    rxd_rob_beat,
    rxd_rob_grant,
    rxd_rob_data,
    rxd_release_valid,
    rxd_release_chunk,
    rxd_tag_any,
    rxd_tag_id,
    rxd_tag_want,
    rxd_tag_alloc,
    rxd_tag_poison,
    rxd_plain_valid,
    rxd_plain_poison,
    mov_red_valid,
    mov_red_format,
    mov_red_operator,
    mov_red_saturate,
    mov_red_data_a,
    mov_red_data_b,
    mov_red_user,
    red_out_valid,
    red_out_data,
    red_out_user,
    red_burst_valid,
    red_burst_take,
    red_burst_tag,
    red_burst_addr,
    red_burst_bytes,
    red_beat_valid,
    red_beat_ready,
    red_beat_data,
    red_beat_poison
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam DESC_W = MDO_CHUNK_W + MDO_ADDR_W + BYTES_W;
  localparam RESULT_DEPTH = 32;
  localparam RESULT_ADDR_W = 5;
  localparam CTRL_W = MDO_FMT_W + MDO_ROP_W + 1 + 16;
  localparam RESULT_W = MDO_BEAT_W + 2;
  localparam USER_LAST = 0;
  localparam USER_POISON = 1;

  input wire clk;
  input wire rst_n;
  input wire rxd_enable;
  input wire xp_rxd_valid;
  input wire [MDO_BEAT_W-1:0] xp_rxd_data;
  input wire xp_rxd_last;
  input wire [MDO_ADDR_W-1:0] xp_rxd_addr;
  input wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  input wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  input wire xp_rxd_reduce;
  input wire [MDO_CHUNK_W-1:0] xp_rxd_chunk;
  input wire [MDO_FMT_W-1:0] xp_rxd_format;
  input wire [MDO_ROP_W-1:0] xp_rxd_operator;
  input wire xp_rxd_saturate;
  input wire rxd_accept;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_CHUNK_COUNT*5-1:0] rxd_chunk_count;
  input wire [MDO_CHUNK_COUNT-1:0] rxd_chunk_done;
  input wire [MDO_CHUNK_COUNT-1:0] rxd_chunk_error;
  input wire [MDO_CHUNK_COUNT*MDO_SCHED_W-1:0] rxd_chunk_sched;
  input wire [MDO_CHUNK_COUNT-1:0] rcv_chunk_hold;
  output reg [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  output reg [MDO_CHUNK_COUNT-1:0] mov_chunk_open;
  output wire rxd_rob_valid;
  output wire [MDO_CHUNK_W-1:0] rxd_rob_chunk;
  output wire [MDO_CHUNK_BEAT_W-1:0] rxd_rob_beat;
  input wire rxd_rob_grant;
  input wire [MDO_BEAT_W-1:0] rxd_rob_data;
  output reg rxd_release_valid;
  output reg [MDO_CHUNK_W-1:0] rxd_release_chunk;
  input wire rxd_tag_any;
  input wire [MDO_AXI_ID_W-1:0] rxd_tag_id;
  output wire rxd_tag_want;
  output wire rxd_tag_alloc;
  output wire rxd_tag_poison;
  output wire rxd_plain_valid;
  output wire rxd_plain_poison;
  output reg mov_red_valid;
  output reg [MDO_FMT_W-1:0] mov_red_format;
  output reg [MDO_ROP_W-1:0] mov_red_operator;
  output reg mov_red_saturate;
  output wire [MDO_BEAT_W-1:0] mov_red_data_a;
  output reg [MDO_BEAT_W-1:0] mov_red_data_b;
  output reg [15:0] mov_red_user;
  input wire red_out_valid;
  input wire [MDO_BEAT_W-1:0] red_out_data;
  input wire [15:0] red_out_user;
  output wire red_burst_valid;
  input wire red_burst_take;
  output wire [MDO_AXI_ID_W-1:0] red_burst_tag;
  output wire [MDO_ADDR_W-1:0] red_burst_addr;
  output wire [MDO_PIECE_BYTES_W:0] red_burst_bytes;
  output wire red_beat_valid;
  input wire red_beat_ready;
  output wire [MDO_BEAT_W-1:0] red_beat_data;
  output wire red_beat_poison;

  wire [RESULT_ADDR_W:0] desc_count_unused;
  wire result_ready_unused;
  wire [RESULT_ADDR_W:0] result_count_unused;

  reg mid_q;
  reg [MDO_CHUNK_BEAT_W-1:0] beat_q;
  reg poison_q;
  reg [5:0] pending_q;
  reg [MDO_CHUNK_COUNT-1:0] chunk_arrived;

  // reduce operands waiting for the buffer's read
  reg [MDO_ROB_READ_LATENCY-2:0] flight_q;
  reg [CTRL_W-1:0] flight_ctrl_q[0:MDO_ROB_READ_LATENCY-2];
  reg [MDO_BEAT_W-1:0] flight_data_q[0:MDO_ROB_READ_LATENCY-2];
  integer k;

  wire chunk_done = rxd_chunk_done[xp_rxd_chunk];
  wire start_poison = abt_aborting[xp_rxd_sched] | rxd_chunk_error[xp_rxd_chunk];
  wire beat_arrived = chunk_arrived[xp_rxd_chunk];
  wire beat_poison = (mid_q ? poison_q : start_poison) | rxd_chunk_error[xp_rxd_chunk] |
      !beat_arrived;
  wire desc_ready;
  wire desc_valid;
  wire [DESC_W-1:0] desc_word;
  wire result_valid;
  wire [RESULT_W-1:0] result_word;
  wire fifo_valid;
  wire slice_ready;
  wire [RESULT_W-1:0] fifo_word;
  wire result_pop = red_beat_valid & red_beat_ready;
  wire unused_user = |red_out_user[15:2];

  // Compare every chunk's beat count with the current beat ahead of the
  // chunk lookup, which keeps the operand gate short from xp_rxd_chunk to
  // the ready of the transport port.
  integer a;
  always @(*) begin
    for (a = 0; a < MDO_CHUNK_COUNT; a = a + 1) begin
      chunk_arrived[a] = rxd_chunk_count[a*5+:5] > {1'b0, beat_q};
    end
  end

  // response framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q <= 1'b0;
      beat_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      poison_q <= 1'b0;
    end else if (xp_rxd_valid && rxd_accept) begin
      mid_q  <= !xp_rxd_last;
      beat_q <= xp_rxd_last ? {MDO_CHUNK_BEAT_W{1'b0}} : beat_q + 1'b1;
      if (!mid_q) begin
        poison_q <= start_poison;
      end
    end
  end

  // Open a chunk to the transport port once its operand is complete and the
  // receive engine no longer holds it, or at once when its read failed or its
  // schedule aborts. The port takes no beat of a reduce response before its
  // chunk opens. The port's per-tag gate bits register the open flags
  // themselves, so they take the next value, a cycle ahead of the flag.
  integer c;
  always @(*) begin
    for (c = 0; c < MDO_CHUNK_COUNT; c = c + 1) begin
      mov_chunk_open_next[c] = (rxd_chunk_done[c] & !rcv_chunk_hold[c]) | rxd_chunk_error[c] |
          abt_aborting[rxd_chunk_sched[c*MDO_SCHED_W+:MDO_SCHED_W]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mov_chunk_open <= {MDO_CHUNK_COUNT{1'b0}};
    end else begin
      mov_chunk_open <= mov_chunk_open_next;
    end
  end

  // plain responses go to the write engine
  assign rxd_plain_valid = rxd_enable && xp_rxd_valid && !xp_rxd_reduce && !mid_q;
  assign rxd_plain_poison = abt_aborting[xp_rxd_sched];

  // A reduce beat waits for its operand beat in the chunk. A beat past the end
  // of a complete chunk, or of a chunk whose read failed, is let through
  // poisoned so the burst still finishes.
  assign rxd_rob_valid = rxd_enable && xp_rxd_valid && xp_rxd_reduce &&
      (mid_q || (rxd_tag_any && desc_ready)) &&
      (beat_arrived || chunk_done || rxd_chunk_error[xp_rxd_chunk]) &&
      (pending_q < RESULT_DEPTH[5:0]);
  assign rxd_rob_chunk = xp_rxd_chunk;
  assign rxd_rob_beat = beat_q;
  assign rxd_tag_want = xp_rxd_valid && xp_rxd_reduce && !mid_q;
  assign rxd_tag_alloc = rxd_rob_grant && !mid_q;
  assign rxd_tag_poison = start_poison;

  mdo_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (RESULT_DEPTH),
      .ADDR_W(RESULT_ADDR_W)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(rxd_tag_alloc),
      .fifo_in_ready(desc_ready),
      .fifo_in_data({rxd_tag_id, xp_rxd_addr, xp_rxd_bytes}),
      .fifo_out_valid(desc_valid),
      .fifo_out_ready(red_burst_take),
      .fifo_out_data(desc_word),
      .fifo_count(desc_count_unused)
  );

  // free the chunk once its last operand beat is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_release_valid <= 1'b0;
      rxd_release_chunk <= {MDO_CHUNK_W{1'b0}};
    end else begin
      rxd_release_valid <= rxd_rob_grant && xp_rxd_last;
      rxd_release_chunk <= xp_rxd_chunk;
    end
  end

  // Carry the received beat and its controls beside the operand read, which
  // returns MDO_ROB_READ_LATENCY cycles after the grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= {(MDO_ROB_READ_LATENCY - 1) {1'b0}};
      for (k = 0; k < MDO_ROB_READ_LATENCY - 1; k = k + 1) begin
        flight_ctrl_q[k] <= {CTRL_W{1'b0}};
      end
      mov_red_valid <= 1'b0;
      mov_red_format <= {MDO_FMT_W{1'b0}};
      mov_red_operator <= {MDO_ROP_W{1'b0}};
      mov_red_saturate <= 1'b0;
      mov_red_user <= 16'd0;
    end else begin
      flight_q[0] <= rxd_rob_grant;
      if (rxd_rob_grant) begin
        flight_ctrl_q[0] <= {
          xp_rxd_format,
          xp_rxd_operator,
          xp_rxd_saturate,
          {(16 - MDO_AXI_ID_W - MDO_CHUNK_BEAT_W - 2) {1'b0}},
          rxd_tag_id,
          beat_q,
          beat_poison,
          xp_rxd_last
        };
      end
      for (k = 1; k < MDO_ROB_READ_LATENCY - 1; k = k + 1) begin
        flight_q[k] <= flight_q[k-1];
        if (flight_q[k-1]) begin
          flight_ctrl_q[k] <= flight_ctrl_q[k-1];
        end
      end
      mov_red_valid <= flight_q[MDO_ROB_READ_LATENCY-2];
      if (flight_q[MDO_ROB_READ_LATENCY-2]) begin
        {mov_red_format, mov_red_operator, mov_red_saturate, mov_red_user} <=
            flight_ctrl_q[MDO_ROB_READ_LATENCY-2];
      end
    end
  end

  always @(posedge clk) begin
    if (rxd_rob_grant) begin
      flight_data_q[0] <= xp_rxd_data;
    end
    for (k = 1; k < MDO_ROB_READ_LATENCY - 1; k = k + 1) begin
      if (flight_q[k-1]) begin
        flight_data_q[k] <= flight_data_q[k-1];
      end
    end
    if (flight_q[MDO_ROB_READ_LATENCY-2]) begin
      mov_red_data_b <= flight_data_q[MDO_ROB_READ_LATENCY-2];
    end
  end

  assign mov_red_data_a = rxd_rob_data;

  // Results cannot be held back, so a beat enters only with room reserved
  // for it in the result buffer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 6'd0;
    end else begin
      pending_q <= pending_q + {5'd0, rxd_rob_grant} - {5'd0, result_pop};
    end
  end

  mdo_fifo_ram #(
      .WIDTH (RESULT_W),
      .DEPTH (RESULT_DEPTH),
      .ADDR_W(RESULT_ADDR_W)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(red_out_valid),
      .fifo_in_ready(result_ready_unused),
      .fifo_in_data({red_out_user[USER_POISON], red_out_user[USER_LAST], red_out_data}),
      .fifo_out_valid(fifo_valid),
      .fifo_out_ready(slice_ready),
      .fifo_out_data(fifo_word),
      .fifo_count(result_count_unused)
  );

  // The result RAM spans several macros, so its read enable must come from
  // flops. A register slice takes the write engine's ready off that path, and
  // its two entries add to the room that the pending count reserves.
  mdo_mover_slice #(
      .WIDTH(RESULT_W)
  ) u_result_slice (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(fifo_valid),
      .slice_in_ready(slice_ready),
      .slice_in_data(fifo_word),
      .slice_out_valid(result_valid),
      .slice_out_ready(red_beat_ready),
      .slice_out_data(result_word)
  );

  // result bursts
  assign red_burst_valid = desc_valid && result_valid;
  assign red_burst_tag   = desc_word[DESC_W-1:DESC_W-MDO_CHUNK_W];
  assign red_burst_addr  = desc_word[BYTES_W+:MDO_ADDR_W];
  assign red_burst_bytes = desc_word[BYTES_W-1:0];
  assign red_beat_valid  = result_valid;
  assign red_beat_data   = result_word[MDO_BEAT_W-1:0];
  assign red_beat_poison = result_word[MDO_BEAT_W+1];

endmodule
