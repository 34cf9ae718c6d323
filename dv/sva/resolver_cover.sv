// Dependency resolver cover points

module resolver_cover (
    clk,
    rst_n,
    ldr_sched_wr_valid,
    ldr_sched_wr_handle,
    ldr_vtx_wr_valid,
    ldr_vtx_wr_edge_count,
    rsv_rewrite_valid,
    ldr_rewrite_ready,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    mov_cpl_valid,
    rsv_mov_cpl_ready,
    rsv_release_valid,
    rsv_release_sched,
    rsv_arrival_count_q,
    abt_aborting
);

  `include "mdo_limits.vh"

  input logic clk;
  input logic rst_n;
  input logic ldr_sched_wr_valid;
  input logic [MDO_SCHED_W-1:0] ldr_sched_wr_handle;
  input logic ldr_vtx_wr_valid;
  input logic [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  input logic rsv_rewrite_valid;
  input logic ldr_rewrite_ready;
  input logic hq_run_valid;
  input logic rsv_run_ready;
  input logic [MDO_SCHED_W-1:0] hq_run_handle;
  input logic rsv_run_done_valid;
  input logic dsp_cpl_valid;
  input logic rsv_dsp_cpl_ready;
  input logic snd_cpl_valid;
  input logic rsv_snd_cpl_ready;
  input logic rcv_cpl_valid;
  input logic rsv_rcv_cpl_ready;
  input logic xp_cpl_valid;
  input logic rsv_xp_cpl_ready;
  input logic mov_cpl_valid;
  input logic rsv_mov_cpl_ready;
  input logic rsv_release_valid;
  input logic [MDO_SCHED_W-1:0] rsv_release_sched;
  input logic [2:0] rsv_arrival_count_q;
  input logic [MDO_SCHED_COUNT-1:0] abt_aborting;

  localparam int WIDE_FANOUT = 4096;
  localparam int WALK_GAP = 16;

  wire [4:0] cpl_takes = {
    dsp_cpl_valid && rsv_dsp_cpl_ready,
    snd_cpl_valid && rsv_snd_cpl_ready,
    rcv_cpl_valid && rsv_rcv_cpl_ready,
    xp_cpl_valid && rsv_xp_cpl_ready,
    mov_cpl_valid && rsv_mov_cpl_ready
  };
  wire [2:0] cpl_count = $countones(cpl_takes);
  wire [2:0] cpl_offered = $countones(
      {dsp_cpl_valid, snd_cpl_valid, rcv_cpl_valid, xp_cpl_valid, mov_cpl_valid}
  );

  // Note the schedules that have run since their load
  wire run_take = hq_run_valid && rsv_run_ready;
  logic [MDO_SCHED_COUNT-1:0] ran_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_q <= '0;
    end else begin
      if (ldr_sched_wr_valid) ran_q[ldr_sched_wr_handle] <= 1'b0;
      if (run_take) ran_q[hq_run_handle] <= 1'b1;
    end
  end

  // Count a burst of releases of one schedule
  logic [15:0] walk_count_q;
  logic [4:0] walk_idle_q;
  logic [MDO_SCHED_W-1:0] walk_sched_q;
  logic release_seen_q;
  logic [MDO_SCHED_COUNT-1:0] aborting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborting_q <= '0;
    else aborting_q <= abt_aborting;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= '0;
      walk_idle_q <= '0;
      walk_sched_q <= '0;
      release_seen_q <= 1'b0;
    end else if (rsv_release_valid) begin
      walk_idle_q <= '0;
      walk_sched_q <= rsv_release_sched;
      release_seen_q <= 1'b1;
      if (walk_count_q != 0 && rsv_release_sched != walk_sched_q) walk_count_q <= 16'd1;
      else if (walk_count_q != 16'hFFFF) walk_count_q <= walk_count_q + 16'd1;
    end else if (walk_idle_q == WALK_GAP[4:0]) begin
      walk_count_q <= '0;
    end else begin
      walk_idle_q <= walk_idle_q + 5'd1;
    end
  end

  // vertex table
  c_vertex_no_successor :
  cover property (@(posedge clk) disable iff (!rst_n) ldr_vtx_wr_valid && ldr_vtx_wr_edge_count == '0);
  c_vertex_4096_successors :
  cover property (@(posedge clk) disable iff (!rst_n)
      ldr_vtx_wr_valid && ldr_vtx_wr_edge_count == WIDE_FANOUT[MDO_ECOUNT_W-1:0]);

  // releases
  c_release_walk_4096 :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsv_release_valid && walk_count_q == WIDE_FANOUT[15:0] - 16'd1);
  c_release_other_schedule :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsv_release_valid && release_seen_q && rsv_release_sched != walk_sched_q && walk_idle_q == '0);
  c_abort_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_count_q != '0 && abt_aborting[walk_sched_q] && !aborting_q[walk_sched_q]);

  // completions
  c_two_completions_offered :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_offered >= 3'd2);
  c_three_completions_offered :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_offered >= 3'd3);
  c_completion_beside_run :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_count != '0 && run_take);
  c_arrival_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_arrival_count_q == 3'd4 && cpl_offered != '0);

  // runs
  c_rerun :
  cover property (@(posedge clk) disable iff (!rst_n) run_take && ran_q[hq_run_handle]);
  c_epoch_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_rewrite_valid && ldr_rewrite_ready);
  c_run_done :
  cover property (@(posedge clk) disable iff (!rst_n) rsv_run_done_valid);

endmodule

bind mdo_resolver resolver_cover u_resolver_cover (.*);

module resolver_cplq_cover (
    input logic clk,
    input logic rst_n,
    input logic bypass,
    input logic to_ram,
    input logic rd_issue,
    input logic ram_any,
    input logic refill_room,
    input logic cplq_wr_bank_q,
    input logic cplq_rd_bank_q,
    input logic [3:0] cplq_head_count_q,
    input logic cplq_dq_enable
);

  // spans through the RAM, and a read that gives way to a write
  c_span_to_ram :
  cover property (@(posedge clk) disable iff (!rst_n) to_ram);
  c_read_gives_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_any && refill_room && to_ram && cplq_wr_bank_q == cplq_rd_bank_q);
  c_head_full :
  cover property (@(posedge clk) disable iff (!rst_n) cplq_head_count_q == 4'd8 && !cplq_dq_enable);
  c_span_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

endmodule

bind mdo_resolver_cplq resolver_cplq_cover u_resolver_cplq_cover (.*);
