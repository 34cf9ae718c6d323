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

  // The owner takes the popped slot in the cycle after the pop.
  logic taken;
  logic held;
  logic [MDO_SLOT_W:0] owned;

  wire taken_watched = taken && pop_slot == slot;
  wire pushed_watched = push && push_slot == slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
      held  <= 1'b0;
      owned <= '0;
    end else begin
      taken <= pop;
      if (taken_watched) held <= 1'b1;
      else if (pushed_watched) held <= 1'b0;
      owned <= owned + pop - push;
    end
  end

  // The engine pops and pushes only after its sweep, pops only a stack that
  // is not empty, never pops and pushes in one cycle, and pushes only a slot
  // that it holds.
  always_comb begin
    assume (rst_n && !init_active || !(push || pop));
    if (pop) assume (count != '0);
    if (pop) assume (!push);
    if (push) assume (owned != '0);
    if (pushed_watched) assume (held);
  end

  // copies of the watched slot in the stack
  logic [MDO_SLOT_W+1:0] in_stack;

  always_comb begin
    in_stack = '0;
    for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
      if (i < count && u_stack.u_ram.mem[i] == slot) in_stack++;
    end
  end

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a slot is given out only while it is in the stack and not held
      if (taken_watched) assert (!held && in_stack == 0);

      // every slot is held, on its way out or in the stack, exactly once
      if (!init_active) assert (held + taken_watched + in_stack == 1);
      if (!init_active) assert (count + owned == MDO_SLOT_COUNT);
      assert (count <= MDO_SLOT_COUNT);
    end
  end

  // Invariants for the induction step: the sweep writes slot i at address i
  // and nothing is taken while it runs.
  always_comb begin
    if (rst_n) begin
      if (init_active) begin
        assert (count == (init_index == '0 ? '0 : MDO_SLOT_COUNT));
        assert (owned == '0);
        assert (!held);
        assert (!taken);
        for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
          if (i < init_index) assert (u_stack.u_ram.mem[i] == i[MDO_SLOT_W-1:0]);
        end
      end else begin
        assert (init_index == '0);
      end
    end
  end

endmodule
