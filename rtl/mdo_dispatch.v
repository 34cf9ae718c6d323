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

  // hand-back stacks link a flag for a further entry beside the vertex
  localparam BACK_LINK_W = MDO_VERTEX_W + 1;

  // output buffers
  localparam OUT_DEPTH = 4;
  localparam OUT_ADDR_W = 2;
  localparam CPL_DEPTH = 4;
  localparam CPL_ADDR_W = 2;
  localparam CPL_W = MDO_SCHED_W + MDO_VERTEX_W;
  localparam HELD_W = 5;

  // transfer counts
  localparam COUNT_W = MDO_SQE_LIMIT_W;
  localparam [COUNT_W:0] DEFAULT_LIMIT = 4096;

  integer i;
  integer k;
  genvar gk;
  genvar gs;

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

  // first set bit after ptr, wrapping, ptr itself last
  function [MDO_SCHED_W-1:0] first_after;
    input [MDO_SCHED_COUNT-1:0] vec;
    input [MDO_SCHED_W-1:0] ptr;
    reg [2*MDO_SCHED_COUNT-1:0] wide;
    reg found;
    integer j;
    begin
      wide = {vec, vec} >> ({1'b0, ptr} + 7'd1);
      first_after = ptr;
      found = 1'b0;
      for (j = 0; j < MDO_SCHED_COUNT; j = j + 1) begin
        if (!found && wide[j]) begin
          found = 1'b1;
          first_after = ptr + 6'd1 + j[MDO_SCHED_W-1:0];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------
  // Loader writes
  // ---------------------------------------------------------------

  wire op_write = ldr_op_wr_valid & dsp_op_wr_ready;
  reg ldr_second_q;
  reg [MDO_VERTEX_W-1:0] ldr_vertex_q;
  reg [KIND_W-1:0] ldr_kind_q;
  reg [MDO_OPR_W-1:0] ldr_data_q;

  // Take a loader write at most every other cycle. The kind table has two
  // copies, written one after the other, so a release can always read one.
  // The operation RAM is written in the second cycle, when the pick has
  // left its port free.
  assign dsp_op_wr_ready = !ldr_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_second_q <= 1'b0;
    end else begin
      ldr_second_q <= op_write;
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
  // Release pipeline: R0 kind read, R1 enqueue and tail read, R2 link
  // and tail write
  // ---------------------------------------------------------------

  wire [KIND_W-1:0] kind_a_rdata;
  wire [KIND_W-1:0] kind_b_rdata;
  wire kind_a_en = op_write | rsv_release_valid;
  wire kind_b_en = ldr_second_q | (rsv_release_valid & op_write);

  mdo_ram_sp #(
      .WIDTH (KIND_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_kind_a (
      .clk(clk),
      .ram_en(kind_a_en),
      .ram_we(op_write),
      .ram_addr(op_write ? ldr_op_wr_vertex : rsv_release_vertex),
      .ram_wdata(kind_of(ldr_op_wr_data[MDO_OPR_OPCODE_LSB+:MDO_OPC_W])),
      .ram_rdata(kind_a_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (KIND_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_kind_b (
      .clk(clk),
      .ram_en(kind_b_en),
      .ram_we(ldr_second_q),
      .ram_addr(ldr_second_q ? ldr_vertex_q : rsv_release_vertex),
      .ram_wdata(ldr_kind_q),
      .ram_rdata(kind_b_rdata)
  );

  reg r1_valid_q;
  reg r1_from_b_q;
  reg [MDO_SCHED_W-1:0] r1_sched_q;
  reg [MDO_VERTEX_W-1:0] r1_vertex_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= rsv_release_valid;
    end
  end

  always @(posedge clk) begin
    if (rsv_release_valid) begin
      r1_from_b_q <= op_write;
      r1_sched_q  <= rsv_release_sched;
      r1_vertex_q <= rsv_release_vertex;
    end
  end

  wire [KIND_W-1:0] r1_kind = r1_from_b_q ? kind_b_rdata : kind_a_rdata;
  wire [QUEUE_W-1:0] r1_queue = {r1_kind, r1_sched_q};
  wire r1_take = r1_valid_q & !abt_aborting[r1_sched_q];

  // ---------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------

  // Each queue is a list through the link RAM. Its head sits in one of two
  // head RAMs, the pop copy or the append copy, and head_in_b_q tells which
  // one was written last. Its tail sits in two copies, one read by the
  // release pipeline and one by the pick.
  reg [QUEUE_COUNT-1:0] nonempty_q;
  reg [QUEUE_COUNT-1:0] pending_q;
  reg [QUEUE_COUNT-1:0] head_in_b_q;

  // hand-back stacks, one per schedule, ahead of its receive queue
  reg [MDO_SCHED_COUNT-1:0] back_nonempty_q;
  reg [MDO_VERTEX_W-1:0] back_head_q[0:MDO_SCHED_COUNT-1];

  reg r2_valid_q;
  reg r2_link_q;
  reg [QUEUE_W-1:0] r2_queue_q;
  reg [MDO_VERTEX_W-1:0] r2_vertex_q;
  reg r2_tail_fwd_q;
  reg [MDO_VERTEX_W-1:0] r2_tail_fwd_vertex_q;

  // schedule settings
  reg [MDO_SQE_WEIGHT_W-1:0] weight_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_SQE_LIMIT_W-1:0] limit_q[0:MDO_SCHED_COUNT-1];
  wire [MDO_SCHED_COUNT-1:0] under_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        weight_q[i] <= {MDO_SQE_WEIGHT_W{1'b0}};
        limit_q[i]  <= {MDO_SQE_LIMIT_W{1'b0}};
      end
    end else if (hq_sched_cfg_valid) begin
      weight_q[hq_sched_cfg_handle] <= hq_sched_cfg_weight;
      limit_q[hq_sched_cfg_handle]  <= hq_sched_cfg_limit;
    end
  end

  // ---------------------------------------------------------------
  // Hand-back register
  // ---------------------------------------------------------------

  // A hand-back is pushed on its schedule's stack in the cycle after it
  // arrives, whatever else happens, so it needs no buffer and no ready.
  reg b1_valid_q;
  reg [MDO_SCHED_W-1:0] b1_sched_q;
  reg [MDO_VERTEX_W-1:0] b1_vertex_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= rcv_back_valid;
    end
  end

  always @(posedge clk) begin
    if (rcv_back_valid) begin
      b1_sched_q  <= rcv_back_sched;
      b1_vertex_q <= rcv_back_vertex;
    end
  end

  wire b1_take = b1_valid_q & !abt_aborting[b1_sched_q];

  // ---------------------------------------------------------------
  // Pick (P0): weighted round-robin per kind, round-robin across kinds
  // ---------------------------------------------------------------

  wire [QUEUE_COUNT-1:0] queue_ready;
  wire [QUEUE_COUNT-1:0] queue_block;
  wire [KIND_COUNT-1:0] out_credit;

  generate
    for (gk = 0; gk < KIND_COUNT; gk = gk + 1) begin : g_kind_ready
      for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_sched_ready
        if (gk == KIND_RECV) begin : g_recv
          // The back stack's RAM is busy in the cycle after a hand-back
          // arrives, and a landing hand-back goes ahead of the queue.
          wire back_landing = (rcv_back_valid & (rcv_back_sched == gs))
              | (b1_valid_q & (b1_sched_q == gs));
          assign queue_ready[gk*MDO_SCHED_COUNT+gs] = (nonempty_q[gk*MDO_SCHED_COUNT+gs]
              | back_nonempty_q[gs]) & !abt_aborting[gs] & under_limit_q[gs];
          assign queue_block[gk*MDO_SCHED_COUNT+gs] = pending_q[gk*MDO_SCHED_COUNT+gs]
              | back_landing | (back_nonempty_q[gs] & rcv_back_valid);
        end else begin : g_other
          assign queue_ready[gk*MDO_SCHED_COUNT+gs] = nonempty_q[gk*MDO_SCHED_COUNT+gs]
              & !abt_aborting[gs] & ((gk == KIND_NOP) | under_limit_q[gs]);
          assign queue_block[gk*MDO_SCHED_COUNT+gs] = pending_q[gk*MDO_SCHED_COUNT+gs];
        end
      end
    end
  endgenerate

  reg [MDO_SCHED_W-1:0] wrr_ptr_q[0:KIND_COUNT-1];
  reg [MDO_SQE_WEIGHT_W-1:0] wrr_used_q[0:KIND_COUNT-1];
  reg [MDO_SCHED_W-1:0] wrr_cand[0:KIND_COUNT-1];
  reg [KIND_COUNT-1:0] wrr_stay;
  reg [KIND_COUNT-1:0] kind_go;
  reg [MDO_SQE_WEIGHT_W-1:0] ptr_weight;
  reg [MDO_SCHED_COUNT-1:0] kind_vec;

  always @(*) begin
    for (k = 0; k < KIND_COUNT; k = k + 1) begin
      kind_vec = queue_ready[k*MDO_SCHED_COUNT+:MDO_SCHED_COUNT];
      ptr_weight = (weight_q[wrr_ptr_q[k]] == {MDO_SQE_WEIGHT_W{1'b0}}) ?
          {{(MDO_SQE_WEIGHT_W - 1) {1'b0}}, 1'b1} : weight_q[wrr_ptr_q[k]];
      wrr_stay[k] = kind_vec[wrr_ptr_q[k]] & (wrr_used_q[k] < ptr_weight);
      wrr_cand[k] = wrr_stay[k] ? wrr_ptr_q[k] : first_after(kind_vec, wrr_ptr_q[k]);
      kind_go[k] = (|kind_vec) & !queue_block[{k[KIND_W-1:0], wrr_cand[k]}] & out_credit[k]
          & !op_write;
    end
  end

  // pick the first kind after the last one granted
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_kind_q <= KIND_NOP;
    end else if (commit) begin
      last_kind_q <= sel_kind;
    end
  end

  wire [MDO_SCHED_W-1:0] sel_sched = wrr_cand[sel_kind];
  wire [QUEUE_W-1:0] sel_queue = {sel_kind, sel_sched};
  wire sel_back = (sel_kind == KIND_RECV) & back_nonempty_q[sel_sched];
  wire sel_main = commit & !sel_back;
  wire sel_transfer = commit & (sel_kind != KIND_NOP);

  // advance the weighted round-robin of the granted kind
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < KIND_COUNT; i = i + 1) begin
        wrr_ptr_q[i]  <= {MDO_SCHED_W{1'b1}};
        wrr_used_q[i] <= {MDO_SQE_WEIGHT_W{1'b0}};
      end
    end else if (commit) begin
      if (wrr_stay[sel_kind]) begin
        wrr_used_q[sel_kind] <= wrr_used_q[sel_kind] + 1'b1;
      end else begin
        wrr_ptr_q[sel_kind]  <= sel_sched;
        wrr_used_q[sel_kind] <= {{(MDO_SQE_WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------
  // Head and tail RAMs
  // ---------------------------------------------------------------

  wire [MDO_VERTEX_W-1:0] head_a_rdata;
  wire [MDO_VERTEX_W-1:0] head_b_rdata;
  wire [MDO_VERTEX_W-1:0] tail_pick_rdata;
  wire [MDO_VERTEX_W-1:0] tail_append_rdata;

  reg p1_valid_q;
  reg p1_back_q;
  reg [KIND_W-1:0] p1_kind_q;
  reg [MDO_SCHED_W-1:0] p1_sched_q;
  reg p1_in_b_q;
  reg p1_head_fwd_q;
  reg [MDO_VERTEX_W-1:0] p1_head_fwd_vertex_q;
  reg p1_tail_fwd_q;
  reg [MDO_VERTEX_W-1:0] p1_tail_fwd_vertex_q;

  reg p2_valid_q;
  reg p2_back_q;
  reg p2_update_q;
  reg [KIND_W-1:0] p2_kind_q;
  reg [MDO_SCHED_W-1:0] p2_sched_q;
  reg [MDO_VERTEX_W-1:0] p2_vertex_q;
  reg p2_link_fwd_q;
  reg [MDO_VERTEX_W-1:0] p2_link_fwd_vertex_q;

  wire [QUEUE_W-1:0] p2_queue = {p2_kind_q, p2_sched_q};
  wire [MDO_VERTEX_W-1:0] link_rdata;
  wire [MDO_VERTEX_W-1:0] p2_next = p2_link_fwd_q ? p2_link_fwd_vertex_q : link_rdata;

  // appends into an empty queue write the append copy
  wire r1_meets_last;
  wire r1_empty = !nonempty_q[r1_queue] | r1_meets_last;
  wire r1_head_write = r1_take & r1_empty;

  mdo_ram_1r1w #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (QUEUE_COUNT),
      .ADDR_W(QUEUE_W)
  ) u_head_a (
      .clk(clk),
      .ram_rd_en(sel_main),
      .ram_rd_addr(sel_queue),
      .ram_rd_data(head_a_rdata),
      .ram_wr_en(p2_update_q),
      .ram_wr_addr(p2_queue),
      .ram_wr_data(p2_next)
  );

  mdo_ram_1r1w #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (QUEUE_COUNT),
      .ADDR_W(QUEUE_W)
  ) u_head_b (
      .clk(clk),
      .ram_rd_en(sel_main),
      .ram_rd_addr(sel_queue),
      .ram_rd_data(head_b_rdata),
      .ram_wr_en(r1_head_write),
      .ram_wr_addr(r1_queue),
      .ram_wr_data(r1_vertex_q)
  );

  mdo_ram_1r1w #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (QUEUE_COUNT),
      .ADDR_W(QUEUE_W)
  ) u_tail_pick (
      .clk(clk),
      .ram_rd_en(sel_main),
      .ram_rd_addr(sel_queue),
      .ram_rd_data(tail_pick_rdata),
      .ram_wr_en(r2_valid_q),
      .ram_wr_addr(r2_queue_q),
      .ram_wr_data(r2_vertex_q)
  );

  mdo_ram_1r1w #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (QUEUE_COUNT),
      .ADDR_W(QUEUE_W)
  ) u_tail_append (
      .clk(clk),
      .ram_rd_en(r1_take),
      .ram_rd_addr(r1_queue),
      .ram_rd_data(tail_append_rdata),
      .ram_wr_en(r2_valid_q),
      .ram_wr_addr(r2_queue_q),
      .ram_wr_data(r2_vertex_q)
  );

  // ---------------------------------------------------------------
  // Pop (P1): head and tail known, link and operation reads
  // ---------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= commit;
    end
  end

  // Forward the tail written by the append in R2 and the head written by
  // the pop in P2, because a RAM read of the word written in the same
  // cycle is undefined.
  always @(posedge clk) begin
    if (commit) begin
      p1_back_q <= sel_back;
      p1_kind_q <= sel_kind;
      p1_sched_q <= sel_sched;
      p1_in_b_q <= head_in_b_q[sel_queue];
      p1_head_fwd_q <= p2_update_q & (p2_queue == sel_queue);
      p1_head_fwd_vertex_q <= sel_back ? back_head_q[sel_sched] : p2_next;
      p1_tail_fwd_q <= r2_valid_q & (r2_queue_q == sel_queue);
      p1_tail_fwd_vertex_q <= r2_vertex_q;
    end
  end

  wire [QUEUE_W-1:0] p1_queue = {p1_kind_q, p1_sched_q};
  wire [MDO_VERTEX_W-1:0] p1_head = (p1_back_q | p1_head_fwd_q) ? p1_head_fwd_vertex_q :
      p1_in_b_q ? head_b_rdata : head_a_rdata;
  wire [MDO_VERTEX_W-1:0] p1_tail = p1_tail_fwd_q ? p1_tail_fwd_vertex_q : tail_pick_rdata;

  // An append linked in this cycle means the head has a successor.
  wire p1_append_behind = r2_link_q & (r2_queue_q == p1_queue);
  wire p1_last = p1_valid_q & !p1_back_q & (p1_head == p1_tail) & !p1_append_behind;
  wire p1_link_read = p1_valid_q & !p1_back_q & !p1_last;

  // a release that meets the pop of the last entry of its own queue
  assign r1_meets_last = p1_last & (p1_queue == r1_queue);

  // ---------------------------------------------------------------
  // Link RAMs
  // ---------------------------------------------------------------

  wire [MDO_VERTEX_W-1:0] r2_tail = r2_tail_fwd_q ? r2_tail_fwd_vertex_q : tail_append_rdata;

  mdo_ram_1r1w #(
      .WIDTH (MDO_VERTEX_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_link (
      .clk(clk),
      .ram_rd_en(p1_link_read),
      .ram_rd_addr(p1_head),
      .ram_rd_data(link_rdata),
      .ram_wr_en(r2_link_q),
      .ram_wr_addr(r2_tail),
      .ram_wr_data(r2_vertex_q)
  );

  // The pick leaves the back stack's RAM to a landing hand-back, so the
  // push and the pop never meet on its single port.
  wire [BACK_LINK_W-1:0] back_link_rdata;
  wire p2_back_more = back_link_rdata[MDO_VERTEX_W];
  wire [MDO_VERTEX_W-1:0] p2_back_next = back_link_rdata[MDO_VERTEX_W-1:0];
  wire b1_meets_pop = p2_valid_q & p2_back_q & (p2_sched_q == b1_sched_q);
  wire [BACK_LINK_W-1:0] b1_link = b1_meets_pop ? back_link_rdata :
      {back_nonempty_q[b1_sched_q], back_head_q[b1_sched_q]};
  wire p1_back_read = p1_valid_q & p1_back_q;

  mdo_ram_sp #(
      .WIDTH (BACK_LINK_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_back_link (
      .clk(clk),
      .ram_en(b1_take | p1_back_read),
      .ram_we(b1_take),
      .ram_addr(b1_take ? b1_vertex_q : p1_head),
      .ram_wdata(b1_link),
      .ram_rdata(back_link_rdata)
  );

  // ---------------------------------------------------------------
  // Queue updates
  // ---------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_update_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r2_link_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p2_update_q <= p1_link_read;
      r2_valid_q <= r1_take;
      r2_link_q <= r1_take & !r1_empty;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_q) begin
      p2_back_q <= p1_back_q;
      p2_kind_q <= p1_kind_q;
      p2_sched_q <= p1_sched_q;
      p2_vertex_q <= p1_head;
      p2_link_fwd_q <= r2_link_q & (r2_tail == p1_head);
      p2_link_fwd_vertex_q <= r2_vertex_q;
    end
    if (r1_valid_q) begin
      r2_queue_q <= r1_queue;
      r2_vertex_q <= r1_vertex_q;
      r2_tail_fwd_q <= r2_valid_q & (r2_queue_q == r1_queue);
      r2_tail_fwd_vertex_q <= r2_vertex_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= {QUEUE_COUNT{1'b0}};
      pending_q <= {QUEUE_COUNT{1'b0}};
      head_in_b_q <= {QUEUE_COUNT{1'b0}};
      back_nonempty_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      // mark the picked queue until its head is known
      if (commit) begin
        pending_q[sel_queue] <= 1'b1;
      end

      // pop from a queue: empty it, or free it for the next pick, which
      // takes the new head from the forward path
      if (p1_last) begin
        nonempty_q[p1_queue] <= 1'b0;
        pending_q[p1_queue]  <= 1'b0;
      end
      if (p1_link_read) begin
        pending_q[p1_queue] <= 1'b0;
      end
      if (p2_update_q) begin
        head_in_b_q[p2_queue] <= 1'b0;
      end

      // pop from a hand-back stack
      if (p2_valid_q & p2_back_q) begin
        back_nonempty_q[p2_sched_q] <= p2_back_more;
        pending_q[{KIND_RECV, p2_sched_q}] <= 1'b0;
      end

      // append a release
      if (r1_take) begin
        nonempty_q[r1_queue] <= 1'b1;
      end
      if (r1_head_write) begin
        head_in_b_q[r1_queue] <= 1'b1;
      end

      // push a hand-back
      if (b1_take) begin
        back_nonempty_q[b1_sched_q] <= 1'b1;
      end

      // drop every queue of an aborting schedule
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        if (abt_aborting[i]) begin
          for (k = 0; k < KIND_COUNT; k = k + 1) begin
            nonempty_q[k*MDO_SCHED_COUNT+i] <= 1'b0;
            pending_q[k*MDO_SCHED_COUNT+i]  <= 1'b0;
          end
          back_nonempty_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (p2_valid_q & p2_back_q) begin
      back_head_q[p2_sched_q] <= p2_back_next;
    end
    if (b1_take) begin
      back_head_q[b1_sched_q] <= b1_vertex_q;
    end
  end

  // ---------------------------------------------------------------
  // Operation RAM and descriptor build (P2)
  // ---------------------------------------------------------------

  wire [MDO_OPR_W-1:0] op_rdata;

  mdo_ram_sp #(
      .WIDTH (MDO_OPR_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_op_ram (
      .clk(clk),
      .ram_en(ldr_second_q | p1_valid_q),
      .ram_we(ldr_second_q),
      .ram_addr(ldr_second_q ? ldr_vertex_q : p1_head),
      .ram_wdata(ldr_data_q),
      .ram_rdata(op_rdata)
  );

  // build the descriptor
  wire [MDO_DSC_W-1:0] p2_desc;
  assign p2_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W] = p2_sched_q;
  assign p2_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W] = p2_vertex_q;
  assign p2_desc[MDO_DSC_OPCODE_LSB+:MDO_OPC_W] = op_rdata[MDO_OPR_OPCODE_LSB+:MDO_OPC_W];
  assign p2_desc[MDO_DSC_FORMAT_LSB+:MDO_FMT_W] = op_rdata[MDO_OPR_FORMAT_LSB+:MDO_FMT_W];
  assign p2_desc[MDO_DSC_OPERATOR_LSB+:MDO_ROP_W] = op_rdata[MDO_OPR_OPERATOR_LSB+:MDO_ROP_W];
  assign p2_desc[MDO_DSC_SATURATE_BIT] = op_rdata[MDO_OPR_SATURATE_BIT];
  assign p2_desc[MDO_DSC_ANY_SOURCE_BIT] = op_rdata[MDO_OPR_ANY_SOURCE_BIT];
  assign p2_desc[MDO_DSC_ANY_TAG_BIT] = op_rdata[MDO_OPR_ANY_TAG_BIT];
  assign p2_desc[MDO_DSC_COMM_LSB+:MDO_COMM_W] = op_rdata[MDO_OPR_COMM_LSB+:MDO_COMM_W];
  assign p2_desc[MDO_DSC_RANK_LSB+:MDO_RANK_W] = op_rdata[MDO_OPR_RANK_LSB+:MDO_RANK_W];
  assign p2_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W] = op_rdata[MDO_OPR_PEER_LSB+:MDO_PEER_W];
  assign p2_desc[MDO_DSC_TAG_LSB+:MDO_TAG_W] = op_rdata[MDO_OPR_TAG_LSB+:MDO_TAG_W];
  assign p2_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W] = op_rdata[MDO_OPR_LENGTH_LSB+:MDO_LEN_W];
  assign p2_desc[MDO_DSC_ADDR_A_LSB+:MDO_ADDR_W] = {
    op_rdata[MDO_OPR_ADDR_A_LSB+:MDO_ALIGNED_ADDR_W], {MDO_ALIGN_SHIFT{1'b0}}
  };
  assign p2_desc[MDO_DSC_ADDR_B_LSB+:MDO_ADDR_W] = {
    op_rdata[MDO_OPR_ADDR_B_LSB+:MDO_ALIGNED_ADDR_W], {MDO_ALIGN_SHIFT{1'b0}}
  };
  assign p2_desc[MDO_DSC_LOCAL_RANK_LSB+:MDO_RANK_W] = op_rdata[MDO_OPR_LOCAL_RANK_LSB+:MDO_RANK_W];

  // ---------------------------------------------------------------
  // Output buffers
  // ---------------------------------------------------------------

  wire p2_keep = p2_valid_q & !abt_aborting[p2_sched_q];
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

  generate
    for (gk = 0; gk < KIND_COUNT - 1; gk = gk + 1) begin : g_out
      wire [OUT_ADDR_W:0] fill;
      assign out_push[gk] = p2_keep & (p2_kind_q == gk);
      wire [OUT_ADDR_W+1:0] in_flight = {{OUT_ADDR_W{1'b0}}, (p1_valid_q & (p1_kind_q == gk))}
          + {{OUT_ADDR_W{1'b0}}, (p2_valid_q & (p2_kind_q == gk))};
      assign out_credit[gk] = ({1'b0, fill} + in_flight) < OUT_DEPTH[OUT_ADDR_W+1:0];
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
          .fifo_in_data(p2_desc),
          .fifo_out_valid(out_valid[gk]),
          .fifo_out_ready(out_ready[gk]),
          .fifo_out_data(out_desc[gk]),
          .fifo_count(fill)
      );
    end
  endgenerate

  // NOP completions
  wire [CPL_ADDR_W:0] cpl_fill;
  assign out_push[KIND_NOP] = p2_keep & (p2_kind_q == KIND_NOP);
  wire [CPL_ADDR_W+1:0] cpl_in_flight = {{CPL_ADDR_W{1'b0}}, (p1_valid_q & (p1_kind_q == KIND_NOP))}
      + {{CPL_ADDR_W{1'b0}}, (p2_valid_q & (p2_kind_q == KIND_NOP))};
  assign out_credit[KIND_NOP] = ({1'b0, cpl_fill} + cpl_in_flight) < CPL_DEPTH[CPL_ADDR_W+1:0];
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
      .fifo_in_data({p2_sched_q, p2_vertex_q}),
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

  reg [MDO_SCHED_COUNT-1:0] aborting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      aborting_q <= abt_aborting;
    end
  end

  wire [MDO_SCHED_COUNT-1:0] held_any;
  wire [MDO_SCHED_COUNT-1:0] back_any;

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_count
      reg [COUNT_W-1:0] transfer_count_q;
      reg [HELD_W-1:0] held_count_q;
      reg under_limit;
      reg [2:0] held_dec;
      integer kk;

      wire count_inc = sel_transfer & (sel_sched == gs[MDO_SCHED_W-1:0]);
      wire cpl_dec = rsv_cpl_taken_valid & (rsv_cpl_taken_sched == gs[MDO_SCHED_W-1:0]);
      wire back_dec = rcv_back_valid & (rcv_back_sched == gs[MDO_SCHED_W-1:0]);
      wire [COUNT_W:0] count_dec = {{COUNT_W{1'b0}}, cpl_dec} + {{COUNT_W{1'b0}}, back_dec};
      wire [COUNT_W:0] count_now = {1'b0, transfer_count_q};
      wire [COUNT_W:0] count_base = (count_now > count_dec) ? count_now - count_dec : {(COUNT_W + 1) {1'b0}};
      wire [COUNT_W:0] count_next = count_base + {{COUNT_W{1'b0}}, count_inc};
      wire [COUNT_W:0] count_limit = (limit_q[gs] == {MDO_SQE_LIMIT_W{1'b0}}) ? DEFAULT_LIMIT :
          {1'b0, limit_q[gs]};
      wire abort_end = aborting_q[gs] & !abt_aborting[gs];
      wire held_inc = p2_keep & (p2_sched_q == gs[MDO_SCHED_W-1:0]);

      // count descriptors leaving the output buffers
      always @(*) begin
        held_dec = 3'd0;
        for (kk = 0; kk < KIND_COUNT; kk = kk + 1) begin
          if (out_valid[kk] & out_ready[kk]
              & (out_sched_flat[kk*MDO_SCHED_W+:MDO_SCHED_W] == gs[MDO_SCHED_W-1:0])) begin
            held_dec = held_dec + 3'd1;
          end
        end
      end

      // Count a transfer from its pick, so a descriptor still waiting in the
      // output buffer already holds its place under the limit.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          transfer_count_q <= {COUNT_W{1'b0}};
          under_limit <= 1'b1;
          held_count_q <= {HELD_W{1'b0}};
        end else begin
          if (abort_end) begin
            transfer_count_q <= {COUNT_W{1'b0}};
            under_limit <= 1'b1;
          end else begin
            transfer_count_q <= count_next[COUNT_W-1:0];
            under_limit <= count_next < count_limit;
          end
          held_count_q <= held_count_q + {{(HELD_W - 1) {1'b0}}, held_inc} - {{(HELD_W - 3) {1'b0}}, held_dec};
        end
      end

      assign under_limit_q[gs] = under_limit;
      assign held_any[gs] = (held_count_q != {HELD_W{1'b0}});
      assign back_any[gs] = back_nonempty_q[gs] | (b1_valid_q & (b1_sched_q == gs[MDO_SCHED_W-1:0]));
    end
  endgenerate

  // ---------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_busy
      wire queued = nonempty_q[KIND_SEND*MDO_SCHED_COUNT+gs] | nonempty_q[KIND_RECV*MDO_SCHED_COUNT+gs]
          | nonempty_q[KIND_RDMA*MDO_SCHED_COUNT+gs] | nonempty_q[KIND_COPY*MDO_SCHED_COUNT+gs]
          | nonempty_q[KIND_NOP*MDO_SCHED_COUNT+gs];
      assign dsp_busy[gs] = queued | (r1_valid_q & (r1_sched_q == gs)) | (p1_valid_q & (p1_sched_q == gs))
          | (p2_valid_q & (p2_sched_q == gs)) | held_any[gs] | back_any[gs];
    end
  endgenerate

endmodule
