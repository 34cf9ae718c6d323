// Operand mover read engine

module mdo_mover_read (
    clk,
    rst_n,
    rd_enable,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    rcv_chunk_valid,
    mov_chunk_ready,
    mov_chunk_id,
    rcv_chunk_sched,
    rcv_chunk_addr,
    rcv_chunk_bytes,
    copy_rd_valid,
    copy_rd_ready,
    copy_rd_chunk,
    copy_rd_sched,
    copy_rd_addr,
    copy_rd_bytes,
    hq_rd_req_valid,
    mov_hq_rd_req_ready,
    hq_rd_req_addr,
    hq_rd_req_bytes,
    ldr_rd_req_valid,
    mov_ldr_rd_req_ready,
    ldr_rd_req_addr,
    ldr_rd_req_bytes,
    rob_alloc_valid,
    rob_alloc_sched,
    rob_alloc_owned,
    rob_free_any,
    rob_free_id
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam [1:0] REQ_RCV = 2'd0;
  localparam [1:0] REQ_COPY = 2'd1;
  localparam [1:0] REQ_HQ = 2'd2;
  localparam [1:0] REQ_LDR = 2'd3;
  localparam AR_W = MDO_CHUNK_W + MDO_ADDR_W + MDO_CHUNK_BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire rd_enable;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [MDO_AXI_ID_W-1:0] m_axi_arid;
  output wire [MDO_ADDR_W-1:0] m_axi_araddr;
  output wire [MDO_AXI_LEN_W-1:0] m_axi_arlen;
  input wire rcv_chunk_valid;
  output wire mov_chunk_ready;
  output wire [MDO_CHUNK_W-1:0] mov_chunk_id;
  input wire [MDO_SCHED_W-1:0] rcv_chunk_sched;
  input wire [MDO_ADDR_W-1:0] rcv_chunk_addr;
  input wire [MDO_PIECE_BYTES_W:0] rcv_chunk_bytes;
  input wire copy_rd_valid;
  output wire copy_rd_ready;
  output wire [MDO_CHUNK_W-1:0] copy_rd_chunk;
  input wire [MDO_SCHED_W-1:0] copy_rd_sched;
  input wire [MDO_ADDR_W-1:0] copy_rd_addr;
  input wire [MDO_PIECE_BYTES_W:0] copy_rd_bytes;
  input wire hq_rd_req_valid;
  output wire mov_hq_rd_req_ready;
  input wire [MDO_ADDR_W-1:0] hq_rd_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] hq_rd_req_bytes;
  input wire ldr_rd_req_valid;
  output wire mov_ldr_rd_req_ready;
  input wire [MDO_ADDR_W-1:0] ldr_rd_req_addr;
  input wire [MDO_PIECE_BYTES_W:0] ldr_rd_req_bytes;
  output wire rob_alloc_valid;
  output reg [MDO_SCHED_W-1:0] rob_alloc_sched;
  output wire rob_alloc_owned;
  input wire rob_free_any;
  input wire [MDO_CHUNK_W-1:0] rob_free_id;

  wire [3:0] request;
  wire [3:0] grant;
  wire [1:0] grant_index;
  wire grant_valid;
  wire ar_ready;
  wire [3:0] eligible;
  wire [2:0] rotated;
  wire [4:0] rotated_unused;
  wire [1:0] offset;
  reg [1:0] last_q;
  wire [AR_W-1:0] ar_word;

  reg [MDO_ADDR_W-1:0] grant_addr;
  reg [MDO_PIECE_BYTES_W:0] grant_bytes;
  wire [MDO_CHUNK_BEAT_W-1:0] grant_len;
  wire [1:0] grant_len_unused_high;
  wire [6:0] grant_len_unused_low;

  // requests that can take a chunk now
  assign request[REQ_RCV] = rcv_chunk_valid;
  assign request[REQ_COPY] = copy_rd_valid;
  assign request[REQ_HQ] = hq_rd_req_valid;
  assign request[REQ_LDR] = ldr_rd_req_valid;

  // round-robin over the requesters
  assign eligible = request & {4{rd_enable & rob_free_any & ar_ready}};
  assign {rotated_unused, rotated} = {eligible, eligible} >> (last_q + 3'd1);
  assign grant_valid = |eligible;
  assign offset = rotated[0] ? 2'd0 : rotated[1] ? 2'd1 : rotated[2] ? 2'd2 : 2'd3;
  assign grant_index = last_q + 2'd1 + offset;
  assign grant = grant_valid ? (4'b0001 << grant_index) : 4'b0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 2'd3;
    end else if (grant_valid) begin
      last_q <= grant_index;
    end
  end

  assign rob_alloc_valid = grant_valid;
  assign rob_alloc_owned = grant[REQ_RCV] | grant[REQ_COPY];

  always @(*) begin
    case (grant_index)
      REQ_RCV: begin
        grant_addr = rcv_chunk_addr;
        grant_bytes = rcv_chunk_bytes;
        rob_alloc_sched = rcv_chunk_sched;
      end
      REQ_COPY: begin
        grant_addr = copy_rd_addr;
        grant_bytes = copy_rd_bytes;
        rob_alloc_sched = copy_rd_sched;
      end
      REQ_HQ: begin
        grant_addr = hq_rd_req_addr;
        grant_bytes = hq_rd_req_bytes;
        rob_alloc_sched = {MDO_SCHED_W{1'b0}};
      end
      default: begin
        grant_addr = ldr_rd_req_addr;
        grant_bytes = ldr_rd_req_bytes;
        rob_alloc_sched = {MDO_SCHED_W{1'b0}};
      end
    endcase
  end

  assign {grant_len_unused_high, grant_len, grant_len_unused_low} = grant_bytes - 1'b1;

  assign mov_chunk_ready = grant[REQ_RCV];
  assign mov_chunk_id = rob_free_id;
  assign copy_rd_ready = grant[REQ_COPY];
  assign copy_rd_chunk = rob_free_id;
  assign mov_hq_rd_req_ready = grant[REQ_HQ];
  assign mov_ldr_rd_req_ready = grant[REQ_LDR];

  // address channel
  mdo_mover_slice #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(rob_alloc_valid),
      .slice_in_ready(ar_ready),
      .slice_in_data({rob_free_id, grant_addr, grant_len}),
      .slice_out_valid(m_axi_arvalid),
      .slice_out_ready(m_axi_arready),
      .slice_out_data(ar_word)
  );

  assign m_axi_arid = ar_word[AR_W-1:AR_W-MDO_CHUNK_W];
  assign m_axi_araddr = ar_word[MDO_CHUNK_BEAT_W+:MDO_ADDR_W];
  assign m_axi_arlen = {{(MDO_AXI_LEN_W - MDO_CHUNK_BEAT_W) {1'b0}}, ar_word[MDO_CHUNK_BEAT_W-1:0]};

endmodule
