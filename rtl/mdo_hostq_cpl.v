// Completion ring writer and interrupt coalescing

module mdo_hostq_cpl (
    clk,
    rst_n,
    cpl_valid,
    cpl_ready,
    cpl_entry,
    fatal_raise,
    csr_cq_base,
    csr_cq_size,
    csr_cq_head,
    csr_irq_addr,
    csr_irq_data,
    csr_irq_enable,
    csr_irq_count,
    csr_irq_timer,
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
    cpl_cq_tail,
    cpl_cq_error,
    cpl_irq_error,
    cpl_cnt_completion,
    cpl_cnt_interrupt
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire cpl_valid;
  output wire cpl_ready;
  input wire [MDO_CQE_BITS-1:0] cpl_entry;
  input wire fatal_raise;
  input wire [63:0] csr_cq_base;
  input wire [3:0] csr_cq_size;
  input wire [15:0] csr_cq_head;
  input wire [63:0] csr_irq_addr;
  input wire [31:0] csr_irq_data;
  input wire csr_irq_enable;
  input wire [MDO_IRQ_COUNT_W-1:0] csr_irq_count;
  input wire [MDO_IRQ_TIMER_W-1:0] csr_irq_timer;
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
  output wire [15:0] cpl_cq_tail;
  output wire cpl_cq_error;
  output wire cpl_irq_error;
  output wire cpl_cnt_completion;
  output wire cpl_cnt_interrupt;

  localparam ENTRIES_PER_BEAT = MDO_BEAT_BYTES / MDO_CQ_ENTRY_BYTES;
  localparam ENTRY_WRITES = 4;
  localparam WRITES_OUTSTANDING = ENTRY_WRITES + 1;
  localparam UNREPORTED_W = 16;
  localparam OWED_W = 3;

  // write sequencer states
  localparam WR_IDLE = 2'd0;
  localparam WR_REQUEST = 2'd1;
  localparam WR_DATA = 2'd2;

  // write kinds, kept in request order until their done
  localparam KIND_ENTRY = 1'b0;
  localparam KIND_IRQ = 1'b1;

  reg [1:0] wr_state_q;
  reg wr_kind_q;
  reg [63:0] wr_addr_q;
  reg [MDO_CQE_BITS-1:0] wr_lane_data_q;
  reg [4:0] wr_word_q;

  // ring state
  reg [15:0] tail_q;
  reg phase_q;
  reg [15:0] done_tail_q;
  reg [63:0] line_addr_q;
  reg entry_stop_q;

  // interrupt state
  reg [UNREPORTED_W-1:0] unreported_q;
  reg [MDO_IRQ_TIMER_W-1:0] timer_q;
  reg fatal_pending_q;
  reg [OWED_W-1:0] owed_q;
  reg irq_stop_q;

  wire [15:0] ring_mask = ~(16'hFFFF << csr_cq_size);
  wire [15:0] tail_next = (tail_q + 16'd1) & ring_mask;
  wire ring_full = tail_next == (csr_cq_head & ring_mask);
  wire tail_wraps = (tail_q & ring_mask) == ring_mask;

  // Register the full flag to keep the head compare off the completion
  // select. The writer stays busy for two cycles after it starts an entry,
  // so the flag of the new tail is in place before the next start, and a
  // head that software moves only frees room.
  reg ring_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_full_q <= 1'b1;
    end else begin
      ring_full_q <= ring_full;
    end
  end

  // outstanding write kinds
  wire kind_in_ready;
  wire kind_out_valid;
  wire kind_out;
  wire [3:0] kind_count;
  wire request_fire = hq_wr_req_valid && mov_hq_wr_req_ready;

  mdo_fifo #(
      .WIDTH (1),
      .DEPTH (WRITES_OUTSTANDING),
      .ADDR_W(3)
  ) u_kind_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(request_fire),
      .fifo_in_ready(kind_in_ready),
      .fifo_in_data(wr_kind_q),
      .fifo_out_valid(kind_out_valid),
      .fifo_out_ready(mov_hq_wr_done_valid),
      .fifo_out_data(kind_out),
      .fifo_count(kind_count)
  );

  wire unused_kind = ^{kind_in_ready, kind_out_valid, csr_irq_addr[1:0]};

  // done of each write
  wire entry_done = mov_hq_wr_done_valid && kind_out == KIND_ENTRY;
  wire irq_done = mov_hq_wr_done_valid && kind_out == KIND_IRQ;

  // An entry counts only with an OKAY response that arrives before any fatal
  // error. The entry that failed, and every response behind it, is left off.
  wire entry_passed = entry_done && !mov_hq_wr_done_error && !entry_stop_q && !fatal_raise;

  assign cpl_cq_error = entry_done && mov_hq_wr_done_error;
  assign cpl_irq_error = irq_done && mov_hq_wr_done_error;
  assign cpl_cnt_completion = entry_passed;
  assign cpl_cnt_interrupt = irq_done && !mov_hq_wr_done_error;

  // interrupt due by count or timer
  wire [UNREPORTED_W-1:0] threshold = (csr_irq_count == 0) ? 1 : {{(UNREPORTED_W - MDO_IRQ_COUNT_W) {1'b0}}, csr_irq_count};
  wire count_due = unreported_q >= threshold;
  wire timer_due = csr_irq_timer != 0 && unreported_q != 0 && timer_q >= csr_irq_timer;
  wire irq_trigger = csr_irq_enable && !irq_stop_q && !entry_stop_q && (count_due || timer_due);

  // A message is owed from the cycle it falls due until it starts, so a
  // response that arrives while the writer is busy counts toward the next
  // message. No message starts in the cycle of an interrupt write error.
  wire irq_due = csr_irq_enable && !irq_stop_q && !cpl_irq_error && (irq_trigger || owed_q != 0 || fatal_pending_q);

  // Keep the last tracking slot for a message. Entry writes can fill the
  // others for a whole write latency, and a timer message must not wait for
  // their responses.
  wire writer_idle = wr_state_q == WR_IDLE;
  wire start_irq = writer_idle && kind_count < WRITES_OUTSTANDING && irq_due;
  wire start_entry = writer_idle && kind_count < ENTRY_WRITES && !irq_due && cpl_valid && !ring_full_q && !entry_stop_q;

  // Drop every entry after a fatal error, full ring or not, so that run ends
  // still move their handles out of RUNNING.
  wire drop_entry = cpl_valid && entry_stop_q;

  assign cpl_ready = start_entry || drop_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_addr_q <= 64'd0;
    end else begin
      line_addr_q <= csr_cq_base + {43'd0, tail_q[15:2], 7'd0};
    end
  end

  // write sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      wr_kind_q <= KIND_ENTRY;
      wr_addr_q <= 64'd0;
      wr_lane_data_q <= {MDO_CQE_BITS{1'b0}};
      wr_word_q <= 5'd0;
      tail_q <= 16'd0;
      phase_q <= 1'b1;
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (start_irq) begin
            wr_state_q <= WR_REQUEST;
            wr_kind_q <= KIND_IRQ;
            wr_addr_q <= {csr_irq_addr[63:MDO_ALIGN_SHIFT], {MDO_ALIGN_SHIFT{1'b0}}};
            wr_lane_data_q <= {(MDO_CQE_BITS / 32) {csr_irq_data}};
            wr_word_q <= csr_irq_addr[MDO_ALIGN_SHIFT-1:2];
          end else if (start_entry) begin
            wr_state_q <= WR_REQUEST;
            wr_kind_q <= KIND_ENTRY;
            wr_addr_q <= line_addr_q;
            wr_lane_data_q <= cpl_entry | ({{(MDO_CQE_BITS - 1) {1'b0}}, phase_q} << MDO_CQE_PHASE_BIT);
            wr_word_q <= {tail_q[1:0], 3'd0};
            tail_q <= tail_next;
            if (tail_wraps) begin
              phase_q <= !phase_q;
            end
          end
        end
        WR_REQUEST: begin
          if (mov_hq_wr_req_ready) begin
            wr_state_q <= WR_DATA;
          end
        end
        WR_DATA: begin
          if (mov_hq_wr_ready) begin
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // The entry is replicated across the beat, so the strobe alone places it.
  assign hq_wr_req_valid = wr_state_q == WR_REQUEST;
  assign hq_wr_req_addr = wr_addr_q;
  assign hq_wr_req_bytes = MDO_BEAT_BYTES;
  assign hq_wr_valid = wr_state_q == WR_DATA;
  assign hq_wr_data = {ENTRIES_PER_BEAT{wr_lane_data_q}};
  assign hq_wr_last = 1'b1;

  reg [MDO_STRB_W-1:0] strobe;
  integer lane;
  reg [4:0] lane_word;

  // byte enables of the entry or the message word
  always @(*) begin
    strobe = {MDO_STRB_W{1'b0}};
    for (lane = 0; lane < MDO_STRB_W / 4; lane = lane + 1) begin
      lane_word = lane[4:0];
      if (wr_kind_q == KIND_IRQ) begin
        strobe[4*lane+:4] = {4{wr_word_q == lane_word}};
      end else begin
        strobe[4*lane+:4] = {4{wr_word_q[4:3] == lane_word[4:3]}};
      end
    end
  end

  assign hq_wr_strb = strobe;

  // ring progress and stop after an error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_tail_q <= 16'd0;
      entry_stop_q <= 1'b0;
      irq_stop_q <= 1'b0;
    end else begin
      if (entry_passed) begin
        done_tail_q <= (done_tail_q + 16'd1) & ring_mask;
      end
      if (fatal_raise) begin
        entry_stop_q <= 1'b1;
      end
      if (cpl_irq_error) begin
        irq_stop_q <= 1'b1;
      end
    end
  end

  assign cpl_cq_tail = done_tail_q;

  // coalescing count and timer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreported_q <= {UNREPORTED_W{1'b0}};
      timer_q <= {MDO_IRQ_TIMER_W{1'b0}};
      fatal_pending_q <= 1'b0;
      owed_q <= {OWED_W{1'b0}};
    end else begin
      // Count nothing after a fatal error, because the forced message must be
      // the last one. Entries written before the error can still be answered.
      if (!csr_irq_enable || entry_stop_q) begin
        unreported_q <= {UNREPORTED_W{1'b0}};
      end else if (irq_trigger) begin
        unreported_q <= {{(UNREPORTED_W - 1) {1'b0}}, cpl_cnt_completion};
      end else if (cpl_cnt_completion && unreported_q != {UNREPORTED_W{1'b1}}) begin
        unreported_q <= unreported_q + 1'b1;
      end
      if (irq_trigger || unreported_q == 0) begin
        timer_q <= {MDO_IRQ_TIMER_W{1'b0}};
      end else if (timer_q != {MDO_IRQ_TIMER_W{1'b1}}) begin
        timer_q <= timer_q + 1'b1;
      end
      if (fatal_raise) begin
        fatal_pending_q <= 1'b1;
      end else if (start_irq) begin
        fatal_pending_q <= 1'b0;
      end

      // The forced message after a fatal error stands for every message owed.
      if (!csr_irq_enable || irq_stop_q || (start_irq && fatal_pending_q)) begin
        owed_q <= {OWED_W{1'b0}};
      end else if (irq_trigger && !start_irq) begin
        owed_q <= owed_q + 1'b1;
      end else if (start_irq && !irq_trigger) begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

endmodule
