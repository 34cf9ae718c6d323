// Receive slot lists per schedule

module mdo_recv_list (
    clk,
    rst_n,
    list_read_valid_s1,
    list_read_slot_s1,
    list_valid_s3,
    list_slot_s3,
    list_append_s4,
    list_append_sched_s4,
    list_remove_s4,
    list_visit_s3,
    list_visit_wait,
    abt_aborting,
    walk_valid,
    walk_slot
);

  `include "mdo_limits.vh"

  // link word {live, slot}
  localparam LINK_W = 1 + MDO_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire list_read_valid_s1;
  input wire [MDO_SLOT_W-1:0] list_read_slot_s1;
  input wire list_valid_s3;
  input wire [MDO_SLOT_W-1:0] list_slot_s3;
  input wire list_append_s4;
  input wire [MDO_SCHED_W-1:0] list_append_sched_s4;
  input wire list_remove_s4;
  input wire list_visit_s3;
  input wire list_visit_wait;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire walk_valid;
  output wire [MDO_SLOT_W-1:0] walk_slot;

  // Heads and tails per schedule. The next link of a tail is never read,
  // so an append writes only the old tail's next link and its own previous
  // link, one write to each table.
  reg [MDO_SCHED_COUNT-1:0] live_q;
  reg walk_active_q;
  reg [MDO_SCHED_W-1:0] walk_sched_q;
  reg walk_live_q;
  reg [MDO_SLOT_W-1:0] walk_ptr_q;
  reg [MDO_SLOT_W-1:0] head_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_SLOT_W-1:0] tail_q[0:MDO_SCHED_COUNT-1];

  // A removal reaches the heads, the tails and the walk from flops of
  // stage 5, like the link writes, because the free decision arrives late
  // in stage 4 and would otherwise fan out to every head and tail. Stage 4
  // sees them with that removal applied.
  reg remove_s5;
  reg [MDO_SCHED_COUNT-1:0] remove_head_s5;
  reg [MDO_SCHED_COUNT-1:0] remove_tail_s5;
  reg [MDO_SLOT_W-1:0] remove_slot_s5;
  reg remove_next_live_s5;
  reg [MDO_SLOT_W-1:0] remove_next_s5;
  reg [MDO_SLOT_W-1:0] remove_prev_s5;
  reg [MDO_SCHED_COUNT-1:0] live_s4;
  reg [MDO_SLOT_W-1:0] head_s4[0:MDO_SCHED_COUNT-1];
  reg [MDO_SLOT_W-1:0] tail_s4[0:MDO_SCHED_COUNT-1];
  integer v;

  always @(*) begin
    for (v = 0; v < MDO_SCHED_COUNT; v = v + 1) begin
      live_s4[v] = live_q[v] & ~(remove_s5 & remove_head_s5[v] & remove_tail_s5[v]);
      head_s4[v] = (remove_s5 & remove_head_s5[v]) ? remove_next_s5 : head_q[v];
      tail_s4[v] = (remove_s5 & remove_tail_s5[v]) ? remove_prev_s5 : tail_q[v];
    end
  end

  // Register the operation of stage 4 here, so that no path runs from an
  // input of the list to the walk offer
  reg list_valid_s4;
  reg list_visit_s4;
  reg [MDO_SLOT_W-1:0] list_slot_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_s4 <= 1'b0;
      list_visit_s4 <= 1'b0;
    end else begin
      list_valid_s4 <= list_valid_s3;
      list_visit_s4 <= list_visit_s3;
    end
  end

  always @(posedge clk) begin
    list_slot_s4 <= list_slot_s3;
  end

  wire [LINK_W-1:0] next_read_s4;
  wire [LINK_W-1:0] prev_read_s4;
  reg next_write_s4;
  reg [MDO_SLOT_W-1:0] next_write_addr_s4;
  reg [LINK_W-1:0] next_write_data_s4;
  reg prev_write_s4;
  reg [MDO_SLOT_W-1:0] prev_write_addr_s4;
  reg [LINK_W-1:0] prev_write_data_s4;
  reg next_write_s5;
  reg [MDO_SLOT_W-1:0] next_write_addr_s5;
  reg [LINK_W-1:0] next_write_data_s5;
  reg prev_write_s5;
  reg [MDO_SLOT_W-1:0] prev_write_addr_s5;
  reg [LINK_W-1:0] prev_write_data_s5;

  mdo_recv_table #(
      .WIDTH (LINK_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_next (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_read(list_read_valid_s1),
      .tbl_read_addr(list_read_slot_s1),
      .tbl_write(next_write_s5),
      .tbl_write_addr(next_write_addr_s5),
      .tbl_write_data(next_write_data_s5),
      .tbl_read_data(next_read_s4)
  );

  mdo_recv_table #(
      .WIDTH (LINK_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_prev (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_read(list_read_valid_s1),
      .tbl_read_addr(list_read_slot_s1),
      .tbl_write(prev_write_s5),
      .tbl_write_addr(prev_write_addr_s5),
      .tbl_write_data(prev_write_data_s5),
      .tbl_read_data(prev_read_s4)
  );

  // The link writes of stage 4 reach the tables from the flops of stage 5,
  // so that no table address or enable depends on read data in the same
  // cycle. The table's read for the operation right behind misses that one
  // write, which is forwarded here.
  wire [LINK_W-1:0] next_s4 = (next_write_s5 && (next_write_addr_s5 == list_slot_s4)) ?
      next_write_data_s5 : next_read_s4;
  wire [LINK_W-1:0] prev_s4 = (prev_write_s5 && (prev_write_addr_s5 == list_slot_s4)) ?
      prev_write_data_s5 : prev_read_s4;

  // Links of the slot in stage 4 within its own list. A slot is in at most
  // one list, so the slot is a head or a tail when any live list's head or
  // tail matches it. That keeps the schedule field of the slot word, which
  // arrives late, off the path to the links and the walk.
  reg [MDO_SCHED_COUNT-1:0] head_match;
  reg [MDO_SCHED_COUNT-1:0] tail_match;
  integer m;

  always @(*) begin
    for (m = 0; m < MDO_SCHED_COUNT; m = m + 1) begin
      head_match[m] = live_s4[m] & (head_s4[m] == list_slot_s4);
      tail_match[m] = live_s4[m] & (tail_s4[m] == list_slot_s4);
    end
  end

  wire at_head = |head_match;
  wire at_tail = |tail_match;
  wire next_live = next_s4[LINK_W-1] & ~at_tail;
  wire prev_live = prev_s4[LINK_W-1] & ~at_head;
  wire [MDO_SLOT_W-1:0] next_slot = next_s4[MDO_SLOT_W-1:0];
  wire [MDO_SLOT_W-1:0] prev_slot = prev_s4[MDO_SLOT_W-1:0];

  wire do_append = list_valid_s4 & list_append_s4;
  wire do_remove = list_valid_s4 & list_remove_s4;
  wire append_live = live_s4[list_append_sched_s4];

  // Link writes of stage 4
  always @(*) begin
    next_write_s4 = 1'b0;
    next_write_addr_s4 = tail_s4[list_append_sched_s4];
    next_write_data_s4 = {1'b1, list_slot_s4};
    prev_write_s4 = 1'b0;
    prev_write_addr_s4 = list_slot_s4;
    prev_write_data_s4 = {append_live, tail_s4[list_append_sched_s4]};
    if (do_append) begin
      next_write_s4 = append_live;
      prev_write_s4 = 1'b1;
    end else if (do_remove) begin
      next_write_s4 = prev_live;
      next_write_addr_s4 = prev_slot;
      next_write_data_s4 = {next_live, next_slot};
      prev_write_s4 = next_live;
      prev_write_addr_s4 = next_slot;
      prev_write_data_s4 = {prev_live, prev_slot};
    end
  end

  // Stage 5: register the link writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write_s5 <= 1'b0;
      prev_write_s5 <= 1'b0;
    end else begin
      next_write_s5 <= next_write_s4;
      prev_write_s5 <= prev_write_s4;
    end
  end

  always @(posedge clk) begin
    next_write_addr_s5 <= next_write_addr_s4;
    next_write_data_s5 <= next_write_data_s4;
    prev_write_addr_s5 <= prev_write_addr_s4;
    prev_write_data_s5 <= prev_write_data_s4;
  end

  // Stage 5: register the removal
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remove_s5 <= 1'b0;
    end else begin
      remove_s5 <= do_remove;
    end
  end

  always @(posedge clk) begin
    remove_head_s5 <= head_match;
    remove_tail_s5 <= tail_match;
    remove_slot_s5 <= list_slot_s4;
    remove_next_live_s5 <= next_live;
    remove_next_s5 <= next_slot;
    remove_prev_s5 <= prev_slot;
  end

  // Heads and tails
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {MDO_SCHED_COUNT{1'b0}};
      for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin
        head_q[s] <= {MDO_SLOT_W{1'b0}};
        tail_q[s] <= {MDO_SLOT_W{1'b0}};
      end
    end else begin
      live_q <= live_s4;
      for (s = 0; s < MDO_SCHED_COUNT; s = s + 1) begin
        head_q[s] <= head_s4[s];
        tail_q[s] <= tail_s4[s];
      end
      if (do_append) begin
        live_q[list_append_sched_s4] <= 1'b1;
        tail_q[list_append_sched_s4] <= list_slot_s4;
        if (!append_live) begin
          head_q[list_append_sched_s4] <= list_slot_s4;
        end
      end
    end
  end

  // Abort walk: one pass over an aborting schedule's list at a time, taken
  // in turn among the aborting schedules, with one visit in flight
  reg [MDO_SCHED_COUNT-1:0] aborting_q;
  reg pick_valid_q;
  reg [MDO_SCHED_W-1:0] pick_sched_q;
  reg [MDO_SCHED_W-1:0] pick_sched;
  reg pick_valid;
  integer offset;
  reg [MDO_SCHED_W-1:0] candidate;

  // pick the next aborting schedule with a live list after the walked one
  always @(*) begin
    pick_valid = 1'b0;
    pick_sched = walk_sched_q;
    for (offset = MDO_SCHED_COUNT; offset >= 1; offset = offset - 1) begin
      candidate = walk_sched_q + offset[MDO_SCHED_W-1:0];
      if (aborting_q[candidate] && live_s4[candidate]) begin
        pick_valid = 1'b1;
        pick_sched = candidate;
      end
    end
  end

  // The pick is registered a cycle ahead of the pass it starts, from a copy
  // of the aborting flags. A pick made stale by a list that just emptied
  // starts a pass with nothing to visit, which ends in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q   <= {MDO_SCHED_COUNT{1'b0}};
      pick_valid_q <= 1'b0;
      pick_sched_q <= {MDO_SCHED_W{1'b0}};
    end else begin
      aborting_q   <= abt_aborting;
      pick_valid_q <= pick_valid;
      pick_sched_q <= pick_sched;
    end
  end

  // A removal of the slot that the walk points at moves the walk on to that
  // slot's successor from the stage 5 flops, so the walk also sees the
  // registered removal applied.
  wire removed_walk = remove_s5 & walk_live_q & (remove_slot_s5 == walk_ptr_q);
  wire walk_live_s4 = removed_walk ? remove_next_live_s5 : walk_live_q;
  wire [MDO_SLOT_W-1:0] walk_ptr_s4 = removed_walk ? remove_next_s5 : walk_ptr_q;

  // A visit reaching stage 4 moves the walk on to the visited slot's
  // successor, and offers it in the same cycle. A visit of a slot that the
  // walk has already left by a removal moves nothing.
  wire visit_here = list_valid_s4 & list_visit_s4 & walk_live_s4 & (list_slot_s4 == walk_ptr_s4);
  wire walk_on = walk_active_q & aborting_q[walk_sched_q];
  wire cur_live = visit_here ? next_live : walk_live_s4;
  wire [MDO_SLOT_W-1:0] cur_slot = visit_here ? next_slot : walk_ptr_s4;

  // Offer no slot while a visit is on its way to stage 4. A removal in
  // stage 4 does not reach the offer, so the slot it frees can still be
  // offered in that cycle, and its visit later finds a free slot.
  assign walk_valid = walk_on & cur_live & ~list_visit_wait;
  assign walk_slot  = cur_slot;

  // A new pass starts at the head as stage 4 leaves it in this cycle. A
  // head that stage 4 removes is left by the walk in the next cycle.
  wire start_appended = do_append & (list_append_sched_s4 == pick_sched_q) & ~append_live;
  reg start_live;
  reg [MDO_SLOT_W-1:0] start_slot;

  always @(*) begin
    start_live = live_s4[pick_sched_q];
    start_slot = head_s4[pick_sched_q];
    if (start_appended) begin
      start_live = 1'b1;
      start_slot = list_slot_s4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_sched_q  <= {MDO_SCHED_W{1'b0}};
      walk_live_q   <= 1'b0;
      walk_ptr_q    <= {MDO_SLOT_W{1'b0}};
    end else if (!walk_on || !cur_live) begin
      walk_active_q <= pick_valid_q;
      walk_sched_q  <= pick_sched_q;
      walk_live_q   <= pick_valid_q & start_live;
      walk_ptr_q    <= start_slot;
    end else begin
      walk_ptr_q <= cur_slot;
    end
  end

endmodule
