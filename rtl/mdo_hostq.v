// Host queue interface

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
    hq_cnt_abort,
    hq_cnt_run_finished,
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
    hq_run_number,
    rsv_run_done_valid,
    rsv_run_done_handle,
    hq_abort_valid,
    hq_abort_handle,
    abt_done_valid,
    abt_done_sched,
    abt_done_error,
    abt_aborting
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
  output wire hq_cnt_abort;
  output wire hq_cnt_run_finished;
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
  output wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  input wire rsv_run_done_valid;
  input wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  output wire hq_abort_valid;
  output wire [MDO_SCHED_W-1:0] hq_abort_handle;
  input wire abt_done_valid;
  input wire [MDO_SCHED_W-1:0] abt_done_sched;
  input wire [MDO_ERR_W-1:0] abt_done_error;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;

  // handle states
  localparam HANDLE_FREE = 3'd0;
  localparam HANDLE_LOADING = 3'd1;
  localparam HANDLE_LOADED = 3'd2;
  localparam HANDLE_RUNNING = 3'd3;
  localparam HANDLE_UNLOADING = 3'd4;

  // command executor states
  localparam EXEC_IDLE = 3'd0;
  localparam EXEC_DECIDE = 3'd1;
  localparam EXEC_CONFIG = 3'd2;
  localparam EXEC_LOAD = 3'd3;
  localparam EXEC_RUN = 3'd4;
  localparam EXEC_UNLOAD = 3'd5;

  localparam CQE_HANDLE_W = 8;

  integer i;

  // groups of the lowest-set-bit search
  localparam GROUP_W = 3;
  localparam GROUP_SIZE = 1 << GROUP_W;
  localparam GROUP_COUNT = MDO_SCHED_COUNT / GROUP_SIZE;

  // Find the lowest set bit of a 64-bit vector in two levels, within each
  // group of 8 and then across the groups, so that the search is not a
  // chain through all 64 bits.
  function [MDO_SCHED_W:0] first_set;
    input [MDO_SCHED_COUNT-1:0] vector;
    integer g;
    integer b;
    reg [GROUP_COUNT-1:0] group_any;
    reg [GROUP_COUNT*GROUP_W-1:0] group_low;
    begin
      for (g = 0; g < GROUP_COUNT; g = g + 1) begin
        group_any[g] = |vector[g*GROUP_SIZE+:GROUP_SIZE];
        group_low[g*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
        for (b = GROUP_SIZE - 1; b >= 0; b = b - 1) begin
          if (vector[g*GROUP_SIZE+b]) begin
            group_low[g*GROUP_W+:GROUP_W] = b[GROUP_W-1:0];
          end
        end
      end
      first_set = {(MDO_SCHED_W + 1) {1'b0}};
      for (g = GROUP_COUNT - 1; g >= 0; g = g - 1) begin
        if (group_any[g]) begin
          first_set = {1'b1, g[MDO_SCHED_W-GROUP_W-1:0], group_low[g*GROUP_W+:GROUP_W]};
        end
      end
    end
  endfunction

  // fatal error state
  reg fatal_q;
  reg [7:0] fatal_cause_q;
  reg [15:0] sq_head_q;

  wire fetch_read_error;
  wire cpl_cq_error;
  wire cpl_irq_error;
  wire fatal_raise = !fatal_q && (fetch_read_error || cpl_cq_error || cpl_irq_error);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
      fatal_cause_q <= MDO_FATAL_NONE;
    end else if (fatal_raise) begin
      fatal_q <= 1'b1;
      if (fetch_read_error) begin
        fatal_cause_q <= MDO_FATAL_SQ_READ;
      end else if (cpl_cq_error) begin
        fatal_cause_q <= MDO_FATAL_CQ_WRITE;
      end else begin
        fatal_cause_q <= MDO_FATAL_IRQ_WRITE;
      end
    end
  end

  assign hq_fatal = fatal_q;
  assign hq_fatal_cause = fatal_cause_q;

  // submission ring fetch
  wire fetch_cmd_valid;
  wire fetch_cmd_ready;
  wire [7:0] fetch_cmd_opcode;
  wire [15:0] fetch_cmd_handle;
  wire [31:0] fetch_cmd_cookie;
  wire [63:0] fetch_cmd_image_addr;
  wire [31:0] fetch_cmd_image_bytes;
  wire [MDO_SQE_WEIGHT_W-1:0] fetch_cmd_weight;
  wire [MDO_SQE_LIMIT_W-1:0] fetch_cmd_limit;

  mdo_hostq_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_run(csr_enable && engine_ready && !fatal_q),
      .csr_sq_base(csr_sq_base),
      .csr_sq_size(csr_sq_size),
      .csr_sq_tail(csr_sq_tail),
      .csr_sq_doorbell(csr_sq_doorbell),
      .hq_rd_req_valid(hq_rd_req_valid),
      .mov_hq_rd_req_ready(mov_hq_rd_req_ready),
      .hq_rd_req_addr(hq_rd_req_addr),
      .hq_rd_req_bytes(hq_rd_req_bytes),
      .mov_hq_rd_valid(mov_hq_rd_valid),
      .hq_rd_ready(hq_rd_ready),
      .mov_hq_rd_data(mov_hq_rd_data),
      .mov_hq_rd_last(mov_hq_rd_last),
      .mov_hq_rd_error(mov_hq_rd_error),
      .fetch_cmd_valid(fetch_cmd_valid),
      .fetch_cmd_ready(fetch_cmd_ready),
      .fetch_cmd_opcode(fetch_cmd_opcode),
      .fetch_cmd_handle(fetch_cmd_handle),
      .fetch_cmd_cookie(fetch_cmd_cookie),
      .fetch_cmd_image_addr(fetch_cmd_image_addr),
      .fetch_cmd_image_bytes(fetch_cmd_image_bytes),
      .fetch_cmd_weight(fetch_cmd_weight),
      .fetch_cmd_limit(fetch_cmd_limit),
      .fetch_read_error(fetch_read_error)
  );

  // handle table
  reg [2:0] handle_state_q[0:MDO_SCHED_COUNT-1];
  reg [31:0] run_cookie_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_ERR_W-1:0] run_error_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_SCHED_COUNT-1:0] run_pending_q;
  reg [MDO_SCHED_COUNT-1:0] run_aborted_q;

  reg [MDO_SCHED_COUNT-1:0] handle_free;
  reg [MDO_SCHED_COUNT-1:0] handle_running;

  always @(*) begin
    for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
      handle_free[i] = handle_state_q[i] == HANDLE_FREE;
      handle_running[i] = handle_state_q[i] == HANDLE_RUNNING;
    end
  end

  // Run ends are captured per handle, so every event of one cycle is kept.
  // An end only counts for a handle whose run is live and not yet ended.
  // A resolver end that arrives while the handle aborts is dropped, and the
  // drain end closes the run. Taking it would let a rerun start before the
  // drain ends, and the rerun would then end at that drain end.
  wire [MDO_SCHED_COUNT-1:0] run_done_hit = ({{(MDO_SCHED_COUNT - 1) {1'b0}}, rsv_run_done_valid} << rsv_run_done_handle) &
      ~abt_aborting;
  wire [MDO_SCHED_COUNT-1:0] abort_done_hit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, abt_done_valid} << abt_done_sched;
  wire [MDO_SCHED_COUNT-1:0] run_live = handle_running & ~run_pending_q;
  wire [MDO_SCHED_COUNT-1:0] run_end_set = (run_done_hit | abort_done_hit) & run_live;

  // Count each run by the end that closed it, a cycle after the end, because
  // the ends arrive late in the cycle and the counters sit in the registers
  // unit. The run's completion is built from run_pending_q later still.
  reg cnt_abort_q;
  reg cnt_run_finished_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_abort_q <= 1'b0;
      cnt_run_finished_q <= 1'b0;
    end else begin
      cnt_abort_q <= |(abort_done_hit & run_live & ~run_done_hit);
      cnt_run_finished_q <= |(run_done_hit & run_live);
    end
  end

  assign hq_cnt_abort = cnt_abort_q;
  assign hq_cnt_run_finished = cnt_run_finished_q;

  // load and unload ends, at most one of each outstanding
  reg load_pending_q;
  reg [MDO_SCHED_W-1:0] load_done_handle_q;
  reg [MDO_ERR_W-1:0] load_error_q;
  reg [31:0] load_detail_q;
  reg unload_pending_q;

  // command executor
  reg [2:0] exec_state_q;
  reg [7:0] cmd_opcode_q;
  reg [15:0] cmd_handle_q;
  reg [31:0] cmd_cookie_q;
  reg [63:0] cmd_image_addr_q;
  reg [31:0] cmd_image_bytes_q;
  reg [MDO_SQE_WEIGHT_W-1:0] cmd_weight_q;
  reg [MDO_SQE_LIMIT_W-1:0] cmd_limit_q;
  reg load_busy_q;
  reg [MDO_SCHED_W-1:0] load_handle_q;
  reg [31:0] load_cookie_q;
  reg unload_busy_q;
  reg [MDO_SCHED_W-1:0] unload_handle_q;
  reg [31:0] unload_cookie_q;
  reg abort_valid_q;
  reg [MDO_SCHED_W-1:0] abort_handle_q;
  reg config_valid_q;

  // completion posted at once by the executor
  reg now_valid_q;
  reg [7:0] now_opcode_q;
  reg [MDO_ST_W-1:0] now_status_q;
  reg [CQE_HANDLE_W-1:0] now_handle_q;
  reg [31:0] now_cookie_q;

  wire [MDO_SCHED_W-1:0] cmd_slot = cmd_handle_q[MDO_SCHED_W-1:0];
  wire cmd_in_range = cmd_handle_q[15:MDO_SCHED_W] == 0;
  wire [2:0] cmd_state = handle_state_q[cmd_slot];
  wire [MDO_SCHED_W:0] free_first = first_set(handle_free);
  wire cmd_missing = !cmd_in_range || cmd_state == HANDLE_FREE || cmd_state == HANDLE_UNLOADING;
  wire cmd_busy = cmd_state == HANDLE_LOADING || cmd_state == HANDLE_RUNNING;
  wire cmd_run_live = run_live[cmd_slot] && !run_done_hit[cmd_slot] && !abort_done_hit[cmd_slot];

  // decide the command
  reg decide_now;
  reg [MDO_ST_W-1:0] decide_status;

  always @(*) begin
    decide_now = 1'b1;
    decide_status = MDO_ST_OK;
    case (cmd_opcode_q)
      MDO_CMD_LOAD: begin
        decide_now = !free_first[MDO_SCHED_W];
        decide_status = MDO_ST_NO_HANDLE;
      end
      MDO_CMD_RUN: begin
        decide_now = cmd_missing || cmd_busy;
        decide_status = cmd_missing ? MDO_ST_BAD_HANDLE : MDO_ST_BUSY;
      end
      MDO_CMD_UNLOAD: begin
        decide_now = cmd_missing || cmd_busy;
        decide_status = cmd_missing ? MDO_ST_BAD_HANDLE : MDO_ST_BUSY;
      end
      MDO_CMD_ABORT: begin
        decide_status = cmd_missing ? MDO_ST_BAD_HANDLE : MDO_ST_OK;
      end
      default: decide_status = MDO_ST_BAD_COMMAND;
    endcase
  end

  // A handle stays RUNNING from the end of its run until the completion is
  // selected. Hold a RUN or UNLOAD of such a handle until then, so that it
  // finds the handle LOADED, as an ABORT ahead of it already did.
  wire cmd_run_ended = cmd_in_range && run_pending_q[cmd_slot];
  wire decide_hold = (cmd_opcode_q == MDO_CMD_RUN || cmd_opcode_q == MDO_CMD_UNLOAD) && cmd_run_ended;

  wire in_decide = exec_state_q == EXEC_DECIDE;
  wire decide_fire = in_decide && !decide_hold && !(decide_now && now_valid_q);
  wire start_load = decide_fire && cmd_opcode_q == MDO_CMD_LOAD && !decide_now;
  wire start_run = decide_fire && cmd_opcode_q == MDO_CMD_RUN && !decide_now;
  wire start_unload = decide_fire && cmd_opcode_q == MDO_CMD_UNLOAD && !decide_now;
  wire start_abort = decide_fire && cmd_opcode_q == MDO_CMD_ABORT && cmd_in_range && cmd_run_live;

  // Take no command while a LOAD or UNLOAD is in the loader, so that the next
  // command sees the handle state it leaves. Take none from the cycle of a
  // fatal error on, so that commands already in the fetch buffer never run
  // after it and SQ_HEAD stays put. Commands wait in the buffer while ENABLE
  // is clear.
  assign fetch_cmd_ready = exec_state_q == EXEC_IDLE && !load_busy_q && !unload_busy_q && !fatal_q && !fatal_raise &&
      csr_enable;
  wire take_cmd = fetch_cmd_valid && fetch_cmd_ready;
  wire [15:0] sq_mask = ~(16'hFFFF << csr_sq_size);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_state_q <= EXEC_IDLE;
      cmd_opcode_q <= 8'd0;
      cmd_handle_q <= 16'd0;
      cmd_cookie_q <= 32'd0;
      cmd_image_addr_q <= 64'd0;
      cmd_image_bytes_q <= 32'd0;
      cmd_weight_q <= {MDO_SQE_WEIGHT_W{1'b0}};
      cmd_limit_q <= {MDO_SQE_LIMIT_W{1'b0}};
      sq_head_q <= 16'd0;
      load_handle_q <= {MDO_SCHED_W{1'b0}};
      load_cookie_q <= 32'd0;
      unload_handle_q <= {MDO_SCHED_W{1'b0}};
      unload_cookie_q <= 32'd0;
      abort_valid_q <= 1'b0;
      abort_handle_q <= {MDO_SCHED_W{1'b0}};
      config_valid_q <= 1'b0;
    end else begin
      abort_valid_q  <= start_abort;
      config_valid_q <= start_load;
      if (start_abort) begin
        abort_handle_q <= cmd_slot;
      end
      case (exec_state_q)
        EXEC_IDLE: begin
          if (take_cmd) begin
            exec_state_q <= EXEC_DECIDE;
            cmd_opcode_q <= fetch_cmd_opcode;
            cmd_handle_q <= fetch_cmd_handle;
            cmd_cookie_q <= fetch_cmd_cookie;
            cmd_image_addr_q <= fetch_cmd_image_addr;
            cmd_image_bytes_q <= fetch_cmd_image_bytes;
            cmd_weight_q <= fetch_cmd_weight;
            cmd_limit_q <= fetch_cmd_limit;
            sq_head_q <= (sq_head_q + 16'd1) & sq_mask;
          end
        end
        EXEC_DECIDE: begin
          if (start_load) begin
            exec_state_q  <= EXEC_CONFIG;
            load_handle_q <= free_first[MDO_SCHED_W-1:0];
            load_cookie_q <= cmd_cookie_q;
          end else if (start_run) begin
            exec_state_q <= EXEC_RUN;
          end else if (start_unload) begin
            exec_state_q <= EXEC_UNLOAD;
            unload_handle_q <= cmd_slot;
            unload_cookie_q <= cmd_cookie_q;
          end else if (decide_fire) begin
            exec_state_q <= EXEC_IDLE;
          end
        end
        EXEC_CONFIG: exec_state_q <= EXEC_LOAD;
        EXEC_LOAD: begin
          if (ldr_load_ready) begin
            exec_state_q <= EXEC_IDLE;
          end
        end
        EXEC_RUN: begin
          if (rsv_run_ready) begin
            exec_state_q <= EXEC_IDLE;
          end
        end
        EXEC_UNLOAD: begin
          if (ldr_unload_ready) begin
            exec_state_q <= EXEC_IDLE;
          end
        end
        default: exec_state_q <= EXEC_IDLE;
      endcase
    end
  end

  // Show SQ_HEAD and count the command a cycle after the take, together, so
  // that the count does not wait on the error responses that can stop the
  // take in its own cycle.
  reg cnt_command_q;
  reg [15:0] sq_head_shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_command_q <= 1'b0;
      sq_head_shown_q <= 16'd0;
    end else begin
      cnt_command_q <= take_cmd;
      sq_head_shown_q <= sq_head_q;
    end
  end

  assign hq_cnt_command = cnt_command_q;
  assign hq_sq_head = sq_head_shown_q;

  // schedule configuration, then the load
  assign hq_sched_cfg_valid = config_valid_q;
  assign hq_sched_cfg_handle = load_handle_q;
  assign hq_sched_cfg_weight = cmd_weight_q;
  assign hq_sched_cfg_limit = cmd_limit_q;
  assign hq_load_valid = exec_state_q == EXEC_LOAD;
  assign hq_load_handle = load_handle_q;
  assign hq_load_addr = cmd_image_addr_q;
  assign hq_load_bytes = cmd_image_bytes_q;
  assign hq_run_valid = exec_state_q == EXEC_RUN;
  assign hq_run_handle = cmd_slot;
  assign hq_unload_valid = exec_state_q == EXEC_UNLOAD;
  assign hq_unload_handle = unload_handle_q;
  assign hq_abort_valid = abort_valid_q;
  assign hq_abort_handle = abort_handle_q;

  // Number the runs of each handle to tell errors of an earlier run from
  // those of the current one.
  genvar gr;
  generate
    for (gr = 0; gr < MDO_SCHED_COUNT; gr = gr + 1) begin : g_run_number
      reg [MDO_RUN_W-1:0] number_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          number_q <= {MDO_RUN_W{1'b0}};
        end else if (hq_run_valid && rsv_run_ready && (hq_run_handle == gr[MDO_SCHED_W-1:0])) begin
          number_q <= number_q + 1'b1;
        end
      end

      assign hq_run_number[gr*MDO_RUN_W+:MDO_RUN_W] = number_q;
    end
  endgenerate

  // completion select, one a cycle into the writer
  wire cpl_ready;
  reg cpl_valid_q;
  reg [MDO_CQE_BITS-1:0] cpl_entry_q;

  wire [MDO_SCHED_W:0] run_first = first_set(run_pending_q);
  wire [MDO_SCHED_W-1:0] run_slot = run_first[MDO_SCHED_W-1:0];
  // Select only into an empty register, which keeps the writer's ready, late
  // from the interrupt compare and the write responses, off the handle
  // table. The writer is busy for two cycles after it takes an entry, so the
  // next entry is still in place before it can start again.
  wire select_open = !cpl_valid_q;
  wire select_load = select_open && load_pending_q;
  wire select_unload = select_open && !load_pending_q && unload_pending_q;
  wire select_run = select_open && !load_pending_q && !unload_pending_q && run_first[MDO_SCHED_W];
  wire select_now = select_open && !load_pending_q && !unload_pending_q && !run_first[MDO_SCHED_W] && now_valid_q;

  // build a completion entry
  function [MDO_CQE_BITS-1:0] cq_entry;
    input [7:0] opcode;
    input [MDO_ST_W-1:0] status;
    input [CQE_HANDLE_W-1:0] handle;
    input [31:0] cookie;
    input [MDO_ERR_W-1:0] error;
    input [31:0] detail;
    input [15:0] sq_head;
    begin
      cq_entry = {MDO_CQE_BITS{1'b0}};
      cq_entry[MDO_CQE_OPCODE_LSB+:8] = opcode;
      cq_entry[MDO_CQE_STATUS_LSB+:MDO_ST_W] = status;
      cq_entry[MDO_CQE_HANDLE_LSB+:CQE_HANDLE_W] = handle;
      cq_entry[MDO_CQE_COOKIE_LSB+:32] = cookie;
      cq_entry[MDO_CQE_ERROR_LSB+:MDO_ERR_W] = error;
      cq_entry[MDO_CQE_DETAIL_LSB+:32] = detail;
      cq_entry[MDO_CQE_SQ_HEAD_LSB+:16] = sq_head;
    end
  endfunction

  wire [CQE_HANDLE_W-MDO_SCHED_W-1:0] handle_pad = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_entry_q <= {MDO_CQE_BITS{1'b0}};
    end else begin
      if (select_load) begin
        cpl_entry_q <= cq_entry(
            MDO_CMD_LOAD,
            load_error_q == MDO_ERR_NONE ? MDO_ST_OK : MDO_ST_LOAD_FAILED,
            {
              handle_pad, load_done_handle_q
            },
            load_cookie_q,
            load_error_q,
            load_detail_q,
            sq_head_q
        );
      end else if (select_unload) begin
        cpl_entry_q <= cq_entry(
            MDO_CMD_UNLOAD,
            MDO_ST_OK,
            {
              handle_pad, unload_handle_q
            },
            unload_cookie_q,
            MDO_ERR_NONE,
            32'd0,
            sq_head_q
        );
      end else if (select_run) begin
        cpl_entry_q <= cq_entry(
            MDO_CMD_RUN,
            run_aborted_q[run_slot] ? MDO_ST_ABORTED : MDO_ST_OK,
            {
              handle_pad, run_slot
            },
            run_cookie_q[run_slot],
            run_aborted_q[run_slot] ? run_error_q[run_slot] : MDO_ERR_NONE,
            32'd0,
            sq_head_q
        );
      end else if (select_now) begin
        cpl_entry_q <= cq_entry(now_opcode_q, now_status_q, now_handle_q, now_cookie_q,
                                MDO_ERR_NONE, 32'd0, sq_head_q);
      end
      if (select_load || select_unload || select_run || select_now) begin
        cpl_valid_q <= 1'b1;
      end else if (cpl_ready) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  // executor's own completions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_valid_q  <= 1'b0;
      now_opcode_q <= 8'd0;
      now_status_q <= MDO_ST_OK;
      now_handle_q <= {CQE_HANDLE_W{1'b0}};
      now_cookie_q <= 32'd0;
    end else begin
      if (decide_fire && decide_now) begin
        now_valid_q <= 1'b1;
        now_opcode_q <= cmd_opcode_q;
        now_status_q <= decide_status;
        now_handle_q <= cmd_opcode_q == MDO_CMD_LOAD ? {CQE_HANDLE_W{1'b0}} : cmd_handle_q[CQE_HANDLE_W-1:0];
        now_cookie_q <= cmd_cookie_q;
      end else if (select_now) begin
        now_valid_q <= 1'b0;
      end
    end
  end

  // Handle state moves out of LOADING, RUNNING and UNLOADING only when the
  // completion is selected, so a handle never holds two unposted ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        handle_state_q[i] <= HANDLE_FREE;
        run_cookie_q[i] <= 32'd0;
        run_error_q[i] <= MDO_ERR_NONE;
      end
      run_pending_q <= {MDO_SCHED_COUNT{1'b0}};
      run_aborted_q <= {MDO_SCHED_COUNT{1'b0}};
      load_busy_q <= 1'b0;
      unload_busy_q <= 1'b0;
      load_pending_q <= 1'b0;
      load_done_handle_q <= {MDO_SCHED_W{1'b0}};
      load_error_q <= MDO_ERR_NONE;
      load_detail_q <= 32'd0;
      unload_pending_q <= 1'b0;
    end else begin
      // executor side
      if (start_load) begin
        handle_state_q[free_first[MDO_SCHED_W-1:0]] <= HANDLE_LOADING;
        load_busy_q <= 1'b1;
      end
      if (start_run) begin
        handle_state_q[cmd_slot] <= HANDLE_RUNNING;
        run_cookie_q[cmd_slot]   <= cmd_cookie_q;
      end
      if (start_unload) begin
        handle_state_q[cmd_slot] <= HANDLE_UNLOADING;
        unload_busy_q <= 1'b1;
      end

      // end events
      if (ldr_load_done_valid) begin
        load_pending_q <= 1'b1;
        load_done_handle_q <= ldr_load_done_handle;
        load_error_q <= ldr_load_done_error;
        load_detail_q <= ldr_load_done_detail;
      end
      if (ldr_unload_done_valid) begin
        unload_pending_q <= 1'b1;
      end
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        if (run_end_set[i]) begin
          run_aborted_q[i] <= !run_done_hit[i];
          run_error_q[i]   <= abt_done_error;
        end
      end
      run_pending_q <= (run_pending_q | run_end_set) & ~({{(MDO_SCHED_COUNT - 1) {1'b0}}, select_run} << run_slot);

      // completion side
      if (select_load) begin
        load_pending_q <= 1'b0;
        load_busy_q <= 1'b0;
        handle_state_q[load_done_handle_q] <= load_error_q == MDO_ERR_NONE ? HANDLE_LOADED : HANDLE_FREE;
      end
      if (select_unload) begin
        unload_pending_q <= 1'b0;
        unload_busy_q <= 1'b0;
        handle_state_q[unload_handle_q] <= HANDLE_FREE;
      end
      if (select_run) begin
        handle_state_q[run_slot] <= HANDLE_LOADED;
      end
    end
  end

  // completion ring and interrupts
  wire [15:0] cpl_cq_tail;
  wire cpl_cnt_completion;
  wire cpl_cnt_interrupt;

  mdo_hostq_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_valid(cpl_valid_q),
      .cpl_ready(cpl_ready),
      .cpl_entry(cpl_entry_q),
      .fatal_raise(fatal_raise),
      .csr_cq_base(csr_cq_base),
      .csr_cq_size(csr_cq_size),
      .csr_cq_head(csr_cq_head),
      .csr_irq_addr(csr_irq_addr),
      .csr_irq_data(csr_irq_data),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_count(csr_irq_count),
      .csr_irq_timer(csr_irq_timer),
      .hq_wr_req_valid(hq_wr_req_valid),
      .mov_hq_wr_req_ready(mov_hq_wr_req_ready),
      .hq_wr_req_addr(hq_wr_req_addr),
      .hq_wr_req_bytes(hq_wr_req_bytes),
      .hq_wr_valid(hq_wr_valid),
      .mov_hq_wr_ready(mov_hq_wr_ready),
      .hq_wr_data(hq_wr_data),
      .hq_wr_strb(hq_wr_strb),
      .hq_wr_last(hq_wr_last),
      .mov_hq_wr_done_valid(mov_hq_wr_done_valid),
      .mov_hq_wr_done_error(mov_hq_wr_done_error),
      .cpl_cq_tail(cpl_cq_tail),
      .cpl_cq_error(cpl_cq_error),
      .cpl_irq_error(cpl_irq_error),
      .cpl_cnt_completion(cpl_cnt_completion),
      .cpl_cnt_interrupt(cpl_cnt_interrupt)
  );

  // Show CQ_TAIL and count the completion a cycle after the write response,
  // together, for the same reason.
  reg cnt_completion_q;
  reg [15:0] cq_tail_shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_completion_q <= 1'b0;
      cq_tail_shown_q <= 16'd0;
    end else begin
      cnt_completion_q <= cpl_cnt_completion;
      cq_tail_shown_q <= cpl_cq_tail;
    end
  end

  assign hq_cq_tail = cq_tail_shown_q;
  assign hq_cnt_completion = cnt_completion_q;
  assign hq_cnt_interrupt = cpl_cnt_interrupt;

endmodule
