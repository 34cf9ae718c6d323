// Receive free slot stack in a single-port RAM

module mdo_recv_stack (
    clk,
    rst_n,
    stk_init_done,
    stk_push,
    stk_push_slot,
    stk_top_valid,
    stk_top_slot,
    stk_pop,
    stk_count
);

  `include "mdo_limits.vh"

  localparam CACHE_DEPTH = 8;
  localparam CACHE_W = 3;
  localparam SPILL_AT = 6;
  localparam FILL_BELOW = 3;

  input wire clk;
  input wire rst_n;
  output wire stk_init_done;
  input wire stk_push;
  input wire [MDO_SLOT_W-1:0] stk_push_slot;
  output wire stk_top_valid;
  output wire [MDO_SLOT_W-1:0] stk_top_slot;
  input wire stk_pop;
  output wire [MDO_SLOT_W:0] stk_count;

  // The top of the stack is a ring of flops, and the RAM holds the entries
  // below it. The ring spills its bottom entry to the RAM when it fills up
  // and is refilled from the RAM when it runs low. A spill and a fill are
  // never in flight together, so the order holds.

  reg init_active_q;
  reg [MDO_SLOT_W-1:0] init_index_q;
  reg [MDO_SLOT_W-1:0] cache_q[0:CACHE_DEPTH-1];
  reg [CACHE_W-1:0] base_q;
  reg [CACHE_W:0] held_q;
  reg [MDO_SLOT_W:0] ram_count_q;
  reg [MDO_SLOT_W:0] count_q;
  reg [1:0] fills_q;
  reg fill1_q;
  reg fill2_q;
  reg fill3_q;

  reg ram_en_q;
  reg ram_we_q;
  reg [MDO_SLOT_W-1:0] ram_addr_q;
  reg [MDO_SLOT_W-1:0] ram_wdata_q;
  wire [MDO_SLOT_W-1:0] ram_rdata;
  reg [MDO_SLOT_W-1:0] fill_data_q;

  wire [CACHE_W-1:0] top = base_q + held_q[CACHE_W-1:0] - 1'b1;
  wire [CACHE_W-1:0] above = base_q + held_q[CACHE_W-1:0];
  wire [CACHE_W-1:0] below = base_q - 1'b1;
  wire ram_empty = (ram_count_q == {(MDO_SLOT_W + 1) {1'b0}});

  // Choose a spill or a fill for the port. The initial pass writes every
  // slot number, the last one at the top of the RAM.
  wire [CACHE_W+1:0] held_soon = {1'b0, held_q} + {3'b000, fills_q};
  wire spill = ~init_active_q & (held_q >= SPILL_AT[CACHE_W:0]) & (fills_q == 2'd0);
  wire fill = ~init_active_q & ~spill & ~ram_empty & (held_soon < FILL_BELOW[CACHE_W+1:0]);

  assign stk_init_done = ~init_active_q;
  assign stk_top_valid = (held_q != {(CACHE_W + 1) {1'b0}});
  assign stk_top_slot = cache_q[top];
  assign stk_count = count_q;

  // ring pointers and counts
  wire [CACHE_W:0] held_next = held_q + {{CACHE_W{1'b0}}, stk_push} - {{CACHE_W{1'b0}}, stk_pop}
      - {{CACHE_W{1'b0}}, spill} + {{CACHE_W{1'b0}}, fill3_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q <= {MDO_SLOT_W{1'b0}};
      base_q <= {CACHE_W{1'b0}};
      held_q <= {(CACHE_W + 1) {1'b0}};
      ram_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      fills_q <= 2'd0;
      fill1_q <= 1'b0;
      fill2_q <= 1'b0;
      fill3_q <= 1'b0;
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == {MDO_SLOT_W{1'b1}}) begin
          init_active_q <= 1'b0;
        end
      end
      ram_en_q <= init_active_q | spill | fill;
      ram_we_q <= init_active_q | spill;
      base_q <= base_q + {{(CACHE_W - 1) {1'b0}}, spill} - {{(CACHE_W - 1) {1'b0}}, fill3_q};
      held_q <= held_next;
      ram_count_q <= ram_count_q + {{MDO_SLOT_W{1'b0}}, init_active_q | spill}
          - {{MDO_SLOT_W{1'b0}}, fill};
      count_q <= count_q + {{MDO_SLOT_W{1'b0}}, init_active_q | stk_push}
          - {{MDO_SLOT_W{1'b0}}, stk_pop};
      fill1_q <= fill;
      fill2_q <= fill1_q;
      fill3_q <= fill2_q;
      fills_q <= fills_q + {1'b0, fill} - {1'b0, fill3_q};
    end
  end

  // A push in the cycle of a pop takes the popped entry's place.
  always @(posedge clk) begin
    ram_addr_q <= init_active_q ? init_index_q : spill ? ram_count_q[MDO_SLOT_W-1:0] :
        ram_count_q[MDO_SLOT_W-1:0] - 1'b1;
    ram_wdata_q <= init_active_q ? ~init_index_q : cache_q[base_q];
    fill_data_q <= ram_rdata;
    if (stk_push) begin
      cache_q[stk_pop ? top : above] <= stk_push_slot;
    end
    if (fill3_q) begin
      cache_q[below] <= fill_data_q;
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

endmodule
