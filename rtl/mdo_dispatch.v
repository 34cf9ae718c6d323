// Dispatcher

module mdo_dispatch (
    clk,
    rst_n,
    rsv_release_valid,
    rsv_release_sched,
    rsv_release_vertex,
    ldr_op_wr_valid,
    dsp_op_wr_ready,
    ldr_op_wr_vertex,
    ldr_op_wr_data,
    hq_sched_cfg_valid,
    hq_sched_cfg_handle,
    hq_sched_cfg_weight,
    hq_sched_cfg_limit,
    dsp_snd_valid,
    snd_dsp_ready,
    dsp_snd_desc,
    dsp_rcv_valid,
    rcv_dsp_ready,
    dsp_rcv_desc,
    dsp_rdma_valid,
    xp_dsp_ready,
    dsp_rdma_desc,
    dsp_local_valid,
    mov_dsp_ready,
    dsp_local_desc,
    rcv_back_valid,
    rcv_back_sched,
    rcv_back_vertex,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    dsp_cpl_sched,
    dsp_cpl_vertex,
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting,
    dsp_busy
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire rsv_release_valid;
  input wire [MDO_SCHED_W-1:0] rsv_release_sched;
  input wire [MDO_VERTEX_W-1:0] rsv_release_vertex;
  input wire ldr_op_wr_valid;
  output wire dsp_op_wr_ready;
  input wire [MDO_VERTEX_W-1:0] ldr_op_wr_vertex;
  input wire [MDO_OPR_W-1:0] ldr_op_wr_data;
  input wire hq_sched_cfg_valid;
  input wire [MDO_SCHED_W-1:0] hq_sched_cfg_handle;
  input wire [MDO_SQE_WEIGHT_W-1:0] hq_sched_cfg_weight;
  input wire [MDO_SQE_LIMIT_W-1:0] hq_sched_cfg_limit;
  output wire dsp_snd_valid;
  input wire snd_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_snd_desc;
  output wire dsp_rcv_valid;
  input wire rcv_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_rcv_desc;
  output wire dsp_rdma_valid;
  input wire xp_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_rdma_desc;
  output wire dsp_local_valid;
  input wire mov_dsp_ready;
  output wire [MDO_DSC_W-1:0] dsp_local_desc;
  input wire rcv_back_valid;
  input wire [MDO_SCHED_W-1:0] rcv_back_sched;
  input wire [MDO_VERTEX_W-1:0] rcv_back_vertex;
  output wire dsp_cpl_valid;
  input wire rsv_dsp_cpl_ready;
  output wire [MDO_SCHED_W-1:0] dsp_cpl_sched;
  output wire [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  input wire rsv_cpl_taken_valid;
  input wire [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] dsp_busy;

  // Queue kinds. LOCAL work is kept in two kinds, so a NOP never waits
  // behind a copy for the mover or for the transfer limit.
  localparam KIND_COUNT = 5;
  localparam KIND_W = 3;
  localparam KIND_SEND = 3'd0;
  localparam KIND_RECV = 3'd1;
  localparam KIND_RDMA = 3'd2;
  localparam KIND_COPY = 3'd3;
  localparam KIND_NOP = 3'd4;
  localparam QUEUE_W = KIND_W + MDO_SCHED_W;
  localparam QUEUE_COUNT = KIND_COUNT * MDO_SCHED_COUNT;

  // queue entries carry the run of the schedule that released them
  localparam RUN_W = 4;
  localparam ENTRY_W = RUN_W + MDO_VERTEX_W;

  // output buffers
  localparam OUT_DEPTH = 8;
  localparam OUT_ADDR_W = 3;
  localparam CPL_DEPTH = 8;
  localparam CPL_ADDR_W = 3;
  localparam CPL_W = MDO_SCHED_W + MDO_VERTEX_W;

  // transfer counts
  localparam COUNT_W = MDO_SQE_LIMIT_W;
  localparam [COUNT_W:0] DEFAULT_LIMIT = 4096;
  localparam [MDO_SQE_WEIGHT_W-1:0] ONE_WEIGHT = 1;

  integer i;
  integer k;
  genvar gk;
  genvar gs;
  genvar gq;

  function [KIND_W-1:0] kind_of;
    input [MDO_OPC_W-1:0] opcode;
    begin
      case (opcode)
        MDO_OPC_SEND: kind_of = KIND_SEND;
        MDO_OPC_RECV, MDO_OPC_RECV_REDUCE: kind_of = KIND_RECV;
        MDO_OPC_PUT, MDO_OPC_GET: kind_of = KIND_RDMA;
        MDO_OPC_COPY: kind_of = KIND_COPY;
        default: kind_of = KIND_NOP;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------
  // Aborting flags and run numbers
  // ---------------------------------------------------------------

  // Every decision below uses this one registered copy of the flags. The
  // run number advances as the copy rises. A release or hand-back takes the
  // run number of the cycle in which it arrives, so work of the aborted run
  // that is still in the pipeline when the copy falls again is known as
  // stale: it never joins a queue, and a pop of it is dropped.
  reg [MDO_SCHED_COUNT-1:0] aborting_q;
  reg [RUN_W-1:0] run_q[0:MDO_SCHED_COUNT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= {MDO_SCHED_COUNT{1'b0}};
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        run_q[i] <= {RUN_W{1'b0}};
      end
    end else begin
      aborting_q <= abt_aborting;
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        if (abt_aborting[i] & !aborting_q[i]) begin
          run_q[i] <= run_q[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // Loader writes
  // ---------------------------------------------------------------

  // Take a loader write at most every other cycle. Copy A of the kind table
  // is written in the first cycle after the write and copy B in the second,
  // so a release can always read one of them. The operation RAM is written
  // in the third, and the pick leaves that cycle free.
  wire op_write = ldr_op_wr_valid & dsp_op_wr_ready;
  reg ldr_first_q;
  reg ldr_second_q;
  reg [MDO_VERTEX_W-1:0] ldr_vertex_q;
  reg [KIND_W-1:0] ldr_kind_q;
  reg [MDO_OPR_W-1:0] ldr_data_q;

  assign dsp_op_wr_ready = !ldr_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_first_q  <= 1'b0;
      ldr_second_q <= 1'b0;
    end else begin
      ldr_first_q  <= op_write;
      ldr_second_q <= ldr_first_q;
    end
  end

  always @(posedge clk) begin
    if (op_write) begin
      ldr_vertex_q <= ldr_op_wr_vertex;
      ldr_kind_q   <= kind_of(ldr_op_wr_data[MDO_OPR_OPCODE_LSB+:MDO_OPC_W]);
      ldr_data_q   <= ldr_op_wr_data;
    end
  end

  // ---------------------------------------------------------------
  // Release pipeline: R1 kind read, R2 kind out, R3 append, R4 link write
  // ---------------------------------------------------------------

  // Both copies of the kind table are split into groups of one macro,
  // each with its own port flops.
  localparam KIND_GROUP_W = 11;

  wire [KIND_W-1:0] kind_a_rdata;
  wire [KIND_W-1:0] kind_b_rdata;

  mdo_dispatch_ram #(
      .WIDTH  (KIND_W),
      .DEPTH  (MDO_VERTEX_PHYS),
      .ADDR_W (MDO_VERTEX_W),
      .GROUP_W(KIND_GROUP_W)
  ) u_kind_a (
      .clk(clk),
      .rst_n(rst_n),
      .grp_en(op_write | rsv_release_valid),
      .grp_we(op_write),
      .grp_addr(op_write ? ldr_op_wr_vertex : rsv_release_vertex),
      .grp_wdata(kind_of(ldr_op_wr_data[MDO_OPR_OPCODE_LSB+:MDO_OPC_W])),
      .grp_rdata(kind_a_rdata)
  );

  mdo_dispatch_ram #(
      .WIDTH  (KIND_W),
      .DEPTH  (MDO_VERTEX_PHYS),
      .ADDR_W (MDO_VERTEX_W),
      .GROUP_W(KIND_GROUP_W)
  ) u_kind_b (
      .clk(clk),
      .rst_n(rst_n),
      .grp_en(ldr_first_q | (rsv_release_valid & op_write)),
      .grp_we(ldr_first_q),
      .grp_addr(ldr_first_q ? ldr_vertex_q : rsv_release_vertex),
      .grp_wdata(ldr_kind_q),
      .grp_rdata(kind_b_rdata)
  );

  reg r1_valid_q;
  reg r1_from_b_q;
  reg [MDO_SCHED_W-1:0] r1_sched_q;
  reg [ENTRY_W-1:0] r1_entry_q;
  reg r2_valid_q;
  reg r2_from_b_q;
  reg [MDO_SCHED_W-1:0] r2_sched_q;
  reg [ENTRY_W-1:0] r2_entry_q;
  reg r3_valid_q;
  reg [MDO_SCHED_W-1:0] r3_sched_q;
  reg [ENTRY_W-1:0] r3_entry_q;
  reg [KIND_W-1:0] r3_kind_q;

  // Decode the queue of R3 a stage early, so the candidates and the queue
  // flops take an append through a single gate.
  reg [KIND_COUNT-1:0] r3_at_kind_q;
  reg [MDO_SCHED_COUNT-1:0] r3_at_sched_q;

  // Compare the run a stage early. The run number can change in between
  // only as the aborting copy rises, which refuses the release in R3 anyway.
  reg r3_current_q;

  wire [KIND_W-1:0] r2_kind = r2_from_b_q ? kind_b_rdata : kind_a_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r3_at_kind_q <= {KIND_COUNT{1'b0}};
      r3_at_sched_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      r1_valid_q <= rsv_release_valid;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
      for (k = 0; k < KIND_COUNT; k = k + 1) begin
        r3_at_kind_q[k] <= r2_valid_q & (r2_kind == k[KIND_W-1:0]);
      end
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        r3_at_sched_q[i] <= r2_valid_q & (r2_sched_q == i[MDO_SCHED_W-1:0]);
      end
    end
  end

  // tag the release with its run as it arrives
  always @(posedge clk) begin
    if (rsv_release_valid) begin
      r1_from_b_q <= op_write;
      r1_sched_q  <= rsv_release_sched;
      r1_entry_q  <= {run_q[rsv_release_sched], rsv_release_vertex};
    end
    if (r1_valid_q) begin
      r2_from_b_q <= r1_from_b_q;
      r2_sched_q  <= r1_sched_q;
      r2_entry_q  <= r1_entry_q;
    end
    if (r2_valid_q) begin
      r3_sched_q <= r2_sched_q;
      r3_entry_q <= r2_entry_q;
      r3_kind_q <= r2_kind;
      r3_current_q <= (r2_entry_q[MDO_VERTEX_W+:RUN_W] == run_q[r2_sched_q]);
    end
  end

  wire [QUEUE_W-1:0] r3_queue = {r3_kind_q, r3_sched_q};
  wire [MDO_VERTEX_W-1:0] r3_vertex = r3_entry_q[MDO_VERTEX_W-1:0];
  wire r3_take = r3_valid_q & !aborting_q[r3_sched_q] & r3_current_q;

  // ---------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------

  // Each queue is a list through the link RAM, with its head (run and
  // vertex) and tail in flops. in_flight_q marks a queue whose pop is
  // between the pick and its head write.
  reg [QUEUE_COUNT-1:0] nonempty_q;
  reg [QUEUE_COUNT-1:0] in_flight_q;
  wire [QUEUE_COUNT*ENTRY_W-1:0] head_flat;
  wire [QUEUE_COUNT*MDO_VERTEX_W-1:0] tail_flat;

  wire r3_empty = !nonempty_q[r3_queue];
  wire r3_append_behind = r3_take & !r3_empty;
  wire [MDO_VERTEX_W-1:0] r3_tail = tail_flat[r3_queue*MDO_VERTEX_W+:MDO_VERTEX_W];

  // Keep the schedule settings with their zero values already replaced,
  // a weight of 1 and a limit of 4,096.
  reg [MDO_SQE_WEIGHT_W-1:0] weight_q[0:MDO_SCHED_COUNT-1];
  reg [COUNT_W:0] limit_q[0:MDO_SCHED_COUNT-1];
  wire [MDO_SCHED_COUNT-1:0] under_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        weight_q[i] <= ONE_WEIGHT;
        limit_q[i]  <= DEFAULT_LIMIT;
      end
    end else if (hq_sched_cfg_valid) begin
      weight_q[hq_sched_cfg_handle] <= (hq_sched_cfg_weight == {MDO_SQE_WEIGHT_W{1'b0}}) ? ONE_WEIGHT :
          hq_sched_cfg_weight;
      limit_q[hq_sched_cfg_handle] <= (hq_sched_cfg_limit == {MDO_SQE_LIMIT_W{1'b0}}) ? DEFAULT_LIMIT :
          {1'b0, hq_sched_cfg_limit};
    end
  end

  // ---------------------------------------------------------------
  // Hand-back stacks
  // ---------------------------------------------------------------

  wire [MDO_SCHED_COUNT*RUN_W-1:0] run_flat;
  wire b1_valid;
  wire [MDO_SCHED_COUNT-1:0] b1_at;
  wire [MDO_SCHED_COUNT-1:0] back_top_valid;
  wire [MDO_SCHED_COUNT-1:0] back_pending;
  wire [MDO_SCHED_COUNT*ENTRY_W-1:0] back_top_flat;

  // Leave the inner events of the stacks to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MDO_SCHED_W-1:0] b1_sched;
  wire b1_take;
  wire b2_push;
  wire p1_refill_read;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_run
      assign run_flat[gs*RUN_W+:RUN_W] = run_q[gs];
    end
  endgenerate

  // pop pipeline signals used by the stacks
  reg p1_valid_q;
  reg p1_back_q;
  reg [KIND_W-1:0] p1_kind_q;
  reg [MDO_SCHED_W-1:0] p1_sched_q;
  reg p4_valid_q;
  reg p4_back_q;
  reg [MDO_SCHED_W-1:0] p4_sched_q;
  reg [MDO_VERTEX_W-1:0] p4_vertex_q;

  // A pop in flight across an abort holds an entry of the aborted run, so
  // it is dropped at P4 and leaves the flushed queue alone. The run is
  // compared in P3, because a new run begins only as the aborting copy
  // rises, which drops the pop in P4 anyway.
  reg p4_current_q;
  reg [MDO_SCHED_COUNT-1:0] p1_back_at_q;
  wire p4_keep = p4_valid_q & !aborting_q[p4_sched_q] & p4_current_q;
  wire p4_back_refill = p4_keep & p4_back_q;

  // tag the hand-back with its run as it arrives
  mdo_dispatch_back #(
      .RUN_W(RUN_W)
  ) u_back (
      .clk(clk),
      .rst_n(rst_n),
      .bck_in_valid(rcv_back_valid),
      .bck_in_sched(rcv_back_sched),
      .bck_in_entry({run_q[rcv_back_sched], rcv_back_vertex}),
      .bck_run(run_flat),
      .bck_aborting(aborting_q),
      .bck_pop(p1_back_at_q),
      .bck_refill(p4_back_refill),
      .bck_refill_sched(p4_sched_q),
      .bck_b1_valid(b1_valid),
      .bck_b1_sched(b1_sched),
      .bck_b1_at(b1_at),
      .bck_take(b1_take),
      .bck_b2_push(b2_push),
      .bck_refill_read(p1_refill_read),
      .bck_top_valid(back_top_valid),
      .bck_pending(back_pending),
      .bck_top(back_top_flat)
  );

  // ---------------------------------------------------------------
  // Candidates (PC): credit round-robin per kind, one cycle ahead
  // ---------------------------------------------------------------

  // Each kind keeps a registered candidate for the next cycle's pick. It is
  // computed twice from flops: as if this cycle's candidate is taken (from
  // the pointer at that candidate, which is then busy) and as if it is not.
  // The pick of the cycle only selects between the two, so the 64-entry
  // scan stays off the pick path. The scan sees an append in R3 as queued
  // and a pop leaving P3 as free, so a queue is offered as early as the
  // pick could take it.
  wire [QUEUE_COUNT-1:0] queue_ready;
  wire [QUEUE_COUNT-1:0] queue_free;

  // Leave the credit flags to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT-1:0] credit_any;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [KIND_COUNT-1:0] out_credit;
  wire [KIND_COUNT-1:0] pick_kind;
  reg [KIND_COUNT-1:0] kind_go;
  reg p3_current_q;

  wire [MDO_SCHED_COUNT*MDO_SQE_WEIGHT_W-1:0] weight_flat;
  wire [MDO_SCHED_COUNT-1:0] weight_more;

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_weight
      assign weight_flat[gs*MDO_SQE_WEIGHT_W+:MDO_SQE_WEIGHT_W] = weight_q[gs];
      assign weight_more[gs] = (weight_q[gs] > ONE_WEIGHT);
    end
  endgenerate

  // A candidate charges its pick in the next cycle, with the weights of
  // the cycle of the pick.
  reg [MDO_SCHED_COUNT*MDO_SQE_WEIGHT_W-1:0] last_weight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_weight_q <= {MDO_SCHED_COUNT{ONE_WEIGHT}};
    end else begin
      last_weight_q <= weight_flat;
    end
  end

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_kind_ready
      for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_sched_ready
        localparam [QUEUE_W-1:0] QUEUE = gk * MDO_SCHED_COUNT + gs;
        wire queued = nonempty_q[QUEUE] | (r3_current_q & r3_at_kind_q[gk] & r3_at_sched_q[gs]);
        if (gk == KIND_RECV) begin : g_recv
          assign queue_ready[QUEUE] = (queued | back_top_valid[gs]) & !aborting_q[gs] & under_limit_q[gs];
        end else begin : g_other
          assign queue_ready[QUEUE] = queued & !aborting_q[gs] & ((gk == KIND_NOP) | under_limit_q[gs]);
        end
      end
    end
  endgenerate

  // A candidate must still be clear of an abort and under its limit in the
  // cycle of its pick, and a hand-back in B1 holds the receive candidate of
  // its own schedule and of every schedule with a stacked hand-back. The
  // checks of each kind are one mask, so each candidate takes a single
  // reduction.
  wire [MDO_SCHED_COUNT-1:0] fit_nop = ~aborting_q;
  wire [MDO_SCHED_COUNT-1:0] fit_transfer = ~aborting_q & under_limit_q;
  wire [MDO_SCHED_COUNT-1:0] fit_recv = fit_transfer & ~({MDO_SCHED_COUNT{b1_valid}} & back_top_valid) & ~b1_at;

  wire [KIND_COUNT-1:0] cand_valid;
  wire [KIND_COUNT-1:0] cand_round;
  wire [KIND_COUNT-1:0] cand_fit;
  wire [KIND_COUNT-1:0] cand_back;
  wire [KIND_COUNT*MDO_SCHED_W-1:0] cand_sched_flat;
  wire [KIND_COUNT*MDO_SCHED_COUNT-1:0] cand_flat;

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_cand
      localparam BASE = gk * MDO_SCHED_COUNT;
      wire [MDO_SCHED_COUNT-1:0] ready = queue_ready[BASE+:MDO_SCHED_COUNT];
      wire [MDO_SCHED_COUNT-1:0] cand;

      mdo_dispatch_cand u_cand (
          .clk(clk),
          .rst_n(rst_n),
          .cnd_ready(ready),
          .cnd_idle(ready & queue_free[BASE+:MDO_SCHED_COUNT]),
          .cnd_last_weight(last_weight_q),
          .cnd_weight_more(weight_more),
          .cnd_picked(pick_kind[gk]),
          .cnd_valid(cand_valid[gk]),
          .cnd_round(cand_round[gk]),
          .cnd_onehot(cand),
          .cnd_sched(cand_sched_flat[gk*MDO_SCHED_W+:MDO_SCHED_W]),
          .cnd_credit(credit_any[BASE+:MDO_SCHED_COUNT])
      );

      // check the candidate against this cycle's flags
      if (gk == KIND_NOP) begin : g_fit_nop
        assign cand_fit[gk] = |(cand & fit_nop);
      end else if (gk == KIND_RECV) begin : g_fit_recv
        assign cand_fit[gk] = |(cand & fit_recv);
      end else begin : g_fit_transfer
        assign cand_fit[gk] = |(cand & fit_transfer);
      end
      assign cand_back[gk] = |(cand & back_top_valid);
      assign cand_flat[BASE+:MDO_SCHED_COUNT] = cand;
    end
  endgenerate

  // ---------------------------------------------------------------
  // Pick (P0): the first kind after the last one granted
  // ---------------------------------------------------------------

  // The operation RAM is written in the cycle in which a pick made now
  // would read it.
  always @(*) begin
    for (k = 0; k < KIND_COUNT; k = k + 1) begin
      kind_go[k] = cand_valid[k] & cand_fit[k] & out_credit[k] & !ldr_first_q;
    end
  end

  reg [KIND_W-1:0] last_kind_q;
  reg [KIND_W-1:0] sel_kind;
  reg [KIND_W-1:0] kind_try;
  reg kind_found;

  always @(*) begin
    sel_kind   = {KIND_W{1'b0}};
    kind_found = 1'b0;
    kind_try   = last_kind_q;
    for (k = 0; k < KIND_COUNT; k = k + 1) begin
      kind_try = (kind_try == KIND_NOP) ? KIND_SEND : kind_try + 1'b1;
      if (!kind_found && kind_go[kind_try]) begin
        kind_found = 1'b1;
        sel_kind   = kind_try;
      end
    end
  end

  wire commit = kind_found;

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_pick_kind
      assign pick_kind[gk] = kind_found & (sel_kind == gk);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_kind_q <= KIND_NOP;
    end else if (commit) begin
      last_kind_q <= sel_kind;
    end
  end

  wire [MDO_SCHED_W-1:0] sel_sched = cand_sched_flat[sel_kind*MDO_SCHED_W+:MDO_SCHED_W];
  wire sel_back = pick_kind[KIND_RECV] & cand_back[KIND_RECV];

  // Leave the picked queue and its round flag to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_W-1:0] sel_queue = {sel_kind, sel_sched};
  wire sel_round = |(pick_kind & cand_round);
  /* verilator lint_on UNUSEDSIGNAL */

  // schedule of a transfer pick, for its count in P1
  reg [MDO_SCHED_COUNT-1:0] pick_transfer;

  always @(*) begin
    pick_transfer = {MDO_SCHED_COUNT{1'b0}};
    for (k = 0; k < KIND_COUNT; k = k + 1) begin
      if (k[KIND_W-1:0] != KIND_NOP) begin
        pick_transfer = pick_transfer | ({MDO_SCHED_COUNT{pick_kind[k]}} & cand_flat[k*MDO_SCHED_COUNT+:MDO_SCHED_COUNT]);
      end
    end
  end

  // ---------------------------------------------------------------
  // Pop pipeline: P1 head, P2 RAM reads, P3 RAM out, P4 head write and
  // hand-out
  // ---------------------------------------------------------------

  // The next head of a queue is known only in P4, so a queue is not picked
  // again before its pop has passed P3. An append behind a popped head
  // that the link read in P2 cannot see is forwarded to the pop as its
  // next head, and every stage compares its head with the tail that R3
  // appends behind.
  reg p2_valid_q;
  reg p2_back_q;
  reg [KIND_W-1:0] p2_kind_q;
  reg [MDO_SCHED_W-1:0] p2_sched_q;
  reg [ENTRY_W-1:0] p2_entry_q;
  reg p2_last_q;
  reg p2_forward_q;
  reg [ENTRY_W-1:0] p2_forward_entry_q;

  reg p3_valid_q;
  reg p3_back_q;
  reg [KIND_W-1:0] p3_kind_q;
  reg [MDO_SCHED_W-1:0] p3_sched_q;
  reg [ENTRY_W-1:0] p3_entry_q;
  reg p3_last_q;
  reg p3_forward_q;
  reg [ENTRY_W-1:0] p3_forward_entry_q;

  reg [KIND_W-1:0] p4_kind_q;
  reg p4_last_q;
  reg p4_forward_q;
  reg [ENTRY_W-1:0] p4_forward_entry_q;
  reg p4_held_q;
  reg [ENTRY_W-1:0] p4_link_q;
  reg [MDO_OPR_W-1:0] p4_op_q;
  wire [ENTRY_W-1:0] link_rdata;
  wire [MDO_OPR_W-1:0] op_rdata;

  wire [QUEUE_W-1:0] p1_queue = {p1_kind_q, p1_sched_q};
  wire [QUEUE_W-1:0] p2_queue = {p2_kind_q, p2_sched_q};
  wire [QUEUE_W-1:0] p3_queue = {p3_kind_q, p3_sched_q};
  wire [QUEUE_W-1:0] p4_queue = {p4_kind_q, p4_sched_q};

  // Decode the pick in P1 and the queue in P3 as the stage is loaded, so
  // the transfer counts and the candidates take them from flops.
  reg [MDO_SCHED_COUNT-1:0] p1_transfer_q;
  reg [KIND_COUNT-1:0] p3_at_kind_q;
  reg [MDO_SCHED_COUNT-1:0] p3_at_sched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_back_at_q  <= {MDO_SCHED_COUNT{1'b0}};
      p1_transfer_q <= {MDO_SCHED_COUNT{1'b0}};
      p3_at_kind_q  <= {KIND_COUNT{1'b0}};
      p3_at_sched_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      p1_back_at_q  <= {MDO_SCHED_COUNT{pick_kind[KIND_RECV]}} & cand_flat[KIND_RECV*MDO_SCHED_COUNT+:MDO_SCHED_COUNT]
          & back_top_valid;
      p1_transfer_q <= pick_transfer;
      for (k = 0; k < KIND_COUNT; k = k + 1) begin
        p3_at_kind_q[k] <= p2_valid_q & (p2_kind_q == k[KIND_W-1:0]);
      end
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        p3_at_sched_q[i] <= p2_valid_q & (p2_sched_q == i[MDO_SCHED_W-1:0]);
      end
    end
  end

  // free a queue for the candidates as its pop passes P3 with its next
  // head known
  wire p3_free = p3_valid_q & p3_current_q & (p3_back_q | !p3_last_q);

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_free_kind
      for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_free
        localparam QUEUE = gk * MDO_SCHED_COUNT + gs;
        assign queue_free[QUEUE] = !in_flight_q[QUEUE] | (p3_free & p3_at_kind_q[gk] & p3_at_sched_q[gs]);
      end
    end
  endgenerate

  // P1: read the head from flops, and check it against the tail
  wire [ENTRY_W-1:0] p1_entry = p1_back_q ? back_top_flat[p1_sched_q*ENTRY_W+:ENTRY_W] :
      head_flat[p1_queue*ENTRY_W+:ENTRY_W];
  wire [MDO_VERTEX_W-1:0] p1_tail = tail_flat[p1_queue*MDO_VERTEX_W+:MDO_VERTEX_W];
  wire p1_catch = !p1_back_q & r3_append_behind & (r3_queue == p1_queue)
      & (r3_tail == p1_entry[MDO_VERTEX_W-1:0]);
  wire p1_last = !p1_back_q & (p1_tail == p1_entry[MDO_VERTEX_W-1:0]) & !p1_catch;

  // P2 to P4: catch an append behind the head
  wire p2_catch = p2_valid_q & !p2_back_q & p2_last_q & r3_append_behind & (r3_queue == p2_queue);
  wire p3_catch = p3_valid_q & !p3_back_q & p3_last_q & r3_append_behind & (r3_queue == p3_queue);
  wire p4_catch = p4_valid_q & !p4_back_q & p4_last_q & r3_append_behind & (r3_queue == p4_queue);

  // Leave the queue to the next pick after P3, unless its head is still
  // its tail, in which case P4 decides whether it empties.
  wire p3_current = (p3_entry_q[MDO_VERTEX_W+:RUN_W] == run_q[p3_sched_q]);
  wire p3_dead = aborting_q[p3_sched_q] | !p3_current;
  wire p3_release = p3_valid_q & !p3_dead & (p3_back_q | !p3_last_q | p3_catch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= commit;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      p1_back_q  <= sel_back;
      p1_kind_q  <= sel_kind;
      p1_sched_q <= sel_sched;
    end
    if (p1_valid_q) begin
      p2_back_q <= p1_back_q;
      p2_kind_q <= p1_kind_q;
      p2_sched_q <= p1_sched_q;
      p2_entry_q <= p1_entry;
      p2_last_q <= p1_last;
      p2_forward_q <= p1_catch;
      p2_forward_entry_q <= r3_entry_q;
    end
    if (p2_valid_q) begin
      p3_back_q <= p2_back_q;
      p3_kind_q <= p2_kind_q;
      p3_sched_q <= p2_sched_q;
      p3_entry_q <= p2_entry_q;
      p3_last_q <= p2_last_q & !p2_catch;
      p3_forward_q <= p2_forward_q | p2_catch;
      p3_forward_entry_q <= p2_forward_q ? p2_forward_entry_q : r3_entry_q;
      p3_current_q <= (p2_entry_q[MDO_VERTEX_W+:RUN_W] == run_q[p2_sched_q]);
    end
    if (p3_valid_q) begin
      p4_back_q <= p3_back_q;
      p4_kind_q <= p3_kind_q;
      p4_sched_q <= p3_sched_q;
      p4_vertex_q <= p3_entry_q[MDO_VERTEX_W-1:0];
      p4_last_q <= p3_last_q & !p3_catch;
      p4_forward_q <= p3_forward_q | p3_catch;
      p4_forward_entry_q <= p3_forward_q ? p3_forward_entry_q : r3_entry_q;
      p4_held_q <= !p3_release;
      p4_current_q <= p3_current;
    end
    p4_link_q <= link_rdata;
    p4_op_q <= op_rdata;
  end

  // P4: the queue empties only if its popped head is still its tail
  wire [ENTRY_W-1:0] p4_next = p4_forward_q ? p4_forward_entry_q : p4_catch ? r3_entry_q : p4_link_q;
  wire p4_main = p4_keep & !p4_back_q;
  wire p4_empty = p4_main & p4_last_q & !p4_catch;
  wire p4_advance = p4_main & !p4_empty;

  wire p4_drop = p4_valid_q & !p4_keep;
  wire [MDO_VERTEX_W-1:0] p4_vertex = p4_vertex_q;

  // ---------------------------------------------------------------
  // Head and tail flops
  // ---------------------------------------------------------------

  generate
    for (gq = 0; gq < QUEUE_COUNT; gq = gq + 1) begin : g_queue
      reg [ENTRY_W-1:0] head_q;
      reg [MDO_VERTEX_W-1:0] tail_q;
      wire append = r3_take & r3_at_kind_q[gq/MDO_SCHED_COUNT] & r3_at_sched_q[gq%MDO_SCHED_COUNT];

      always @(posedge clk) begin
        if (append & !nonempty_q[gq]) begin
          head_q <= r3_entry_q;
        end else if (p4_advance & (p4_queue == gq[QUEUE_W-1:0])) begin
          head_q <= p4_next;
        end
        if (append) begin
          tail_q <= r3_vertex;
        end
      end

      assign head_flat[gq*ENTRY_W+:ENTRY_W] = head_q;
      assign tail_flat[gq*MDO_VERTEX_W+:MDO_VERTEX_W] = tail_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q  <= {QUEUE_COUNT{1'b0}};
      in_flight_q <= {QUEUE_COUNT{1'b0}};
    end else begin
      // mark the picked queue until its pop passes P3 or P4
      for (k = 0; k < KIND_COUNT; k = k + 1) begin
        for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
          if (pick_kind[k] & cand_flat[k*MDO_SCHED_COUNT+i]) begin
            in_flight_q[k*MDO_SCHED_COUNT+i] <= 1'b1;
          end
        end
      end
      if (p3_release) begin
        in_flight_q[p3_queue] <= 1'b0;
      end
      if (p4_valid_q & p4_held_q) begin
        in_flight_q[p4_queue] <= 1'b0;
      end

      // pop the last entry, append a release
      if (p4_empty) begin
        nonempty_q[p4_queue] <= 1'b0;
      end
      if (r3_take) begin
        nonempty_q[r3_queue] <= 1'b1;
      end

      // drop every queue of an aborting schedule
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        if (aborting_q[i]) begin
          for (k = 0; k < KIND_COUNT; k = k + 1) begin
            nonempty_q[k*MDO_SCHED_COUNT+i] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // Link RAM
  // ---------------------------------------------------------------

  // Split the link RAM into groups of 1,024 words (eight macros), each with
  // its own enable, address and write data flops, so every flop loads eight
  // macro pins rather than all of them. Each copy takes only the accesses of
  // its own group, which keeps synthesis from merging the copies back into
  // one flop.
  localparam LINK_GROUP_W = 10;
  localparam LINK_GROUP_DEPTH = 1 << LINK_GROUP_W;
  localparam LINK_GROUP_COUNT = (MDO_VERTEX_PHYS + LINK_GROUP_DEPTH - 1) / LINK_GROUP_DEPTH;
  localparam LINK_SELECT_W = MDO_VERTEX_W - LINK_GROUP_W;

  wire p1_link_read = p1_valid_q & !p1_back_q;
  wire [LINK_SELECT_W-1:0] p1_link_select = p1_entry[LINK_GROUP_W+:LINK_SELECT_W];
  wire [LINK_SELECT_W-1:0] r3_link_select = r3_tail[LINK_GROUP_W+:LINK_SELECT_W];
  wire [ENTRY_W-1:0] link_group_rdata[0:LINK_GROUP_COUNT-1];
  reg [LINK_SELECT_W-1:0] link_read_group_q;

  // Leave the per-group ports to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINK_GROUP_COUNT-1:0] link_rd_en_flat;
  wire [LINK_GROUP_COUNT*LINK_GROUP_W-1:0] link_rd_addr_flat;
  wire [LINK_GROUP_COUNT-1:0] link_wr_en_flat;
  wire [LINK_GROUP_COUNT*LINK_GROUP_W-1:0] link_wr_addr_flat;
  wire [LINK_GROUP_COUNT*ENTRY_W-1:0] link_wr_data_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // remember the group of the last read as the RAM takes it
  always @(posedge clk) begin
    if (p2_valid_q & !p2_back_q) begin
      link_read_group_q <= p2_entry_q[LINK_GROUP_W+:LINK_SELECT_W];
    end
  end

  // A read of the word written in the same cycle is undefined. It happens
  // only when the append was caught by the pop, which then ignores it.
  generate
    for (gq = 0; gq < LINK_GROUP_COUNT; gq = gq + 1) begin : g_link_group
      localparam DEPTH = (gq == LINK_GROUP_COUNT - 1) ? MDO_VERTEX_PHYS - gq * LINK_GROUP_DEPTH : LINK_GROUP_DEPTH;
      wire read = p1_link_read & (p1_link_select == gq[LINK_SELECT_W-1:0]);
      wire write = r3_append_behind & (r3_link_select == gq[LINK_SELECT_W-1:0]);
      reg rd_en_q;
      reg wr_en_q;
      reg [LINK_GROUP_W-1:0] rd_addr_q;
      reg [LINK_GROUP_W-1:0] wr_addr_q;
      reg [ENTRY_W-1:0] wr_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_q <= 1'b0;
          wr_en_q <= 1'b0;
        end else begin
          rd_en_q <= read;
          wr_en_q <= write;
        end
      end

      always @(posedge clk) begin
        if (read) begin
          rd_addr_q <= p1_entry[LINK_GROUP_W-1:0];
        end
        if (write) begin
          wr_addr_q <= r3_tail[LINK_GROUP_W-1:0];
          wr_data_q <= r3_entry_q;
        end
      end

      mdo_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (DEPTH),
          .ADDR_W(LINK_GROUP_W)
      ) u_link (
          .clk(clk),
          .ram_rd_en(rd_en_q),
          .ram_rd_addr(rd_addr_q),
          .ram_rd_data(link_group_rdata[gq]),
          .ram_wr_en(wr_en_q),
          .ram_wr_addr(wr_addr_q),
          .ram_wr_data(wr_data_q)
      );

      assign link_rd_en_flat[gq] = rd_en_q;
      assign link_rd_addr_flat[gq*LINK_GROUP_W+:LINK_GROUP_W] = rd_addr_q;
      assign link_wr_en_flat[gq] = wr_en_q;
      assign link_wr_addr_flat[gq*LINK_GROUP_W+:LINK_GROUP_W] = wr_addr_q;
      assign link_wr_data_flat[gq*ENTRY_W+:ENTRY_W] = wr_data_q;
    end
  endgenerate

  assign link_rdata = link_group_rdata[link_read_group_q];

  // ---------------------------------------------------------------
  // Operation RAM and descriptor build
  // ---------------------------------------------------------------

  // The operation RAM is split into groups of 1,024 words (four macros),
  // each with its own port flops.
  localparam OP_GROUP_W = 10;

  wire op_access = ldr_second_q | p1_valid_q;
  wire [MDO_VERTEX_W-1:0] op_addr = ldr_second_q ? ldr_vertex_q : p1_entry[MDO_VERTEX_W-1:0];

  mdo_dispatch_ram #(
      .WIDTH  (MDO_OPR_W),
      .DEPTH  (MDO_VERTEX_PHYS),
      .ADDR_W (MDO_VERTEX_W),
      .GROUP_W(OP_GROUP_W)
  ) u_op_ram (
      .clk(clk),
      .rst_n(rst_n),
      .grp_en(op_access),
      .grp_we(ldr_second_q),
      .grp_addr(op_addr),
      .grp_wdata(ldr_data_q),
      .grp_rdata(op_rdata)
  );

  // build the descriptor
  wire [MDO_DSC_W-1:0] p4_desc;
  assign p4_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] = p4_sched_q;
  assign p4_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W] = p4_vertex;
  assign p4_desc[MDO_DSC_OPCODE_LSB+:MDO_OPC_W] = p4_op_q[MDO_OPR_OPCODE_LSB+:MDO_OPC_W];
  assign p4_desc[MDO_DSC_FORMAT_LSB+:MDO_FMT_W] = p4_op_q[MDO_OPR_FORMAT_LSB+:MDO_FMT_W];
  assign p4_desc[MDO_DSC_OPERATOR_LSB+:MDO_ROP_W] = p4_op_q[MDO_OPR_OPERATOR_LSB+:MDO_ROP_W];
  assign p4_desc[MDO_DSC_SATURATE_BIT] = p4_op_q[MDO_OPR_SATURATE_BIT];
  assign p4_desc[MDO_DSC_ANY_SOURCE_BIT] = p4_op_q[MDO_OPR_ANY_SOURCE_BIT];
  assign p4_desc[MDO_DSC_ANY_TAG_BIT] = p4_op_q[MDO_OPR_ANY_TAG_BIT];
  assign p4_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W] = p4_op_q[MDO_OPR_COMM_LSB+:MDO_COMM_W];
  assign p4_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W] = p4_op_q[MDO_OPR_RANK_LSB+:MDO_RANK_W];
  assign p4_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W] = p4_op_q[MDO_OPR_PEER_LSB+:MDO_PEER_W];
  assign p4_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W] = p4_op_q[MDO_OPR_TAG_LSB+:MDO_TAG_W];
  assign p4_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W] = p4_op_q[MDO_OPR_LENGTH_LSB+:MDO_LEN_W];
  assign p4_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W] = {
    p4_op_q[MDO_OPR_ADDR_A_LSB+:MDO_ALIGNED_ADDR_W], {MDO_ALIGN_SHIFT{1'b0}}
  };
  assign p4_desc[MDO_DSC_ADDR_B_LSB+:MDO_ADDR_W] = {
    p4_op_q[MDO_OPR_ADDR_B_LSB+:MDO_ALIGNED_ADDR_W], {MDO_ALIGN_SHIFT{1'b0}}
  };
  assign p4_desc[MDO_DSC_LOCAL_RANK_LSB+:MDO_RANK_W] = p4_op_q[MDO_OPR_LOCAL_RANK_LSB+:MDO_RANK_W];

  // ---------------------------------------------------------------
  // Output buffers
  // ---------------------------------------------------------------

  wire [KIND_COUNT-1:0] out_push;
  // Leave the full flags to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KIND_COUNT-1:0] out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KIND_COUNT-1:0] out_valid;
  wire [KIND_COUNT-1:0] out_ready = {
    rsv_dsp_cpl_ready, mov_dsp_ready, xp_dsp_ready, rcv_dsp_ready, snd_dsp_ready
  };
  wire [KIND_COUNT*MDO_SCHED_W-1:0] out_sched_flat;
  wire [MDO_DSC_W-1:0] out_desc[0:KIND_COUNT-2];
  wire [CPL_W-1:0] cpl_data;

  // Count the places taken in each output buffer, by picks still in the
  // pipeline and by descriptors waiting in it. A pick enters the count as
  // it is made, a pick dropped in P4 leaves it, and a descriptor leaves it
  // as the engine takes it.

  // Leave the place counts and the buffer fills to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KIND_COUNT*(OUT_ADDR_W+1)-1:0] places_flat;
  wire [KIND_COUNT*(OUT_ADDR_W+1)-1:0] fill_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_places
      localparam [OUT_ADDR_W:0] ROOM = (gk == KIND_NOP) ? CPL_DEPTH : OUT_DEPTH;
      reg [OUT_ADDR_W:0] places_q;
      wire taken = out_valid[gk] & out_ready[gk];
      wire dropped = p4_drop & (p4_kind_q == gk);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          places_q <= {(OUT_ADDR_W + 1) {1'b0}};
        end else begin
          places_q <= places_q + {{OUT_ADDR_W{1'b0}}, pick_kind[gk]} - {{OUT_ADDR_W{1'b0}}, taken}
              - {{OUT_ADDR_W{1'b0}}, dropped};
        end
      end

      assign out_credit[gk] = (places_q < ROOM);
      assign places_flat[gk*(OUT_ADDR_W+1)+:OUT_ADDR_W+1] = places_q;
    end
  endgenerate

  generate
    for (gk = 0; gk < KIND_COUNT - 1; gk = gk + 1) begin : g_out
      wire [OUT_ADDR_W:0] fill;
      assign out_push[gk] = p4_keep & (p4_kind_q == gk);
      assign fill_flat[gk*(OUT_ADDR_W+1)+:OUT_ADDR_W+1] = fill;
      assign out_sched_flat[gk*MDO_SCHED_W+:MDO_SCHED_W] = out_desc[gk][MDO_DSC_SCHED_LSB+:MDO_SCHED_W];

      mdo_fifo #(
          .WIDTH (MDO_DSC_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_out_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .fifo_in_valid(out_push[gk]),
          .fifo_in_ready(out_in_ready[gk]),
          .fifo_in_data(p4_desc),
          .fifo_out_valid(out_valid[gk]),
          .fifo_out_ready(out_ready[gk]),
          .fifo_out_data(out_desc[gk]),
          .fifo_count(fill)
      );
    end
  endgenerate

  // NOP completions
  wire [CPL_ADDR_W:0] cpl_fill;
  assign out_push[KIND_NOP] = p4_keep & (p4_kind_q == KIND_NOP);
  assign fill_flat[KIND_NOP*(OUT_ADDR_W+1)+:OUT_ADDR_W+1] = cpl_fill;
  assign out_sched_flat[KIND_NOP*MDO_SCHED_W+:MDO_SCHED_W] = cpl_data[MDO_VERTEX_W+:MDO_SCHED_W];

  mdo_fifo #(
      .WIDTH (CPL_W),
      .DEPTH (CPL_DEPTH),
      .ADDR_W(CPL_ADDR_W)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(out_push[KIND_NOP]),
      .fifo_in_ready(out_in_ready[KIND_NOP]),
      .fifo_in_data({p4_sched_q, p4_vertex}),
      .fifo_out_valid(out_valid[KIND_NOP]),
      .fifo_out_ready(out_ready[KIND_NOP]),
      .fifo_out_data(cpl_data),
      .fifo_count(cpl_fill)
  );

  assign dsp_snd_valid = out_valid[KIND_SEND];
  assign dsp_snd_desc = out_desc[KIND_SEND[1:0]];
  assign dsp_rcv_valid = out_valid[KIND_RECV];
  assign dsp_rcv_desc = out_desc[KIND_RECV[1:0]];
  assign dsp_rdma_valid = out_valid[KIND_RDMA];
  assign dsp_rdma_desc = out_desc[KIND_RDMA[1:0]];
  assign dsp_local_valid = out_valid[KIND_COPY];
  assign dsp_local_desc = out_desc[KIND_COPY[1:0]];
  assign dsp_cpl_valid = out_valid[KIND_NOP];
  assign dsp_cpl_sched = cpl_data[MDO_VERTEX_W+:MDO_SCHED_W];
  assign dsp_cpl_vertex = cpl_data[MDO_VERTEX_W-1:0];

  // ---------------------------------------------------------------
  // Per-schedule counts
  // ---------------------------------------------------------------

  wire [MDO_SCHED_COUNT-1:0] held_any;
  wire p4_transfer = p4_valid_q & (p4_kind_q != KIND_NOP);

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_count
      wire [KIND_COUNT-1:0] held;
      wire p4_here = (p4_sched_q == gs[MDO_SCHED_W-1:0]);

      // Count a transfer from its pick in P1, so a descriptor still waiting
      // in the output buffer already holds its place under the limit. A
      // dropped pick gives back its place. A completion that meets the end
      // of an abort is dropped with the count it would have reduced.
      mdo_dispatch_limit u_limit (
          .clk(clk),
          .rst_n(rst_n),
          .lim_limit(limit_q[gs]),
          .lim_pick(p1_transfer_q[gs]),
          .lim_complete(rsv_cpl_taken_valid & (rsv_cpl_taken_sched == gs[MDO_SCHED_W-1:0])),
          .lim_back(b1_at[gs]),
          .lim_drop(p4_transfer & p4_here & (aborting_q[gs] | !p4_current_q)),
          .lim_abort_end(aborting_q[gs] & !abt_aborting[gs]),
          .lim_room(under_limit_q[gs])
      );

      // Count the descriptors of the schedule in each output buffer apart,
      // so an engine's ready moves one count by one step.
      for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_held
        reg [OUT_ADDR_W:0] held_q;
        wire push = out_push[gk] & p4_here;
        wire pop = out_valid[gk] & out_ready[gk] & (out_sched_flat[gk*MDO_SCHED_W+:MDO_SCHED_W] == gs[MDO_SCHED_W-1:0]);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held_q <= {(OUT_ADDR_W + 1) {1'b0}};
          end else if (push & !pop) begin
            held_q <= held_q + 1'b1;
          end else if (pop & !push) begin
            held_q <= held_q - 1'b1;
          end
        end

        assign held[gk] = (held_q != {(OUT_ADDR_W + 1) {1'b0}});
      end

      assign held_any[gs] = |held;
    end
  endgenerate

  // ---------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------

  // Busy is registered once. It covers a release or a hand-back from the
  // cycle it is on the port, and a pick until its descriptor leaves the
  // output buffer, so its one cycle of lag never opens a gap.
  reg [MDO_SCHED_COUNT-1:0] busy_q;
  wire [MDO_SCHED_COUNT-1:0] busy_now;

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_busy
      wire [MDO_SCHED_W-1:0] sched = gs[MDO_SCHED_W-1:0];
      wire queued = nonempty_q[KIND_SEND*MDO_SCHED_COUNT+gs] | nonempty_q[KIND_RECV*MDO_SCHED_COUNT+gs]
          | nonempty_q[KIND_RDMA*MDO_SCHED_COUNT+gs] | nonempty_q[KIND_COPY*MDO_SCHED_COUNT+gs]
          | nonempty_q[KIND_NOP*MDO_SCHED_COUNT+gs] | back_top_valid[gs] | back_pending[gs];
      wire releasing = (rsv_release_valid & (rsv_release_sched == sched)) | (r1_valid_q & (r1_sched_q == sched))
          | (r2_valid_q & (r2_sched_q == sched)) | (r3_valid_q & (r3_sched_q == sched));
      wire backing = (rcv_back_valid & (rcv_back_sched == sched)) | b1_at[gs];
      wire popping = (p1_valid_q & (p1_sched_q == sched)) | (p2_valid_q & (p2_sched_q == sched))
          | (p3_valid_q & (p3_sched_q == sched)) | (p4_valid_q & (p4_sched_q == sched));
      assign busy_now[gs] = queued | releasing | backing | popping | held_any[gs];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      busy_q <= busy_now;
    end
  end

  assign dsp_busy = busy_q;

endmodule
