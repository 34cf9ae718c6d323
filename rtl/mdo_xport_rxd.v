// Transport interface receive data path

module mdo_xport_rxd (
    clk,
    rst_n,
    rxd_enable,
    s_axis_rxd_tvalid,
    s_axis_rxd_tready,
    s_axis_rxd_tdata,
    s_axis_rxd_tuser,
    s_axis_rxd_tlast,
    alloc_valid,
    alloc_tag,
    alloc_owner,
    alloc_sched,
    alloc_id,
    alloc_context,
    table_sent,
    table_orphan,
    table_sent_next,
    table_orphan_next,
    abt_aborting,
    mov_chunk_open_next,
    forward_valid,
    forward_context,
    response_kept,
    response_tag,
    xp_rxd_valid,
    mov_rxd_ready,
    xp_rxd_data,
    xp_rxd_last,
    xp_rxd_addr,
    xp_rxd_bytes,
    xp_rxd_sched,
    xp_rxd_owner,
    xp_rxd_id,
    xp_rxd_reduce,
    xp_rxd_chunk,
    xp_rxd_format,
    xp_rxd_operator,
    xp_rxd_saturate
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam OWNER_RECV = 2'd0;
  localparam OWNER_GET = 2'd1;
  localparam RDMA_CONTEXT_W = 4;
  localparam BYTES_W = MDO_PIECE_BYTES_W + 1;
  localparam CONTEXT_W = MDO_ADDR_W + BYTES_W + 1 + MDO_CHUNK_W + MDO_FMT_W + MDO_ROP_W + 1;
  localparam ENTRY_W = 2 + MDO_SCHED_W + MDO_SLOT_W + CONTEXT_W;
  localparam RESPONSE_W = 1 + MDO_SCHED_W + MDO_SLOT_W + CONTEXT_W;
  localparam QUEUE_DEPTH = 3;
  localparam CHUNK_LSB = MDO_FMT_W + MDO_ROP_W + 1;
  localparam REDUCE_BIT = CHUNK_LSB + MDO_CHUNK_W;

  input wire clk;
  input wire rst_n;
  input wire rxd_enable;
  input wire s_axis_rxd_tvalid;
  output wire s_axis_rxd_tready;
  input wire [MDO_BEAT_W-1:0] s_axis_rxd_tdata;
  input wire [MDO_WR_TAG_W-1:0] s_axis_rxd_tuser;
  input wire s_axis_rxd_tlast;
  input wire alloc_valid;
  input wire [MDO_WR_TAG_W-1:0] alloc_tag;
  input wire [1:0] alloc_owner;
  input wire [MDO_SCHED_W-1:0] alloc_sched;
  input wire [MDO_SLOT_W-1:0] alloc_id;
  input wire [CONTEXT_W-1:0] alloc_context;
  input wire [MDO_WR_COUNT-1:0] table_sent;
  input wire [MDO_WR_COUNT-1:0] table_orphan;
  input wire [MDO_WR_COUNT-1:0] table_sent_next;
  input wire [MDO_WR_COUNT-1:0] table_orphan_next;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_CHUNK_COUNT-1:0] mov_chunk_open_next;
  output wire forward_valid;
  output wire [RDMA_CONTEXT_W-1:0] forward_context;
  output wire response_kept;
  output wire [MDO_WR_TAG_W-1:0] response_tag;
  output wire xp_rxd_valid;
  input wire mov_rxd_ready;
  output wire [MDO_BEAT_W-1:0] xp_rxd_data;
  output wire xp_rxd_last;
  output wire [63:0] xp_rxd_addr;
  output wire [MDO_PIECE_BYTES_W:0] xp_rxd_bytes;
  output wire [MDO_SCHED_W-1:0] xp_rxd_sched;
  output wire xp_rxd_owner;
  output wire [MDO_SLOT_W-1:0] xp_rxd_id;
  output wire xp_rxd_reduce;
  output wire [MDO_CHUNK_W-1:0] xp_rxd_chunk;
  output wire [MDO_FMT_W-1:0] xp_rxd_format;
  output wire [MDO_ROP_W-1:0] xp_rxd_operator;
  output wire xp_rxd_saturate;

  reg ready_q;
  reg middle_q;
  reg entry_valid_q;
  reg entry_first_q;
  reg entry_last_q;
  reg [MDO_WR_TAG_W-1:0] entry_tag_q;
  reg [MDO_BEAT_W-1:0] entry_data_q;
  reg response_live_q;

  wire [ENTRY_W-1:0] table_word;
  wire beat_out_valid;
  wire [MDO_BEAT_W:0] beat_out;
  wire [2:0] beat_count;
  wire beat_in_ready_unused;
  wire response_out_valid_unused;
  wire response_in_ready_unused;
  wire [RESPONSE_W-1:0] response_out;
  wire [2:0] response_count_unused;

  // Operand gate

  // Register the allocation, and write the context and the gate arrays from
  // there a cycle later. The first beat of a response comes after its work
  // request is accepted, a cycle after the allocation at the earliest, so
  // its context read finds the word.
  reg write_valid_q;
  reg [MDO_WR_TAG_W-1:0] write_tag_q;
  reg [ENTRY_W-1:0] write_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= alloc_valid;
    end
  end

  always @(posedge clk) begin
    write_tag_q  <= alloc_tag;
    write_word_q <= {alloc_owner, alloc_sched, alloc_id, alloc_context};
  end

  wire write_reduce = write_word_q[REDUCE_BIT];
  wire [MDO_CHUNK_W-1:0] write_chunk = write_word_q[CHUNK_LSB+:MDO_CHUNK_W];

  // Every tag keeps its reduce flag and chunk in flops beside the context RAM,
  // and one open bit that the port reads in the cycle that a beat is offered.
  // The bit is computed from the next sent and orphan marks of the table and
  // the next open flags of the chunks, so in every cycle it reads what a
  // lookup of the tag's chunk would give: closed only while the tag has a
  // reduce read outstanding that has not timed out and whose chunk is closed.
  reg [MDO_WR_COUNT-1:0] gate_reduce_q;
  reg [MDO_CHUNK_W-1:0] gate_chunk_q[0:MDO_WR_COUNT-1];
  reg [MDO_WR_COUNT-1:0] gate_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reduce_q <= {MDO_WR_COUNT{1'b0}};
    end else if (write_valid_q) begin
      gate_reduce_q[write_tag_q] <= write_reduce;
    end
  end

  always @(posedge clk) begin
    if (write_valid_q) begin
      gate_chunk_q[write_tag_q] <= write_chunk;
    end
  end

  // The bit computed in the cycle of an allocation still sees the tag's last
  // read. It is open all the same, because a tag is allocated only while it
  // is not outstanding, and its work request is accepted a cycle later at
  // the earliest. In that next cycle the tag's flag and chunk are taken from
  // the write register, because the arrays hold them only from the cycle
  // after.
  wire write_open = !write_reduce | mov_chunk_open_next[write_chunk];
  reg [MDO_WR_COUNT-1:0] tag_open;
  integer k;
  integer t;

  always @(*) begin
    for (k = 0; k < MDO_WR_COUNT; k = k + 1) begin
      tag_open[k] = !gate_reduce_q[k] | mov_chunk_open_next[gate_chunk_q[k]];
      if (write_valid_q && (write_tag_q == k[MDO_WR_TAG_W-1:0])) begin
        tag_open[k] = write_open;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_open_q <= {MDO_WR_COUNT{1'b1}};
    end else begin
      for (t = 0; t < MDO_WR_COUNT; t = t + 1) begin
        gate_open_q[t] <= tag_open[t] | !table_sent_next[t] | table_orphan_next[t];
      end
    end
  end

  // Hold the first beat of a reduce response until its chunk opens. An orphan
  // or a tag with no read outstanding passes at once and is dropped below.
  // This is the only path from an input of the engine to an output.
  wire gate_open = middle_q | gate_open_q[s_axis_rxd_tuser];

  // Intake

  // The context is read as the first beat of a response is taken. The
  // decision to keep or drop the response is made one cycle later, before
  // its completion can free the tag, and holds for every beat of it.
  // The read is also made while the gate holds the beat, so that the
  // context RAM's enables and address stay off the gate lookup. Only the
  // word read in the cycle of the take is used.
  wire take = s_axis_rxd_tvalid & ready_q & gate_open;
  wire offer_first = s_axis_rxd_tvalid & ready_q & !middle_q;

  mdo_xport_lvt #(
      .WIDTH (ENTRY_W),
      .DEPTH (MDO_WR_COUNT),
      .ADDR_W(MDO_WR_TAG_W)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .lvt_write(write_valid_q),
      .lvt_write_addr(write_tag_q),
      .lvt_write_data(write_word_q),
      .lvt_read(offer_first),
      .lvt_read_addr(s_axis_rxd_tuser),
      .lvt_read_data(table_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      middle_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_first_q <= 1'b0;
      entry_last_q <= 1'b0;
      entry_tag_q <= {MDO_WR_TAG_W{1'b0}};
    end else begin
      entry_valid_q <= take;
      entry_first_q <= !middle_q;
      entry_last_q  <= s_axis_rxd_tlast;
      entry_tag_q   <= s_axis_rxd_tuser;
      if (take) begin
        middle_q <= !s_axis_rxd_tlast;
      end
    end
  end

  // Capture the beat in every cycle and let entry_valid_q qualify it. An
  // enable from take would hang the entry flops on the gate and slow the
  // port's in-to-out path behind their buffer tree.
  always @(posedge clk) begin
    entry_data_q <= s_axis_rxd_tdata;
  end

  wire [1:0] word_owner = table_word[ENTRY_W-1-:2];
  wire [MDO_SCHED_W-1:0] word_sched = table_word[ENTRY_W-3-:MDO_SCHED_W];
  wire word_read = (word_owner == OWNER_RECV) | (word_owner == OWNER_GET);
  wire first_live = table_sent[entry_tag_q] & !table_orphan[entry_tag_q] & word_read &
      !abt_aborting[word_sched];
  wire entry_live = entry_first_q ? first_live : response_live_q;
  wire entry_push = entry_valid_q & entry_live;
  wire response_push = entry_push & entry_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_live_q <= 1'b0;
    end else if (entry_valid_q && entry_first_q) begin
      response_live_q <= first_live;
    end
  end

  // a forwarded GET piece owes one write acknowledgment
  assign forward_valid   = response_push & (word_owner == OWNER_GET);
  assign forward_context = table_word[CONTEXT_W+:RDMA_CONTEXT_W];

  // every kept response is marked in the table for its completion report
  assign response_kept   = response_push;
  assign response_tag    = entry_tag_q;

  // Output queues

  // Beats and response contexts queue apart. The intake is ready only while
  // the beat queue has room for the beat in the entry stage and one more.
  wire beat_pop = beat_out_valid & mov_rxd_ready;
  wire [2:0] beat_next = beat_count + {2'b00, entry_push} - {2'b00, beat_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rxd_enable & ((beat_next + {2'b00, take}) < QUEUE_DEPTH[2:0]);
    end
  end

  assign s_axis_rxd_tready = ready_q & gate_open;

  mdo_fifo #(
      .WIDTH (MDO_BEAT_W + 1),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(2)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(entry_push),
      .fifo_in_ready(beat_in_ready_unused),
      .fifo_in_data({entry_last_q, entry_data_q}),
      .fifo_out_valid(beat_out_valid),
      .fifo_out_ready(mov_rxd_ready),
      .fifo_out_data(beat_out),
      .fifo_count(beat_count)
  );

  mdo_fifo #(
      .WIDTH (RESPONSE_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(2)
  ) u_responses (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(response_push),
      .fifo_in_ready(response_in_ready_unused),
      .fifo_in_data({word_owner == OWNER_GET, table_word[ENTRY_W-3:0]}),
      .fifo_out_valid(response_out_valid_unused),
      .fifo_out_ready(beat_pop & beat_out[MDO_BEAT_W]),
      .fifo_out_data(response_out),
      .fifo_count(response_count_unused)
  );

  assign xp_rxd_valid = beat_out_valid;
  assign xp_rxd_data = beat_out[MDO_BEAT_W-1:0];
  assign xp_rxd_last = beat_out[MDO_BEAT_W];
  assign {
    xp_rxd_owner,
    xp_rxd_sched,
    xp_rxd_id,
    xp_rxd_addr,
    xp_rxd_bytes,
    xp_rxd_reduce,
    xp_rxd_chunk,
    xp_rxd_format,
    xp_rxd_operator,
    xp_rxd_saturate} = response_out;

endmodule
