// Receive piece sequencer

module mdo_recv_issue (
    clk,
    rst_n,
    abt_aborting,
    pick_valid,
    pick_slot,
    pick_take,
    sw_read,
    sw_read_slot,
    sw_grant,
    sw_run,
    sw_sched,
    sw_peer,
    sw_reduce,
    sw_format,
    sw_operator,
    sw_saturate,
    sw_operand_addr,
    sw_local_addr,
    sw_remote_addr,
    sw_length,
    rcv_rd_valid,
    xp_rcv_rd_ready,
    rcv_rd_peer,
    rcv_rd_sched,
    rcv_rd_slot,
    rcv_rd_remote_addr,
    rcv_rd_local_addr,
    rcv_rd_bytes,
    rcv_rd_reduce,
    rcv_rd_chunk,
    rcv_rd_format,
    rcv_rd_operator,
    rcv_rd_saturate,
    rcv_rd_run,
    rcv_chunk_valid,
    mov_chunk_ready,
    mov_chunk_id,
    rcv_chunk_sched,
    rcv_chunk_addr,
    rcv_chunk_bytes,
    rcv_chunk_free_valid,
    rcv_chunk_free_id,
    chunk_free_next,
    drop_valid,
    drop_chunk,
    pf_lookup_wait,
    pf_lookup_have,
    pf_lookup_id,
    pf_consume,
    pf_release,
    end_valid,
    end_ready,
    end_slot,
    end_issued,
    issue_active,
    issue_sched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  localparam ST_IDLE = 3'd0;
  localparam ST_READ = 3'd1;
  localparam ST_LOAD = 3'd2;
  localparam ST_CALC = 3'd3;
  localparam ST_CHUNK = 3'd4;
  localparam ST_HELD = 3'd5;
  localparam ST_PIECE = 3'd6;
  localparam ST_END = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire pick_valid;
  input wire [MDO_SLOT_W-1:0] pick_slot;
  output wire pick_take;
  output wire sw_read;
  output wire [MDO_SLOT_W-1:0] sw_read_slot;
  input wire sw_grant;
  input wire [MDO_RUN_W-1:0] sw_run;
  input wire [MDO_SCHED_W-1:0] sw_sched;
  input wire [MDO_PEER_W-1:0] sw_peer;
  input wire sw_reduce;
  input wire [MDO_FMT_W-1:0] sw_format;
  input wire [MDO_ROP_W-1:0] sw_operator;
  input wire sw_saturate;
  input wire [MDO_ADDR_W-1:0] sw_operand_addr;
  input wire [MDO_ADDR_W-1:0] sw_local_addr;
  input wire [MDO_ADDR_W-1:0] sw_remote_addr;
  input wire [MDO_LEN_W-1:0] sw_length;
  output wire rcv_rd_valid;
  input wire xp_rcv_rd_ready;
  output wire [MDO_PEER_W-1:0] rcv_rd_peer;
  output wire [MDO_SCHED_W-1:0] rcv_rd_sched;
  output wire [MDO_SLOT_W-1:0] rcv_rd_slot;
  output wire [63:0] rcv_rd_remote_addr;
  output wire [63:0] rcv_rd_local_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_rd_bytes;
  output wire rcv_rd_reduce;
  output wire [MDO_CHUNK_W-1:0] rcv_rd_chunk;
  output wire [MDO_FMT_W-1:0] rcv_rd_format;
  output wire [MDO_ROP_W-1:0] rcv_rd_operator;
  output wire rcv_rd_saturate;
  output wire [MDO_RUN_W-1:0] rcv_rd_run;
  output wire rcv_chunk_valid;
  input wire mov_chunk_ready;
  input wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  output wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  output wire [63:0] rcv_chunk_addr;
  output wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  output reg rcv_chunk_free_valid;
  output reg [MDO_CHUNK_W-1:0] rcv_chunk_free_id;
  output wire chunk_free_next;
  input wire drop_valid;
  input wire [MDO_CHUNK_W-1:0] drop_chunk;
  input wire pf_lookup_wait;
  input wire pf_lookup_have;
  input wire [MDO_CHUNK_W-1:0] pf_lookup_id;
  output wire pf_consume;
  output wire pf_release;
  output wire end_valid;
  input wire end_ready;
  output wire [MDO_SLOT_W-1:0] end_slot;
  output wire [MDO_SLOT_W-1:0] end_issued;
  output wire issue_active;
  output wire [MDO_SCHED_W-1:0] issue_sched;

  reg [2:0] state_q;
  reg [1:0] hold_q;
  wire held_free;
  wire stranded_free;
  wire [MDO_CHUNK_W-1:0] stranded_pick;
  reg [MDO_SLOT_W-1:0] slot_q;
  reg [MDO_RUN_W-1:0] run_q;
  reg [MDO_SCHED_W-1:0] sched_q;
  reg [MDO_PEER_W-1:0] peer_q;
  reg reduce_q;
  reg [MDO_FMT_W-1:0] format_q;
  reg [MDO_ROP_W-1:0] operator_q;
  reg saturate_q;
  reg [MDO_ADDR_W-1:0] operand_q;
  reg [MDO_ADDR_W-1:0] local_q;
  reg [MDO_ADDR_W-1:0] remote_q;
  reg [MDO_LEN_W-1:0] remaining_q;
  reg [MDO_PIECE_BYTES_W:0] bytes_q;
  reg [MDO_CHUNK_W-1:0] chunk_q;
  reg [MDO_SLOT_W-1:0] issued_q;

  wire aborting = abt_aborting[sched_q];

  // Cut at the next 2 KB boundary of the local buffer, and of the operand
  // buffer for a reduce, so that no operand read crosses one either.
  wire [MDO_PIECE_BYTES_W-2:0] local_offset = local_q[MDO_PIECE_BYTES_W-2:0];
  wire [MDO_PIECE_BYTES_W-2:0] operand_offset = reduce_q ? operand_q[MDO_PIECE_BYTES_W-2:0] :
      {(MDO_PIECE_BYTES_W - 1) {1'b0}};
  wire [MDO_PIECE_BYTES_W-2:0] cut_offset = (operand_offset > local_offset) ? operand_offset :
      local_offset;
  wire [MDO_PIECE_BYTES_W:0] room = MDO_PIECE_BYTES[MDO_PIECE_BYTES_W:0] - {2'b00, cut_offset};
  wire short_tail = (remaining_q < {{(MDO_LEN_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, room});
  wire [MDO_PIECE_BYTES_W:0] piece_bytes = short_tail ? remaining_q[MDO_PIECE_BYTES_W:0] : room;

  assign pick_take = (state_q == ST_IDLE) & pick_valid & (hold_q == 2'd0);
  assign sw_read = (state_q == ST_READ);
  assign sw_read_slot = slot_q;

  wire chunk_take = rcv_chunk_valid & mov_chunk_ready;
  wire piece_take = rcv_rd_valid & xp_rcv_rd_ready;
  wire end_take = end_valid & end_ready;

  // sequence one receive at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      hold_q <= 2'd0;
      rcv_chunk_free_valid <= 1'b0;
      rcv_chunk_free_id <= {MDO_CHUNK_W{1'b0}};
    end else begin
      rcv_chunk_free_valid <= held_free | stranded_free;
      if (stranded_free) begin
        rcv_chunk_free_id <= stranded_pick;
      end
      if (hold_q != 2'd0) begin
        hold_q <= hold_q - 2'd1;
      end
      case (state_q)
        ST_IDLE: begin
          if (pick_take) begin
            state_q <= ST_READ;
            hold_q  <= 2'd3;
          end
        end
        ST_READ: begin
          if (sw_grant) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q <= ST_CALC;
        end
        ST_CALC: begin
          if ((remaining_q == {MDO_LEN_W{1'b0}}) || aborting) begin
            state_q <= ST_END;
          end else if (!reduce_q) begin
            state_q <= ST_PIECE;
          end else if (pf_lookup_have) begin
            state_q <= ST_HELD;
          end else if (!pf_lookup_wait) begin
            state_q <= ST_CHUNK;
          end
        end
        ST_CHUNK: begin
          if (chunk_take) begin
            state_q <= ST_HELD;
          end
        end
        ST_HELD: begin
          // Return a chunk whose read never went out.
          if (aborting) begin
            rcv_chunk_free_id <= chunk_q;
            state_q <= ST_END;
          end else begin
            state_q <= ST_PIECE;
          end
        end
        ST_PIECE: begin
          if (piece_take) begin
            state_q <= ST_CALC;
          end
        end
        default: begin
          if (end_take) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // transfer context
  always @(posedge clk) begin
    if (pick_take) begin
      slot_q <= pick_slot;
    end
    if (state_q == ST_LOAD) begin
      run_q <= sw_run;
      sched_q <= sw_sched;
      peer_q <= sw_peer;
      reduce_q <= sw_reduce;
      format_q <= sw_format;
      operator_q <= sw_operator;
      saturate_q <= sw_saturate;
      operand_q <= sw_operand_addr;
      local_q <= sw_local_addr;
      remote_q <= sw_remote_addr;
      remaining_q <= sw_length;
      issued_q <= {MDO_SLOT_W{1'b0}};
    end
    if (state_q == ST_CALC) begin
      bytes_q <= piece_bytes;
    end
    if (chunk_take) begin
      chunk_q <= mov_chunk_id;
    end
    if (pf_consume) begin
      chunk_q <= pf_lookup_id;
    end
    if (piece_take) begin
      operand_q <= operand_q + {{(MDO_ADDR_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, bytes_q};
      local_q <= local_q + {{(MDO_ADDR_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, bytes_q};
      remote_q <= remote_q + {{(MDO_ADDR_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, bytes_q};
      remaining_q <= remaining_q - {{(MDO_LEN_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, bytes_q};
      issued_q <= issued_q + 1'b1;
    end
  end

  // piece requests
  assign rcv_chunk_valid = (state_q == ST_CHUNK);
  assign rcv_chunk_sched = sched_q;
  assign rcv_chunk_addr = operand_q;
  assign rcv_chunk_bytes = bytes_q;

  assign rcv_rd_valid = (state_q == ST_PIECE);
  assign rcv_rd_peer = peer_q;
  assign rcv_rd_sched = sched_q;
  assign rcv_rd_slot = slot_q;
  assign rcv_rd_remote_addr = remote_q;
  assign rcv_rd_local_addr = local_q;
  assign rcv_rd_bytes = bytes_q;
  assign rcv_rd_reduce = reduce_q;
  assign rcv_rd_chunk = reduce_q ? chunk_q : {MDO_CHUNK_W{1'b0}};
  assign rcv_rd_format = format_q;
  assign rcv_rd_operator = operator_q;
  assign rcv_rd_saturate = saturate_q;
  assign rcv_rd_run = run_q;

  // Take the prefetched chunk of this piece, or wait while the prefetch of
  // this receive is still queued or running.
  wire calc_go = (state_q == ST_CALC) & (remaining_q != {MDO_LEN_W{1'b0}}) & ~aborting & reduce_q;
  assign pf_consume = calc_go & pf_lookup_have;
  assign pf_release = end_take;
  assign held_free = (state_q == ST_HELD) & aborting;
  assign chunk_free_next = held_free | stranded_free;

  // Chunks of dropped pieces

  // A reduce piece whose read completes with no beats forwarded leaves its
  // chunk reserved, because the mover frees a chunk only on its last beat.
  // Such chunks wait here and are returned one per cycle.
  reg [MDO_CHUNK_COUNT-1:0] stranded_q;
  reg [MDO_CHUNK_W-1:0] pick;
  reg drop_valid_q;
  reg [MDO_CHUNK_W-1:0] drop_chunk_q;
  integer c;

  // register the drop ahead of the decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      drop_chunk_q <= {MDO_CHUNK_W{1'b0}};
    end else begin
      drop_valid_q <= drop_valid;
      drop_chunk_q <= drop_chunk;
    end
  end

  always @(*) begin
    pick = {MDO_CHUNK_W{1'b0}};
    for (c = MDO_CHUNK_COUNT - 1; c >= 0; c = c - 1) begin
      if (stranded_q[c]) begin
        pick = c[MDO_CHUNK_W-1:0];
      end
    end
  end

  // the sequencer's own return goes first
  assign stranded_free = (|stranded_q) & ~held_free;
  assign stranded_pick = pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stranded_q <= {MDO_CHUNK_COUNT{1'b0}};
    end else begin
      if (stranded_free) begin
        stranded_q[pick] <= 1'b0;
      end
      if (drop_valid_q) begin
        stranded_q[drop_chunk_q] <= 1'b1;
      end
    end
  end

  assign end_valid = (state_q == ST_END);
  assign end_slot = slot_q;
  assign end_issued = issued_q;

  assign issue_active = (state_q != ST_IDLE) & (state_q != ST_READ) & (state_q != ST_LOAD);
  assign issue_sched = sched_q;

endmodule
