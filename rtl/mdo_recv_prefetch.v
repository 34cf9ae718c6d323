// Receive operand prefetch

module mdo_recv_prefetch (
    clk,
    rst_n,
    abt_aborting,
    pf_req_valid,
    pf_req_room,
    pf_req_slot,
    pf_req_sched,
    pf_req_operand_addr,
    pf_req_local_addr,
    pf_req_length,
    pf_chunk_req,
    pf_chunk_grant,
    pf_chunk_sched,
    pf_chunk_addr,
    pf_chunk_bytes,
    mov_chunk_id,
    pf_lookup_slot,
    pf_lookup_wait,
    pf_lookup_have,
    pf_lookup_id,
    pf_consume,
    pf_release_a_valid,
    pf_release_a_slot,
    pf_release_b_valid,
    pf_release_b_slot,
    pf_free_hold,
    pf_free_valid,
    pf_free_id,
    pf_busy
);

  `include "mdo_limits.vh"

  localparam QUEUE_COUNT = 4;
  localparam QUEUE_W = 2;
  localparam ENTRY_COUNT = 16;
  localparam ENTRY_W = 4;
  localparam PIECE_W = 4;

  localparam ST_IDLE = 2'd0;
  localparam ST_CALC = 2'd1;
  localparam ST_CHUNK = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire pf_req_valid;
  output wire pf_req_room;
  input wire [MDO_SLOT_W-1:0] pf_req_slot;
  input wire [MDO_SCHED_W-1:0] pf_req_sched;
  input wire [MDO_ADDR_W-1:0] pf_req_operand_addr;
  input wire [MDO_ADDR_W-1:0] pf_req_local_addr;
  input wire [MDO_LEN_W-1:0] pf_req_length;
  output wire pf_chunk_req;
  input wire pf_chunk_grant;
  output wire [MDO_SCHED_W-1:0] pf_chunk_sched;
  output wire [MDO_ADDR_W-1:0] pf_chunk_addr;
  output wire [MDO_PIECE_BYTES_W:0] pf_chunk_bytes;
  input wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  input wire [MDO_SLOT_W-1:0] pf_lookup_slot;
  output reg pf_lookup_wait;
  output reg pf_lookup_have;
  output reg [MDO_CHUNK_W-1:0] pf_lookup_id;
  input wire pf_consume;
  input wire pf_release_a_valid;
  input wire [MDO_SLOT_W-1:0] pf_release_a_slot;
  input wire pf_release_b_valid;
  input wire [MDO_SLOT_W-1:0] pf_release_b_slot;
  input wire pf_free_hold;
  output reg pf_free_valid;
  output reg [MDO_CHUNK_W-1:0] pf_free_id;
  output reg [MDO_SCHED_COUNT-1:0] pf_busy;

  // request queue, searched by slot
  reg [QUEUE_COUNT-1:0] queue_valid_q;
  reg [QUEUE_COUNT-1:0] queue_drop_q;
  reg [MDO_SLOT_W-1:0] queue_slot_q[0:QUEUE_COUNT-1];
  reg [MDO_SCHED_W-1:0] queue_sched_q[0:QUEUE_COUNT-1];
  reg [MDO_ADDR_W-1:0] queue_operand_q[0:QUEUE_COUNT-1];
  reg [MDO_ADDR_W-1:0] queue_local_q[0:QUEUE_COUNT-1];
  reg [MDO_LEN_W-1:0] queue_length_q[0:QUEUE_COUNT-1];
  reg [QUEUE_W-1:0] queue_head_q;
  reg [QUEUE_W-1:0] queue_tail_q;

  // prefetched chunks of one receive each
  reg [ENTRY_COUNT-1:0] entry_valid_q;
  reg [ENTRY_COUNT-1:0] entry_busy_q;
  reg [ENTRY_COUNT-1:0] entry_release_q;
  reg [MDO_SLOT_W-1:0] entry_slot_q[0:ENTRY_COUNT-1];
  reg [MDO_SCHED_W-1:0] entry_sched_q[0:ENTRY_COUNT-1];
  reg [PIECE_W-1:0] entry_count_q[0:ENTRY_COUNT-1];
  reg [PIECE_W-1:0] entry_used_q[0:ENTRY_COUNT-1];
  reg [MDO_CHUNK_W*MDO_PREFETCH_PIECES-1:0] entry_ids_q[0:ENTRY_COUNT-1];

  // chunks held by prefetch, at most half of the buffer
  reg [MDO_CHUNK_W:0] pool_q;
  wire pool_room = (pool_q < MDO_PREFETCH_CHUNKS[MDO_CHUNK_W:0]);

  // prefetch walk of the receive at the queue head
  reg [1:0] state_q;
  reg [ENTRY_W-1:0] work_entry_q;
  reg [MDO_SCHED_W-1:0] work_sched_q;
  reg [MDO_ADDR_W-1:0] work_operand_q;
  reg [MDO_ADDR_W-1:0] work_local_q;
  reg [MDO_LEN_W-1:0] work_remaining_q;
  reg [MDO_PIECE_BYTES_W:0] work_bytes_q;
  reg [PIECE_W-1:0] work_piece_q;

  // pick a free entry and an entry to release
  reg [ENTRY_W-1:0] free_entry;
  reg free_found;
  reg [ENTRY_W-1:0] drain_entry;
  reg drain_found;
  integer e;
  always @(*) begin
    free_entry  = {ENTRY_W{1'b0}};
    free_found  = 1'b0;
    drain_entry = {ENTRY_W{1'b0}};
    drain_found = 1'b0;
    for (e = ENTRY_COUNT - 1; e >= 0; e = e - 1) begin
      if (!entry_valid_q[e]) begin
        free_entry = e[ENTRY_W-1:0];
        free_found = 1'b1;
      end
      if (entry_valid_q[e] && entry_release_q[e] && !entry_busy_q[e]) begin
        drain_entry = e[ENTRY_W-1:0];
        drain_found = 1'b1;
      end
    end
  end

  // look up the receive that the sequencer works on
  reg [ENTRY_W-1:0] lookup_entry;
  reg lookup_found;
  integer l;
  always @(*) begin
    lookup_entry   = {ENTRY_W{1'b0}};
    lookup_found   = 1'b0;
    pf_lookup_wait = 1'b0;
    for (l = 0; l < QUEUE_COUNT; l = l + 1) begin
      if (queue_valid_q[l] && !queue_drop_q[l] && (queue_slot_q[l] == pf_lookup_slot)) begin
        pf_lookup_wait = 1'b1;
      end
    end
    for (l = 0; l < ENTRY_COUNT; l = l + 1) begin
      if (entry_valid_q[l] && !entry_release_q[l] && (entry_slot_q[l] == pf_lookup_slot)) begin
        lookup_entry = l[ENTRY_W-1:0];
        lookup_found = 1'b1;
        if (entry_busy_q[l]) begin
          pf_lookup_wait = 1'b1;
        end
      end
    end
    pf_lookup_have = lookup_found & ~entry_busy_q[lookup_entry] &
        (entry_used_q[lookup_entry] != entry_count_q[lookup_entry]);
    pf_lookup_id = entry_ids_q[lookup_entry][entry_used_q[lookup_entry]*MDO_CHUNK_W+:MDO_CHUNK_W];
  end

  // Mark releases: a queued request is dropped, an entry is drained
  reg [QUEUE_COUNT-1:0] queue_drop_hit;
  reg [ENTRY_COUNT-1:0] entry_release_hit;
  integer r;
  always @(*) begin
    for (r = 0; r < QUEUE_COUNT; r = r + 1) begin
      queue_drop_hit[r] = queue_valid_q[r] &
          ((pf_release_a_valid & (queue_slot_q[r] == pf_release_a_slot)) |
           (pf_release_b_valid & (queue_slot_q[r] == pf_release_b_slot)));
    end
    for (r = 0; r < ENTRY_COUNT; r = r + 1) begin
      entry_release_hit[r] = entry_valid_q[r] &
          ((pf_release_a_valid & (entry_slot_q[r] == pf_release_a_slot)) |
           (pf_release_b_valid & (entry_slot_q[r] == pf_release_b_slot)));
    end
  end

  // Cut operand pieces as the sequencer will cut the receive, at the 2 KB
  // boundaries of both the result and the operand buffer
  wire [MDO_PIECE_BYTES_W-2:0] local_offset = work_local_q[MDO_PIECE_BYTES_W-2:0];
  wire [MDO_PIECE_BYTES_W-2:0] operand_offset = work_operand_q[MDO_PIECE_BYTES_W-2:0];
  wire [MDO_PIECE_BYTES_W-2:0] cut_offset = (operand_offset > local_offset) ? operand_offset :
      local_offset;
  wire [MDO_PIECE_BYTES_W:0] room = MDO_PIECE_BYTES[MDO_PIECE_BYTES_W:0] - {2'b00, cut_offset};
  wire short_tail = (work_remaining_q < {{(MDO_LEN_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, room});
  wire [MDO_PIECE_BYTES_W:0] piece_bytes = short_tail ? work_remaining_q[MDO_PIECE_BYTES_W:0] : room;

  wire queue_head_valid = queue_valid_q[queue_head_q];
  wire start_walk = (state_q == ST_IDLE) & queue_head_valid;
  wire walk_entry = start_walk & ~queue_drop_q[queue_head_q] & free_found & pool_room &
      ~abt_aborting[queue_sched_q[queue_head_q]];
  wire walk_stop = (work_piece_q == MDO_PREFETCH_PIECES[PIECE_W-1:0]) |
      (work_remaining_q == {MDO_LEN_W{1'b0}}) | ~pool_room | abt_aborting[work_sched_q] |
      entry_release_q[work_entry_q];
  wire chunk_take = (state_q == ST_CHUNK) & pf_chunk_grant;
  wire drain_take = drain_found & ~pf_free_hold;
  wire drain_free = drain_take & (entry_used_q[drain_entry] != entry_count_q[drain_entry]);

  assign pf_req_room = ~queue_valid_q[queue_tail_q];
  assign pf_chunk_req = (state_q == ST_CHUNK);
  assign pf_chunk_sched = work_sched_q;
  assign pf_chunk_addr = work_operand_q;
  assign pf_chunk_bytes = work_bytes_q;

  // queue
  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= {QUEUE_COUNT{1'b0}};
      queue_drop_q  <= {QUEUE_COUNT{1'b0}};
      queue_head_q  <= {QUEUE_W{1'b0}};
      queue_tail_q  <= {QUEUE_W{1'b0}};
    end else begin
      for (q = 0; q < QUEUE_COUNT; q = q + 1) begin
        if (queue_drop_hit[q]) begin
          queue_drop_q[q] <= 1'b1;
        end
      end
      if (pf_req_valid && pf_req_room) begin
        queue_valid_q[queue_tail_q] <= 1'b1;
        queue_drop_q[queue_tail_q] <= 1'b0;
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (start_walk) begin
        queue_valid_q[queue_head_q] <= 1'b0;
        queue_head_q <= queue_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pf_req_valid && pf_req_room) begin
      queue_slot_q[queue_tail_q] <= pf_req_slot;
      queue_sched_q[queue_tail_q] <= pf_req_sched;
      queue_operand_q[queue_tail_q] <= pf_req_operand_addr;
      queue_local_q[queue_tail_q] <= pf_req_local_addr;
      queue_length_q[queue_tail_q] <= pf_req_length;
    end
  end

  // walk one receive
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      work_entry_q <= {ENTRY_W{1'b0}};
      work_piece_q <= {PIECE_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (walk_entry) begin
            state_q <= ST_CALC;
            work_entry_q <= free_entry;
            work_piece_q <= {PIECE_W{1'b0}};
          end
        end
        ST_CALC: begin
          state_q <= walk_stop ? ST_IDLE : ST_CHUNK;
        end
        default: begin
          if (chunk_take) begin
            state_q <= ST_CALC;
            work_piece_q <= work_piece_q + 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_entry) begin
      work_sched_q <= queue_sched_q[queue_head_q];
      work_operand_q <= queue_operand_q[queue_head_q];
      work_local_q <= queue_local_q[queue_head_q];
      work_remaining_q <= queue_length_q[queue_head_q];
    end
    if (state_q == ST_CALC) begin
      work_bytes_q <= piece_bytes;
    end
    if (chunk_take) begin
      work_operand_q <= work_operand_q + {{(MDO_ADDR_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, work_bytes_q};
      work_local_q <= work_local_q + {{(MDO_ADDR_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, work_bytes_q};
      work_remaining_q <= work_remaining_q -
          {{(MDO_LEN_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, work_bytes_q};
    end
  end

  // entries
  integer u;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= {ENTRY_COUNT{1'b0}};
      entry_busy_q <= {ENTRY_COUNT{1'b0}};
      entry_release_q <= {ENTRY_COUNT{1'b0}};
      pf_free_valid <= 1'b0;
      pf_free_id <= {MDO_CHUNK_W{1'b0}};
    end else begin
      pf_free_valid <= drain_free;
      pf_free_id <= entry_ids_q[drain_entry][entry_used_q[drain_entry]*MDO_CHUNK_W+:MDO_CHUNK_W];
      for (u = 0; u < ENTRY_COUNT; u = u + 1) begin
        if (entry_release_hit[u]) begin
          entry_release_q[u] <= 1'b1;
        end
      end
      if (walk_entry) begin
        entry_valid_q[free_entry] <= 1'b1;
        entry_busy_q[free_entry] <= 1'b1;
        entry_release_q[free_entry] <= 1'b0;
      end
      if ((state_q == ST_CALC) && walk_stop) begin
        entry_busy_q[work_entry_q] <= 1'b0;
      end
      if (drain_take && !drain_free) begin
        entry_valid_q[drain_entry] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_entry) begin
      entry_slot_q[free_entry]  <= queue_slot_q[queue_head_q];
      entry_sched_q[free_entry] <= queue_sched_q[queue_head_q];
      entry_count_q[free_entry] <= {PIECE_W{1'b0}};
      entry_used_q[free_entry]  <= {PIECE_W{1'b0}};
    end
    if (chunk_take) begin
      entry_count_q[work_entry_q] <= work_piece_q + 1'b1;
      entry_ids_q[work_entry_q][work_piece_q*MDO_CHUNK_W+:MDO_CHUNK_W] <= mov_chunk_id;
    end
    if (pf_consume) begin
      entry_used_q[lookup_entry] <= entry_used_q[lookup_entry] + 1'b1;
    end
    if (drain_free) begin
      entry_used_q[drain_entry] <= entry_used_q[drain_entry] + 1'b1;
    end
  end

  // count held chunks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= {(MDO_CHUNK_W + 1) {1'b0}};
    end else begin
      pool_q <= pool_q + {{MDO_CHUNK_W{1'b0}}, chunk_take} - {{MDO_CHUNK_W{1'b0}}, pf_consume} -
          {{MDO_CHUNK_W{1'b0}}, drain_free};
    end
  end

  // schedules holding queued requests or chunks
  integer b;
  always @(*) begin
    pf_busy = {MDO_SCHED_COUNT{1'b0}};
    for (b = 0; b < QUEUE_COUNT; b = b + 1) begin
      if (queue_valid_q[b]) begin
        pf_busy[queue_sched_q[b]] = 1'b1;
      end
    end
    for (b = 0; b < ENTRY_COUNT; b = b + 1) begin
      if (entry_valid_q[b]) begin
        pf_busy[entry_sched_q[b]] = 1'b1;
      end
    end
  end

endmodule
