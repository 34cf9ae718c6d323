// Send free slot ownership proof harness

`include "mdo_limits.vh"

module mdo_send_stack_formal (
    input logic clk,
    input logic pop,
    input logic push,
    input logic [MDO_SLOT_W-1:0] push_slot
);

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // clearing sweep, as the engine runs it after reset
  logic init_active;
  logic [MDO_SLOT_W-1:0] init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_index  <= '0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_index == MDO_SLOT_COUNT[MDO_SLOT_W-1:0] - 1'b1) init_active <= 1'b0;
    end
  end

  logic [MDO_SLOT_W-1:0] pop_slot;
  logic [  MDO_SLOT_W:0] count;

  mdo_send_stack u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .stk_init_active(init_active),
      .stk_init_index(init_index),
      .stk_pop(pop),
      .stk_pop_slot(pop_slot),
      .stk_push(push),
      .stk_push_slot(push_slot),
      .stk_count(count)
  );

  // One watched slot, any one
  logic [31:0] free_slot;
  wire [MDO_SLOT_W-1:0] slot = free_slot[MDO_SLOT_W-1:0];

  mdo_formal_const u_slot (.value(free_slot));

  // The owner takes the popped slot in the cycle of the pop.
  logic held;
  logic [MDO_SLOT_W:0] owned;
  logic [1:0] since_pop;

  wire taken_watched = pop && pop_slot == slot;
  wire pushed_watched = push && push_slot == slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      owned <= '0;
      since_pop <= 2'd3;
    end else begin
      if (taken_watched) held <= 1'b1;
      else if (pushed_watched) held <= 1'b0;
      owned <= owned + pop - push;
      if (pop) since_pop <= 2'd0;
      else if (since_pop != 2'd3) since_pop <= since_pop + 1'b1;
    end
  end

  // The engine pops and pushes only after its sweep, pops only a stack that
  // is not empty and at most once in four cycles, never pops and pushes in
  // one cycle, and pushes only a slot that it holds.
  always_comb begin
    assume (rst_n && !init_active || !(push || pop));
    if (pop) assume (count != '0);
    if (pop) assume (since_pop == 2'd3);
    if (pop) assume (!push);
    if (push) assume (owned != '0);
    if (pushed_watched) assume (held);
  end

  // Copies of the watched slot in the stack: the RAM entries below the
  // stored count (with a write on its way taken as done), the top, and a
  // refill on its way.
  wire writing = u_stack.ram_en_q && u_stack.ram_we_q;
  logic [MDO_SLOT_W+2:0] in_stack;

  always_comb begin
    in_stack = '0;
    for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
      if (i < u_stack.stored_count_q) begin
        if (writing && u_stack.ram_addr_q == i) begin
          if (u_stack.ram_wdata_q == slot) in_stack++;
        end else if (u_stack.u_ram.mem[i] == slot) begin
          in_stack++;
        end
      end
    end
    if (u_stack.top_valid_q && pop_slot == slot) in_stack++;
    if (u_stack.read_q && u_stack.u_ram.mem[u_stack.ram_addr_q] == slot) in_stack++;
    if (u_stack.fill_q && u_stack.ram_rdata == slot) in_stack++;
  end

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a slot is given out only from the top and while it is not held
      if (pop) assert (u_stack.top_valid_q);
      if (taken_watched) assert (!held);

      // every slot is held or in the stack, exactly once
      if (!init_active) assert (held + in_stack == 1);
      if (!init_active) assert (count + owned == MDO_SLOT_COUNT);
      assert (count <= MDO_SLOT_COUNT);
    end
  end

  // Invariants for the induction step. The sweep writes slot i at address i
  // a cycle late and nothing is taken while it runs. After it, the count
  // covers the RAM, the top and a refill, and a refill runs only in the two
  // cycles after a pop.
  always_comb begin
    if (rst_n) begin
      if (init_active) begin
        assert (count == (init_index == '0 ? '0 : MDO_SLOT_COUNT));
        assert (owned == '0);
        assert (!held);
        assert (!u_stack.read_q && !u_stack.fill_q);
        if (init_index != '0) begin
          assert (u_stack.stored_count_q == init_index - 1'b1);
          assert (writing && u_stack.ram_addr_q == init_index - 1'b1);
          assert (u_stack.ram_wdata_q == init_index - 1'b1);
          assert (u_stack.top_valid_q && !u_stack.top_from_ram_q);
        end
        for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
          if (i + 1 < init_index) assert (u_stack.u_ram.mem[i] == i[MDO_SLOT_W-1:0]);
        end
      end else begin
        assert (init_index == '0);
        assert (u_stack.stored_some_q == (u_stack.stored_count_q != '0));
        assert (32'(count) == 32'(u_stack.stored_count_q) + u_stack.top_valid_q + u_stack.read_q
                + u_stack.fill_q);
        if (u_stack.read_q) assert (since_pop == 2'd0 && !u_stack.top_valid_q);
        if (u_stack.fill_q) assert (since_pop == 2'd1 && !u_stack.top_valid_q);
        if (u_stack.read_q) assert (u_stack.ram_en_q && !u_stack.ram_we_q);
        if (u_stack.read_q) assert (u_stack.ram_addr_q == u_stack.stored_count_q[MDO_SLOT_W-1:0]);
        if (u_stack.ram_en_q && !u_stack.ram_we_q) assert (u_stack.read_q);
        if (!u_stack.top_valid_q && !u_stack.read_q && !u_stack.fill_q) assert (u_stack.stored_count_q == '0);
      end
    end
  end

endmodule
