// Register block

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

  localparam STRB_W = MDO_AXIL_DATA_W / 8;

  // write channel holding registers
  reg aw_held_q;
  reg [MDO_AXIL_ADDR_W-1:2] aw_addr_q;
  reg w_held_q;
  reg [MDO_AXIL_DATA_W-1:0] w_data_q;
  reg [STRB_W-1:0] w_strb_q;
  reg b_valid_q;

  // read channel
  reg ar_pending_q;
  reg [MDO_AXIL_ADDR_W-1:2] ar_addr_q;
  reg r_valid_q;
  reg [MDO_AXIL_DATA_W-1:0] r_data_q;

  // configuration registers
  reg enable_q;
  reg [MDO_INCARNATION_W-1:0] incarnation_q;
  reg [63:12] sq_base_q;
  reg [3:0] sq_size_q;
  reg [15:0] sq_tail_q;
  reg sq_doorbell_q;
  reg [63:12] cq_base_q;
  reg [3:0] cq_size_q;
  reg [15:0] cq_head_q;
  reg [63:2] irq_addr_q;
  reg [31:0] irq_data_q;
  reg irq_enable_q;
  reg [MDO_IRQ_COUNT_W-1:0] irq_count_q;
  reg [MDO_IRQ_TIMER_W-1:0] irq_timer_q;
  reg [MDO_CREDIT_W-1:0] ctl_credits_q;
  reg [MDO_CREDIT_W-1:0] bulk_credits_q;
  reg credit_load_q;
  reg [31:0] wr_timeout_q;
  reg [31:0] run_timeout_q;
  reg [63:MDO_ALIGN_SHIFT] scratch_base_q;
  reg [31:MDO_ALIGN_SHIFT] scratch_slice_q;

  // communicator table access
  reg [MDO_COMM_W-1:0] comm_index_q;
  reg [MDO_RANK_W-1:0] comm_size_q;
  reg [MDO_RANK_W-1:0] comm_rank_q;
  reg [MDO_RANKMAP_W-1:0] comm_base_q;
  reg comm_valid_q;
  reg [1:0] comm_cmd_q;
  reg comm_entry_valid_q[0:MDO_COMM_COUNT-1];
  reg [MDO_RANK_W-1:0] comm_entry_size_q[0:MDO_COMM_COUNT-1];
  reg [MDO_RANK_W-1:0] comm_entry_rank_q[0:MDO_COMM_COUNT-1];
  reg [MDO_RANKMAP_W-1:0] comm_entry_base_q[0:MDO_COMM_COUNT-1];
  reg comm_lookup_valid_q;
  reg [MDO_RANK_W-1:0] comm_lookup_size_q;
  reg [MDO_RANK_W-1:0] comm_lookup_rank_q;
  reg [MDO_RANKMAP_W-1:0] comm_lookup_base_q;

  // rank map access
  reg [MDO_RANKMAP_W-1:0] rankmap_index_q;
  reg [MDO_PEER_W-1:0] rankmap_peer_q;
  reg [1:0] rankmap_cmd_q;
  reg rankmap_read_wait_q;

  // event counters and snapshot
  reg [31:0] count_lo_q[0:MDO_COUNTER_COUNT-1];
  reg [31:0] count_hi_q[0:MDO_COUNTER_COUNT-1];
  reg count_carry_q[0:MDO_COUNTER_COUNT-1];
  reg [2:0] counter_select_q;
  reg [31:0] snapshot_lo_q;
  reg [31:0] snapshot_hi_q;
  reg snapshot_hi_pending_q;
  reg [2:0] snapshot_select_q;

  // The transport clears its tables before the other units, so its idle flag
  // is held off until the whole engine is ready.
  wire xport_idle = xp_idle && engine_ready;

  integer i;

  // merge the written bytes into a register value
  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer b;
    begin
      merge_bytes = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        if (strobe[b]) begin
          merge_bytes[8*b+:8] = new_value[8*b+:8];
        end
      end
    end
  endfunction

  // register value at an address
  function [31:0] register_value;
    input [MDO_AXIL_ADDR_W-1:2] address;
    reg [31:0] value;
    begin
      value = 32'd0;
      case ({
        address, 2'b00
      })
        MDO_REG_ID: value = MDO_ID_VALUE;
        MDO_REG_VERSION: value = {15'd0, VARIANT == MDO_VARIANT_H, MDO_VERSION_VALUE};
        MDO_REG_STATUS: begin
          value[MDO_STATUS_READY_BIT] = engine_ready;
          value[MDO_STATUS_FATAL_BIT] = hq_fatal;
          value[MDO_STATUS_XPORT_IDLE_BIT] = xport_idle;
        end
        MDO_REG_CONTROL: value[MDO_CONTROL_ENABLE_BIT] = enable_q;
        MDO_REG_INCARNATION: value[MDO_INCARNATION_W-1:0] = incarnation_q;
        MDO_REG_FATAL_CAUSE: value[7:0] = hq_fatal_cause;
        MDO_REG_SQ_BASE_LO: value = {sq_base_q[31:12], 12'd0};
        MDO_REG_SQ_BASE_HI: value = sq_base_q[63:32];
        MDO_REG_SQ_SIZE: value[3:0] = sq_size_q;
        MDO_REG_SQ_TAIL: value[15:0] = sq_tail_q;
        MDO_REG_SQ_HEAD: value[15:0] = hq_sq_head;
        MDO_REG_CQ_BASE_LO: value = {cq_base_q[31:12], 12'd0};
        MDO_REG_CQ_BASE_HI: value = cq_base_q[63:32];
        MDO_REG_CQ_SIZE: value[3:0] = cq_size_q;
        MDO_REG_CQ_HEAD: value[15:0] = cq_head_q;
        MDO_REG_CQ_TAIL: value[15:0] = hq_cq_tail;
        MDO_REG_IRQ_ADDR_LO: value = {irq_addr_q[31:2], 2'd0};
        MDO_REG_IRQ_ADDR_HI: value = irq_addr_q[63:32];
        MDO_REG_IRQ_DATA: value = irq_data_q;
        MDO_REG_IRQ_CTRL: begin
          value[MDO_IRQ_CTRL_ENABLE_BIT] = irq_enable_q;
          value[MDO_IRQ_CTRL_COUNT_LSB+:MDO_IRQ_COUNT_W] = irq_count_q;
        end
        MDO_REG_IRQ_TIMER: value[MDO_IRQ_TIMER_W-1:0] = irq_timer_q;
        MDO_REG_CTL_CREDITS: value[MDO_CREDIT_W-1:0] = ctl_credits_q;
        MDO_REG_BULK_CREDITS: value[MDO_CREDIT_W-1:0] = bulk_credits_q;
        MDO_REG_WR_TIMEOUT: value = wr_timeout_q;
        MDO_REG_RUN_TIMEOUT: value = run_timeout_q;
        MDO_REG_SCRATCH_BASE_LO:
        value = {scratch_base_q[31:MDO_ALIGN_SHIFT], {MDO_ALIGN_SHIFT{1'b0}}};
        MDO_REG_SCRATCH_BASE_HI: value = scratch_base_q[63:32];
        MDO_REG_SCRATCH_SLICE: value = {scratch_slice_q, {MDO_ALIGN_SHIFT{1'b0}}};
        MDO_REG_COMM_INDEX: value[MDO_COMM_W-1:0] = comm_index_q;
        MDO_REG_COMM_SIZE_RANK: value = {comm_rank_q, comm_size_q};
        MDO_REG_COMM_BASE: begin
          value[MDO_RANKMAP_W-1:0] = comm_base_q;
          value[MDO_COMM_BASE_VALID_BIT] = comm_valid_q;
        end
        MDO_REG_COMM_CMD: value[MDO_TABLE_CMD_BUSY_BIT] = comm_cmd_q != 2'd0;
        MDO_REG_RANKMAP_INDEX: value[MDO_RANKMAP_W-1:0] = rankmap_index_q;
        MDO_REG_RANKMAP_PEER: value[MDO_PEER_W-1:0] = rankmap_peer_q;
        MDO_REG_RANKMAP_CMD: value[MDO_TABLE_CMD_BUSY_BIT] = rankmap_cmd_q != 2'd0;
        MDO_REG_COUNTER_SELECT: value[2:0] = counter_select_q;
        MDO_REG_COUNTER_LO: value = snapshot_lo_q;
        MDO_REG_COUNTER_HI: value = snapshot_hi_q;
        default: value = 32'd0;
      endcase
      register_value = value;
    end
  endfunction

  // AXI4-Lite handshakes
  // Gate the readies with the synchronized reset itself, which is the last
  // flop of the synchronizer, so that a transfer is taken in the first cycle
  // after release. A flop of its own behind the reset would cost a cycle.
  // A pending write response holds both write readies low, so that a second
  // write is taken only after the first response has been taken.
  assign s_axil_awready = rst_n && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = rst_n && !w_held_q && !b_valid_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = 2'b00;
  assign s_axil_arready = rst_n && !ar_pending_q && !r_valid_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = 2'b00;

  // byte offsets within a word are ignored
  wire unused_address_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  wire write_fire = aw_held_q && w_held_q && !b_valid_q;
  wire [MDO_AXIL_ADDR_W-1:0] write_addr = {aw_addr_q, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= {(MDO_AXIL_ADDR_W - 2) {1'b0}};
      w_held_q  <= 1'b0;
      w_data_q  <= {MDO_AXIL_DATA_W{1'b0}};
      w_strb_q  <= {STRB_W{1'b0}};
      b_valid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[MDO_AXIL_ADDR_W-1:2];
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // decode the held write
  wire write_control = write_fire && write_addr == MDO_REG_CONTROL;
  wire write_sq_tail = write_fire && write_addr == MDO_REG_SQ_TAIL;
  wire write_comm_cmd = write_fire && write_addr == MDO_REG_COMM_CMD && w_strb_q[0];
  wire write_rankmap_cmd = write_fire && write_addr == MDO_REG_RANKMAP_CMD && w_strb_q[0];
  wire write_counter_select = write_fire && write_addr == MDO_REG_COUNTER_SELECT;
  wire [31:0] write_merged = merge_bytes(register_value(aw_addr_q), w_data_q, w_strb_q);
  wire table_cmd_legal = w_data_q[1:0] == MDO_TABLE_CMD_WRITE || w_data_q[1:0] == MDO_TABLE_CMD_READ;

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      incarnation_q <= {MDO_INCARNATION_W{1'b0}};
      sq_base_q <= 52'd0;
      sq_size_q <= 4'd0;
      sq_tail_q <= 16'd0;
      sq_doorbell_q <= 1'b0;
      cq_base_q <= 52'd0;
      cq_size_q <= 4'd0;
      cq_head_q <= 16'd0;
      irq_addr_q <= 62'd0;
      irq_data_q <= 32'd0;
      irq_enable_q <= 1'b0;
      irq_count_q <= {MDO_IRQ_COUNT_W{1'b0}};
      irq_timer_q <= {MDO_IRQ_TIMER_W{1'b0}};
      ctl_credits_q <= {MDO_CREDIT_W{1'b0}};
      bulk_credits_q <= {MDO_CREDIT_W{1'b0}};
      credit_load_q <= 1'b0;
      wr_timeout_q <= 32'd0;
      run_timeout_q <= 32'd0;
      scratch_base_q <= {(64 - MDO_ALIGN_SHIFT) {1'b0}};
      scratch_slice_q <= {(32 - MDO_ALIGN_SHIFT) {1'b0}};
      counter_select_q <= 3'd0;
    end else begin
      sq_doorbell_q <= write_sq_tail;
      credit_load_q <= write_control && w_strb_q[0] && w_data_q[MDO_CONTROL_CREDIT_LOAD_BIT] && xport_idle;
      if (write_fire) begin
        case (write_addr)
          MDO_REG_CONTROL: enable_q <= write_merged[MDO_CONTROL_ENABLE_BIT];
          MDO_REG_INCARNATION: incarnation_q <= write_merged[MDO_INCARNATION_W-1:0];
          MDO_REG_SQ_BASE_LO: sq_base_q[31:12] <= write_merged[31:12];
          MDO_REG_SQ_BASE_HI: sq_base_q[63:32] <= write_merged;
          MDO_REG_SQ_SIZE: sq_size_q <= write_merged[3:0];
          MDO_REG_SQ_TAIL: sq_tail_q <= write_merged[15:0];
          MDO_REG_CQ_BASE_LO: cq_base_q[31:12] <= write_merged[31:12];
          MDO_REG_CQ_BASE_HI: cq_base_q[63:32] <= write_merged;
          MDO_REG_CQ_SIZE: cq_size_q <= write_merged[3:0];
          MDO_REG_CQ_HEAD: cq_head_q <= write_merged[15:0];
          MDO_REG_IRQ_ADDR_LO: irq_addr_q[31:2] <= write_merged[31:2];
          MDO_REG_IRQ_ADDR_HI: irq_addr_q[63:32] <= write_merged;
          MDO_REG_IRQ_DATA: irq_data_q <= write_merged;
          MDO_REG_IRQ_CTRL: begin
            irq_enable_q <= write_merged[MDO_IRQ_CTRL_ENABLE_BIT];
            irq_count_q  <= write_merged[MDO_IRQ_CTRL_COUNT_LSB+:MDO_IRQ_COUNT_W];
          end
          MDO_REG_IRQ_TIMER: irq_timer_q <= write_merged[MDO_IRQ_TIMER_W-1:0];
          MDO_REG_CTL_CREDITS: ctl_credits_q <= write_merged[MDO_CREDIT_W-1:0];
          MDO_REG_BULK_CREDITS: bulk_credits_q <= write_merged[MDO_CREDIT_W-1:0];
          MDO_REG_WR_TIMEOUT: wr_timeout_q <= write_merged;
          MDO_REG_RUN_TIMEOUT: run_timeout_q <= write_merged;
          MDO_REG_SCRATCH_BASE_LO:
          scratch_base_q[31:MDO_ALIGN_SHIFT] <= write_merged[31:MDO_ALIGN_SHIFT];
          MDO_REG_SCRATCH_BASE_HI: scratch_base_q[63:32] <= write_merged;
          MDO_REG_SCRATCH_SLICE: scratch_slice_q <= write_merged[31:MDO_ALIGN_SHIFT];
          MDO_REG_COUNTER_SELECT: counter_select_q <= write_merged[2:0];
          default: begin
          end
        endcase
      end
    end
  end

  // communicator lookup for the loader, one cycle, ahead of COMM_CMD
  wire comm_exec = comm_cmd_q != 2'd0 && !ldr_comm_rd_valid;
  wire [MDO_COMM_W-1:0] comm_read_index = ldr_comm_rd_valid ? ldr_comm_rd_id : comm_index_q;
  wire comm_read_valid = comm_entry_valid_q[comm_read_index];
  wire [MDO_RANK_W-1:0] comm_read_size = comm_entry_size_q[comm_read_index];
  wire [MDO_RANK_W-1:0] comm_read_rank = comm_entry_rank_q[comm_read_index];
  wire [MDO_RANKMAP_W-1:0] comm_read_base = comm_entry_base_q[comm_read_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comm_lookup_valid_q <= 1'b0;
      comm_lookup_size_q  <= {MDO_RANK_W{1'b0}};
      comm_lookup_rank_q  <= {MDO_RANK_W{1'b0}};
      comm_lookup_base_q  <= {MDO_RANKMAP_W{1'b0}};
    end else if (ldr_comm_rd_valid) begin
      comm_lookup_valid_q <= comm_read_valid;
      comm_lookup_size_q  <= comm_read_size;
      comm_lookup_rank_q  <= comm_read_rank;
      comm_lookup_base_q  <= comm_read_base;
    end
  end

  // communicator table entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_COMM_COUNT; i = i + 1) begin
        comm_entry_valid_q[i] <= 1'b0;
        comm_entry_size_q[i]  <= {MDO_RANK_W{1'b0}};
        comm_entry_rank_q[i]  <= {MDO_RANK_W{1'b0}};
        comm_entry_base_q[i]  <= {MDO_RANKMAP_W{1'b0}};
      end
    end else if (comm_exec && comm_cmd_q == MDO_TABLE_CMD_WRITE) begin
      comm_entry_valid_q[comm_index_q] <= comm_valid_q;
      comm_entry_size_q[comm_index_q]  <= comm_size_q;
      comm_entry_rank_q[comm_index_q]  <= comm_rank_q;
      comm_entry_base_q[comm_index_q]  <= comm_base_q;
    end
  end

  // communicator access registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comm_index_q <= {MDO_COMM_W{1'b0}};
      comm_size_q  <= {MDO_RANK_W{1'b0}};
      comm_rank_q  <= {MDO_RANK_W{1'b0}};
      comm_base_q  <= {MDO_RANKMAP_W{1'b0}};
      comm_valid_q <= 1'b0;
      comm_cmd_q   <= 2'd0;
    end else begin
      if (write_fire) begin
        case (write_addr)
          MDO_REG_COMM_INDEX: comm_index_q <= write_merged[MDO_COMM_W-1:0];
          MDO_REG_COMM_SIZE_RANK: {comm_rank_q, comm_size_q} <= write_merged;
          MDO_REG_COMM_BASE: begin
            comm_base_q  <= write_merged[MDO_RANKMAP_W-1:0];
            comm_valid_q <= write_merged[MDO_COMM_BASE_VALID_BIT];
          end
          default: begin
          end
        endcase
      end

      // A command written while one is pending is dropped, because the data
      // registers belong to the pending command until busy clears.
      if (write_comm_cmd && comm_cmd_q == 2'd0 && table_cmd_legal) begin
        comm_cmd_q <= w_data_q[1:0];
      end else if (comm_exec) begin
        comm_cmd_q <= 2'd0;
      end

      // load an entry into the data registers
      if (comm_exec && comm_cmd_q == MDO_TABLE_CMD_READ) begin
        comm_valid_q <= comm_read_valid;
        comm_size_q  <= comm_read_size;
        comm_rank_q  <= comm_read_rank;
        comm_base_q  <= comm_read_base;
      end
    end
  end

  assign csr_comm_rd_enabled = comm_lookup_valid_q;
  assign csr_comm_rd_size = comm_lookup_size_q;
  assign csr_comm_rd_rank = comm_lookup_rank_q;
  assign csr_comm_rd_base = comm_lookup_base_q;

  // rank map, loader lookups take the port first
  wire rankmap_exec = rankmap_cmd_q != 2'd0 && !rankmap_read_wait_q && !ldr_rankmap_rd_valid;
  wire rankmap_ram_en = ldr_rankmap_rd_valid || rankmap_exec;
  wire rankmap_ram_we = !ldr_rankmap_rd_valid && rankmap_exec && rankmap_cmd_q == MDO_TABLE_CMD_WRITE;
  wire [MDO_RANKMAP_W-1:0] rankmap_ram_addr = ldr_rankmap_rd_valid ? ldr_rankmap_rd_index : rankmap_index_q;
  wire [MDO_PEER_W-1:0] rankmap_ram_rdata;

  mdo_ram_sp #(
      .WIDTH (MDO_PEER_W),
      .DEPTH (MDO_RANKMAP_COUNT),
      .ADDR_W(MDO_RANKMAP_W)
  ) u_rankmap_ram (
      .clk(clk),
      .ram_en(rankmap_ram_en),
      .ram_we(rankmap_ram_we),
      .ram_addr(rankmap_ram_addr),
      .ram_wdata(rankmap_peer_q),
      .ram_rdata(rankmap_ram_rdata)
  );

  assign csr_rankmap_rd_peer = rankmap_ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rankmap_index_q <= {MDO_RANKMAP_W{1'b0}};
      rankmap_peer_q <= {MDO_PEER_W{1'b0}};
      rankmap_cmd_q <= 2'd0;
      rankmap_read_wait_q <= 1'b0;
    end else begin
      if (write_fire) begin
        case (write_addr)
          MDO_REG_RANKMAP_INDEX: rankmap_index_q <= write_merged[MDO_RANKMAP_W-1:0];
          MDO_REG_RANKMAP_PEER:  rankmap_peer_q <= write_merged[MDO_PEER_W-1:0];
          default: begin
          end
        endcase
      end

      // run one command, a read takes its data one cycle later
      if (write_rankmap_cmd && rankmap_cmd_q == 2'd0 && table_cmd_legal) begin
        rankmap_cmd_q <= w_data_q[1:0];
      end else if (rankmap_exec && rankmap_cmd_q == MDO_TABLE_CMD_WRITE) begin
        rankmap_cmd_q <= 2'd0;
      end else if (rankmap_read_wait_q) begin
        rankmap_cmd_q <= 2'd0;
      end
      rankmap_read_wait_q <= rankmap_exec && rankmap_cmd_q == MDO_TABLE_CMD_READ;
      if (rankmap_read_wait_q) begin
        rankmap_peer_q <= rankmap_ram_rdata;
      end
    end
  end

  // Event counters. The carry out of the low word lands in the high word one
  // cycle later to keep the add at 32 bits, so a snapshot takes the low word
  // at the select write and the high word in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_COUNTER_COUNT; i = i + 1) begin
        count_lo_q[i] <= 32'd0;
        count_hi_q[i] <= 32'd0;
        count_carry_q[i] <= 1'b0;
      end
    end else begin
      for (i = 0; i < MDO_COUNTER_COUNT; i = i + 1) begin
        {count_carry_q[i], count_lo_q[i]} <= {1'b0, count_lo_q[i]} + {31'd0, cnt_inc[2*i+:2]};
        count_hi_q[i] <= count_hi_q[i] + {31'd0, count_carry_q[i]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_lo_q <= 32'd0;
      snapshot_hi_q <= 32'd0;
      snapshot_hi_pending_q <= 1'b0;
      snapshot_select_q <= 3'd0;
    end else begin
      snapshot_hi_pending_q <= write_counter_select;
      if (write_counter_select) begin
        snapshot_lo_q <= count_lo_q[write_merged[2:0]];
        snapshot_select_q <= write_merged[2:0];
      end
      if (snapshot_hi_pending_q) begin
        snapshot_hi_q <= count_hi_q[snapshot_select_q];
      end
    end
  end


  wire [31:0] read_value = register_value(ar_addr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending_q <= 1'b0;
      ar_addr_q <= {(MDO_AXIL_ADDR_W - 2) {1'b0}};
      r_valid_q <= 1'b0;
      r_data_q <= {MDO_AXIL_DATA_W{1'b0}};
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_pending_q <= 1'b1;
        ar_addr_q <= s_axil_araddr[MDO_AXIL_ADDR_W-1:2];
      end else if (ar_pending_q) begin
        ar_pending_q <= 1'b0;
      end
      if (ar_pending_q) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_value;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // configuration outputs
  assign csr_enable = enable_q;
  assign csr_incarnation = incarnation_q;
  assign csr_sq_base = {sq_base_q, 12'd0};
  assign csr_sq_size = sq_size_q;
  assign csr_sq_tail = sq_tail_q;
  assign csr_sq_doorbell = sq_doorbell_q;
  assign csr_cq_base = {cq_base_q, 12'd0};
  assign csr_cq_size = cq_size_q;
  assign csr_cq_head = cq_head_q;
  assign csr_irq_addr = {irq_addr_q, 2'd0};
  assign csr_irq_data = irq_data_q;
  assign csr_irq_enable = irq_enable_q;
  assign csr_irq_count = irq_count_q;
  assign csr_irq_timer = irq_timer_q;
  assign csr_ctl_credits = ctl_credits_q;
  assign csr_bulk_credits = bulk_credits_q;
  assign csr_credit_load = credit_load_q;
  assign csr_wr_timeout = wr_timeout_q;
  assign csr_run_timeout = run_timeout_q;
  assign csr_scratch_base = {scratch_base_q, {MDO_ALIGN_SHIFT{1'b0}}};
  assign csr_scratch_slice = {scratch_slice_q, {MDO_ALIGN_SHIFT{1'b0}}};

endmodule
