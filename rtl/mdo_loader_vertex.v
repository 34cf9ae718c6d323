// Loader vertex check and relocation

module mdo_loader_vertex #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    vtx_start,
    vtx_handle,
    vtx_vertex_count,
    vtx_edge_count,
    vtx_root_count,
    vtx_buffer_count,
    vtx_buffer_table,
    vtx_failed,
    vtx_in_valid,
    vtx_in_ready,
    vtx_in_record,
    vtx_in_index,
    vtx_err_valid,
    vtx_err_code,
    vtx_err_detail,
    vtx_pipe_busy,
    vtx_busy,
    ldr_comm_rd_valid,
    ldr_comm_rd_id,
    csr_comm_rd_enabled,
    csr_comm_rd_size,
    csr_comm_rd_rank,
    csr_comm_rd_base,
    ldr_rankmap_rd_valid,
    ldr_rankmap_rd_index,
    csr_rankmap_rd_peer,
    vtx_vmap_rd_valid,
    vtx_vmap_rd_addr,
    vtx_vmap_rd_data,
    vtx_emap_rd_valid,
    vtx_emap_rd_addr,
    vtx_emap_rd_data,
    vtx_span_wr_valid,
    vtx_span_wr_addr,
    vtx_span_wr_data,
    vtx_span_count,
    rsv_ldr_ready,
    ldr_vtx_wr_valid,
    ldr_vtx_wr_vertex,
    ldr_vtx_wr_sched,
    ldr_vtx_wr_edge_start,
    ldr_vtx_wr_edge_count,
    ldr_op_wr_valid,
    dsp_op_wr_ready,
    ldr_op_wr_vertex,
    ldr_op_wr_data
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  // buffer table entry: aligned absolute address, size, remote flag
  localparam BUFT_ADDR_LSB = 0;
  localparam BUFT_SIZE_LSB = 57;
  localparam BUFT_REMOTE_BIT = 89;
  localparam BUFT_W = 90;
  localparam INDEX_W = 14;
  localparam SPAN_W = INDEX_W + MDO_ECOUNT_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_ADDR_W = 3;
  localparam VTX_FIFO_W = MDO_VERTEX_W + MDO_EDGE_W + MDO_ECOUNT_W;
  localparam OP_FIFO_W = MDO_VERTEX_W + MDO_OPR_W;

  input wire clk;
  input wire rst_n;
  input wire vtx_start;
  input wire [MDO_SCHED_W-1:0] vtx_handle;
  input wire [MDO_VCOUNT_W-1:0] vtx_vertex_count;
  input wire [MDO_ECOUNT_W-1:0] vtx_edge_count;
  input wire [MDO_ECOUNT_W-1:0] vtx_root_count;
  input wire [MDO_BUFFER_W:0] vtx_buffer_count;
  input wire [MDO_BUFFER_LIMIT*BUFT_W-1:0] vtx_buffer_table;
  input wire vtx_failed;
  input wire vtx_in_valid;
  output wire vtx_in_ready;
  input wire [MDO_VREC_BITS-1:0] vtx_in_record;
  input wire [INDEX_W-1:0] vtx_in_index;
  output reg vtx_err_valid;
  output reg [MDO_ERR_W-1:0] vtx_err_code;
  output reg [31:0] vtx_err_detail;
  output wire vtx_pipe_busy;
  output wire vtx_busy;
  output wire ldr_comm_rd_valid;
  output wire [MDO_COMM_W-1:0] ldr_comm_rd_id;
  input wire csr_comm_rd_enabled;
  input wire [MDO_RANK_W-1:0] csr_comm_rd_size;
  input wire [MDO_RANK_W-1:0] csr_comm_rd_rank;
  input wire [MDO_RANKMAP_W-1:0] csr_comm_rd_base;
  output wire ldr_rankmap_rd_valid;
  output wire [MDO_RANKMAP_W-1:0] ldr_rankmap_rd_index;
  input wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;
  output wire vtx_vmap_rd_valid;
  output wire [9:0] vtx_vmap_rd_addr;
  input wire [MDO_BLOCK_W-1:0] vtx_vmap_rd_data;
  output wire vtx_emap_rd_valid;
  output wire [9:0] vtx_emap_rd_addr;
  input wire [MDO_BLOCK_W-1:0] vtx_emap_rd_data;
  output wire vtx_span_wr_valid;
  output wire [INDEX_W-1:0] vtx_span_wr_addr;
  output wire [SPAN_W-1:0] vtx_span_wr_data;
  output wire [INDEX_W:0] vtx_span_count;
  input wire rsv_ldr_ready;
  output wire ldr_vtx_wr_valid;
  output wire [MDO_VERTEX_W-1:0] ldr_vtx_wr_vertex;
  output wire [MDO_SCHED_W-1:0] ldr_vtx_wr_sched;
  output wire [MDO_EDGE_W-1:0] ldr_vtx_wr_edge_start;
  output wire [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  output wire ldr_op_wr_valid;
  input wire dsp_op_wr_ready;
  output wire [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  output wire [MDO_OPR_W-1:0] ldr_op_wr_data;

  // pipeline valids
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;

  // load constants
  reg [MDO_ECOUNT_W-1:0] expected_q;
  reg [INDEX_W:0] span_count_q;
  reg stopped_q;
  wire [MDO_VCOUNT_W-1:0] last_index = vtx_vertex_count - 1'b1;

  // stage 1, raw record
  reg [MDO_VREC_BITS-1:0] record_s1;
  reg [INDEX_W-1:0] index_s1;

  wire [3:0] opcode = record_s1[MDO_VREC_OPCODE_LSB+:4];
  wire [MDO_FMT_W-1:0] format = record_s1[MDO_VREC_FORMAT_LSB+:MDO_FMT_W];
  wire [MDO_ROP_W-1:0] operator = record_s1[MDO_VREC_OPERATOR_LSB+:MDO_ROP_W];
  wire saturate = record_s1[MDO_VREC_SATURATE_BIT];
  wire any_source = record_s1[MDO_VREC_ANY_SOURCE_BIT];
  wire any_tag = record_s1[MDO_VREC_ANY_TAG_BIT];
  wire [3:0] buffer_a = record_s1[MDO_VREC_BUFFER_A_LSB+:4];
  wire [3:0] buffer_b = record_s1[MDO_VREC_BUFFER_B_LSB+:4];
  wire [MDO_COMM_W-1:0] comm = record_s1[MDO_VREC_COMM_LSB+:MDO_COMM_W];
  wire [MDO_RANK_W-1:0] rank = record_s1[MDO_VREC_RANK_LSB+:MDO_RANK_W];
  wire [31:0] tag = record_s1[MDO_VREC_TAG_LSB+:32];
  wire [31:0] length = record_s1[MDO_VREC_LENGTH_LSB+:32];
  wire [31:0] offset_a = record_s1[MDO_VREC_OFFSET_A_LSB+:32];
  wire [31:0] offset_b = record_s1[MDO_VREC_OFFSET_B_LSB+:32];
  wire [31:0] succ_start = record_s1[MDO_VREC_SUCC_START_LSB+:32];
  wire [31:0] succ_count = record_s1[MDO_VREC_SUCC_COUNT_LSB+:32];

  // classify the opcode
  wire op_send = (opcode == MDO_OPC_SEND);
  wire op_recv = (opcode == MDO_OPC_RECV);
  wire op_reduce = (opcode == MDO_OPC_RECV_REDUCE);
  wire op_put = (opcode == MDO_OPC_PUT);
  wire op_get = (opcode == MDO_OPC_GET);
  wire op_copy = (opcode == MDO_OPC_COPY);
  wire op_receive = op_recv | op_reduce;
  wire need_comm = op_send | op_receive | op_put | op_get;
  wire use_a = op_send | op_reduce | op_put | op_get | op_copy;
  wire use_b = op_recv | op_reduce | op_put | op_get | op_copy;
  wire remote_b = op_put | op_get;
  wire bad_opcode = (opcode > MDO_OPC_LAST) | ((any_source | any_tag) & ~op_receive);

  // format and operator against the variant
  reg format_ok;
  reg operator_ok;
  reg [2:0] element_mask;
  always @(*) begin
    case (format)
      MDO_FMT_FP32, MDO_FMT_INT32: element_mask = 3'd3;
      MDO_FMT_BF16, MDO_FMT_FP16: element_mask = 3'd1;
      MDO_FMT_E4M3, MDO_FMT_E5M2: element_mask = 3'd0;
      default: element_mask = 3'd7;
    endcase
    if (VARIANT == MDO_VARIANT_H) begin
      format_ok = (format == MDO_FMT_FP64) | (format == MDO_FMT_FP32) | (format == MDO_FMT_INT64) |
          (format == MDO_FMT_INT32);
      operator_ok = (operator <= MDO_ROP_MAX) | ((operator <= MDO_ROP_XOR) &
          ((format == MDO_FMT_INT64) | (format == MDO_FMT_INT32)));
    end else begin
      format_ok = (format <= MDO_FMT_INT32);
      operator_ok = (operator == MDO_ROP_SUM) | (operator == MDO_ROP_MIN) | (operator == MDO_ROP_MAX);
    end
  end

  // look up both buffers
  reg [BUFT_W-1:0] entry_a;
  reg [BUFT_W-1:0] entry_b;
  integer entry;
  always @(*) begin
    entry_a = {BUFT_W{1'b0}};
    entry_b = {BUFT_W{1'b0}};
    for (entry = 0; entry < MDO_BUFFER_LIMIT; entry = entry + 1) begin
      entry_a = entry_a | (vtx_buffer_table[entry*BUFT_W+:BUFT_W] &
          {BUFT_W{buffer_a == entry[MDO_BUFFER_W-1:0]}});
      entry_b = entry_b | (vtx_buffer_table[entry*BUFT_W+:BUFT_W] &
          {BUFT_W{buffer_b == entry[MDO_BUFFER_W-1:0]}});
    end
  end
  wire [32:0] end_a = {1'b0, offset_a} + {1'b0, length};
  wire [32:0] end_b = {1'b0, offset_b} + {1'b0, length};

  // running span position
  wire [32:0] span_end = {16'd0, expected_q} + {1'b0, succ_count};
  wire start_ok = (succ_start == {15'd0, expected_q});

  assign ldr_comm_rd_valid = valid_s1 & need_comm;
  assign ldr_comm_rd_id = comm;
  assign vtx_vmap_rd_valid = valid_s1;
  assign vtx_vmap_rd_addr = index_s1[INDEX_W-1:MDO_VBLOCK_SHIFT];
  assign vtx_emap_rd_valid = valid_s1;
  assign vtx_emap_rd_addr = succ_start[15:MDO_EBLOCK_SHIFT];

  // stage 2, checks that need the communicator
  reg [3:0] opcode_s2;
  reg [2:0] format_s2;
  reg [2:0] operator_s2;
  reg saturate_s2;
  reg any_source_s2;
  reg any_tag_s2;
  reg [MDO_COMM_W-1:0] comm_s2;
  reg [MDO_RANK_W-1:0] rank_s2;
  reg [31:0] tag_s2;
  reg [31:0] length_s2;
  reg [INDEX_W-1:0] index_s2;
  reg bad_opcode_s2;
  reg bad_format_s2;
  reg bad_operator_s2;
  reg need_comm_s2;
  reg check_rank_s2;
  reg use_a_s2;
  reg use_b_s2;
  reg bad_element_s2;
  reg bad_buffer_a_s2;
  reg bad_align_a_s2;
  reg bad_zero_a_s2;
  reg bad_buffer_b_s2;
  reg bad_align_b_s2;
  reg bad_zero_b_s2;
  reg [32:0] end_a_s2;
  reg [32:0] end_b_s2;
  reg [31:0] size_a_s2;
  reg [31:0] size_b_s2;
  reg [56:0] base_a_s2;
  reg [56:0] base_b_s2;
  reg [24:0] offset_a_s2;
  reg [24:0] offset_b_s2;
  reg start_ok_s2;
  reg [32:0] span_end_s2;
  reg last_s2;
  reg [MDO_ECOUNT_W-1:0] count_s2;
  reg count_zero_s2;
  reg [5:0] start_low_s2;

  wire [MDO_ECOUNT_W-1:0] rank_index = {3'd0, csr_comm_rd_base} + {1'b0, rank_s2};
  wire bad_comm = need_comm_s2 & ~csr_comm_rd_enabled;
  wire bad_rank = check_rank_s2 & ((rank_s2 >= csr_comm_rd_size) | (rank_s2 == csr_comm_rd_rank) |
      (rank_index[MDO_ECOUNT_W-1:MDO_RANKMAP_W] != 3'd0));
  wire bad_length_a = bad_zero_a_s2 | (use_a_s2 & (end_a_s2 > {1'b0, size_a_s2}));
  wire bad_length_b = bad_zero_b_s2 | (use_b_s2 & (end_b_s2 > {1'b0, size_b_s2}));
  wire bad_span = ~start_ok_s2 | (span_end_s2 > {16'd0, vtx_edge_count}) |
      (last_s2 & (span_end_s2 != {16'd0, vtx_edge_count}));
  wire [25:0] addr_low_a = {1'b0, base_a_s2[24:0]} + {1'b0, offset_a_s2};
  wire [25:0] addr_low_b = {1'b0, base_b_s2[24:0]} + {1'b0, offset_b_s2};

  // first failing check of the vertex, buffer A before buffer B
  reg [MDO_ERR_W-1:0] code_s2;
  always @(*) begin
    if (bad_opcode_s2) begin
      code_s2 = MDO_ERR_BAD_OPCODE;
    end else if (bad_comm) begin
      code_s2 = MDO_ERR_BAD_COMM;
    end else if (bad_rank) begin
      code_s2 = MDO_ERR_BAD_RANK;
    end else if (bad_format_s2) begin
      code_s2 = MDO_ERR_BAD_FORMAT;
    end else if (bad_operator_s2) begin
      code_s2 = MDO_ERR_BAD_OPERATOR;
    end else if (bad_element_s2) begin
      code_s2 = MDO_ERR_BAD_LENGTH;
    end else if (bad_buffer_a_s2) begin
      code_s2 = MDO_ERR_BAD_BUFFER;
    end else if (bad_align_a_s2) begin
      code_s2 = MDO_ERR_BAD_ALIGN;
    end else if (bad_length_a) begin
      code_s2 = MDO_ERR_BAD_LENGTH;
    end else if (bad_buffer_b_s2) begin
      code_s2 = MDO_ERR_BAD_BUFFER;
    end else if (bad_align_b_s2) begin
      code_s2 = MDO_ERR_BAD_ALIGN;
    end else if (bad_length_b) begin
      code_s2 = MDO_ERR_BAD_LENGTH;
    end else if (bad_span) begin
      code_s2 = MDO_ERR_BAD_SPAN;
    end else begin
      code_s2 = MDO_ERR_NONE;
    end
  end

  // stage 3, rank map lookup
  reg [3:0] opcode_s3;
  reg [2:0] format_s3;
  reg [2:0] operator_s3;
  reg saturate_s3;
  reg any_source_s3;
  reg any_tag_s3;
  reg [MDO_COMM_W-1:0] comm_s3;
  reg [MDO_RANK_W-1:0] rank_s3;
  reg [31:0] tag_s3;
  reg [31:0] length_s3;
  reg [INDEX_W-1:0] index_s3;
  reg [MDO_ERR_W-1:0] code_s3;
  reg need_peer_s3;
  reg [MDO_RANKMAP_W-1:0] rank_index_s3;
  reg use_a_s3;
  reg use_b_s3;
  reg [25:0] addr_low_a_s3;
  reg [25:0] addr_low_b_s3;
  reg [31:0] base_high_a_s3;
  reg [31:0] base_high_b_s3;
  reg [MDO_VERTEX_W-1:0] vertex_s3;
  reg [MDO_EDGE_W-1:0] edge_start_s3;
  reg [MDO_ECOUNT_W-1:0] count_s3;
  reg [MDO_ECOUNT_W-1:0] span_end_s3;

  assign ldr_rankmap_rd_valid = valid_s3 & need_peer_s3;
  assign ldr_rankmap_rd_index = rank_index_s3;

  // stage 4, peer and record build
  reg [3:0] opcode_s4;
  reg [2:0] format_s4;
  reg [2:0] operator_s4;
  reg saturate_s4;
  reg any_source_s4;
  reg any_tag_s4;
  reg [MDO_COMM_W-1:0] comm_s4;
  reg [MDO_RANK_W-1:0] rank_s4;
  reg [MDO_RANK_W-1:0] local_rank_s3;
  reg [MDO_RANK_W-1:0] local_rank_s4;
  reg [31:0] tag_s4;
  reg [31:0] length_s4;
  reg [INDEX_W-1:0] index_s4;
  reg [MDO_ERR_W-1:0] code_s4;
  reg need_peer_s4;
  reg [56:0] addr_a_s4;
  reg [56:0] addr_b_s4;
  reg [MDO_VERTEX_W-1:0] vertex_s4;
  reg [MDO_EDGE_W-1:0] edge_start_s4;
  reg [MDO_ECOUNT_W-1:0] count_s4;
  reg [MDO_ECOUNT_W-1:0] span_end_s4;

  wire [MDO_PEER_W-1:0] peer = need_peer_s4 ? csr_rankmap_rd_peer : {MDO_PEER_W{1'b0}};
  wire accept_s4 = valid_s4 & ~stopped_q & ~vtx_failed & (code_s4 == MDO_ERR_NONE);
  wire reject_s4 = valid_s4 & ~stopped_q & ~vtx_failed & (code_s4 != MDO_ERR_NONE);

  reg [MDO_OPR_W-1:0] op_record;
  always @(*) begin
    op_record = {MDO_OPR_W{1'b0}};
    op_record[MDO_OPR_OPCODE_LSB+:MDO_OPC_W] = opcode_s4;
    op_record[MDO_OPR_FORMAT_LSB+:MDO_FMT_W] = format_s4;
    op_record[MDO_OPR_OPERATOR_LSB+:MDO_ROP_W] = operator_s4;
    op_record[MDO_OPR_SATURATE_BIT] = saturate_s4;
    op_record[MDO_OPR_ANY_SOURCE_BIT] = any_source_s4;
    op_record[MDO_OPR_ANY_TAG_BIT] = any_tag_s4;
    op_record[MDO_OPR_COMM_LSB+:MDO_COMM_W] = comm_s4;
    op_record[MDO_OPR_RANK_LSB+:MDO_RANK_W] = rank_s4;
    op_record[MDO_OPR_LOCAL_RANK_LSB+:MDO_RANK_W] = local_rank_s4;
    op_record[MDO_OPR_PEER_LSB+:MDO_PEER_W] = peer;
    op_record[MDO_OPR_TAG_LSB+:MDO_TAG_W] = tag_s4;
    op_record[MDO_OPR_LENGTH_LSB+:MDO_LEN_W] = length_s4;
    op_record[MDO_OPR_ADDR_A_LSB+:MDO_ALIGNED_ADDR_W] = addr_a_s4;
    op_record[MDO_OPR_ADDR_B_LSB+:MDO_ALIGNED_ADDR_W] = addr_b_s4;
  end

  // output queues
  wire vtx_fifo_in_ready;
  wire vtx_fifo_out_valid;
  wire [VTX_FIFO_W-1:0] vtx_fifo_out_data;
  wire [FIFO_ADDR_W:0] vtx_fifo_count;
  wire op_fifo_in_ready;
  wire op_fifo_out_valid;
  wire [OP_FIFO_W-1:0] op_fifo_out_data;
  wire [FIFO_ADDR_W:0] op_fifo_count;

  wire [2:0] inflight = {2'd0, valid_s1} + {2'd0, valid_s2} + {2'd0, valid_s3} + {2'd0, valid_s4};
  wire [FIFO_ADDR_W:0] fifo_fill = (vtx_fifo_count > op_fifo_count) ? vtx_fifo_count : op_fifo_count;

  // Take a vertex only when both queues can hold every vertex in flight,
  // because the lookup stages cannot stall.
  assign vtx_in_ready = ({1'b0, fifo_fill} + {2'd0, inflight}) < FIFO_DEPTH[FIFO_ADDR_W+1:0];
  wire in_fire = vtx_in_valid & vtx_in_ready;

  assign vtx_pipe_busy = valid_s1 | valid_s2 | valid_s3 | valid_s4;
  assign vtx_busy = vtx_pipe_busy | vtx_fifo_out_valid | op_fifo_out_valid;

  mdo_fifo #(
      .WIDTH (VTX_FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_vtx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(accept_s4),
      .fifo_in_ready(vtx_fifo_in_ready),
      .fifo_in_data({vertex_s4, edge_start_s4, count_s4}),
      .fifo_out_valid(vtx_fifo_out_valid),
      .fifo_out_ready(rsv_ldr_ready),
      .fifo_out_data(vtx_fifo_out_data),
      .fifo_count(vtx_fifo_count)
  );

  mdo_fifo #(
      .WIDTH (OP_FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(accept_s4),
      .fifo_in_ready(op_fifo_in_ready),
      .fifo_in_data({vertex_s4, op_record}),
      .fifo_out_valid(op_fifo_out_valid),
      .fifo_out_ready(dsp_op_wr_ready),
      .fifo_out_data(op_fifo_out_data),
      .fifo_count(op_fifo_count)
  );

  assign ldr_vtx_wr_valid = vtx_fifo_out_valid;
  assign ldr_vtx_wr_vertex = vtx_fifo_out_data[VTX_FIFO_W-1-:MDO_VERTEX_W];
  assign ldr_vtx_wr_sched = vtx_handle;
  assign ldr_vtx_wr_edge_start = vtx_fifo_out_data[MDO_ECOUNT_W+:MDO_EDGE_W];
  assign ldr_vtx_wr_edge_count = vtx_fifo_out_data[MDO_ECOUNT_W-1:0];
  assign ldr_op_wr_valid = op_fifo_out_valid;
  assign ldr_op_wr_vertex = op_fifo_out_data[OP_FIFO_W-1-:MDO_VERTEX_W];
  assign ldr_op_wr_data = op_fifo_out_data[MDO_OPR_W-1:0];

  // spans for the edge pass, vertices with successors only
  assign vtx_span_wr_valid = accept_s4 & (count_s4 != {MDO_ECOUNT_W{1'b0}});
  assign vtx_span_wr_addr = span_count_q[INDEX_W-1:0];
  assign vtx_span_wr_data = {index_s4, span_end_s4};
  assign vtx_span_count = span_count_q;

  // pipeline valids and load state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      expected_q <= {MDO_ECOUNT_W{1'b0}};
      span_count_q <= {(INDEX_W + 1) {1'b0}};
      stopped_q <= 1'b0;
      vtx_err_valid <= 1'b0;
      vtx_err_code <= MDO_ERR_NONE;
      vtx_err_detail <= 32'd0;
    end else begin
      valid_s1 <= in_fire;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;

      if (vtx_start) begin
        expected_q <= vtx_root_count;
      end else if (valid_s1) begin
        expected_q <= span_end[MDO_ECOUNT_W-1:0];
      end

      if (vtx_start) begin
        span_count_q <= {(INDEX_W + 1) {1'b0}};
      end else if (vtx_span_wr_valid) begin
        span_count_q <= span_count_q + 1'b1;
      end

      if (vtx_start) begin
        stopped_q <= 1'b0;
      end else if (reject_s4) begin
        stopped_q <= 1'b1;
      end

      vtx_err_valid <= reject_s4;
      if (reject_s4) begin
        vtx_err_code   <= code_s4;
        vtx_err_detail <= {18'd0, index_s4};
      end
    end
  end

  // stage registers
  always @(posedge clk) begin
    if (in_fire) begin
      record_s1 <= vtx_in_record;
      index_s1  <= vtx_in_index;
    end

    opcode_s2 <= opcode;
    format_s2 <= format;
    operator_s2 <= operator;
    saturate_s2 <= saturate;
    any_source_s2 <= any_source;
    any_tag_s2 <= any_tag;
    comm_s2 <= comm;
    rank_s2 <= rank;
    tag_s2 <= tag;
    length_s2 <= length;
    index_s2 <= index_s1;
    bad_opcode_s2 <= bad_opcode;
    bad_format_s2 <= op_reduce & ~format_ok;
    bad_operator_s2 <= op_reduce & ~operator_ok;
    need_comm_s2 <= need_comm;
    check_rank_s2 <= need_comm & ~(op_receive & any_source);
    use_a_s2 <= use_a;
    use_b_s2 <= use_b;
    bad_element_s2 <= op_reduce & ((length[2:0] & element_mask) != 3'd0);
    bad_buffer_a_s2 <= use_a & (({1'b0, buffer_a} >= vtx_buffer_count) | entry_a[BUFT_REMOTE_BIT]);
    bad_align_a_s2 <= use_a & (offset_a[MDO_ALIGN_SHIFT-1:0] != 7'd0);
    bad_zero_a_s2 <= use_a & (length == 32'd0);
    bad_buffer_b_s2 <= use_b & (({1'b0, buffer_b} >= vtx_buffer_count) |
        (entry_b[BUFT_REMOTE_BIT] != remote_b));
    bad_align_b_s2 <= use_b & (offset_b[MDO_ALIGN_SHIFT-1:0] != 7'd0);
    bad_zero_b_s2 <= use_b & (length == 32'd0);
    end_a_s2 <= end_a;
    end_b_s2 <= end_b;
    size_a_s2 <= entry_a[BUFT_SIZE_LSB+:32];
    size_b_s2 <= entry_b[BUFT_SIZE_LSB+:32];
    base_a_s2 <= use_a ? entry_a[BUFT_ADDR_LSB+:57] : 57'd0;
    base_b_s2 <= use_b ? entry_b[BUFT_ADDR_LSB+:57] : 57'd0;
    offset_a_s2 <= use_a ? offset_a[31:MDO_ALIGN_SHIFT] : 25'd0;
    offset_b_s2 <= use_b ? offset_b[31:MDO_ALIGN_SHIFT] : 25'd0;
    start_ok_s2 <= start_ok;
    span_end_s2 <= span_end;
    last_s2 <= ({1'b0, index_s1} == last_index);
    count_s2 <= succ_count[MDO_ECOUNT_W-1:0];
    count_zero_s2 <= (succ_count == 32'd0);
    start_low_s2 <= succ_start[MDO_EBLOCK_SHIFT-1:0];

    opcode_s3 <= opcode_s2;
    format_s3 <= format_s2;
    operator_s3 <= operator_s2;
    saturate_s3 <= saturate_s2;
    any_source_s3 <= any_source_s2;
    any_tag_s3 <= any_tag_s2;
    comm_s3 <= comm_s2;
    local_rank_s3 <= need_comm_s2 ? csr_comm_rd_rank : {MDO_RANK_W{1'b0}};
    rank_s3 <= rank_s2;
    tag_s3 <= tag_s2;
    length_s3 <= length_s2;
    index_s3 <= index_s2;
    code_s3 <= code_s2;
    need_peer_s3 <= check_rank_s2 & (code_s2 == MDO_ERR_NONE);
    rank_index_s3 <= rank_index[MDO_RANKMAP_W-1:0];
    use_a_s3 <= use_a_s2;
    use_b_s3 <= use_b_s2;
    addr_low_a_s3 <= addr_low_a;
    addr_low_b_s3 <= addr_low_b;
    base_high_a_s3 <= base_a_s2[56:25];
    base_high_b_s3 <= base_b_s2[56:25];
    vertex_s3 <= {vtx_vmap_rd_data, index_s2[MDO_VBLOCK_SHIFT-1:0]};
    edge_start_s3 <= count_zero_s2 ? {MDO_EDGE_W{1'b0}} : {vtx_emap_rd_data, start_low_s2};
    count_s3 <= count_s2;
    span_end_s3 <= span_end_s2[MDO_ECOUNT_W-1:0];

    opcode_s4 <= opcode_s3;
    format_s4 <= format_s3;
    operator_s4 <= operator_s3;
    saturate_s4 <= saturate_s3;
    any_source_s4 <= any_source_s3;
    any_tag_s4 <= any_tag_s3;
    comm_s4 <= comm_s3;
    rank_s4 <= rank_s3;
    local_rank_s4 <= local_rank_s3;
    tag_s4 <= tag_s3;
    length_s4 <= length_s3;
    index_s4 <= index_s3;
    code_s4 <= code_s3;
    need_peer_s4 <= need_peer_s3;
    addr_a_s4 <= use_a_s3 ? {base_high_a_s3 + {31'd0, addr_low_a_s3[25]}, addr_low_a_s3[24:0]} :
        57'd0;
    addr_b_s4 <= use_b_s3 ? {base_high_b_s3 + {31'd0, addr_low_b_s3[25]}, addr_low_b_s3[24:0]} :
        57'd0;
    vertex_s4 <= vertex_s3;
    edge_start_s4 <= edge_start_s3;
    count_s4 <= count_s3;
    span_end_s4 <= span_end_s3;
  end

  wire unused_ok = &{1'b0, vtx_fifo_in_ready, op_fifo_in_ready, record_s1[15]};

endmodule
