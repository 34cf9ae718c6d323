// Error and abort

module mdo_abort (
    clk,
    rst_n,
    csr_run_timeout,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    hq_run_number,
    rsv_run_done_valid,
    rsv_run_done_handle,
    hq_abort_valid,
    hq_abort_handle,
    snd_abort_valid,
    snd_abort_sched,
    snd_abort_error,
    rcv_abort_valid,
    rcv_abort_sched,
    rcv_abort_error,
    xp_abort_valid,
    xp_abort_sched,
    xp_abort_run,
    xp_abort_error,
    mov_abort_valid,
    mov_abort_sched,
    mov_abort_error,
    rsv_busy,
    dsp_busy,
    snd_busy,
    rcv_busy,
    xp_busy,
    mov_busy,
    abt_aborting,
    abt_done_valid,
    abt_done_sched,
    abt_done_error,
    abt_cnt_abort
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire [31:0] csr_run_timeout;
  input wire hq_run_valid;
  input wire rsv_run_ready;
  input wire [MDO_SCHED_W-1:0] hq_run_handle;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  input wire rsv_run_done_valid;
  input wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  input wire hq_abort_valid;
  input wire [MDO_SCHED_W-1:0] hq_abort_handle;
  input wire snd_abort_valid;
  input wire [MDO_SCHED_W-1:0] snd_abort_sched;
  input wire [MDO_ERR_W-1:0] snd_abort_error;
  input wire rcv_abort_valid;
  input wire [MDO_SCHED_W-1:0] rcv_abort_sched;
  input wire [MDO_ERR_W-1:0] rcv_abort_error;
  input wire xp_abort_valid;
  input wire [MDO_SCHED_W-1:0] xp_abort_sched;
  input wire [MDO_RUN_W-1:0] xp_abort_run;
  input wire [MDO_ERR_W-1:0] xp_abort_error;
  input wire mov_abort_valid;
  input wire [MDO_SCHED_W-1:0] mov_abort_sched;
  input wire [MDO_ERR_W-1:0] mov_abort_error;
  input wire [MDO_SCHED_COUNT-1:0] rsv_busy;
  input wire [MDO_SCHED_COUNT-1:0] dsp_busy;
  input wire [MDO_SCHED_COUNT-1:0] snd_busy;
  input wire [MDO_SCHED_COUNT-1:0] rcv_busy;
  input wire [MDO_SCHED_COUNT-1:0] xp_busy;
  input wire [MDO_SCHED_COUNT-1:0] mov_busy;
  output wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire abt_done_valid;
  output wire [MDO_SCHED_W-1:0] abt_done_sched;
  output wire [MDO_ERR_W-1:0] abt_done_error;
  output wire abt_cnt_abort;

  localparam SOURCE_COUNT = 6;
  localparam TICK_COUNT_W = 9;
  localparam TICK_SHIFT_W = 5;
  localparam QUIET_W = 2;

  // Idle samples of the busy vectors needed before an abort completes. A unit
  // registers abt_aborting once before its loads and its busy output lags its
  // work by at most one register, and busy is registered again here, so work
  // picked in the first aborting cycle shows in the third sample.
  localparam [QUIET_W-1:0] SETTLE_CYCLES = 2'd3;

  integer i;
  genvar gs;
  genvar ge;

  // Set every bit at or above the lowest set bit, in log2 levels of doubling
  // spans. A bit-by-bit search keeps its depth of 64 under the whole engine's
  // area mapping script.
  function [MDO_SCHED_COUNT-1:0] fill_up;
    input [MDO_SCHED_COUNT-1:0] vec;
    integer span;
    integer j;
    begin
      fill_up = vec;
      for (span = 1; span < MDO_SCHED_COUNT; span = span * 2) begin
        for (j = MDO_SCHED_COUNT - 1; j >= span; j = j - 1) begin
          fill_up[j] = fill_up[j] | fill_up[j-span];
        end
      end
    end
  endfunction

  // index of a one-hot vector, each bit an OR tree
  function [MDO_SCHED_W-1:0] index_of;
    input [MDO_SCHED_COUNT-1:0] one_hot;
    reg [MDO_SCHED_COUNT-1:0] members;
    reg [MDO_SCHED_W-1:0] number;
    integer b;
    integer j;
    begin
      index_of = {MDO_SCHED_W{1'b0}};
      for (b = 0; b < MDO_SCHED_W; b = b + 1) begin
        for (j = 0; j < MDO_SCHED_COUNT; j = j + 1) begin
          number = j[MDO_SCHED_W-1:0];
          members[j] = number[b];
        end
        index_of[b] = |(one_hot & members);
      end
    end
  endfunction

  // ---------------------------------------------------------------
  // Run timeout scale
  // ---------------------------------------------------------------

  // Time runs in ticks of 2^shift cycles, with the shift chosen to keep the
  // timeout under 256 ticks, so a 9-bit counter per schedule is enough. The
  // abort is raised between timeout and timeout + 2^(shift+1) + 2 cycles
  // after the run starts, an error under 1/64 of the timeout.
  reg [TICK_SHIFT_W-1:0] tick_shift_q;
  reg [TICK_COUNT_W-1:0] tick_limit_q;
  reg timeout_on_q;
  reg [31:0] free_count_q;
  reg tick_q;

  reg [TICK_SHIFT_W-1:0] shift_next;
  reg [31:0] mask_next;
  // The shift leaves at most eight significant bits in the scaled timeout.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] scaled_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TICK_COUNT_W-1:0] ticks_next;

  always @(*) begin
    shift_next = {TICK_SHIFT_W{1'b0}};
    for (i = 8; i < 32; i = i + 1) begin
      if (csr_run_timeout[i]) begin
        shift_next = i[TICK_SHIFT_W-1:0] - 5'd7;
      end
    end
    mask_next = ~(32'hFFFF_FFFF << shift_next);
    scaled_next = csr_run_timeout >> shift_next;
    ticks_next = scaled_next[TICK_COUNT_W-1:0] + {{(TICK_COUNT_W - 1) {1'b0}}, ((csr_run_timeout & mask_next) != 32'd0)};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_shift_q <= {TICK_SHIFT_W{1'b0}};
      tick_limit_q <= {TICK_COUNT_W{1'b0}};
      timeout_on_q <= 1'b0;
      free_count_q <= 32'd0;
      tick_q <= 1'b0;
    end else begin
      tick_shift_q <= shift_next;
      tick_limit_q <= ticks_next + 1'b1;
      timeout_on_q <= (csr_run_timeout != 32'd0);
      free_count_q <= free_count_q + 1'b1;
      tick_q <= ((free_count_q & ~(32'hFFFF_FFFF << tick_shift_q)) == 32'd0);
    end
  end

  // ---------------------------------------------------------------
  // Per-schedule state
  // ---------------------------------------------------------------

  wire run_start = hq_run_valid & rsv_run_ready;

  reg [MDO_SCHED_COUNT-1:0] abt_busy_q;
  reg [MDO_SCHED_COUNT-1:0] aborting_q;
  reg [MDO_SCHED_COUNT-1:0] running_q;
  reg [MDO_SCHED_COUNT-1:0] finish_ready;
  reg [MDO_SCHED_COUNT-1:0] finish_ready_q;
  reg [MDO_SCHED_COUNT-1:0] finish_pick;
  reg [MDO_ERR_W-1:0] error_q[0:MDO_SCHED_COUNT-1];
  wire [MDO_ERR_W*MDO_SCHED_COUNT-1:0] error_picked;

  reg done_valid_q;
  reg [MDO_SCHED_W-1:0] done_sched_q;
  reg [MDO_ERR_W-1:0] done_error_q;
  reg [MDO_SCHED_COUNT-1:0] after_last_q;

  wire [MDO_SCHED_COUNT-1:0] timed_out;
  wire [MDO_SCHED_COUNT-1:0] quiet;

  // Round-robin pick of a drained schedule. after_last_q marks the schedules
  // above the last one posted, so the pick is the lowest ready schedule among
  // them or, if there is none, the lowest ready one overall. It is kept as a
  // mask rather than a pointer so that the pick needs no rotate, and it is
  // one-hot so that it needs no decode.
  wire [MDO_SCHED_COUNT-1:0] finish_after = finish_ready_q & after_last_q;
  wire [MDO_SCHED_COUNT-1:0] after_filled = fill_up(finish_after);
  wire [MDO_SCHED_COUNT-1:0] ready_filled = fill_up(finish_ready_q);
  wire finish_wrap = !after_filled[MDO_SCHED_COUNT-1];
  wire finish_any = ready_filled[MDO_SCHED_COUNT-1];
  wire [MDO_SCHED_COUNT-1:0] pick_filled = finish_wrap ? ready_filled : after_filled;
  wire [MDO_SCHED_COUNT-1:0] pick_above = {pick_filled[MDO_SCHED_COUNT-2:0], 1'b0};
  wire [MDO_SCHED_W-1:0] finish_sched = index_of(finish_pick);
  reg [MDO_ERR_W-1:0] finish_error;

  // register the busy vectors at the input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abt_busy_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      abt_busy_q <= rsv_busy | dsp_busy | snd_busy | rcv_busy | xp_busy | mov_busy;
    end
  end

  // take the lowest bit of the filled vector
  always @(*) begin
    finish_pick = pick_filled & ~pick_above;
  end

  // select the error of the pick, each bit an OR tree
  always @(*) begin
    for (i = 0; i < MDO_ERR_W; i = i + 1) begin
      finish_error[i] = |error_picked[i*MDO_SCHED_COUNT+:MDO_SCHED_COUNT];
    end
  end

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_sched
      reg [TICK_COUNT_W-1:0] ticks_q;
      reg [QUIET_W-1:0] quiet_q;
      reg [MDO_ERR_W-1:0] first_error;
      reg request;

      wire [MDO_SCHED_W-1:0] self = gs[MDO_SCHED_W-1:0];
      wire started = run_start & (hq_run_handle == self);
      wire finished = rsv_run_done_valid & (rsv_run_done_handle == self);
      // drop transport errors of an earlier run of this schedule
      wire xp_current = (xp_abort_run == hq_run_number[gs*MDO_RUN_W+:MDO_RUN_W]);

      wire [SOURCE_COUNT-1:0] hit = {
        hq_abort_valid & (hq_abort_handle == self),
        timed_out[gs],
        mov_abort_valid & (mov_abort_sched == self),
        xp_abort_valid & (xp_abort_sched == self) & xp_current,
        rcv_abort_valid & (rcv_abort_sched == self),
        snd_abort_valid & (snd_abort_sched == self)
      };

      // pick the error of the first source in a fixed order
      always @(*) begin
        request = |hit;
        if (hit[0]) begin
          first_error = snd_abort_error;
        end else if (hit[1]) begin
          first_error = rcv_abort_error;
        end else if (hit[2]) begin
          first_error = xp_abort_error;
        end else if (hit[3]) begin
          first_error = mov_abort_error;
        end else if (hit[4]) begin
          first_error = MDO_ERR_RUN_TIMEOUT;
        end else begin
          first_error = MDO_ERR_HOST_ABORT;
        end
      end

      assign timed_out[gs] = timeout_on_q & running_q[gs] & !aborting_q[gs] & (ticks_q >= tick_limit_q);
      assign quiet[gs] = (quiet_q >= SETTLE_CYCLES - 1'b1);

      // time the run in ticks
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ticks_q <= {TICK_COUNT_W{1'b0}};
        end else if (started) begin
          ticks_q <= {TICK_COUNT_W{1'b0}};
        end else if (tick_q & running_q[gs] & (ticks_q != {TICK_COUNT_W{1'b1}})) begin
          ticks_q <= ticks_q + 1'b1;
        end
      end

      // count idle samples while aborting
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quiet_q <= {QUIET_W{1'b0}};
        end else if (!aborting_q[gs] | abt_busy_q[gs]) begin
          quiet_q <= {QUIET_W{1'b0}};
        end else if (quiet_q != {QUIET_W{1'b1}}) begin
          quiet_q <= quiet_q + 1'b1;
        end
      end

      // mark the schedule aborting with its first error
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          running_q[gs]  <= 1'b0;
          aborting_q[gs] <= 1'b0;
        end else begin
          if (started) begin
            running_q[gs] <= 1'b1;
          end else if (finished & !aborting_q[gs]) begin
            running_q[gs] <= 1'b0;
          end
          if (running_q[gs] & !aborting_q[gs] & !finished & request) begin
            aborting_q[gs] <= 1'b1;
          end
          if (finish_pick[gs]) begin
            aborting_q[gs] <= 1'b0;
            running_q[gs]  <= started;
          end
        end
      end

      always @(posedge clk) begin
        if (running_q[gs] & !aborting_q[gs] & request) begin
          error_q[gs] <= first_error;
        end
      end

      for (ge = 0; ge < MDO_ERR_W; ge = ge + 1) begin : g_error_bit
        assign error_picked[ge*MDO_SCHED_COUNT+gs] = finish_pick[gs] & error_q[gs][ge];
      end

      // drained: idle for the whole settle time and not picked already
      always @(*) begin
        finish_ready[gs] = aborting_q[gs] & quiet[gs] & !abt_busy_q[gs] & !finish_pick[gs];
      end
    end
  endgenerate

  // ---------------------------------------------------------------
  // Done, one schedule per cycle
  // ---------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_ready_q <= {MDO_SCHED_COUNT{1'b0}};
      done_valid_q   <= 1'b0;
      after_last_q   <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      finish_ready_q <= finish_ready;
      done_valid_q   <= finish_any;
      if (finish_any) begin
        after_last_q <= pick_above;
      end
    end
  end

  always @(posedge clk) begin
    if (finish_any) begin
      done_sched_q <= finish_sched;
      done_error_q <= finish_error;
    end
  end

  assign abt_aborting   = aborting_q;
  assign abt_done_valid = done_valid_q;
  assign abt_done_sched = done_sched_q;
  assign abt_done_error = done_error_q;
  assign abt_cnt_abort  = done_valid_q;

endmodule
