// Murdo-COE transport formats and internal descriptors
// Include after mdo_limits.vh and mdo_formats.vh.

// work request, 256 bits on m_axis_wr
localparam MDO_WR_SEND_INLINE = 8'd1;
localparam MDO_WR_RDMA_READ = 8'd2;
localparam MDO_WR_RDMA_WRITE = 8'd3;
localparam MDO_WR_OPCODE_LSB = 0;
localparam MDO_WR_TAG_LSB = 8;
localparam MDO_WR_PEER_LSB = 16;
localparam MDO_WR_LENGTH_LSB = 32;
localparam MDO_WR_LOCAL_ADDR_LSB = 64;
localparam MDO_WR_REMOTE_ADDR_LSB = 128;
localparam MDO_WR_INLINE_BYTES = 32'd64;

// completion, 256 bits on s_axis_cpl
localparam MDO_CPL_OPCODE_LSB = 0;
localparam MDO_CPL_TAG_LSB = 8;
localparam MDO_CPL_STATUS_LSB = 16;
localparam MDO_CPL_STATUS_OK = 8'd0;

// control message, 512 bits on m_axis_ctl and s_axis_ctl
localparam MDO_MSG_TYPE_W = 4;
localparam MDO_MSG_SND_RDY = 4'd1;
localparam MDO_MSG_RCV_RDY = 4'd2;
localparam MDO_MSG_ACK = 4'd3;
localparam MDO_MSG_FIN = 4'd4;
localparam MDO_MSG_FIN_ACK = 4'd5;
localparam MDO_MSG_RCV_CANCEL = 4'd6;
localparam MDO_MSG_TYPE_LSB = 0;
localparam MDO_MSG_WILDCARD_BIT = 4;
localparam MDO_MSG_ANY_SOURCE_BIT = 5;
localparam MDO_MSG_ANY_TAG_BIT = 6;
localparam MDO_MSG_COMM_LSB = 8;
localparam MDO_MSG_SRC_RANK_LSB = 32;
localparam MDO_MSG_DST_RANK_LSB = 48;
localparam MDO_MSG_TAG_LSB = 64;
localparam MDO_MSG_SND_SLOT_LSB = 96;
localparam MDO_MSG_SND_GEN_LSB = 112;
localparam MDO_MSG_RCV_SLOT_LSB = 128;
localparam MDO_MSG_RCV_GEN_LSB = 144;
localparam MDO_MSG_LENGTH_LSB = 160;
localparam MDO_MSG_ADDR_LSB = 192;

// operation record, one per physical vertex in the operation RAM
// Buffer addresses are stored without their seven zero low bits.
localparam MDO_OPR_OPCODE_LSB = 0;
localparam MDO_OPR_FORMAT_LSB = 4;
localparam MDO_OPR_OPERATOR_LSB = 7;
localparam MDO_OPR_SATURATE_BIT = 10;
localparam MDO_OPR_ANY_SOURCE_BIT = 11;
localparam MDO_OPR_ANY_TAG_BIT = 12;
localparam MDO_OPR_COMM_LSB = 13;
localparam MDO_OPR_RANK_LSB = 19;
localparam MDO_OPR_PEER_LSB = 35;
localparam MDO_OPR_TAG_LSB = 51;
localparam MDO_OPR_LENGTH_LSB = 83;
localparam MDO_OPR_ADDR_A_LSB = 115;
localparam MDO_OPR_ADDR_B_LSB = 172;
localparam MDO_OPR_LOCAL_RANK_LSB = 229;
localparam MDO_OPR_W = 245;

// descriptor handed from the dispatcher to an engine
localparam MDO_DSC_SCHED_LSB = 0;
localparam MDO_DSC_VERTEX_LSB = 6;
localparam MDO_DSC_OPCODE_LSB = 21;
localparam MDO_DSC_FORMAT_LSB = 25;
localparam MDO_DSC_OPERATOR_LSB = 28;
localparam MDO_DSC_SATURATE_BIT = 31;
localparam MDO_DSC_ANY_SOURCE_BIT = 32;
localparam MDO_DSC_ANY_TAG_BIT = 33;
localparam MDO_DSC_COMM_LSB = 34;
localparam MDO_DSC_RANK_LSB = 40;
localparam MDO_DSC_PEER_LSB = 56;
localparam MDO_DSC_TAG_LSB = 72;
localparam MDO_DSC_LENGTH_LSB = 104;
localparam MDO_DSC_ADDR_A_LSB = 136;
localparam MDO_DSC_ADDR_B_LSB = 200;
localparam MDO_DSC_LOCAL_RANK_LSB = 264;
localparam MDO_DSC_W = 280;

