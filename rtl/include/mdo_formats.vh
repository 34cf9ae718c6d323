// Murdo-COE host-visible formats: schedule image, ring entries, codes
// Bit positions count from bit 0 of the 1,024-bit beat (byte 0, little-endian).

// operation opcodes
localparam MDO_OPC_W = 4;
localparam MDO_OPC_NOP = 4'd0;
localparam MDO_OPC_SEND = 4'd1;
localparam MDO_OPC_RECV = 4'd2;
localparam MDO_OPC_RECV_REDUCE = 4'd3;
localparam MDO_OPC_PUT = 4'd4;
localparam MDO_OPC_GET = 4'd5;
localparam MDO_OPC_COPY = 4'd6;
localparam MDO_OPC_LAST = 4'd6;

// element formats
localparam MDO_FMT_W = 3;
localparam MDO_FMT_FP32 = 3'd0;
localparam MDO_FMT_BF16 = 3'd1;
localparam MDO_FMT_FP16 = 3'd2;
localparam MDO_FMT_E4M3 = 3'd3;
localparam MDO_FMT_E5M2 = 3'd4;
localparam MDO_FMT_INT32 = 3'd5;
localparam MDO_FMT_FP64 = 3'd6;
localparam MDO_FMT_INT64 = 3'd7;

// reduction operators
localparam MDO_ROP_W = 3;
localparam MDO_ROP_SUM = 3'd0;
localparam MDO_ROP_PROD = 3'd1;
localparam MDO_ROP_MIN = 3'd2;
localparam MDO_ROP_MAX = 3'd3;
localparam MDO_ROP_AND = 3'd4;
localparam MDO_ROP_OR = 3'd5;
localparam MDO_ROP_XOR = 3'd6;

// image header, first beat of the image
localparam MDO_IMG_MAGIC = 32'h534F_444D;
localparam MDO_IMG_VERSION = 8'd1;
localparam MDO_HDR_MAGIC_LSB = 0;
localparam MDO_HDR_VERSION_LSB = 32;
localparam MDO_HDR_VERTEX_COUNT_LSB = 64;
localparam MDO_HDR_EDGE_COUNT_LSB = 96;
localparam MDO_HDR_BUFFER_COUNT_LSB = 128;
localparam MDO_HDR_ROOT_START_LSB = 160;
localparam MDO_HDR_ROOT_COUNT_LSB = 192;
localparam MDO_HDR_SCRATCH_BYTES_LSB = 224;
localparam MDO_HDR_VERTEX_OFFSET_LSB = 256;
localparam MDO_HDR_EDGE_OFFSET_LSB = 288;
localparam MDO_HDR_IMAGE_BYTES_LSB = 320;
localparam MDO_IMG_BUFFER_TABLE_OFFSET = 128;

// buffer table entry, 16 bytes
localparam MDO_BUFE_BITS = 128;
localparam MDO_BUFE_ADDR_LSB = 0;
localparam MDO_BUFE_SIZE_LSB = 64;
localparam MDO_BUFE_FLAGS_LSB = 96;
localparam MDO_BUFE_FLAG_SCRATCH = 0;
localparam MDO_BUFE_FLAG_REMOTE = 1;

// vertex record, 32 bytes
localparam MDO_VREC_BITS = 256;
localparam MDO_VREC_OPCODE_LSB = 0;
localparam MDO_VREC_FORMAT_LSB = 4;
localparam MDO_VREC_OPERATOR_LSB = 8;
localparam MDO_VREC_SATURATE_BIT = 12;
localparam MDO_VREC_ANY_SOURCE_BIT = 13;
localparam MDO_VREC_ANY_TAG_BIT = 14;
localparam MDO_VREC_BUFFER_A_LSB = 16;
localparam MDO_VREC_BUFFER_B_LSB = 20;
localparam MDO_VREC_COMM_LSB = 24;
localparam MDO_VREC_RANK_LSB = 32;
localparam MDO_VREC_TAG_LSB = 64;
localparam MDO_VREC_LENGTH_LSB = 96;
localparam MDO_VREC_OFFSET_A_LSB = 128;
localparam MDO_VREC_OFFSET_B_LSB = 160;
localparam MDO_VREC_SUCC_START_LSB = 192;
localparam MDO_VREC_SUCC_COUNT_LSB = 224;

// edge array entry, 32 bits, successor vertex index
localparam MDO_EDGE_ENTRY_BITS = 32;

