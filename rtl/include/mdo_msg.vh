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