// send engine slot word
localparam MDO_SSW_STATE_LSB = 0;
localparam MDO_SSW_GEN_LSB = 2;
localparam MDO_SSW_PEND_LSB = 14;
localparam MDO_SSW_QUEUED_BIT = 17;
localparam MDO_SSW_RSLOT_LSB = 18;
localparam MDO_SSW_RGEN_LSB = 30;
localparam MDO_SSW_ANY_TAG_BIT = 42;
localparam MDO_SSW_WILD_BIT = 43;
localparam MDO_SSW_IN_ENV_BIT = 44;
localparam MDO_SSW_IN_PEER_BIT = 45;
localparam MDO_SSW_IN_MATCH_BIT = 46;
localparam MDO_SSW_SCHED_LSB = 47;
// The send's own peer while unmatched, and the peer of the request it answered while matched
localparam MDO_SSW_PEER_LSB = 53;
localparam MDO_SSW_W = 69;
localparam MDO_SST_FREE = 2'd0;
localparam MDO_SST_UNMATCHED = 2'd1;
localparam MDO_SST_MATCHED = 2'd2;
localparam MDO_SST_DONE = 2'd3;
localparam MDO_SPEND_SND_RDY = 3'b001;
localparam MDO_SPEND_ACK = 3'b010;
localparam MDO_SPEND_FIN_ACK = 3'b100;

// send engine descriptor word, one per slot
localparam MDO_SDW_SCHED_LSB = 0;
localparam MDO_SDW_VERTEX_LSB = 6;
localparam MDO_SDW_COMM_LSB = 21;
localparam MDO_SDW_RANK_LSB = 27;
localparam MDO_SDW_SRC_RANK_LSB = 43;
localparam MDO_SDW_PEER_LSB = 59;
localparam MDO_SDW_TAG_LSB = 75;
localparam MDO_SDW_LENGTH_LSB = 107;
localparam MDO_SDW_ADDR_LSB = 139;
localparam MDO_SDW_RUN_LSB = 203;
localparam MDO_SDW_W = 211;

// send engine operation record
localparam MDO_SOP_W = 4;
localparam MDO_SOP_NONE = 4'd0;
localparam MDO_SOP_POST = 4'd1;
localparam MDO_SOP_ANSWER = 4'd2;
localparam MDO_SOP_FIND = 4'd3;
localparam MDO_SOP_TAKE = 4'd4;
localparam MDO_SOP_FIN = 4'd5;
localparam MDO_SOP_CANCEL = 4'd6;
localparam MDO_SOP_STEP = 4'd7;
localparam MDO_SOP_REANSWER = 4'd8;
localparam MDO_SOP_ABORT_FIND = 4'd9;
localparam MDO_SOP_ABORT_SLOT = 4'd10;
localparam MDO_SOP_SEEK = 4'd11;
localparam MDO_SREC_TYPE_LSB = 0;
localparam MDO_SREC_SLOT_LSB = 4;
localparam MDO_SREC_PEER_LSB = 16;
localparam MDO_SREC_COMM_LSB = 32;
localparam MDO_SREC_RANK_LSB = 38;
localparam MDO_SREC_TAG_LSB = 54;
localparam MDO_SREC_ANY_TAG_BIT = 86;
localparam MDO_SREC_WILD_BIT = 87;
localparam MDO_SREC_COUNT_BIT = 88;
localparam MDO_SREC_HELD_BIT = 89;
localparam MDO_SREC_RSLOT_LSB = 90;
localparam MDO_SREC_RGEN_LSB = 102;
localparam MDO_SREC_SGEN_LSB = 114;
localparam MDO_SREC_SCHED_LSB = 126;
localparam MDO_SREC_BY_ENV_BIT = 132;
localparam MDO_SREC_W = 133;

// A seek of a restarted send keeps a cursor, the send it passed last and a
// state for each of its two unmatched lists in fields that no seek uses
// otherwise.
localparam MDO_SREC_ENV_CURSOR_LSB = MDO_SREC_RSLOT_LSB;
localparam MDO_SREC_PEER_CURSOR_LSB = MDO_SREC_RGEN_LSB;
localparam MDO_SREC_ENV_SEEK_LSB = MDO_SREC_TAG_LSB;
localparam MDO_SREC_PEER_SEEK_LSB = MDO_SREC_TAG_LSB + 2;
localparam MDO_SREC_ENV_PASSED_LSB = MDO_SREC_TAG_LSB + 4;
localparam MDO_SREC_PEER_PASSED_LSB = MDO_SREC_TAG_LSB + 16;
localparam MDO_SSEEK_DONE = 2'd0;
localparam MDO_SSEEK_TAIL = 2'd1;
localparam MDO_SSEEK_HEAD = 2'd2;
localparam MDO_SSEEK_WALK = 2'd3;
