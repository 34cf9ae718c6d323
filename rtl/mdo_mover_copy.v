// Operand mover local copy engine

module mdo_mover_copy (
    clk,
    rst_n,
    copy_enable,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    mov_cpl_valid,
    rsv_mov_cpl_ready,
    mov_cpl_sched,
    mov_cpl_vertex,
    abt_aborting,
    copy_rd_valid,
    copy_rd_ready,
    copy_rd_chunk,
    copy_rd_sched,
    copy_rd_addr,
    copy_rd_bytes,
    copy_chunk_done,
    copy_chunk_error,
    copy_rob_valid,
    copy_rob_chunk,
    copy_rob_beat,
    copy_rob_grant,
    copy_rob_data,
    copy_release_valid,
    copy_release_chunk,
    copy_burst_valid,
    copy_burst_take,
    copy_burst_addr,
    copy_burst_bytes,
    copy_beat_valid,
    copy_beat_ready,
    copy_beat_data,
    copy_b_valid,
    copy_b_error,
    copy_active,
    copy_sched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam PIECE_W = MDO_CHUNK_W + MDO_ADDR_W + BYTES_W;
  localparam BURST_W = MDO_ADDR_W + BYTES_W;
  localparam PIECE_DEPTH = 16;
  localparam PENDING_W = 8;
  localparam OUT_DEPTH = 8;
  localparam OUT_ADDR_W = 3;
  localparam FLIGHT = MDO_ROB_READ_LATENCY;

  input wire clk;
  input wire rst_n;
  input wire copy_enable;
  input wire dsp_local_valid;
  output wire mov_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_local_desc;
  output reg mov_cpl_valid;
  input wire rsv_mov_cpl_ready;
  output wire [MDO_SCHED_W-1:0] mov_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] mov_cpl_vertex;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire copy_rd_valid;
  input wire copy_rd_ready;
  input wire [MDO_CHUNK_W-1:0] copy_rd_chunk;
  output wire [MDO_SCHED_W-1:0] copy_rd_sched;
  output wire [MDO_ADDR_W-1:0] copy_rd_addr;
  output wire [MDO_PIECE_BYTES_W:0] copy_rd_bytes;
  input wire [MDO_CHUNK_COUNT-1:0] copy_chunk_done;
  input wire [MDO_CHUNK_COUNT-1:0] copy_chunk_error;
  output wire copy_rob_valid;
  output wire [MDO_CHUNK_W-1:0] copy_rob_chunk;
  output wire [MDO_CHUNK_BEAT_W-1:0] copy_rob_beat;
  input wire copy_rob_grant;
  input wire [MDO_BEAT_W-1:0] copy_rob_data;
  output reg copy_release_valid;
  output reg [MDO_CHUNK_W-1:0] copy_release_chunk;
  output wire copy_burst_valid;
  input wire copy_burst_take;
  output wire [MDO_ADDR_W-1:0] copy_burst_addr;
  output wire [MDO_PIECE_BYTES_W:0] copy_burst_bytes;
  output wire copy_beat_valid;
  input wire copy_beat_ready;
  output wire [MDO_BEAT_W-1:0] copy_beat_data;
  input wire copy_b_valid;
  input wire copy_b_error;
  output wire copy_active;
  output wire [MDO_SCHED_W-1:0] copy_sched;

  wire [4:0] piece_count_unused;
  wire [2:0] burst_count_unused;
  wire out_ready_unused;

  reg active_q;
  reg [MDO_SCHED_W-1:0] sched_q;
  reg [MDO_VERTEX_W-1:0] vertex_q;
  reg [MDO_ADDR_W-1:0] src_q;
  reg [MDO_ADDR_W-1:0] dst_q;
  reg [MDO_LEN_W-1:0] remain_q;
  reg [BYTES_W-1:0] piece_q;
  reg piece_valid_q;
  reg failed_q;
  reg [PENDING_W-1:0] pending_q;
  reg [MDO_CHUNK_BEAT_W-1:0] beat_q;
  reg [FLIGHT-1:0] flight_q;
  reg [OUT_ADDR_W:0] flight_count;

  integer i;

  wire stop = failed_q | abt_aborting[sched_q];
  wire piece_push_ready;
  wire piece_valid;
  wire [PIECE_W-1:0] piece_head;
  wire [MDO_CHUNK_W-1:0] head_chunk = piece_head[PIECE_W-1:PIECE_W-MDO_CHUNK_W];
  wire [MDO_ADDR_W-1:0] head_dst = piece_head[BYTES_W+:MDO_ADDR_W];
  wire [BYTES_W-1:0] head_bytes = piece_head[BYTES_W-1:0];
  wire [MDO_CHUNK_BEAT_W-1:0] head_len;
  wire [1:0] head_len_unused_high;
  wire [6:0] head_len_unused_low;
  wire desc_unused = |{
    dsp_local_desc[MDO_DSC_W-1:MDO_DSC_LOCAL_RANK_LSB],
    dsp_local_desc[MDO_DSC_LENGTH_LSB-1:MDO_DSC_OPCODE_LSB]
  };
  wire head_last = (beat_q == head_len);
  wire head_ready = piece_valid && copy_chunk_done[head_chunk];
  wire head_skip = head_ready && (beat_q == {MDO_CHUNK_BEAT_W{1'b0}}) &&
      (copy_chunk_error[head_chunk] || stop);
  wire burst_push_ready;
  wire burst_valid;
  wire [BURST_W-1:0] burst_word;
  wire [OUT_ADDR_W:0] out_count;
  wire out_push;
  wire fifo_valid;
  wire slice_ready;
  wire [MDO_BEAT_W-1:0] fifo_word;
  wire [BYTES_W-1:0] room_src = 13'd2048 - {2'b00, src_q[10:0]};
  wire [BYTES_W-1:0] room_dst = 13'd2048 - {2'b00, dst_q[10:0]};
  wire [BYTES_W-1:0] room = (room_src < room_dst) ? room_src : room_dst;
  wire remain_small = (remain_q[MDO_LEN_W-1:BYTES_W] == 0) && (remain_q[BYTES_W-1:0] < room);
  wire copy_done = active_q && !mov_cpl_valid && (pending_q == 0) && (stop || (remain_q == 0));
  wire [PENDING_W-1:0] pending_add = {{(PENDING_W - 1) {1'b0}}, copy_rd_ready};
  wire [PENDING_W-1:0] pending_sub = {{(PENDING_W - 1) {1'b0}}, head_skip} +
      {{(PENDING_W - 1) {1'b0}}, copy_b_valid};

  assign {head_len_unused_high, head_len, head_len_unused_low} = head_bytes - 1'b1;

  // descriptor
  assign mov_dsp_ready = copy_enable && !active_q;
  assign mov_cpl_sched = sched_q;
  assign mov_cpl_vertex = vertex_q;
  assign copy_active = active_q;
  assign copy_sched = sched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      sched_q <= {MDO_SCHED_W{1'b0}};
      vertex_q <= {MDO_VERTEX_W{1'b0}};
      src_q <= {MDO_ADDR_W{1'b0}};
      dst_q <= {MDO_ADDR_W{1'b0}};
      remain_q <= {MDO_LEN_W{1'b0}};
      piece_q <= {BYTES_W{1'b0}};
      piece_valid_q <= 1'b0;
      failed_q <= 1'b0;
      pending_q <= {PENDING_W{1'b0}};
      mov_cpl_valid <= 1'b0;
    end else begin
      if (dsp_local_valid && mov_dsp_ready) begin
        active_q <= 1'b1;
        sched_q <= dsp_local_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
        vertex_q <= dsp_local_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W];
        src_q <= dsp_local_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W];
        dst_q <= dsp_local_desc[MDO_DSC_ADDR_B_LSB+:MDO_ADDR_W];
        remain_q <= dsp_local_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W];
        piece_valid_q <= 1'b0;
        failed_q <= 1'b0;
      end else if (copy_rd_ready) begin
        src_q <= src_q + {{(MDO_ADDR_W - BYTES_W) {1'b0}}, piece_q};
        dst_q <= dst_q + {{(MDO_ADDR_W - BYTES_W) {1'b0}}, piece_q};
        remain_q <= remain_q - {{(MDO_LEN_W - BYTES_W) {1'b0}}, piece_q};
        piece_valid_q <= 1'b0;
      end else begin
        // size the next piece one cycle ahead of its read
        piece_q <= remain_small ? remain_q[BYTES_W-1:0] : room;
        piece_valid_q <= active_q;
      end

      if (active_q && ((head_skip && copy_chunk_error[head_chunk]) ||
                       (copy_b_valid && copy_b_error) || abt_aborting[sched_q])) begin
        failed_q <= 1'b1;
      end

      pending_q <= pending_q + pending_add - pending_sub;

      // finish, completing only a copy that saw no error
      if (copy_done) begin
        if (stop) begin
          active_q <= 1'b0;
        end else begin
          mov_cpl_valid <= 1'b1;
        end
      end
      if (mov_cpl_valid && rsv_mov_cpl_ready) begin
        mov_cpl_valid <= 1'b0;
        active_q <= 1'b0;
      end
    end
  end

  // piece reads
  assign copy_rd_valid = active_q && piece_valid_q && (remain_q != 0) && !stop &&
      piece_push_ready && (pending_q < PIECE_DEPTH[PENDING_W-1:0]);
  assign copy_rd_sched = sched_q;
  assign copy_rd_addr = src_q;
  assign copy_rd_bytes = piece_q;

  mdo_fifo #(
      .WIDTH (PIECE_W),
      .DEPTH (PIECE_DEPTH),
      .ADDR_W(4)
  ) u_piece (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(copy_rd_ready),
      .fifo_in_ready(piece_push_ready),
      .fifo_in_data({copy_rd_chunk, dst_q, piece_q}),
      .fifo_out_valid(piece_valid),
      .fifo_out_ready(head_skip || (copy_rob_grant && head_last)),
      .fifo_out_data(piece_head),
      .fifo_count(piece_count_unused)
  );

  // count the reads in flight
  always @(*) begin
    flight_count = {(OUT_ADDR_W + 1) {1'b0}};
    for (i = 0; i < FLIGHT; i = i + 1) begin
      flight_count = flight_count + {{OUT_ADDR_W{1'b0}}, flight_q[i]};
    end
  end

  // move a complete chunk into the write buffer
  assign copy_rob_valid = head_ready && !head_skip &&
      ({1'b0, out_count} + {1'b0, flight_count} < OUT_DEPTH[OUT_ADDR_W+1:0]) &&
      ((beat_q != {MDO_CHUNK_BEAT_W{1'b0}}) || burst_push_ready);
  assign copy_rob_chunk = head_chunk;
  assign copy_rob_beat = beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {MDO_CHUNK_BEAT_W{1'b0}};
      flight_q <= {FLIGHT{1'b0}};
      copy_release_valid <= 1'b0;
      copy_release_chunk <= {MDO_CHUNK_W{1'b0}};
    end else begin
      flight_q <= {flight_q[FLIGHT-2:0], copy_rob_grant};
      copy_release_valid <= head_skip || (copy_rob_grant && head_last);
      copy_release_chunk <= head_chunk;
      if (copy_rob_grant) begin
        beat_q <= head_last ? {MDO_CHUNK_BEAT_W{1'b0}} : beat_q + 1'b1;
      end
    end
  end

  mdo_fifo #(
      .WIDTH (BURST_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(copy_rob_grant && (beat_q == {MDO_CHUNK_BEAT_W{1'b0}})),
      .fifo_in_ready(burst_push_ready),
      .fifo_in_data({head_dst, head_bytes}),
      .fifo_out_valid(burst_valid),
      .fifo_out_ready(copy_burst_take),
      .fifo_out_data(burst_word),
      .fifo_count(burst_count_unused)
  );

  // The beat FIFO covers the reads in flight and sits in a RAM, past the
  // flow's limit for flops.
  assign out_push = flight_q[FLIGHT-1];

  mdo_fifo_ram #(
      .WIDTH (MDO_BEAT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(out_push),
      .fifo_in_ready(out_ready_unused),
      .fifo_in_data(copy_rob_data),
      .fifo_out_valid(fifo_valid),
      .fifo_out_ready(slice_ready),
      .fifo_out_data(fifo_word),
      .fifo_count(out_count)
  );

  // A register slice keeps the write engine's ready off the RAM's read enable.
  mdo_mover_slice #(
      .WIDTH(MDO_BEAT_W)
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(fifo_valid),
      .slice_in_ready(slice_ready),
      .slice_in_data(fifo_word),
      .slice_out_valid(copy_beat_valid),
      .slice_out_ready(copy_beat_ready),
      .slice_out_data(copy_beat_data)
  );

  // write bursts
  assign copy_burst_valid = burst_valid && copy_beat_valid;
  assign copy_burst_addr  = burst_word[BYTES_W+:MDO_ADDR_W];
  assign copy_burst_bytes = burst_word[BYTES_W-1:0];

endmodule
