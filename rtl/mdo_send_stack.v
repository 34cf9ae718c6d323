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

  // The RAM spans two macros, so its port is driven from flops and the top
  // entry waits in flops, where a pop takes it in the same cycle. The top
  // is refilled from the RAM three cycles after a pop, so the next pop must
  // not come sooner. A freed slot goes to the top when it is empty and no
  // refill is on its way, and into the RAM a cycle later otherwise. A pop
  // and a push never meet, because the engine gives them different phases.
  reg top_valid_q;
  reg top_from_ram_q;
  reg [MDO_SLOT_W-1:0] top_slot_q;
  reg [MDO_SLOT_W:0] stored_count_q;
  reg stored_some_q;
  reg [MDO_SLOT_W:0] count_q;
  reg ram_en_q;
  reg ram_we_q;
  reg [MDO_SLOT_W-1:0] ram_addr_q;
  reg [MDO_SLOT_W-1:0] ram_wdata_q;
  reg read_q;
  reg fill_q;
  reg [MDO_SLOT_W-1:0] fill_slot_q;
  wire [MDO_SLOT_W-1:0] ram_rdata;

  // The pop comes late in the cycle from the issue choice, so every count
  // is computed both ways ahead of it and the pop only selects.
  wire [MDO_SLOT_W:0] stored_up = stored_count_q + 1'b1;
  wire [MDO_SLOT_W:0] stored_down = stored_count_q - 1'b1;
  wire stored_one = (stored_count_q == {{MDO_SLOT_W{1'b0}}, 1'b1});
  wire [MDO_SLOT_W:0] count_up = count_q + 1'b1;
  wire [MDO_SLOT_W:0] count_down = count_q - 1'b1;

  wire refill = stk_pop & stored_some_q;
  wire push_top = stk_push & ~top_valid_q & ~read_q & ~fill_q;
  wire push_store = stk_push & ~push_top;

  // RAM port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
      read_q   <= 1'b0;
      fill_q   <= 1'b0;
    end else begin
      ram_en_q <= stk_init_active | refill | push_store;
      ram_we_q <= stk_init_active | push_store;
      read_q   <= refill;
      fill_q   <= read_q;
    end
  end

  always @(posedge clk) begin
    ram_addr_q <= stk_init_active ? stk_init_index :
        refill ? stored_down[MDO_SLOT_W-1:0] : stored_count_q[MDO_SLOT_W-1:0];
    ram_wdata_q <= stk_init_active ? stk_init_index : stk_push_slot;
    if (fill_q) begin
      fill_slot_q <= ram_rdata;
    end
  end

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_ram (
      .clk(clk),
      .ram_en(ram_en_q),
      .ram_we(ram_we_q),
      .ram_addr(ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

  // The sweep leaves the last slot on top and the others in the RAM, so
  // slots are handed out in the same order as from a stack of them all.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_valid_q <= 1'b0;
      top_from_ram_q <= 1'b0;
      stored_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      stored_some_q <= 1'b0;
    end else if (stk_init_active) begin
      top_valid_q <= 1'b1;
      top_from_ram_q <= 1'b0;
      stored_count_q <= {1'b0, stk_init_index};
      stored_some_q <= (stk_init_index != {MDO_SLOT_W{1'b0}});
    end else begin
      if (fill_q) begin
        top_valid_q <= 1'b1;
        top_from_ram_q <= 1'b1;
      end else if (push_top) begin
        top_valid_q <= 1'b1;
        top_from_ram_q <= 1'b0;
      end else if (stk_pop) begin
        top_valid_q <= 1'b0;
      end
      if (push_store && !refill) begin
        stored_count_q <= stored_up;
        stored_some_q  <= 1'b1;
      end else if (refill && !push_store) begin
        stored_count_q <= stored_down;
        stored_some_q  <= ~stored_one;
      end
    end
  end

  always @(posedge clk) begin
    if (stk_init_active) begin
      top_slot_q <= stk_init_index;
    end else if (push_top) begin
      top_slot_q <= stk_push_slot;
    end
  end

  assign stk_pop_slot = top_from_ram_q ? fill_slot_q : top_slot_q;

  // count the slots in the stack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(MDO_SLOT_W + 1) {1'b0}};
    end else if (stk_init_active) begin
      count_q <= MDO_SLOT_COUNT[MDO_SLOT_W:0];
    end else if (stk_pop) begin
      count_q <= count_down;
    end else if (stk_push) begin
      count_q <= count_up;
    end
  end

  assign stk_count = count_q;

endmodule
