// Receive free slot ownership proof harness

`include "mdo_limits.vh"

module mdo_recv_stack_formal (
    input logic clk,
    input logic push,
    input logic [MDO_SLOT_W-1:0] push_slot,
    input logic pop
);

  localparam CACHE_DEPTH = 8;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic init_done;
  logic top_valid;
  logic [MDO_SLOT_W-1:0] top_slot;
  logic [MDO_SLOT_W:0] count;

  mdo_recv_stack u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .stk_init_done(init_done),
      .stk_push(push),
      .stk_push_slot(push_slot),
      .stk_top_valid(top_valid),
      .stk_top_slot(top_slot),
      .stk_pop(pop),
      .stk_count(count)
  );

  // One watched slot, any one
  logic [31:0] free_slot;
  wire [MDO_SLOT_W-1:0] slot = free_slot[MDO_SLOT_W-1:0];

  mdo_formal_const u_slot (.value(free_slot));

  wire popped = pop && top_slot == slot;
  wire pushed = push && push_slot == slot;

  // Slots held by the owner, the watched one and the count
  logic held;
  logic [MDO_SLOT_W:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      owned <= '0;
    end else begin
      if (popped) held <= 1'b1;
      else if (pushed) held <= 1'b0;
      owned <= owned + pop - push;
    end
  end

  // The owner pops only a valid top, and pushes only a slot that it holds,
  // never the one it pops in the same cycle.
  always_comb begin
    assume (rst_n || !(push || pop));
    if (pop) assume (top_valid);
    if (push) assume (owned != '0);
    if (pushed) assume (held);
    if (push && pop) assume (push_slot != top_slot);
  end

  // RAM contents with the write still in its register
  wire write_pending = u_stack.ram_en_q && u_stack.ram_we_q;

  function automatic logic [MDO_SLOT_W-1:0] ram_word(input int index);
    if (write_pending && u_stack.ram_addr_q == index) return u_stack.ram_wdata_q;
    return u_stack.u_ram.mem[index];
  endfunction

  // Copies of the watched slot in the flop ring and in the RAM. RAM words
  // above the RAM count still belong to the stack while their fills are in
  // flight.
  wire [MDO_SLOT_W+1:0] ram_live = u_stack.ram_count_q + u_stack.fills_q;
  logic [3:0] in_ring;
  logic [MDO_SLOT_W+1:0] in_ram;

  always_comb begin
    in_ring = '0;
    for (int k = 0; k < CACHE_DEPTH; k++) begin
      if (k < u_stack.held_q && u_stack.cache_q[(u_stack.base_q + k) % CACHE_DEPTH] == slot) in_ring++;
    end
    in_ram = '0;
    for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
      if (i < ram_live && ram_word(i) == slot) in_ram++;
    end
  end

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a slot is given out only while it is in the stack
      if (popped) assert (!held && in_ring == 1 && in_ram == 0);

      // every slot is held or in the stack, exactly once
      if (init_done) assert (held + in_ring + in_ram == 1);
      if (init_done) assert (count + owned == MDO_SLOT_COUNT);
      if (top_valid) assert (count != '0);
    end
  end

  // Invariants for the induction step: the ring, the fills in flight and the
  // RAM count add up to the stack count, and each fill stage carries the RAM
  // word it was issued for.
  always_comb begin
    if (rst_n) begin
      assert (u_stack.held_q <= CACHE_DEPTH);
      assert (u_stack.fills_q == u_stack.fill1_q + u_stack.fill2_q + u_stack.fill3_q);
      assert (count == u_stack.ram_count_q + u_stack.fills_q + u_stack.held_q);
      assert (ram_live <= MDO_SLOT_COUNT);
      assert ((u_stack.ram_en_q && !u_stack.ram_we_q) == u_stack.fill1_q);
      if (u_stack.fill1_q) assert (u_stack.ram_addr_q == u_stack.ram_count_q);
      if (u_stack.fill2_q) assert (u_stack.ram_rdata ==
          u_stack.u_ram.mem[u_stack.ram_count_q + u_stack.fill1_q]);
      if (u_stack.fill3_q) assert (u_stack.fill_data_q ==
          u_stack.u_ram.mem[u_stack.ram_count_q + u_stack.fill1_q + u_stack.fill2_q]);
      if (write_pending && init_done) begin
        assert (u_stack.fills_q == 2'd0);
        assert (u_stack.ram_count_q != '0);
        assert (u_stack.ram_addr_q == u_stack.ram_count_q - 1'b1);
      end

      // the initial pass writes slot ~i at address i, with nothing taken
      if (!init_done) begin
        assert (u_stack.ram_count_q == u_stack.init_index_q);
        assert (u_stack.held_q == '0);
        assert (u_stack.fills_q == 2'd0);
        assert (owned == '0);
        assert (!held);
        assert (write_pending == (u_stack.init_index_q != '0));
        if (write_pending) begin
          assert (u_stack.ram_addr_q == u_stack.init_index_q - 1'b1);
        end
        for (int i = 0; i < MDO_SLOT_COUNT; i++) begin
          if (i < u_stack.init_index_q) assert (ram_word(i) == ~i[MDO_SLOT_W-1:0]);
        end
      end
    end
  end

endmodule
