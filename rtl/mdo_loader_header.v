// Loader header and buffer table checks

module mdo_loader_header (
    clk,
    rst_n,
    hdr_load,
    hdr_handle,
    hdr_load_bytes,
    csr_scratch_base,
    csr_scratch_slice,
    hdr_region_ready,
    hdr_capture,
    hdr_beat,
    hdr_check,
    hdr_vertex_free,
    hdr_edge_free,
    hdr_code,
    hdr_vertex_count,
    hdr_edge_count,
    hdr_root_count,
    hdr_buffer_count,
    hdr_vertex_offset,
    hdr_edge_offset,
    hdr_vertex_blocks,
    hdr_edge_blocks,
    hdr_failed,
    hdr_buffer_valid,
    hdr_buffer_entry,
    hdr_buffer_index,
    hdr_buffer_busy,
    hdr_buffer_err_valid,
    hdr_buffer_err_code,
    hdr_buffer_err_detail,
    hdr_buffer_table
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  localparam BUFT_W = 90;
  localparam HEADER_BITS = 352;
  localparam [31:0] VERTEX_LIMIT = MDO_VERTEX_LIMIT;
  localparam [31:0] EDGE_LIMIT = MDO_EDGE_LIMIT;
  localparam [31:0] BUFFER_LIMIT = MDO_BUFFER_LIMIT;

  input wire clk;
  input wire rst_n;
  input wire hdr_load;
  input wire [MDO_SCHED_W-1:0] hdr_handle;
  input wire [31:0] hdr_load_bytes;
  input wire [63:0] csr_scratch_base;
  input wire [31:0] csr_scratch_slice;
  output wire hdr_region_ready;
  input wire hdr_capture;
  input wire [HEADER_BITS-1:0] hdr_beat;
  input wire hdr_check;
  input wire [MDO_BLOCK_W-1:0] hdr_vertex_free;
  input wire [MDO_BLOCK_W-1:0] hdr_edge_free;
  output reg [MDO_ERR_W-1:0] hdr_code;
  output wire [MDO_VCOUNT_W-1:0] hdr_vertex_count;
  output wire [MDO_ECOUNT_W-1:0] hdr_edge_count;
  output wire [MDO_ECOUNT_W-1:0] hdr_root_count;
  output wire [MDO_BUFFER_W:0] hdr_buffer_count;
  output wire [31:0] hdr_vertex_offset;
  output wire [31:0] hdr_edge_offset;
  output reg [MDO_BLOCK_W-1:0] hdr_vertex_blocks;
  output reg [MDO_BLOCK_W-1:0] hdr_edge_blocks;
  input wire hdr_failed;
  input wire hdr_buffer_valid;
  input wire [MDO_BUFE_BITS-1:0] hdr_buffer_entry;
  input wire [MDO_BUFFER_W-1:0] hdr_buffer_index;
  output wire hdr_buffer_busy;
  output wire hdr_buffer_err_valid;
  output wire [MDO_ERR_W-1:0] hdr_buffer_err_code;
  output wire [31:0] hdr_buffer_err_detail;
  output reg [MDO_BUFFER_LIMIT*BUFT_W-1:0] hdr_buffer_table;

  integer entry;

  // scratchpad region base
  reg [2:0] init_step_q;
  reg [MDO_SCHED_W-1:0] handle_q;
  reg [31:0] load_bytes_q;
  reg [37:0] product_q;
  reg [63:0] region_q;
  reg region_carry_q;

  assign hdr_region_ready = (init_step_q == 3'd0) & ~region_carry_q;

  // The region base is built from six shifted copies of the slice, one per
  // handle bit, while the first read is in flight.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_step_q <= 3'd0;
      handle_q <= {MDO_SCHED_W{1'b0}};
      load_bytes_q <= 32'd0;
      product_q <= 38'd0;
      region_q <= 64'd0;
      region_carry_q <= 1'b0;
    end else if (hdr_load) begin
      init_step_q <= 3'd1;
      handle_q <= hdr_handle;
      load_bytes_q <= hdr_load_bytes;
      product_q <= 38'd0;
    end else if (init_step_q != 3'd0) begin
      init_step_q <= init_step_q + 1'b1;
      if (init_step_q <= 3'd6) begin
        if (handle_q[init_step_q-1'b1]) begin
          product_q <= product_q + ({6'd0, csr_scratch_slice} << (init_step_q - 1'b1));
        end
      end else begin
        {region_carry_q, region_q[31:0]} <= {1'b0, csr_scratch_base[31:0]} + {1'b0, product_q[31:0]};
        region_q[63:32] <= csr_scratch_base[63:32] + {26'd0, product_q[37:32]};
      end
    end else if (region_carry_q) begin
      region_q[63:32] <= region_q[63:32] + 32'd1;
      region_carry_q  <= 1'b0;
    end
  end

  // header fields
  reg [31:0] magic_q;
  reg [31:0] version_q;
  reg [31:0] vertex_count_q;
  reg [31:0] edge_count_q;
  reg [31:0] buffer_count_q;
  reg [31:0] root_start_q;
  reg [31:0] root_count_q;
  reg [31:0] scratch_bytes_q;
  reg [31:0] vertex_offset_q;
  reg [31:0] edge_offset_q;
  reg [31:0] image_bytes_q;

  assign hdr_vertex_count = vertex_count_q[MDO_VCOUNT_W-1:0];
  assign hdr_edge_count = edge_count_q[MDO_ECOUNT_W-1:0];
  assign hdr_root_count = root_count_q[MDO_ECOUNT_W-1:0];
  assign hdr_buffer_count = buffer_count_q[MDO_BUFFER_W:0];
  assign hdr_vertex_offset = vertex_offset_q;
  assign hdr_edge_offset = edge_offset_q;

  // first check step, sums and single-field checks
  reg check_s2;
  reg bad_magic_s2;
  reg bad_version_s2;
  reg bad_vertex_limit_s2;
  reg bad_edge_limit_s2;
  reg bad_buffer_limit_s2;
  reg bad_layout_s2;
  reg bad_root_s2;
  reg bad_scratch_s2;
  reg [36:0] buffer_end_s2;
  reg [37:0] vertex_end_s2;
  reg [34:0] edge_end_s2;

  // second step, comparisons and the first failing check
  wire bad_layout = bad_layout_s2 | ({5'd0, vertex_offset_q} < buffer_end_s2) |
      ({6'd0, edge_offset_q} < vertex_end_s2) | (edge_end_s2 > {3'd0, image_bytes_q});

  always @(posedge clk) begin
    if (hdr_capture) begin
      magic_q <= hdr_beat[MDO_HDR_MAGIC_LSB+:32];
      version_q <= hdr_beat[MDO_HDR_VERSION_LSB+:32];
      vertex_count_q <= hdr_beat[MDO_HDR_VERTEX_COUNT_LSB+:32];
      edge_count_q <= hdr_beat[MDO_HDR_EDGE_COUNT_LSB+:32];
      buffer_count_q <= hdr_beat[MDO_HDR_BUFFER_COUNT_LSB+:32];
      root_start_q <= hdr_beat[MDO_HDR_ROOT_START_LSB+:32];
      root_count_q <= hdr_beat[MDO_HDR_ROOT_COUNT_LSB+:32];
      scratch_bytes_q <= hdr_beat[MDO_HDR_SCRATCH_BYTES_LSB+:32];
      vertex_offset_q <= hdr_beat[MDO_HDR_VERTEX_OFFSET_LSB+:32];
      edge_offset_q <= hdr_beat[MDO_HDR_EDGE_OFFSET_LSB+:32];
      image_bytes_q <= hdr_beat[MDO_HDR_IMAGE_BYTES_LSB+:32];
    end

    bad_magic_s2 <= (magic_q != MDO_IMG_MAGIC);
    bad_version_s2 <= (version_q != {24'd0, MDO_IMG_VERSION});
    bad_vertex_limit_s2 <= (vertex_count_q == 32'd0) | (vertex_count_q > VERTEX_LIMIT);
    bad_edge_limit_s2 <= (edge_count_q > EDGE_LIMIT);
    bad_buffer_limit_s2 <= (buffer_count_q > BUFFER_LIMIT);
    bad_layout_s2 <= (image_bytes_q != load_bytes_q) |
        (vertex_offset_q[MDO_ALIGN_SHIFT-1:0] != 7'd0) | (edge_offset_q[MDO_ALIGN_SHIFT-1:0] != 7'd0);
    buffer_end_s2 <= 37'd128 + {1'b0, buffer_count_q, 4'd0};
    vertex_end_s2 <= {6'd0, vertex_offset_q} + {1'b0, vertex_count_q, 5'd0};
    edge_end_s2 <= {3'd0, edge_offset_q} + {1'b0, edge_count_q, 2'd0};
    bad_root_s2 <= (root_start_q != 32'd0) | (root_count_q > edge_count_q);
    bad_scratch_s2 <= (scratch_bytes_q[MDO_ALIGN_SHIFT-1:0] != 7'd0) |
        (scratch_bytes_q > csr_scratch_slice);
    hdr_vertex_blocks <= vertex_count_q[14:MDO_VBLOCK_SHIFT] +
        {10'd0, (vertex_count_q[MDO_VBLOCK_SHIFT-1:0] != 4'd0)};
    hdr_edge_blocks <= edge_count_q[16:MDO_EBLOCK_SHIFT] +
        {10'd0, (edge_count_q[MDO_EBLOCK_SHIFT-1:0] != 6'd0)};

    if (check_s2) begin
      if (bad_magic_s2) begin
        hdr_code <= MDO_ERR_BAD_MAGIC;
      end else if (bad_version_s2) begin
        hdr_code <= MDO_ERR_BAD_VERSION;
      end else if (bad_layout) begin
        hdr_code <= MDO_ERR_BAD_LAYOUT;
      end else if (bad_vertex_limit_s2) begin
        hdr_code <= MDO_ERR_VERTEX_LIMIT;
      end else if (bad_edge_limit_s2) begin
        hdr_code <= MDO_ERR_EDGE_LIMIT;
      end else if (bad_buffer_limit_s2) begin
        hdr_code <= MDO_ERR_BAD_BUFFER;
      end else if (bad_root_s2) begin
        hdr_code <= MDO_ERR_BAD_SPAN;
      end else if (hdr_vertex_blocks > hdr_vertex_free) begin
        hdr_code <= MDO_ERR_NO_VERTEX_SPACE;
      end else if (hdr_edge_blocks > hdr_edge_free) begin
        hdr_code <= MDO_ERR_NO_EDGE_SPACE;
      end else if (bad_scratch_s2) begin
        hdr_code <= MDO_ERR_NO_SCRATCH;
      end else begin
        hdr_code <= MDO_ERR_NONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s2 <= 1'b0;
    end else begin
      check_s2 <= hdr_check;
    end
  end

  // buffer entry pipeline
  reg buffer_valid_b1;
  reg [MDO_BUFE_BITS-1:0] buffer_entry_b1;
  reg [MDO_BUFFER_W-1:0] buffer_index_b1;
  reg buffer_valid_b2;
  reg [MDO_BUFFER_W-1:0] buffer_index_b2;
  reg [31:MDO_ALIGN_SHIFT] buffer_low_b2;
  reg buffer_carry_b2;
  reg [31:0] buffer_high_b2;
  reg [31:0] buffer_offset_high_b2;
  reg [31:0] buffer_size_b2;
  reg buffer_remote_b2;
  reg buffer_scratch_b2;
  reg buffer_bad_align_b2;
  reg buffer_high_zero_b2;
  reg [32:0] buffer_scratch_end_b2;

  wire [63:0] entry_addr = buffer_entry_b1[MDO_BUFE_ADDR_LSB+:64];
  wire [31:0] entry_size = buffer_entry_b1[MDO_BUFE_SIZE_LSB+:32];
  wire entry_scratch = buffer_entry_b1[MDO_BUFE_FLAGS_LSB+MDO_BUFE_FLAG_SCRATCH];
  wire entry_remote = buffer_entry_b1[MDO_BUFE_FLAGS_LSB+MDO_BUFE_FLAG_REMOTE];
  wire [32:0] entry_low = {1'b0, entry_addr[31:0]} + (entry_scratch ? {1'b0, region_q[31:0]} : 33'd0);
  wire [32:0] entry_scratch_end = {1'b0, entry_addr[31:0]} + {1'b0, entry_size};
  wire [31:0] entry_high_b2 = buffer_high_b2 + buffer_offset_high_b2 + {31'd0, buffer_carry_b2};
  wire buffer_bad_b2 = buffer_scratch_b2 & buffer_remote_b2;
  wire buffer_outside_b2 = buffer_scratch_b2 & (~buffer_high_zero_b2 |
      (buffer_scratch_end_b2 > {1'b0, scratch_bytes_q}));

  assign hdr_buffer_busy = buffer_valid_b1 | buffer_valid_b2;
  assign hdr_buffer_err_valid = buffer_valid_b2 & ~hdr_failed &
      (buffer_bad_align_b2 | buffer_bad_b2 | buffer_outside_b2);
  assign hdr_buffer_err_code = buffer_bad_align_b2 ? MDO_ERR_BAD_ALIGN :
      (buffer_bad_b2 ? MDO_ERR_BAD_BUFFER : MDO_ERR_NO_SCRATCH);
  assign hdr_buffer_err_detail = {{(32 - MDO_BUFFER_W) {1'b0}}, buffer_index_b2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_b1 <= 1'b0;
      buffer_valid_b2 <= 1'b0;
    end else begin
      buffer_valid_b1 <= hdr_buffer_valid;
      buffer_valid_b2 <= buffer_valid_b1;
    end
  end

  always @(posedge clk) begin
    if (hdr_buffer_valid) begin
      buffer_entry_b1 <= hdr_buffer_entry;
      buffer_index_b1 <= hdr_buffer_index;
    end

    buffer_index_b2 <= buffer_index_b1;
    buffer_low_b2 <= entry_low[31:MDO_ALIGN_SHIFT];
    buffer_carry_b2 <= entry_low[32];
    buffer_high_b2 <= entry_addr[63:32];
    buffer_offset_high_b2 <= entry_scratch ? region_q[63:32] : 32'd0;
    buffer_size_b2 <= entry_size;
    buffer_remote_b2 <= entry_remote;
    buffer_scratch_b2 <= entry_scratch;
    buffer_bad_align_b2 <= (entry_addr[MDO_ALIGN_SHIFT-1:0] != 7'd0);
    buffer_high_zero_b2 <= (entry_addr[63:32] == 32'd0);
    buffer_scratch_end_b2 <= entry_scratch_end;

    // write the entry as aligned absolute address, size and remote flag
    for (entry = 0; entry < MDO_BUFFER_LIMIT; entry = entry + 1) begin
      if (buffer_valid_b2 && (buffer_index_b2 == entry[MDO_BUFFER_W-1:0])) begin
        hdr_buffer_table[entry*BUFT_W+:BUFT_W] <= {
          buffer_remote_b2, buffer_size_b2, entry_high_b2, buffer_low_b2
        };
      end
    end
  end

  wire unused_ok = &{
    1'b0,
    vertex_count_q[31:MDO_VCOUNT_W],
    edge_count_q[31:MDO_ECOUNT_W],
    buffer_count_q[31:MDO_BUFFER_W+1],
    root_count_q[31:MDO_ECOUNT_W],
    entry_low[MDO_ALIGN_SHIFT-1:0]
  };

endmodule
