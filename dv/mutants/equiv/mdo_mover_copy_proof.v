// Operand mover copy engine with its read request payload masked

module mdo_mover_copy_proof (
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

  input wire clk;
  input wire rst_n;
  input wire copy_enable;
  input wire dsp_local_valid;
  output wire mov_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_local_desc;
  output wire mov_cpl_valid;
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
  output wire copy_release_valid;
  output wire [MDO_CHUNK_W-1:0] copy_release_chunk;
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

  wire [MDO_ADDR_W-1:0] copy_rd_addr_raw;
  wire [MDO_PIECE_BYTES_W:0] copy_rd_bytes_raw;

  mdo_mover_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .copy_enable(copy_enable),
      .dsp_local_valid(dsp_local_valid),
      .mov_dsp_ready(mov_dsp_ready),
      .dsp_local_desc(dsp_local_desc),
      .mov_cpl_valid(mov_cpl_valid),
      .rsv_mov_cpl_ready(rsv_mov_cpl_ready),
      .mov_cpl_sched(mov_cpl_sched),
      .mov_cpl_vertex(mov_cpl_vertex),
      .abt_aborting(abt_aborting),
      .copy_rd_valid(copy_rd_valid),
      .copy_rd_ready(copy_rd_ready),
      .copy_rd_chunk(copy_rd_chunk),
      .copy_rd_sched(copy_rd_sched),
      .copy_rd_addr(copy_rd_addr_raw),
      .copy_rd_bytes(copy_rd_bytes_raw),
      .copy_chunk_done(copy_chunk_done),
      .copy_chunk_error(copy_chunk_error),
      .copy_rob_valid(copy_rob_valid),
      .copy_rob_chunk(copy_rob_chunk),
      .copy_rob_beat(copy_rob_beat),
      .copy_rob_grant(copy_rob_grant),
      .copy_rob_data(copy_rob_data),
      .copy_release_valid(copy_release_valid),
      .copy_release_chunk(copy_release_chunk),
      .copy_burst_valid(copy_burst_valid),
      .copy_burst_take(copy_burst_take),
      .copy_burst_addr(copy_burst_addr),
      .copy_burst_bytes(copy_burst_bytes),
      .copy_beat_valid(copy_beat_valid),
      .copy_beat_ready(copy_beat_ready),
      .copy_beat_data(copy_beat_data),
      .copy_b_valid(copy_b_valid),
      .copy_b_error(copy_b_error),
      .copy_active(copy_active),
      .copy_sched(copy_sched)
  );

  // compare the read request payload only with its valid
  assign copy_rd_addr  = copy_rd_valid ? copy_rd_addr_raw : {MDO_ADDR_W{1'b0}};
  assign copy_rd_bytes = copy_rd_valid ? copy_rd_bytes_raw : {(MDO_PIECE_BYTES_W + 1) {1'b0}};

endmodule
