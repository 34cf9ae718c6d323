// Murdo-COE register map, byte offsets on s_axil
// sw/include/mdo_coe_regs.h is generated from this file by sw/gen_regs.py.

localparam MDO_REG_ID = 16'h0000;
localparam MDO_REG_VERSION = 16'h0004;
localparam MDO_REG_STATUS = 16'h0008;
localparam MDO_REG_CONTROL = 16'h000C;
localparam MDO_REG_INCARNATION = 16'h0010;
localparam MDO_REG_FATAL_CAUSE = 16'h0014;

localparam MDO_REG_SQ_BASE_LO = 16'h0020;
localparam MDO_REG_SQ_BASE_HI = 16'h0024;
localparam MDO_REG_SQ_SIZE = 16'h0028;
localparam MDO_REG_SQ_TAIL = 16'h002C;
localparam MDO_REG_SQ_HEAD = 16'h0030;

localparam MDO_REG_CQ_BASE_LO = 16'h0040;
localparam MDO_REG_CQ_BASE_HI = 16'h0044;
localparam MDO_REG_CQ_SIZE = 16'h0048;
localparam MDO_REG_CQ_HEAD = 16'h004C;
localparam MDO_REG_CQ_TAIL = 16'h0050;

localparam MDO_REG_IRQ_ADDR_LO = 16'h0060;
localparam MDO_REG_IRQ_ADDR_HI = 16'h0064;
localparam MDO_REG_IRQ_DATA = 16'h0068;
localparam MDO_REG_IRQ_CTRL = 16'h006C;
localparam MDO_REG_IRQ_TIMER = 16'h0070;

localparam MDO_REG_CTL_CREDITS = 16'h0080;
localparam MDO_REG_BULK_CREDITS = 16'h0084;
localparam MDO_REG_WR_TIMEOUT = 16'h0088;
localparam MDO_REG_RUN_TIMEOUT = 16'h008C;

localparam MDO_REG_SCRATCH_BASE_LO = 16'h00A0;
localparam MDO_REG_SCRATCH_BASE_HI = 16'h00A4;
localparam MDO_REG_SCRATCH_SLICE = 16'h00A8;

localparam MDO_REG_COMM_INDEX = 16'h0100;
localparam MDO_REG_COMM_SIZE_RANK = 16'h0104;
localparam MDO_REG_COMM_BASE = 16'h0108;
localparam MDO_REG_COMM_CMD = 16'h010C;
localparam MDO_REG_RANKMAP_INDEX = 16'h0110;
localparam MDO_REG_RANKMAP_PEER = 16'h0114;
localparam MDO_REG_RANKMAP_CMD = 16'h0118;

localparam MDO_REG_COUNTER_SELECT = 16'h0200;
localparam MDO_REG_COUNTER_LO = 16'h0204;
localparam MDO_REG_COUNTER_HI = 16'h0208;

// identification values
localparam MDO_ID_VALUE = 32'h4D44_4F43;
localparam MDO_VERSION_VALUE = 16'h0100;

// STATUS bits
localparam MDO_STATUS_READY_BIT = 0;
localparam MDO_STATUS_FATAL_BIT = 1;
localparam MDO_STATUS_XPORT_IDLE_BIT = 2;

// CONTROL bits
localparam MDO_CONTROL_ENABLE_BIT = 0;
localparam MDO_CONTROL_CREDIT_LOAD_BIT = 1;

// IRQ_CTRL fields
localparam MDO_IRQ_CTRL_ENABLE_BIT = 0;
localparam MDO_IRQ_CTRL_COUNT_LSB = 8;
localparam MDO_IRQ_COUNT_W = 8;
localparam MDO_IRQ_TIMER_W = 24;

// COMM_* and RANKMAP_* fields
localparam MDO_COMM_BASE_VALID_BIT = 31;
localparam MDO_TABLE_CMD_WRITE = 2'd1;
localparam MDO_TABLE_CMD_READ = 2'd2;
localparam MDO_TABLE_CMD_BUSY_BIT = 0;

// event counters
localparam MDO_COUNTER_COUNT = 8;
localparam MDO_COUNTER_W = 64;
localparam MDO_CNT_COMMANDS = 0;
localparam MDO_CNT_COMPLETIONS = 1;
localparam MDO_CNT_RUNS_FINISHED = 2;
localparam MDO_CNT_ABORTS = 3;
localparam MDO_CNT_STALE_DROPS = 4;
localparam MDO_CNT_UNMATCHED_DROPS = 5;
localparam MDO_CNT_WR_TIMEOUTS = 6;
localparam MDO_CNT_INTERRUPTS = 7;