// submission entry, 64 bytes
localparam MDO_CMD_LOAD = 8'd1;
localparam MDO_CMD_RUN = 8'd2;
localparam MDO_CMD_UNLOAD = 8'd3;
localparam MDO_CMD_ABORT = 8'd4;
localparam MDO_SQE_BITS = 512;
localparam MDO_SQE_OPCODE_LSB = 0;
localparam MDO_SQE_HANDLE_LSB = 16;
localparam MDO_SQE_COOKIE_LSB = 32;
localparam MDO_SQE_IMAGE_ADDR_LSB = 64;
localparam MDO_SQE_IMAGE_BYTES_LSB = 128;
localparam MDO_SQE_WEIGHT_LSB = 160;
localparam MDO_SQE_WEIGHT_W = 4;
localparam MDO_SQE_LIMIT_LSB = 176;
localparam MDO_SQE_LIMIT_W = 13;

// completion entry, 32 bytes
localparam MDO_CQE_BITS = 256;
localparam MDO_CQE_OPCODE_LSB = 0;
localparam MDO_CQE_STATUS_LSB = 8;
localparam MDO_CQE_HANDLE_LSB = 16;
localparam MDO_CQE_PHASE_BIT = 31;
localparam MDO_CQE_COOKIE_LSB = 32;
localparam MDO_CQE_ERROR_LSB = 64;
localparam MDO_CQE_DETAIL_LSB = 96;
localparam MDO_CQE_SQ_HEAD_LSB = 128;

// completion status
localparam MDO_ST_W = 8;
localparam MDO_ST_OK = 8'd0;
localparam MDO_ST_BUSY = 8'd1;
localparam MDO_ST_LOAD_FAILED = 8'd2;
localparam MDO_ST_ABORTED = 8'd3;
localparam MDO_ST_BAD_HANDLE = 8'd4;
localparam MDO_ST_BAD_COMMAND = 8'd5;
localparam MDO_ST_NO_HANDLE = 8'd6;

// error codes, load
localparam MDO_ERR_W = 8;
localparam MDO_ERR_NONE = 8'h00;
localparam MDO_ERR_BAD_MAGIC = 8'h01;
localparam MDO_ERR_BAD_VERSION = 8'h02;
localparam MDO_ERR_BAD_LAYOUT = 8'h03;
localparam MDO_ERR_VERTEX_LIMIT = 8'h04;
localparam MDO_ERR_EDGE_LIMIT = 8'h05;
localparam MDO_ERR_NO_VERTEX_SPACE = 8'h06;
localparam MDO_ERR_NO_EDGE_SPACE = 8'h07;
localparam MDO_ERR_BAD_SUCCESSOR = 8'h08;
localparam MDO_ERR_SELF_EDGE = 8'h09;
localparam MDO_ERR_BAD_SPAN = 8'h0A;
localparam MDO_ERR_BAD_OPCODE = 8'h0B;
localparam MDO_ERR_BAD_FORMAT = 8'h0C;
localparam MDO_ERR_BAD_OPERATOR = 8'h0D;
localparam MDO_ERR_BAD_COMM = 8'h0E;
localparam MDO_ERR_BAD_RANK = 8'h0F;
localparam MDO_ERR_BAD_ALIGN = 8'h10;
localparam MDO_ERR_BAD_LENGTH = 8'h11;
localparam MDO_ERR_BAD_BUFFER = 8'h12;
localparam MDO_ERR_NO_SCRATCH = 8'h13;
localparam MDO_ERR_UNREACHED = 8'h14;
localparam MDO_ERR_FETCH = 8'h15;

// error codes, run
localparam MDO_ERR_AXI_READ = 8'h20;
localparam MDO_ERR_AXI_WRITE = 8'h21;
localparam MDO_ERR_TRANSPORT = 8'h22;
localparam MDO_ERR_WR_TIMEOUT = 8'h23;
localparam MDO_ERR_RUN_TIMEOUT = 8'h24;
localparam MDO_ERR_INDEX_FULL = 8'h25;
localparam MDO_ERR_HOST_ABORT = 8'h26;
localparam MDO_ERR_TRUNCATED = 8'h27;

// fatal causes
localparam MDO_FATAL_NONE = 8'h00;
localparam MDO_FATAL_SQ_READ = 8'h01;
localparam MDO_FATAL_CQ_WRITE = 8'h02;
localparam MDO_FATAL_IRQ_WRITE = 8'h03;
