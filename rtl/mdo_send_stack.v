// Send free slot stack

module mdo_send_stack (
    clk,
    rst_n,
    stk_init_active,
    stk_init_index,
    stk_pop,
    stk_pop_slot,
    stk_push,
    stk_push_slot,
    stk_count
);

  `include "mdo_limits.vh"

  input wire clk;
  input wire rst_n;
  input wire stk_init_active;
  input wire [MDO_SLOT_W-1:0] stk_init_index;
  input wire stk_pop;
  output wire [MDO_SLOT_W-1:0] stk_pop_slot;
  input wire stk_push;
  input wire [MDO_SLOT_W-1:0] stk_push_slot;
  output wire [MDO_SLOT_W:0] stk_count;

  reg [MDO_SLOT_W:0] count_q;

  // The popped slot arrives in the cycle after the pop. A pop and a push
  // never meet, because the engine gives them different phases.
  wire stack_en = stk_init_active | stk_pop | stk_push;
  wire stack_we = stk_init_active | stk_push;
  wire [MDO_SLOT_W-1:0] stack_addr = stk_init_active ? stk_init_index :
      stk_push ? count_q[MDO_SLOT_W-1:0] : count_q[MDO_SLOT_W-1:0] - 1'b1;
  wire [MDO_SLOT_W-1:0] stack_wdata = stk_init_active ? stk_init_index : stk_push_slot;

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_ram (
      .clk(clk),
      .ram_en(stack_en),
      .ram_we(stack_we),
      .ram_addr(stack_addr),
      .ram_wdata(stack_wdata),
      .ram_rdata(stk_pop_slot)
  );

  // count the slots in the stack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(MDO_SLOT_W + 1) {1'b0}};
    end else if (stk_init_active) begin
      count_q <= MDO_SLOT_COUNT[MDO_SLOT_W:0];
    end else if (stk_pop) begin
      count_q <= count_q - 1'b1;
    end else if (stk_push) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign stk_count = count_q;

endmodule
