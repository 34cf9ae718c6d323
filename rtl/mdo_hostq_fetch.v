// Submission ring fetch

module mdo_hostq_fetch (
    clk,
    rst_n,
    fetch_run,
    csr_sq_base,
    csr_sq_size,
    csr_sq_tail,
    csr_sq_doorbell,
    hq_rd_req_valid,
    mov_hq_rd_req_ready,
    hq_rd_req_addr,
    hq_rd_req_bytes,
    mov_hq_rd_valid,
    hq_rd_ready,
    mov_hq_rd_data,
    mov_hq_rd_last,
    mov_hq_rd_error,
    fetch_cmd_valid,
    fetch_cmd_ready,
    fetch_cmd_opcode,
    fetch_cmd_handle,
    fetch_cmd_cookie,
    fetch_cmd_image_addr,
    fetch_cmd_image_bytes,
    fetch_cmd_weight,
    fetch_cmd_limit,
    fetch_read_error
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  input wire clk;
  input wire rst_n;
  input wire fetch_run;
  input wire [63:0] csr_sq_base;
  input wire [3:0] csr_sq_size;
  input wire [15:0] csr_sq_tail;
  input wire csr_sq_doorbell;
  output wire hq_rd_req_valid;
  input wire mov_hq_rd_req_ready;
  output wire [63:0] hq_rd_req_addr;
  output wire [MDO_PIECE_BYTES_W:0] hq_rd_req_bytes;
  input wire mov_hq_rd_valid;
  output wire hq_rd_ready;
  input wire [MDO_BEAT_W-1:0] mov_hq_rd_data;
  input wire mov_hq_rd_last;
  input wire mov_hq_rd_error;
  output wire fetch_cmd_valid;
  input wire fetch_cmd_ready;
  output wire [7:0] fetch_cmd_opcode;
  output wire [15:0] fetch_cmd_handle;
  output wire [31:0] fetch_cmd_cookie;
  output wire [63:0] fetch_cmd_image_addr;
  output wire [31:0] fetch_cmd_image_bytes;
  output wire [MDO_SQE_WEIGHT_W-1:0] fetch_cmd_weight;
  output wire [MDO_SQE_LIMIT_W-1:0] fetch_cmd_limit;
  output wire fetch_read_error;

  // command buffer, entries kept in fetch order
  localparam BUFFER_DEPTH = 8;
  localparam BUFFER_ADDR_W = 3;
  localparam RING_BOUNDARY_ENTRIES = MDO_PIECE_BYTES / MDO_SQ_ENTRY_BYTES;

  // packed command fields
  localparam CMD_OPCODE_LSB = 0;
  localparam CMD_HANDLE_LSB = 8;
  localparam CMD_COOKIE_LSB = 24;
  localparam CMD_ADDR_LSB = 56;
  localparam CMD_BYTES_LSB = 120;
  localparam CMD_WEIGHT_LSB = 152;
  localparam CMD_LIMIT_LSB = CMD_WEIGHT_LSB + MDO_SQE_WEIGHT_W;
  localparam CMD_W = CMD_LIMIT_LSB + MDO_SQE_LIMIT_W;


  reg [CMD_W-1:0] buffer_q[0:BUFFER_DEPTH-1];
  reg [BUFFER_ADDR_W-1:0] buffer_wr_ptr_q;
  reg [BUFFER_ADDR_W-1:0] buffer_rd_ptr_q;
  reg [BUFFER_ADDR_W:0] buffer_count_q;

  // ring pointers
  reg [15:0] tail_q;
  reg [15:0] fetch_q;
  reg [BUFFER_ADDR_W:0] reserved_q;

  // request sizing, registered a cycle ahead of use
  reg [BUFFER_ADDR_W:0] pending_q;
  reg [BUFFER_ADDR_W:0] to_end_q;
  reg [BUFFER_ADDR_W:0] credit_q;
  reg [63:0] line_addr_q;

  // staged request
  reg req_valid_q;
  reg [63:0] req_addr_q;
  reg [MDO_PIECE_BYTES_W:0] req_bytes_q;

  // response tracking
  reg first_beat_q;
  reg drop_q;

  wire [15:0] ring_mask = ~(16'hFFFF << csr_sq_size);

  // clip a count to the buffer depth
  function [BUFFER_ADDR_W:0] clip_count;
    input [16:0] count;
    begin
      if (count > BUFFER_DEPTH) begin
        clip_count = BUFFER_DEPTH[BUFFER_ADDR_W:0];
      end else begin
        clip_count = count[BUFFER_ADDR_W:0];
      end
    end
  endfunction

  // size the next request
  wire [15:0] pending_entries = (tail_q - fetch_q) & ring_mask;
  wire [16:0] ring_end_entries = {1'b0, ring_mask - fetch_q} + 17'd1;
  wire [16:0] boundary_entries = RING_BOUNDARY_ENTRIES - {12'd0, fetch_q[4:0]};
  wire [16:0] to_end_entries = (ring_end_entries < boundary_entries) ? ring_end_entries : boundary_entries;
  wire [BUFFER_ADDR_W+1:0] credit_entries = BUFFER_DEPTH - {1'b0, buffer_count_q} - {1'b0, reserved_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {(BUFFER_ADDR_W + 1) {1'b0}};
      to_end_q <= {(BUFFER_ADDR_W + 1) {1'b0}};
      credit_q <= {(BUFFER_ADDR_W + 1) {1'b0}};
      line_addr_q <= 64'd0;
    end else begin
      pending_q <= clip_count({1'b0, pending_entries});
      to_end_q <= clip_count(to_end_entries);
      credit_q <= credit_entries[BUFFER_ADDR_W+1] ? {(BUFFER_ADDR_W + 1) {1'b0}} : credit_entries[BUFFER_ADDR_W:0];
      line_addr_q <= csr_sq_base + {41'd0, fetch_q[15:1], 7'd0};
    end
  end

  // The sizing registers lag the pointers by one cycle. A request stays
  // staged for at least one cycle, so the next one always sees fresh values.
  wire [BUFFER_ADDR_W:0] size_a = (pending_q < to_end_q) ? pending_q : to_end_q;
  wire [BUFFER_ADDR_W:0] request_entries = (size_a < credit_q) ? size_a : credit_q;
  wire stage_request = fetch_run && !req_valid_q && request_entries != 0;
  wire [BUFFER_ADDR_W+1:0] request_halves = {1'b0, request_entries} + {{(BUFFER_ADDR_W + 1) {1'b0}}, fetch_q[0]};
  wire request_skip_high = request_halves[0];

  // response routing of each request
  wire info_in_ready;
  wire info_out_valid;
  wire [1:0] info_out_data;
  wire [BUFFER_ADDR_W:0] info_count;
  wire beat_take = mov_hq_rd_valid;
  wire beat_done = beat_take && mov_hq_rd_last;

  mdo_fifo #(
      .WIDTH (2),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_info_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(stage_request),
      .fifo_in_ready(info_in_ready),
      .fifo_in_data({request_skip_high, fetch_q[0]}),
      .fifo_out_valid(info_out_valid),
      .fifo_out_ready(beat_done),
      .fifo_out_data(info_out_data),
      .fifo_count(info_count)
  );

  wire unused_info = ^{info_in_ready, info_out_valid, info_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q <= 64'd0;
      req_bytes_q <= {(MDO_PIECE_BYTES_W + 1) {1'b0}};
      tail_q <= 16'd0;
      fetch_q <= 16'd0;
    end else begin
      if (csr_sq_doorbell) begin
        tail_q <= csr_sq_tail;
      end
      if (stage_request) begin
        req_valid_q <= 1'b1;
        req_addr_q <= line_addr_q;
        req_bytes_q <= {{(MDO_PIECE_BYTES_W - BUFFER_ADDR_W - 7) {1'b0}}, request_halves, 6'd0};
        fetch_q <= (fetch_q + {{(15 - BUFFER_ADDR_W) {1'b0}}, request_entries}) & ring_mask;
      end else if (mov_hq_rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign hq_rd_req_valid = req_valid_q;
  assign hq_rd_req_addr = req_addr_q;
  assign hq_rd_req_bytes = req_bytes_q;
  assign hq_rd_ready = 1'b1;

  // pick the ring entries of a beat
  wire low_wanted = !(first_beat_q && info_out_data[0]);
  wire high_wanted = !(mov_hq_rd_last && info_out_data[1]);
  wire beat_drop = drop_q || mov_hq_rd_error;
  wire push_low = beat_take && low_wanted && !beat_drop;
  wire push_high = beat_take && high_wanted && !beat_drop;
  wire [1:0] beat_entries = beat_take ? {1'b0, low_wanted} + {1'b0, high_wanted} : 2'd0;
  wire [1:0] push_count = {1'b0, push_low} + {1'b0, push_high};
  wire pop = fetch_cmd_valid && fetch_cmd_ready;

  assign fetch_read_error = beat_take && mov_hq_rd_error && !drop_q;

  // After a read error every later beat is dropped, because the ring
  // fetch has stopped and the error is fatal.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
      drop_q <= 1'b0;
      reserved_q <= {(BUFFER_ADDR_W + 1) {1'b0}};
      buffer_wr_ptr_q <= {BUFFER_ADDR_W{1'b0}};
      buffer_rd_ptr_q <= {BUFFER_ADDR_W{1'b0}};
      buffer_count_q <= {(BUFFER_ADDR_W + 1) {1'b0}};
    end else begin
      if (beat_take) begin
        first_beat_q <= mov_hq_rd_last;
      end
      if (fetch_read_error) begin
        drop_q <= 1'b1;
      end
      reserved_q <= reserved_q + (stage_request ? request_entries : {(BUFFER_ADDR_W + 1) {1'b0}})
          - {{(BUFFER_ADDR_W - 1) {1'b0}}, beat_entries};
      buffer_wr_ptr_q <= buffer_wr_ptr_q + {{(BUFFER_ADDR_W - 2) {1'b0}}, push_count};
      buffer_count_q <= buffer_count_q + {{(BUFFER_ADDR_W - 1) {1'b0}}, push_count}
          - {{BUFFER_ADDR_W{1'b0}}, pop};
      if (pop) begin
        buffer_rd_ptr_q <= buffer_rd_ptr_q + 1'b1;
      end
    end
  end

  // command fields of both entries of a beat
  wire [CMD_W-1:0] beat_command[0:1];
  genvar half;

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire [MDO_SQE_BITS-1:0] entry = mov_hq_rd_data[half*MDO_SQE_BITS+:MDO_SQE_BITS];

      assign beat_command[half] = {
        entry[MDO_SQE_LIMIT_LSB+:MDO_SQE_LIMIT_W],
        entry[MDO_SQE_WEIGHT_LSB+:MDO_SQE_WEIGHT_W],
        entry[MDO_SQE_IMAGE_BYTES_LSB+:32],
        entry[MDO_SQE_IMAGE_ADDR_LSB+:64],
        entry[MDO_SQE_COOKIE_LSB+:32],
        entry[MDO_SQE_HANDLE_LSB+:16],
        entry[MDO_SQE_OPCODE_LSB+:8]
      };

      // reserved fields of the entry
      wire unused_entry = ^{
        entry[MDO_SQE_BITS-1:MDO_SQE_LIMIT_LSB+MDO_SQE_LIMIT_W],
        entry[MDO_SQE_LIMIT_LSB-1:MDO_SQE_WEIGHT_LSB+MDO_SQE_WEIGHT_W],
        entry[MDO_SQE_HANDLE_LSB-1:MDO_SQE_OPCODE_LSB+8]
      };
    end
  endgenerate

  // write up to two entries a cycle
  always @(posedge clk) begin
    if (push_low) begin
      buffer_q[buffer_wr_ptr_q] <= beat_command[0];
    end
    if (push_high) begin
      buffer_q[buffer_wr_ptr_q+{{(BUFFER_ADDR_W-1) {1'b0}}, push_low}] <= beat_command[1];
    end
  end

  // head of the buffer
  wire [CMD_W-1:0] head = buffer_q[buffer_rd_ptr_q];

  assign fetch_cmd_valid = buffer_count_q != 0;
  assign fetch_cmd_opcode = head[CMD_OPCODE_LSB+:8];
  assign fetch_cmd_handle = head[CMD_HANDLE_LSB+:16];
  assign fetch_cmd_cookie = head[CMD_COOKIE_LSB+:32];
  assign fetch_cmd_image_addr = head[CMD_ADDR_LSB+:64];
  assign fetch_cmd_image_bytes = head[CMD_BYTES_LSB+:32];
  assign fetch_cmd_weight = head[CMD_WEIGHT_LSB+:MDO_SQE_WEIGHT_W];
  assign fetch_cmd_limit = head[CMD_LIMIT_LSB+:MDO_SQE_LIMIT_W];

endmodule
