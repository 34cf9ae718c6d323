// mdo_hostq, placeholder

module mdo_hostq (
    clk,
    rst_n,
    engine_ready,
    csr_enable,
    csr_sq_base,
    csr_sq_size,
    csr_sq_tail,
    csr_sq_doorbell,
    csr_cq_base,
    csr_cq_size,
    csr_cq_head,
    csr_irq_addr,
    csr_irq_data,
    csr_irq_enable,
    csr_irq_count,
    csr_irq_timer,
    hq_sq_head,
    hq_cq_tail,
    hq_fatal,
    hq_fatal_cause,
    hq_cnt_command,
    hq_cnt_completion,
    hq_cnt_interrupt,
    hq_rd_req_valid,
    mov_hq_rd_req_ready,
    hq_rd_req_addr,
    hq_rd_req_bytes,
    mov_hq_rd_valid,
    hq_rd_ready,
    mov_hq_rd_data,
    mov_hq_rd_last,
    mov_hq_rd_error,
    hq_wr_req_valid,
    mov_hq_wr_req_ready,
    hq_wr_req_addr,
    hq_wr_req_bytes,
    hq_wr_valid,
    mov_hq_wr_ready,
    hq_wr_data,
    hq_wr_strb,
    hq_wr_last,
    mov_hq_wr_done_valid,
    mov_hq_wr_done_error,
    hq_load_valid,
    ldr_load_ready,
    hq_load_handle,
    hq_load_addr,
    hq_load_bytes,
    ldr_load_done_valid,
    ldr_load_done_handle,
    ldr_load_done_error,
    ldr_load_done_detail,
    hq_unload_valid,
    ldr_unload_ready,
    hq_unload_handle,
    ldr_unload_done_valid,
    hq_sched_cfg_valid,
    hq_sched_cfg_handle,
    hq_sched_cfg_weight,
    hq_sched_cfg_limit,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    rsv_run_done_handle,
    hq_abort_valid,
    hq_abort_handle,
    abt_done_valid,
    abt_done_sched,
    abt_done_error
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"
`include "mdo_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  input wire csr_enable;
  input wire [63:0] csr_sq_base;
  input wire [3:0] csr_sq_size;
  input wire [15:0] csr_sq_tail;
  input wire csr_sq_doorbell;
  input wire [63:0] csr_cq_base;
  input wire [3:0] csr_cq_size;
  input wire [15:0] csr_cq_head;
  input wire [63:0] csr_irq_addr;
  input wire [31:0] csr_irq_data;
  input wire csr_irq_enable;
  input wire [MDO_IRQ_COUNT_W-1:0] csr_irq_count;
  input wire [MDO_IRQ_TIMER_W-1:0] csr_irq_timer;
  output wire [15:0] hq_sq_head;
  output wire [15:0] hq_cq_tail;
  output wire hq_fatal;
  output wire [7:0] hq_fatal_cause;
  output wire hq_cnt_command;
  output wire hq_cnt_completion;
  output wire hq_cnt_interrupt;
  output wire hq_rd_req_valid;
  input wire mov_hq_rd_req_ready;
  output wire [63:0] hq_rd_req_addr;
  output wire [MDO_PIECE_BYTES_W:0] hq_rd_req_bytes;
  input wire mov_hq_rd_valid;
  output wire hq_rd_ready;
  input wire [MDO_BEAT_W-1:0] mov_hq_rd_data;
  input wire mov_hq_rd_last;
  input wire mov_hq_rd_error;
  output wire hq_wr_req_valid;
  input wire mov_hq_wr_req_ready;
  output wire [63:0] hq_wr_req_addr;
  output wire [MDO_PIECE_BYTES_W:0] hq_wr_req_bytes;
  output wire hq_wr_valid;
  input wire mov_hq_wr_ready;
  output wire [MDO_BEAT_W-1:0] hq_wr_data;
  output wire [MDO_STRB_W-1:0] hq_wr_strb;
  output wire hq_wr_last;
  input wire mov_hq_wr_done_valid;
  input wire mov_hq_wr_done_error;
  output wire hq_load_valid;
  input wire ldr_load_ready;
  output wire [MDO_SCHED_W-1:0] hq_load_handle;
  output wire [63:0] hq_load_addr;
  output wire [31:0] hq_load_bytes;
  input wire ldr_load_done_valid;
  input wire [MDO_SCHED_W-1:0] ldr_load_done_handle;
  input wire [MDO_ERR_W-1:0] ldr_load_done_error;
  input wire [31:0] ldr_load_done_detail;
  output wire hq_unload_valid;
  input wire ldr_unload_ready;
  output wire [MDO_SCHED_W-1:0] hq_unload_handle;
  input wire ldr_unload_done_valid;
  output wire hq_sched_cfg_valid;
  output wire [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  output wire [MDO_SQE_WEIGHT_W-1:0] hq_sched_cfg_weight;
  output wire [MDO_SQE_LIMIT_W-1:0] hq_sched_cfg_limit;
  output wire hq_run_valid;
  input wire rsv_run_ready;
  output wire [MDO_SCHED_W-1:0] hq_run_handle;
  input wire rsv_run_done_valid;
  input wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  output wire hq_abort_valid;
  output wire [MDO_SCHED_W-1:0] hq_abort_handle;
  input wire abt_done_valid;
  input wire [MDO_SCHED_W-1:0] abt_done_sched;
  input wire [MDO_ERR_W-1:0] abt_done_error;

  // Not built yet: every output is tied off and no request is accepted.
  assign hq_sq_head = 0;
  assign hq_cq_tail = 0;
  assign hq_fatal = 0;
  assign hq_fatal_cause = 0;
  assign hq_cnt_command = 0;
  assign hq_cnt_completion = 0;
  assign hq_cnt_interrupt = 0;
  assign hq_rd_req_valid = 0;
  assign hq_rd_req_addr = 0;
  assign hq_rd_req_bytes = 0;
  assign hq_rd_ready = 0;
  assign hq_wr_req_valid = 0;
  assign hq_wr_req_addr = 0;
  assign hq_wr_req_bytes = 0;
  assign hq_wr_valid = 0;
  assign hq_wr_data = 0;
  assign hq_wr_strb = 0;
  assign hq_wr_last = 0;
  assign hq_load_valid = 0;
  assign hq_load_handle = 0;
  assign hq_load_addr = 0;
  assign hq_load_bytes = 0;
  assign hq_unload_valid = 0;
  assign hq_unload_handle = 0;
  assign hq_sched_cfg_valid = 0;
  assign hq_sched_cfg_handle = 0;
  assign hq_sched_cfg_weight = 0;
  assign hq_sched_cfg_limit = 0;
  assign hq_run_valid = 0;
  assign hq_run_handle = 0;
  assign hq_abort_valid = 0;
  assign hq_abort_handle = 0;

endmodule
