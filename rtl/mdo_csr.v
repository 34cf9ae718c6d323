// mdo_csr, placeholder

module mdo_csr #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    engine_ready,
    csr_enable,
    csr_incarnation,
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
    csr_ctl_credits,
    csr_bulk_credits,
    csr_credit_load,
    csr_wr_timeout,
    csr_run_timeout,
    csr_scratch_base,
    csr_scratch_slice,
    hq_sq_head,
    hq_cq_tail,
    hq_fatal,
    hq_fatal_cause,
    xp_idle,
    ldr_comm_rd_valid,
    ldr_comm_rd_id,
    csr_comm_rd_enabled,
    csr_comm_rd_size,
    csr_comm_rd_rank,
    csr_comm_rd_base,
    ldr_rankmap_rd_valid,
    ldr_rankmap_rd_index,
    csr_rankmap_rd_peer,
    cnt_inc
);

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"
`include "mdo_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [15:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [15:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  input wire engine_ready;
  output wire csr_enable;
  output wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  output wire [63:0] csr_sq_base;
  output wire [3:0] csr_sq_size;
  output wire [15:0] csr_sq_tail;
  output wire csr_sq_doorbell;
  output wire [63:0] csr_cq_base;
  output wire [3:0] csr_cq_size;
  output wire [15:0] csr_cq_head;
  output wire [63:0] csr_irq_addr;
  output wire [31:0] csr_irq_data;
  output wire csr_irq_enable;
  output wire [MDO_IRQ_COUNT_W-1:0] csr_irq_count;
  output wire [MDO_IRQ_TIMER_W-1:0] csr_irq_timer;
  output wire [MDO_CREDIT_W-1:0] csr_ctl_credits;
  output wire [MDO_CREDIT_W-1:0] csr_bulk_credits;
  output wire csr_credit_load;
  output wire [31:0] csr_wr_timeout;
  output wire [31:0] csr_run_timeout;
  output wire [63:0] csr_scratch_base;
  output wire [31:0] csr_scratch_slice;
  input wire [15:0] hq_sq_head;
  input wire [15:0] hq_cq_tail;
  input wire hq_fatal;
  input wire [7:0] hq_fatal_cause;
  input wire xp_idle;
  input wire ldr_comm_rd_valid;
  input wire [MDO_COMM_W-1:0] ldr_comm_rd_id;
  output wire csr_comm_rd_enabled;
  output wire [MDO_RANK_W-1:0] csr_comm_rd_size;
  output wire [MDO_RANK_W-1:0] csr_comm_rd_rank;
  output wire [MDO_RANKMAP_W-1:0] csr_comm_rd_base;
  input wire ldr_rankmap_rd_valid;
  input wire [MDO_RANKMAP_W-1:0] ldr_rankmap_rd_index;
  output wire [MDO_PEER_W-1:0] csr_rankmap_rd_peer;
  input wire [2*MDO_COUNTER_COUNT-1:0] cnt_inc;

  // Not built yet: every output is tied off and no request is accepted.
  assign s_axil_awready = 0;
  assign s_axil_wready = 0;
  assign s_axil_bvalid = 0;
  assign s_axil_bresp = 0;
  assign s_axil_arready = 0;
  assign s_axil_rvalid = 0;
  assign s_axil_rdata = 0;
  assign s_axil_rresp = 0;
  assign csr_enable = 0;
  assign csr_incarnation = 0;
  assign csr_sq_base = 0;
  assign csr_sq_size = 0;
  assign csr_sq_tail = 0;
  assign csr_sq_doorbell = 0;
  assign csr_cq_base = 0;
  assign csr_cq_size = 0;
  assign csr_cq_head = 0;
  assign csr_irq_addr = 0;
  assign csr_irq_data = 0;
  assign csr_irq_enable = 0;
  assign csr_irq_count = 0;
  assign csr_irq_timer = 0;
  assign csr_ctl_credits = 0;
  assign csr_bulk_credits = 0;
  assign csr_credit_load = 0;
  assign csr_wr_timeout = 0;
  assign csr_run_timeout = 0;
  assign csr_scratch_base = 0;
  assign csr_scratch_slice = 0;
  assign csr_comm_rd_enabled = 0;
  assign csr_comm_rd_size = 0;
  assign csr_comm_rd_rank = 0;
  assign csr_comm_rd_base = 0;
  assign csr_rankmap_rd_peer = 0;

endmodule
