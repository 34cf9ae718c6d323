// Loader image fetch

module mdo_loader_fetch (
    clk,
    rst_n,
    fch_start,
    fch_image_addr,
    fch_image_bytes,
    fch_stop,
    fch_idle,
    fch_done,
    fch_beats_out,
    fch_beat_taken,
    fch_beat_last,
    ldr_rd_req_valid,
    mov_ldr_rd_req_ready,
    ldr_rd_req_addr,
    ldr_rd_req_bytes
);

  `include "mdo_limits.vh"

  // Sixteen reads of 2 KB in flight cover the vertex stream, which takes a
  // beat every four cycles, across 640 cycles of memory latency.
  localparam READS_MAX = 16;
  localparam READS_W = 5;
  localparam BEATS_W = 10;
  localparam REM_W = 32;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CALC = 2'd1;
  localparam [1:0] ST_ADDR = 2'd2;
  localparam [1:0] ST_REQ = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire fch_start;
  input wire [63:0] fch_image_addr;
  input wire [31:0] fch_image_bytes;
  input wire fch_stop;
  output wire fch_idle;
  output wire fch_done;
  output wire [BEATS_W-1:0] fch_beats_out;
  input wire fch_beat_taken;
  input wire fch_beat_last;
  output wire ldr_rd_req_valid;
  input wire mov_ldr_rd_req_ready;
  output wire [63:0] ldr_rd_req_addr;
  output wire [MDO_PIECE_BYTES_W:0] ldr_rd_req_bytes;

  reg [1:0] state_q;
  reg [63:0] image_q;
  reg [31:0] offset_q;
  reg [REM_W-1:0] remain_q;
  reg [MDO_PIECE_BYTES_W:0] bytes_q;
  reg [31:0] addr_low_q;
  reg carry_q;
  reg [63:0] addr_q;
  reg [READS_W-1:0] reads_q;
  reg [BEATS_W-1:0] beats_q;

  wire req_fire = ldr_rd_req_valid & mov_ldr_rd_req_ready;

  // read size up to the next 2 KB boundary
  wire [10:0] boundary_low = image_q[10:0] + offset_q[10:0];
  wire [MDO_PIECE_BYTES_W:0] room = 13'd2048 - {2'b00, boundary_low};
  wire [MDO_PIECE_BYTES_W:0] calc_bytes =
      (remain_q < {{(REM_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, room}) ?
      remain_q[MDO_PIECE_BYTES_W:0] : room;
  wire [32:0] calc_low = {1'b0, image_q[31:0]} + {1'b0, offset_q};

  wire [BEATS_W-1:0] req_beats = {{(BEATS_W - 6) {1'b0}}, bytes_q[12:7]} +
      {{(BEATS_W - 1) {1'b0}}, (bytes_q[6:0] != 7'd0)};
  wire [REM_W-1:0] remain_next = remain_q - {{(REM_W - MDO_PIECE_BYTES_W - 1) {1'b0}}, bytes_q};
  wire can_issue = (remain_q != {REM_W{1'b0}}) & (reads_q != READS_MAX[READS_W-1:0]) & ~fch_stop;

  assign fch_idle = (state_q == ST_IDLE);
  assign fch_done = fch_idle & (remain_q == {REM_W{1'b0}});
  assign fch_beats_out = beats_q;
  assign ldr_rd_req_valid = (state_q == ST_REQ);
  assign ldr_rd_req_addr = addr_q;
  assign ldr_rd_req_bytes = bytes_q;

  // request sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      image_q <= 64'd0;
      offset_q <= 32'd0;
      remain_q <= {REM_W{1'b0}};
      bytes_q <= {(MDO_PIECE_BYTES_W + 1) {1'b0}};
      addr_low_q <= 32'd0;
      carry_q <= 1'b0;
      addr_q <= 64'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (can_issue) begin
            state_q <= ST_CALC;
          end
        end
        ST_CALC: begin
          bytes_q <= calc_bytes;
          addr_low_q <= calc_low[31:0];
          carry_q <= calc_low[32];
          state_q <= fch_stop ? ST_IDLE : ST_ADDR;
        end
        ST_ADDR: begin
          addr_q  <= {image_q[63:32] + {31'd0, carry_q}, addr_low_q};
          state_q <= fch_stop ? ST_IDLE : ST_REQ;
        end
        default: begin
          if (req_fire) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      // advance through the image
      if (req_fire) begin
        offset_q <= offset_q + {19'd0, bytes_q};
        remain_q <= remain_next;
      end

      if (fch_start) begin
        image_q  <= fch_image_addr;
        offset_q <= 32'd0;
        remain_q <= fch_image_bytes;
      end
    end
  end

  // reads and beats outstanding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= {READS_W{1'b0}};
      beats_q <= {BEATS_W{1'b0}};
    end else begin
      reads_q <= reads_q + {{(READS_W - 1) {1'b0}}, req_fire} -
          {{(READS_W - 1) {1'b0}}, fch_beat_taken & fch_beat_last};
      beats_q <= beats_q + (req_fire ? req_beats : {BEATS_W{1'b0}}) -
          {{(BEATS_W - 1) {1'b0}}, fch_beat_taken};
    end
  end

endmodule
