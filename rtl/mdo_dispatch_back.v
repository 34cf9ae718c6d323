// Dispatcher hand-back stacks

module mdo_dispatch_back #(
    parameter RUN_W = 4
) (
    clk,
    rst_n,
    bck_in_valid,
    bck_in_sched,
    bck_in_entry,
    bck_run,
    bck_aborting,
    bck_pop,
    bck_refill,
    bck_refill_sched,
    bck_b1_valid,
    bck_b1_sched,
    bck_b1_at,
    bck_take,
    bck_b2_push,
    bck_refill_read,
    bck_top_valid,
    bck_pending,
    bck_top
);

  `include "mdo_limits.vh"

  localparam ENTRY_W = RUN_W + MDO_VERTEX_W;
  localparam LINK_W = 1 + ENTRY_W;
  localparam GROUP_W = 11;

  input wire clk;
  input wire rst_n;
  input wire bck_in_valid;
  input wire [MDO_SCHED_W-1:0] bck_in_sched;
  input wire [ENTRY_W-1:0] bck_in_entry;
  input wire [MDO_SCHED_COUNT*RUN_W-1:0] bck_run;
  input wire [MDO_SCHED_COUNT-1:0] bck_aborting;
  input wire [MDO_SCHED_COUNT-1:0] bck_pop;
  input wire bck_refill;
  input wire [MDO_SCHED_W-1:0] bck_refill_sched;
  output wire bck_b1_valid;
  output wire [MDO_SCHED_W-1:0] bck_b1_sched;
  output wire [MDO_SCHED_COUNT-1:0] bck_b1_at;
  output wire bck_take;
  output wire bck_b2_push;
  output wire bck_refill_read;
  output wire [MDO_SCHED_COUNT-1:0] bck_top_valid;
  output wire [MDO_SCHED_COUNT-1:0] bck_pending;
  output wire [MDO_SCHED_COUNT*ENTRY_W-1:0] bck_top;

  integer i;
  genvar gs;

  // A hand-back is pushed on its schedule's stack in the cycle after it
  // arrives, whatever else happens, so it needs no buffer and no ready.
  // The top two entries of each stack sit in flops and the rest in the
  // back link RAM. A pop takes the top at once and refills the second
  // entry from the RAM three cycles later; a push in between supplies the
  // second entry itself, and the refill is then ignored.
  reg b1_valid_q;
  reg [MDO_SCHED_W-1:0] b1_sched_q;
  reg [MDO_SCHED_COUNT-1:0] b1_at_q;
  reg [ENTRY_W-1:0] b1_entry_q;
  reg [LINK_W-1:0] link_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b1_at_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      b1_valid_q <= bck_in_valid;
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        b1_at_q[i] <= bck_in_valid & (bck_in_sched == i[MDO_SCHED_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (bck_in_valid) begin
      b1_sched_q <= bck_in_sched;
      b1_entry_q <= bck_in_entry;
    end
  end

  wire b1_take = b1_valid_q & !bck_aborting[b1_sched_q]
      & (b1_entry_q[MDO_VERTEX_W+:RUN_W] == bck_run[b1_sched_q*RUN_W+:RUN_W]);

  // The pop of P1 comes as a one-hot of its schedule, and a pop across an
  // abort is dropped.
  wire [MDO_SCHED_COUNT-1:0] pop_at = bck_pop & ~bck_aborting;
  wire [MDO_SCHED_COUNT-1:0] below_valid;
  wire [MDO_SCHED_COUNT-1:0] mid_valid;
  wire [MDO_SCHED_COUNT*ENTRY_W-1:0] below_flat;
  wire [MDO_SCHED_COUNT*ENTRY_W-1:0] mid_flat;

  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_back
      reg top_valid_q;
      reg below_valid_q;
      reg pending_q;
      reg [ENTRY_W-1:0] top_q;
      reg [ENTRY_W-1:0] below_q;

      wire push = b1_take & b1_at_q[gs];
      wire pop = pop_at[gs];
      wire refill = bck_refill & (bck_refill_sched == gs[MDO_SCHED_W-1:0]) & pending_q;

      // the top as a push in this cycle finds it, after a pop in this cycle
      wire mid_here = pop ? below_valid_q : top_valid_q;
      wire [ENTRY_W-1:0] mid = pop ? below_q : top_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          top_valid_q   <= 1'b0;
          below_valid_q <= 1'b0;
          pending_q     <= 1'b0;
        end else if (bck_aborting[gs]) begin
          top_valid_q   <= 1'b0;
          below_valid_q <= 1'b0;
          pending_q     <= 1'b0;
        end else if (push) begin
          top_valid_q   <= 1'b1;
          below_valid_q <= mid_here;
          pending_q     <= 1'b0;
        end else if (pop) begin
          top_valid_q   <= below_valid_q;
          below_valid_q <= 1'b0;
          pending_q     <= below_valid_q;
        end else if (refill) begin
          below_valid_q <= link_q[ENTRY_W];
          pending_q     <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          top_q   <= b1_entry_q;
          below_q <= mid;
        end else if (pop) begin
          top_q <= below_q;
        end else if (refill) begin
          below_q <= link_q[ENTRY_W-1:0];
        end
      end

      assign bck_top_valid[gs] = top_valid_q;
      assign below_valid[gs] = below_valid_q;
      assign bck_pending[gs] = pending_q;
      assign mid_valid[gs] = mid_here;
      assign bck_top[gs*ENTRY_W+:ENTRY_W] = top_q;
      assign below_flat[gs*ENTRY_W+:ENTRY_W] = below_q;
      assign mid_flat[gs*ENTRY_W+:ENTRY_W] = mid;
    end
  endgenerate

  // The push writes its link word two cycles after B1. A pick from a stack
  // waits while B1 holds a hand-back, which keeps the refill read of that
  // pick and the write of this hand-back on different cycles of the single
  // port. The receive queue of the schedule in B1 waits as well, so that
  // the hand-back goes out first.
  reg b2_push_q;
  reg [MDO_VERTEX_W-1:0] b2_vertex_q;
  reg [LINK_W-1:0] b2_link_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_push_q <= 1'b0;
    end else begin
      b2_push_q <= b1_take;
    end
  end

  // select the stack entries of B1 and of the pop by their one-hots
  reg [LINK_W-1:0] b1_link;
  reg [MDO_VERTEX_W-1:0] below_vertex;

  always @(*) begin
    b1_link = {LINK_W{1'b0}};
    below_vertex = {MDO_VERTEX_W{1'b0}};
    for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
      b1_link = b1_link | ({LINK_W{b1_at_q[i]}} & {mid_valid[i], mid_flat[i*ENTRY_W+:ENTRY_W]});
      below_vertex = below_vertex | ({MDO_VERTEX_W{pop_at[i]}} & below_flat[i*ENTRY_W+:MDO_VERTEX_W]);
    end
  end

  always @(posedge clk) begin
    if (b1_take) begin
      b2_vertex_q <= b1_entry_q[MDO_VERTEX_W-1:0];
      b2_link_q   <= b1_link;
    end
  end

  // The back link RAM is split into groups of one macro, each with its own
  // port flops, and takes its request a cycle ahead. Its word arrives with
  // the pop in P4.
  wire refill_read = |(pop_at & below_valid);
  wire [LINK_W-1:0] link_rdata;

  mdo_dispatch_ram #(
      .WIDTH  (LINK_W),
      .DEPTH  (MDO_VERTEX_PHYS),
      .ADDR_W (MDO_VERTEX_W),
      .GROUP_W(GROUP_W)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .grp_en(b2_push_q | refill_read),
      .grp_we(b2_push_q),
      .grp_addr(b2_push_q ? b2_vertex_q : below_vertex),
      .grp_wdata(b2_link_q),
      .grp_rdata(link_rdata)
  );

  always @(posedge clk) begin
    link_q <= link_rdata;
  end

  assign bck_b1_valid = b1_valid_q;
  assign bck_b1_sched = b1_sched_q;
  assign bck_b1_at = b1_at_q;
  assign bck_take = b1_take;
  assign bck_b2_push = b2_push_q;
  assign bck_refill_read = refill_read;

endmodule
