// Reorder buffer chunk ownership proof harness

`include "mdo_limits.vh"

module mdo_mover_rob_formal (
    input logic clk,
    input logic r_valid,
    input logic [MDO_CHUNK_W-1:0] r_id,
    input logic [1:0] r_resp,
    input logic r_last,
    input logic alloc_valid,
    input logic [MDO_SCHED_W-1:0] alloc_sched,
    input logic alloc_owned,
    input logic [MDO_CHUNK_COUNT-1:0] release_chunk,
    input logic [3:0] rd_valid,
    input logic [4*MDO_CHUNK_W-1:0] rd_chunk,
    input logic [4*MDO_CHUNK_BEAT_W-1:0] rd_beat
);

  localparam FREE_BOUND = 2;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic free_any;
  logic [MDO_CHUNK_W-1:0] free_id;
  logic [3:0] rd_grant;
  logic [MDO_BEAT_W-1:0] data;
  logic [MDO_CHUNK_COUNT-1:0] chunk_busy;
  logic [MDO_CHUNK_COUNT-1:0] chunk_owned;
  logic [MDO_CHUNK_COUNT*MDO_SCHED_W-1:0] chunk_sched;
  logic [MDO_CHUNK_COUNT*5-1:0] chunk_count;
  logic [MDO_CHUNK_COUNT-1:0] chunk_done;
  logic [MDO_CHUNK_COUNT-1:0] chunk_error;
  logic err_valid;
  logic [MDO_SCHED_W-1:0] err_sched;

  mdo_mover_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .rob_r_valid(r_valid),
      .rob_r_id(r_id),
      .rob_r_data({MDO_BEAT_W{1'b0}}),
      .rob_r_resp(r_resp),
      .rob_r_last(r_last),
      .rob_alloc_valid(alloc_valid),
      .rob_alloc_sched(alloc_sched),
      .rob_alloc_owned(alloc_owned),
      .rob_free_any(free_any),
      .rob_free_id(free_id),
      .rob_release(release_chunk),
      .rob_rd_valid(rd_valid),
      .rob_rd_chunk(rd_chunk),
      .rob_rd_beat(rd_beat),
      .rob_rd_grant(rd_grant),
      .rob_data(data),
      .rob_chunk_busy(chunk_busy),
      .rob_chunk_owned(chunk_owned),
      .rob_chunk_sched(chunk_sched),
      .rob_chunk_count(chunk_count),
      .rob_chunk_done(chunk_done),
      .rob_chunk_error(chunk_error),
      .rob_err_valid(err_valid),
      .rob_err_sched(err_sched)
  );

  // One watched chunk, any one
  logic [31:0] free_chunk;
  wire [MDO_CHUNK_W-1:0] chunk = free_chunk[MDO_CHUNK_W-1:0];

  mdo_formal_const u_chunk (.value(free_chunk));

  logic owned;
  logic released;
  logic read_done;
  logic [MDO_CHUNK_BEAT_W:0] beats;
  logic [1:0] free_wait;

  wire allocated = alloc_valid && free_id == chunk;
  wire beat = r_valid && r_id == chunk;

  // The mover allocates only while a chunk is free, reads at most one
  // burst of up to 16 beats into the chunk it owns and releases only a
  // chunk that it holds.
  always_comb begin
    assume (rst_n || !(alloc_valid || r_valid || |release_chunk));
    assume (!alloc_valid || free_any);
    if (beat) begin
      assume (owned && !read_done);
      assume (r_last || beats != MDO_CHUNK_BEATS - 1);
    end
    if (release_chunk[chunk]) assume (owned && chunk_busy[chunk]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= 1'b0;
    end else if (allocated) begin
      owned <= 1'b1;
    end else if (owned && !chunk_busy[chunk]) begin
      owned <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (allocated) begin
      released <= 1'b0;
      read_done <= 1'b0;
      beats <= '0;
      free_wait <= '0;
    end else begin
      if (release_chunk[chunk]) released <= 1'b1;
      if (beat) begin
        beats <= beats + 1'b1;
        if (r_last) read_done <= 1'b1;
      end
      if (owned && released && read_done && free_wait != 2'd3) free_wait <= free_wait + 1'b1;
    end
  end

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a chunk is given out only while nobody holds it
      if (allocated) assert (!chunk_busy[chunk]);

      // busy exactly while held, from the cycle after its allocation
      if (owned) begin
        if (!chunk_busy[chunk]) assert (released && read_done);
      end else begin
        assert (!chunk_busy[chunk]);
      end

      // returned once released and read, within the bound
      if (owned && released && read_done) assert (free_wait <= FREE_BOUND);
    end
  end

  // Invariants for the induction step
  wire beat_in_flight = u_rob.r1_valid_q && u_rob.r1_id_q == chunk;
  wire last_in_flight = beat_in_flight && u_rob.r1_last_q;

  always_comb begin
    if (rst_n && owned) begin
      assert (chunk_busy[chunk] || (released && read_done));
      assert (u_rob.release_q[chunk] == released || (!chunk_busy[chunk]));
      if (!read_done) assert (!u_rob.done_q[chunk]);
      assert (beats <= MDO_CHUNK_BEATS);
      assert (read_done || beats < MDO_CHUNK_BEATS);
      if (!(released && read_done)) assert (free_wait == 2'd0);
      if (read_done && !last_in_flight) assert (u_rob.done_q[chunk] || !chunk_busy[chunk]);
      if (released && read_done && free_wait != 2'd0) begin
        assert (u_rob.done_q[chunk] || !chunk_busy[chunk]);
      end
      if (free_wait >= 2'd2) assert (!chunk_busy[chunk]);
    end
    if (rst_n && beat_in_flight) begin
      assert (owned && chunk_busy[chunk]);
      if (read_done) assert (last_in_flight);
    end
    if (rst_n && !owned) begin
      assert (!chunk_busy[chunk]);
    end

    // the chunk on offer is free and held by nobody
    if (rst_n && free_any && free_id == chunk) begin
      assert (!chunk_busy[chunk] && !owned);
    end
  end

endmodule
