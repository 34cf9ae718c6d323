// Send slot ownership harness of the whole engine

`include "mdo_limits.vh"
`include "mdo_formats.vh"
`include "mdo_msg.vh"

module mdo_send_formal (
    input logic clk,
    input logic [MDO_INCARNATION_W-1:0] incarnation,
    input logic dsp_valid,
    input logic [MDO_DSC_W-1:0] dsp_desc,
    input logic msg_valid,
    input logic [MDO_CTL_DATA_W-1:0] msg_data,
    input logic [MDO_PEER_W-1:0] msg_peer,
    input logic ctl_ready,
    input logic cpl_ready,
    input logic [MDO_SCHED_COUNT-1:0] aborting,
    input logic [MDO_SCHED_COUNT*MDO_RUN_W-1:0] run_number
);

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic init_done;
  logic dsp_ready;
  logic msg_ready;
  logic ctl_valid;
  logic [MDO_PEER_W-1:0] ctl_peer;
  logic [MDO_SCHED_W-1:0] ctl_sched;
  logic [MDO_CTL_DATA_W-1:0] ctl_data;
  logic [MDO_RUN_W-1:0] ctl_run;
  logic cpl_valid;
  logic [MDO_SCHED_W-1:0] cpl_sched;
  logic [MDO_VERTEX_W-1:0] cpl_vertex;
  logic [MDO_SCHED_COUNT-1:0] busy;
  logic abort_valid;
  logic [MDO_SCHED_W-1:0] abort_sched;
  logic [MDO_ERR_W-1:0] abort_error;
  logic count_stale;
  logic count_unmatched;

  mdo_send u_send (
      .clk(clk),
      .rst_n(rst_n),
      .csr_incarnation(incarnation),
      .snd_init_done(init_done),
      .dsp_snd_valid(dsp_valid),
      .snd_dsp_ready(dsp_ready),
      .dsp_snd_desc(dsp_desc),
      .xp_snd_msg_valid(msg_valid),
      .snd_msg_ready(msg_ready),
      .xp_snd_msg_data(msg_data),
      .xp_snd_msg_peer(msg_peer),
      .snd_ctl_valid(ctl_valid),
      .xp_snd_ctl_ready(ctl_ready),
      .snd_ctl_peer(ctl_peer),
      .snd_ctl_sched(ctl_sched),
      .snd_ctl_data(ctl_data),
      .snd_ctl_run(ctl_run),
      .snd_cpl_valid(cpl_valid),
      .rsv_snd_cpl_ready(cpl_ready),
      .snd_cpl_sched(cpl_sched),
      .snd_cpl_vertex(cpl_vertex),
      .abt_aborting(aborting),
      .hq_run_number(run_number),
      .snd_busy(busy),
      .snd_abort_valid(abort_valid),
      .snd_abort_sched(abort_sched),
      .snd_abort_error(abort_error),
      .snd_cnt_stale(count_stale),
      .snd_cnt_unmatched(count_unmatched)
  );

  // Requests and messages are free once reset has ended, and each port
  // holds its request unchanged until it is taken.
  always_comb assume (rst_n || !(dsp_valid || msg_valid));

  logic dsp_wait_q = 1'b0;
  logic msg_wait_q = 1'b0;
  logic [MDO_DSC_W-1:0] dsp_desc_q;
  logic [MDO_CTL_DATA_W-1:0] msg_data_q;
  logic [MDO_PEER_W-1:0] msg_peer_q;

  always_ff @(posedge clk) begin
    dsp_wait_q <= rst_n && dsp_valid && !dsp_ready;
    msg_wait_q <= rst_n && msg_valid && !msg_ready;
    dsp_desc_q <= dsp_desc;
    msg_data_q <= msg_data;
    msg_peer_q <= msg_peer;
  end

  always_comb begin
    if (dsp_wait_q) assume (dsp_valid && dsp_desc == dsp_desc_q);
    if (msg_wait_q) assume (msg_valid && msg_data == msg_data_q && msg_peer == msg_peer_q);
  end

  // free slot stack as the engine drives it
  wire pop = u_send.iss_pop;
  wire push = u_send.stack_push;
  wire [MDO_SLOT_W-1:0] push_slot = u_send.stack_push_slot;
  wire [MDO_SLOT_W-1:0] pop_slot = u_send.stack_top;
  wire [MDO_SLOT_W:0] count = u_send.stack_count_q;
  wire sweep = u_send.init_active_q;

  // The issue stage takes the popped slot in the cycle of the pop, and it is
  // held until the engine frees it.
  logic [MDO_SLOT_COUNT-1:0] held;
  logic [MDO_SLOT_W:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      owned <= '0;
    end else begin
      if (pop) held[pop_slot] <= 1'b1;
      if (push) held[push_slot] <= 1'b0;
      owned <= owned + pop - push;
    end
  end

  // Copies of one slot in the stack: the RAM entries below the stored count
  // (with a write on its way taken as done), the top, and a refill on its way.
  function automatic int copies(input int slot);
    int found = 0;
    for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
      if (i < u_send.u_free_stack.stored_count_q) begin
        if (u_send.u_free_stack.ram_en_q && u_send.u_free_stack.ram_we_q
            && u_send.u_free_stack.ram_addr_q == i) begin
          if (u_send.u_free_stack.ram_wdata_q == slot) found++;
        end else if (u_send.u_free_stack.u_ram.mem[i] == slot) begin
          found++;
        end
      end
    end
    if (u_send.u_free_stack.top_valid_q && pop_slot == slot) found++;
    if (u_send.u_free_stack.read_q
        && u_send.u_free_stack.u_ram.mem[u_send.u_free_stack.ram_addr_q] == slot) found++;
    if (u_send.u_free_stack.fill_q && u_send.u_free_stack.ram_rdata == slot) found++;
    return found;
  endfunction

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a slot is given out only from the top of the stack, never while it is held
      if (pop) assert (u_send.u_free_stack.top_valid_q && !held[pop_slot]);

      // a free returns a held slot, alone and never in the cycle of a pop
      if (push) assert (held[push_slot] && copies(push_slot) == 0);
      if (push) assert (!pop);
      assert (!(u_send.dr_free_valid && u_send.cm_free_valid));
      if (sweep) assert (!pop && !push);

      // every slot is held or in the stack, exactly once
      if (!sweep) assert (count + owned == MDO_SLOT_COUNT);
      for (int s = 0; s < MDO_SLOT_COUNT; s++) begin
        if (!sweep) assert (held[s] + copies(s) == 1);
      end
    end
  end

endmodule
