// Transport interface one-sided transfers

module mdo_xport_rdma (
    clk,
    rst_n,
    rdma_enable,
    dsp_rdma_valid,
    xp_dsp_ready,
    dsp_rdma_desc,
    abt_aborting,
    hq_run_number,
    piece_valid,
    piece_ready,
    piece_write,
    piece_peer,
    piece_sched,
    piece_run,
    piece_context,
    piece_length,
    piece_local_addr,
    piece_remote_addr,
    event_valid,
    event_context,
    event_error,
    forward_valid,
    forward_context,
    mov_wdone_valid,
    mov_wdone_owner,
    mov_wdone_id,
    mov_wdone_error,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    xp_cpl_sched,
    xp_cpl_vertex,
    rdma_busy
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam CONTEXTS = 16;
  localparam CONTEXT_W = 4;
  localparam PENDING_W = 8;
  localparam PIECE_SHIFT = 11;

  input wire clk;
  input wire rst_n;
  input wire rdma_enable;
  input wire dsp_rdma_valid;
  output wire xp_dsp_ready;
  input wire [MDO_DSC_W-1:0] dsp_rdma_desc;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_SCHED_COUNT*MDO_RUN_W-1:0] hq_run_number;
  output reg piece_valid;
  input wire piece_ready;
  output reg piece_write;
  output reg [MDO_PEER_W-1:0] piece_peer;
  output reg [MDO_SCHED_W-1:0] piece_sched;
  output reg [MDO_RUN_W-1:0] piece_run;
  output reg [CONTEXT_W-1:0] piece_context;
  output reg [MDO_LEN_W-1:0] piece_length;
  output reg [63:0] piece_local_addr;
  output reg [63:0] piece_remote_addr;
  input wire event_valid;
  input wire [CONTEXT_W-1:0] event_context;
  input wire event_error;
  input wire forward_valid;
  input wire [CONTEXT_W-1:0] forward_context;
  input wire mov_wdone_valid;
  input wire mov_wdone_owner;
  input wire [MDO_SLOT_W-1:0] mov_wdone_id;
  input wire mov_wdone_error;
  output reg xp_cpl_valid;
  input wire rsv_xp_cpl_ready;
  output reg [MDO_SCHED_W-1:0] xp_cpl_sched;
  output reg [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  output wire [MDO_SCHED_COUNT-1:0] rdma_busy;

  integer i;

  // context table
  reg [CONTEXTS-1:0] used_q;
  reg [CONTEXTS-1:0] error_q;
  reg [CONTEXTS-1:0] reported_q;
  reg [MDO_SCHED_W-1:0] sched_q[0:CONTEXTS-1];
  reg [MDO_VERTEX_W-1:0] vertex_q[0:CONTEXTS-1];
  reg [PENDING_W-1:0] cpl_pending_q[0:CONTEXTS-1];
  reg [PENDING_W-1:0] ack_pending_q[0:CONTEXTS-1];

  // splitter
  reg split_valid_q;
  reg split_write_q;
  reg [CONTEXT_W-1:0] split_context_q;
  reg [MDO_SCHED_W-1:0] split_sched_q;
  reg [MDO_RUN_W-1:0] split_run_q;
  reg [MDO_PEER_W-1:0] split_peer_q;
  reg [MDO_LEN_W-1:0] split_remaining_q;
  reg [63:0] split_local_q;
  reg [63:0] split_remote_q;
  reg [CONTEXT_W-1:0] cpl_context_q;

  // Descriptor intake

  reg free_found;
  reg [CONTEXT_W-1:0] free_context;

  always @(*) begin
    free_found   = 1'b0;
    free_context = {CONTEXT_W{1'b0}};
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (!used_q[i]) begin
        free_found   = 1'b1;
        free_context = i[CONTEXT_W-1:0];
      end
    end
  end

  assign xp_dsp_ready = rdma_enable & !split_valid_q & free_found;
  wire intake = dsp_rdma_valid & xp_dsp_ready;
  wire [MDO_OPC_W-1:0] desc_opcode = dsp_rdma_desc[MDO_DSC_OPCODE_LSB+:MDO_OPC_W];
  wire [MDO_SCHED_W-1:0] desc_sched = dsp_rdma_desc[MDO_DSC_SCHED_LSB+:MDO_SCHED_W];
  wire [MDO_VERTEX_W-1:0] desc_vertex = dsp_rdma_desc[MDO_DSC_VERTEX_LSB+:MDO_VERTEX_W];
  wire [MDO_RUN_W-1:0] desc_run = hq_run_number[desc_sched*MDO_RUN_W+:MDO_RUN_W];

  // Piece split

  // A PUT is one write of its whole length. A GET is cut at every 2 KB
  // boundary of its local address, with the remote address moving along.
  // The addresses and the remaining count always move by the room to the
  // next boundary, which keeps the compare for the last piece off their
  // adders. After the last piece they are loaded afresh.
  wire [PIECE_SHIFT:0] room = (12'd1 << PIECE_SHIFT) - {1'b0, split_local_q[PIECE_SHIFT-1:0]};
  wire [MDO_LEN_W-1:0] split_bytes = {{(MDO_LEN_W - PIECE_SHIFT - 1) {1'b0}}, room};
  wire room_covers = (split_remaining_q <= split_bytes);
  wire split_last = split_write_q | room_covers;
  wire [MDO_LEN_W-1:0] piece_bytes = split_last ? split_remaining_q : split_bytes;
  wire split_stop = split_valid_q & abt_aborting[split_sched_q];
  wire piece_take = piece_valid & piece_ready;
  wire split_load = split_valid_q & !split_stop & (!piece_valid | piece_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
      split_write_q <= 1'b0;
      split_context_q <= {CONTEXT_W{1'b0}};
      split_sched_q <= {MDO_SCHED_W{1'b0}};
      split_run_q <= {MDO_RUN_W{1'b0}};
      split_peer_q <= {MDO_PEER_W{1'b0}};
      split_remaining_q <= {MDO_LEN_W{1'b0}};
      split_local_q <= 64'd0;
      split_remote_q <= 64'd0;
      piece_valid <= 1'b0;
      piece_write <= 1'b0;
      piece_peer <= {MDO_PEER_W{1'b0}};
      piece_sched <= {MDO_SCHED_W{1'b0}};
      piece_run <= {MDO_RUN_W{1'b0}};
      piece_context <= {CONTEXT_W{1'b0}};
      piece_length <= {MDO_LEN_W{1'b0}};
      piece_local_addr <= 64'd0;
      piece_remote_addr <= 64'd0;
    end else begin
      if (intake) begin
        split_valid_q <= 1'b1;
        split_write_q <= (desc_opcode == MDO_OPC_PUT);
        split_context_q <= free_context;
        split_sched_q <= desc_sched;
        split_run_q <= desc_run;
        split_peer_q <= dsp_rdma_desc[MDO_DSC_PEER_LSB+:MDO_PEER_W];
        split_remaining_q <= dsp_rdma_desc[MDO_DSC_LENGTH_LSB+:MDO_LEN_W];
        split_local_q <= dsp_rdma_desc[MDO_DSC_ADDR_A_LSB+:64];
        split_remote_q <= dsp_rdma_desc[MDO_DSC_ADDR_B_LSB+:64];
      end else if (split_stop) begin
        split_valid_q <= 1'b0;
      end else if (split_load) begin
        split_valid_q <= !split_last;
        split_remaining_q <= split_remaining_q - split_bytes;
        split_local_q <= split_local_q + {32'd0, split_bytes};
        split_remote_q <= split_remote_q + {32'd0, split_bytes};
      end
      if (split_load) begin
        piece_valid <= 1'b1;
        piece_write <= split_write_q;
        piece_peer <= split_peer_q;
        piece_sched <= split_sched_q;
        piece_run <= split_run_q;
        piece_context <= split_context_q;
        piece_length <= piece_bytes;
        piece_local_addr <= split_local_q;
        piece_remote_addr <= split_remote_q;
      end else if (piece_take) begin
        piece_valid <= 1'b0;
      end
    end
  end

  // Context accounting

  // A context counts its pieces without a completion and its forwarded
  // responses without a write acknowledgment. It is done when both are zero
  // and no piece of it is left to issue. Timed-out pieces count as completed
  // here, and their late completions never reach this block.
  reg [CONTEXTS-1:0] issuing;
  reg [CONTEXTS-1:0] finished;
  reg [CONTEXTS-1:0] silent;
  reg report_found;
  reg [CONTEXT_W-1:0] report_context;

  // Count a piece against its context a cycle after it is taken, from
  // registers, and keep the context issuing meanwhile. The take follows the
  // issue arbiter, which the unit's inputs reach.
  reg taken_q;
  reg [CONTEXT_W-1:0] taken_context_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      taken_context_q <= {CONTEXT_W{1'b0}};
    end else begin
      taken_q <= piece_take;
      taken_context_q <= piece_context;
    end
  end

  // Count a forwarded response a cycle after the receive data path keeps
  // it, from registers, and keep its context from finishing meanwhile.
  reg forwarded_q;
  reg [CONTEXT_W-1:0] forwarded_context_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forwarded_q <= 1'b0;
      forwarded_context_q <= {CONTEXT_W{1'b0}};
    end else begin
      forwarded_q <= forward_valid;
      forwarded_context_q <= forward_context;
    end
  end

  // Judge a finished context silent from a registered copy of the aborting
  // flags. A context that finishes in the first cycle of an abort can still
  // report, and the resolver drops that completion as it drops any other of
  // an aborting schedule.
  reg [MDO_SCHED_COUNT-1:0] aborting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      aborting_q <= abt_aborting;
    end
  end

  wire ack_valid = mov_wdone_valid & mov_wdone_owner;
  wire [CONTEXT_W-1:0] ack_context = mov_wdone_id[CONTEXT_W-1:0];
  wire cpl_take = xp_cpl_valid & rsv_xp_cpl_ready;
  wire cpl_load = !xp_cpl_valid | rsv_xp_cpl_ready;

  always @(*) begin
    report_found   = 1'b0;
    report_context = {CONTEXT_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      issuing[i] = (split_valid_q & (split_context_q == i[CONTEXT_W-1:0])) |
          (piece_valid & (piece_context == i[CONTEXT_W-1:0])) |
          (taken_q & (taken_context_q == i[CONTEXT_W-1:0])) |
          (forwarded_q & (forwarded_context_q == i[CONTEXT_W-1:0]));
      finished[i] = used_q[i] & !reported_q[i] & !issuing[i] &
          (cpl_pending_q[i] == {PENDING_W{1'b0}}) & (ack_pending_q[i] == {PENDING_W{1'b0}});
      silent[i] = error_q[i] | aborting_q[sched_q[i]];
    end
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (finished[i] && !silent[i]) begin
        report_found   = 1'b1;
        report_context = i[CONTEXT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {CONTEXTS{1'b0}};
      error_q <= {CONTEXTS{1'b0}};
      reported_q <= {CONTEXTS{1'b0}};
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        cpl_pending_q[i] <= {PENDING_W{1'b0}};
        ack_pending_q[i] <= {PENDING_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        cpl_pending_q[i] <= cpl_pending_q[i] +
            {{(PENDING_W - 1) {1'b0}}, taken_q && (taken_context_q == i[CONTEXT_W-1:0])} -
            {{(PENDING_W - 1) {1'b0}}, event_valid && (event_context == i[CONTEXT_W-1:0])};
        ack_pending_q[i] <= ack_pending_q[i] +
            {{(PENDING_W - 1) {1'b0}}, forwarded_q && (forwarded_context_q == i[CONTEXT_W-1:0])} -
            {{(PENDING_W - 1) {1'b0}}, ack_valid && (ack_context == i[CONTEXT_W-1:0])};
        if ((event_valid && event_error && event_context == i[CONTEXT_W-1:0]) ||
            (ack_valid && mov_wdone_error && ack_context == i[CONTEXT_W-1:0]) ||
            (split_stop && split_context_q == i[CONTEXT_W-1:0])) begin
          error_q[i] <= 1'b1;
        end
        if (finished[i] && silent[i]) begin
          used_q[i] <= 1'b0;
        end
      end
      if (cpl_take) begin
        used_q[cpl_context_q] <= 1'b0;
        reported_q[cpl_context_q] <= 1'b0;
      end
      if (cpl_load && report_found) begin
        reported_q[report_context] <= 1'b1;
      end
      if (intake) begin
        used_q[free_context]  <= 1'b1;
        error_q[free_context] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (intake) begin
      sched_q[free_context]  <= desc_sched;
      vertex_q[free_context] <= desc_vertex;
    end
  end

  // Vertex completion

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_cpl_valid  <= 1'b0;
      xp_cpl_sched  <= {MDO_SCHED_W{1'b0}};
      xp_cpl_vertex <= {MDO_VERTEX_W{1'b0}};
      cpl_context_q <= {CONTEXT_W{1'b0}};
    end else if (cpl_load) begin
      xp_cpl_valid  <= report_found;
      xp_cpl_sched  <= sched_q[report_context];
      xp_cpl_vertex <= vertex_q[report_context];
      cpl_context_q <= report_context;
    end
  end

  // busy per schedule
  genvar gs;
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_busy
      reg hit;
      always @(*) begin
        hit = 1'b0;
        for (i = 0; i < CONTEXTS; i = i + 1) begin
          hit = hit | (used_q[i] & (sched_q[i] == gs[MDO_SCHED_W-1:0]));
        end
      end
      assign rdma_busy[gs] = hit;
    end
  endgenerate

  wire unused_rdma = |mov_wdone_id[MDO_SLOT_W-1:CONTEXT_W] | |dsp_rdma_desc;

endmodule
