// Murdo-COE limits and shared widths

// variants
localparam MDO_VARIANT_A = 0;
localparam MDO_VARIANT_H = 1;

// schedules and handles
localparam MDO_SCHED_COUNT = 64;
localparam MDO_SCHED_W = 6;
localparam MDO_RUN_W = 8;

// vertex and edge storage
localparam MDO_VERTEX_LIMIT = 16384;
localparam MDO_EDGE_LIMIT = 65536;
localparam MDO_VBLOCK_SIZE = 16;
localparam MDO_VBLOCK_SHIFT = 4;
localparam MDO_EBLOCK_SIZE = 64;
localparam MDO_EBLOCK_SHIFT = 6;
localparam MDO_BLOCK_COUNT = 1088;
localparam MDO_BLOCK_W = 11;
localparam MDO_VERTEX_PHYS = 17408;
localparam MDO_VERTEX_W = 15;
localparam MDO_EDGE_PHYS = 69632;
localparam MDO_EDGE_W = 17;
localparam MDO_VCOUNT_W = 15;
localparam MDO_ECOUNT_W = 17;
localparam MDO_INDEG_W = 17;
localparam MDO_EPOCH_W = 8;
localparam MDO_COUNTER_BANKS = 8;
localparam MDO_COUNTER_BANK_W = 3;

// operation classes
localparam MDO_CLASS_COUNT = 4;
localparam MDO_CLASS_W = 2;
localparam MDO_CLASS_SEND = 2'd0;
localparam MDO_CLASS_RECV = 2'd1;
localparam MDO_CLASS_RDMA = 2'd2;
localparam MDO_CLASS_LOCAL = 2'd3;

// buffers
localparam MDO_BUFFER_LIMIT = 16;
localparam MDO_BUFFER_W = 4;
localparam MDO_LEN_W = 32;
localparam MDO_ADDR_W = 64;
localparam MDO_ALIGN_SHIFT = 7;
localparam MDO_ALIGNED_ADDR_W = 57;

// protocol slots
localparam MDO_SLOT_COUNT = 4096;
localparam MDO_SLOT_W = 12;
localparam MDO_GEN_W = 12;
localparam MDO_GEN_COUNT_W = 8;
localparam MDO_INCARNATION_W = 4;

// communicators and ranks
localparam MDO_COMM_COUNT = 64;
localparam MDO_COMM_W = 6;
localparam MDO_RANK_W = 16;
localparam MDO_PEER_W = 16;
localparam MDO_TAG_W = 32;
localparam MDO_RANKMAP_COUNT = 16384;
localparam MDO_RANKMAP_W = 14;
localparam MDO_SEQ_W = 24;

// transport
localparam MDO_WR_COUNT = 256;
localparam MDO_WR_TAG_W = 8;
localparam MDO_CREDIT_W = 9;
localparam MDO_WR_DATA_W = 256;
localparam MDO_CPL_DATA_W = 256;
localparam MDO_CTL_DATA_W = 512;
localparam MDO_PIECE_BYTES = 2048;
localparam MDO_PIECE_BYTES_W = 12;

// memory interface and reorder buffer
localparam MDO_BEAT_W = 1024;
localparam MDO_BEAT_BYTES = 128;
localparam MDO_STRB_W = 128;
localparam MDO_AXI_ID_W = 6;
localparam MDO_AXI_LEN_W = 8;
localparam MDO_AXI_SIZE_BEAT = 3'd7;
localparam MDO_AXI_BURST_INCR = 2'b01;
localparam MDO_CHUNK_COUNT = 64;
localparam MDO_CHUNK_W = 6;
localparam MDO_CHUNK_BEATS = 16;
localparam MDO_CHUNK_BEAT_W = 4;
localparam MDO_ROB_READ_LATENCY = 4;
localparam MDO_PREFETCH_PIECES = 8;
localparam MDO_PREFETCH_CHUNKS = 32;

// register interface
localparam MDO_AXIL_ADDR_W = 16;
localparam MDO_AXIL_DATA_W = 32;

// host rings
localparam MDO_RING_INDEX_W = 16;
localparam MDO_SQ_ENTRY_BYTES = 64;
localparam MDO_CQ_ENTRY_BYTES = 32;

// reset clearing bound, in cycles
localparam MDO_INIT_CYCLES = 4096;
