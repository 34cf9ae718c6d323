// Send slot lists behind one directory

module mdo_send_list #(
    parameter KEY_W = 22,
    parameter DIRECT = 0,
    parameter DIR_COUNT = 64
) (
    clk,
    rst_n,
    lst_init_done,
    lst_cmd_valid,
    lst_cmd_op,
    lst_cmd_key,
    lst_cmd_slot,
    lst_idle,
    lst_found,
    lst_full,
    lst_slot,
    lst_occupied
);

  `include "mdo_limits.vh"

  // list operations
  localparam OP_APPEND = 2'd0;
  localparam OP_REMOVE = 2'd1;
  localparam OP_HEAD = 2'd2;
  localparam OP_NEXT = 2'd3;

  // directory operations, the hashed index codes
  localparam DIR_LOOKUP = 2'd0;
  localparam DIR_INSERT = 2'd1;
  localparam DIR_DELETE = 2'd2;
  localparam DIR_UPDATE = 2'd3;

  localparam VALUE_W = 2 * MDO_SLOT_W;
  localparam LINK_W = 1 + MDO_SLOT_W;

  // sequencer states
  localparam L_IDLE = 3'd0;
  localparam L_APPEND = 3'd1;
  localparam L_TAIL = 3'd2;
  localparam L_REMOVE = 3'd3;
  localparam L_HEAD = 3'd4;
  localparam L_NEXT = 3'd5;
  localparam L_FINISH = 3'd6;

  input wire clk;
  input wire rst_n;
  output wire lst_init_done;
  input wire lst_cmd_valid;
  input wire [1:0] lst_cmd_op;
  input wire [KEY_W-1:0] lst_cmd_key;
  input wire [MDO_SLOT_W-1:0] lst_cmd_slot;
  output wire lst_idle;
  output reg lst_found;
  output reg lst_full;
  output reg [MDO_SLOT_W-1:0] lst_slot;
  output wire [DIR_COUNT-1:0] lst_occupied;

  reg [2:0] lst_state_q;
  reg [MDO_SLOT_W-1:0] lst_slot_q;

  // directory request, one outstanding
  reg dir_req_valid_q;
  reg [1:0] dir_req_op_q;
  reg [KEY_W-1:0] dir_req_key_q;
  reg [VALUE_W-1:0] dir_req_value_q;
  wire dir_req_ready;
  wire dir_rsp_valid;
  wire dir_rsp_hit;
  wire dir_rsp_full;
  wire [VALUE_W-1:0] dir_rsp_value;

  wire cmd_take = lst_cmd_valid & (lst_state_q == L_IDLE);

  // link RAMs
  reg prev_en;
  reg prev_we;
  reg [MDO_SLOT_W-1:0] prev_addr;
  reg [LINK_W-1:0] prev_wdata;
  wire [LINK_W-1:0] prev_rdata;
  reg next_en;
  reg next_we;
  reg [MDO_SLOT_W-1:0] next_addr;
  reg [LINK_W-1:0] next_wdata;
  wire [LINK_W-1:0] next_rdata;

  mdo_ram_sp #(
      .WIDTH (LINK_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_prev (
      .clk(clk),
      .ram_en(prev_en),
      .ram_we(prev_we),
      .ram_addr(prev_addr),
      .ram_wdata(prev_wdata),
      .ram_rdata(prev_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (LINK_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_next (
      .clk(clk),
      .ram_en(next_en),
      .ram_we(next_we),
      .ram_addr(next_addr),
      .ram_wdata(next_wdata),
      .ram_rdata(next_rdata)
  );

  // decode the directory answer
  wire [MDO_SLOT_W-1:0] rsp_head = dir_rsp_value[MDO_SLOT_W+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] rsp_tail = dir_rsp_value[MDO_SLOT_W-1:0];
  wire prev_live = prev_rdata[MDO_SLOT_W];
  wire next_live = next_rdata[MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] prev_slot = prev_rdata[MDO_SLOT_W-1:0];
  wire [MDO_SLOT_W-1:0] next_slot = next_rdata[MDO_SLOT_W-1:0];
  wire [MDO_SLOT_W-1:0] remove_head = prev_live ? rsp_head : next_slot;
  wire [MDO_SLOT_W-1:0] remove_tail = next_live ? rsp_tail : prev_slot;

  // drive the link RAMs
  always @(*) begin
    prev_en = 1'b0;
    prev_we = 1'b0;
    prev_addr = lst_slot_q;
    prev_wdata = {LINK_W{1'b0}};
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = lst_slot_q;
    next_wdata = {LINK_W{1'b0}};
    case (lst_state_q)
      L_IDLE: begin
        if (cmd_take && lst_cmd_op == OP_REMOVE) begin
          prev_en   = 1'b1;
          prev_addr = lst_cmd_slot;
          next_en   = 1'b1;
          next_addr = lst_cmd_slot;
        end
        if (cmd_take && lst_cmd_op == OP_NEXT) begin
          next_en   = 1'b1;
          next_addr = lst_cmd_slot;
        end
      end
      L_APPEND: begin
        if (dir_rsp_valid) begin
          prev_en = 1'b1;
          prev_we = 1'b1;
          prev_wdata = {dir_rsp_hit, rsp_tail};
          next_en = 1'b1;
          next_we = 1'b1;
          if (dir_rsp_hit) begin
            next_addr  = rsp_tail;
            next_wdata = {1'b1, lst_slot_q};
          end
        end
      end
      L_TAIL: begin
        next_en = 1'b1;
        next_we = 1'b1;
      end
      L_REMOVE: begin
        if (dir_rsp_valid && dir_rsp_hit) begin
          prev_en = next_live;
          prev_we = 1'b1;
          prev_addr = next_slot;
          prev_wdata = prev_rdata;
          next_en = prev_live;
          next_we = 1'b1;
          next_addr = prev_slot;
          next_wdata = next_rdata;
        end
      end
      default: begin
      end
    endcase
  end

  // sequence one list operation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_state_q <= L_IDLE;
      dir_req_valid_q <= 1'b0;
      lst_found <= 1'b0;
      lst_full <= 1'b0;
    end else begin
      if (dir_req_valid_q && dir_req_ready) begin
        dir_req_valid_q <= 1'b0;
      end
      case (lst_state_q)
        L_IDLE: begin
          if (cmd_take) begin
            lst_found <= 1'b0;
            lst_full  <= 1'b0;
            if (lst_cmd_op == OP_NEXT) begin
              lst_state_q <= L_NEXT;
            end else begin
              dir_req_valid_q <= 1'b1;
              case (lst_cmd_op)
                OP_APPEND: lst_state_q <= L_APPEND;
                OP_REMOVE: lst_state_q <= L_REMOVE;
                default:   lst_state_q <= L_HEAD;
              endcase
            end
          end
        end
        L_APPEND: begin
          if (dir_rsp_valid) begin
            dir_req_valid_q <= 1'b1;
            lst_state_q <= dir_rsp_hit ? L_TAIL : L_FINISH;
          end
        end
        L_TAIL: begin
          lst_state_q <= L_FINISH;
        end
        L_REMOVE: begin
          if (dir_rsp_valid) begin
            dir_req_valid_q <= dir_rsp_hit;
            lst_state_q <= dir_rsp_hit ? L_FINISH : L_IDLE;
          end
        end
        L_HEAD: begin
          if (dir_rsp_valid) begin
            lst_found   <= dir_rsp_hit;
            lst_state_q <= L_IDLE;
          end
        end
        L_NEXT: begin
          lst_found   <= next_live;
          lst_state_q <= L_IDLE;
        end
        default: begin
          if (dir_rsp_valid) begin
            lst_full <= dir_rsp_full;
            lst_state_q <= L_IDLE;
          end
        end
      endcase
    end
  end

  // hold the operands
  always @(posedge clk) begin
    if (cmd_take) begin
      lst_slot_q <= lst_cmd_slot;
      dir_req_key_q <= lst_cmd_key;
      dir_req_op_q <= DIR_LOOKUP;
    end
    if (lst_state_q == L_APPEND && dir_rsp_valid) begin
      dir_req_op_q <= dir_rsp_hit ? DIR_UPDATE : DIR_INSERT;
      dir_req_value_q <= dir_rsp_hit ? {rsp_head, lst_slot_q} : {lst_slot_q, lst_slot_q};
    end
    if (lst_state_q == L_REMOVE && dir_rsp_valid) begin
      dir_req_op_q <= (prev_live | next_live) ? DIR_UPDATE : DIR_DELETE;
      dir_req_value_q <= {remove_head, remove_tail};
    end
    if (lst_state_q == L_HEAD && dir_rsp_valid) begin
      lst_slot <= rsp_head;
    end
    if (lst_state_q == L_NEXT) begin
      lst_slot <= next_slot;
    end
  end

  assign lst_idle = (lst_state_q == L_IDLE);

  generate
    if (DIRECT != 0) begin : g_direct
      // Directory in flops, indexed by the key itself
      reg [DIR_COUNT-1:0] dir_valid_q;
      reg [VALUE_W-1:0] dir_value_q[0:DIR_COUNT-1];
      reg dir_rsp_valid_q;
      reg dir_rsp_hit_q;
      reg [VALUE_W-1:0] dir_rsp_value_q;
      wire dir_take = dir_req_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dir_valid_q <= {DIR_COUNT{1'b0}};
          dir_rsp_valid_q <= 1'b0;
        end else begin
          dir_rsp_valid_q <= dir_take;
          if (dir_take && dir_req_op_q == DIR_INSERT) begin
            dir_valid_q[dir_req_key_q] <= 1'b1;
          end
          if (dir_take && dir_req_op_q == DIR_DELETE) begin
            dir_valid_q[dir_req_key_q] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (dir_take) begin
          dir_rsp_hit_q   <= dir_valid_q[dir_req_key_q];
          dir_rsp_value_q <= dir_value_q[dir_req_key_q];
        end
        if (dir_take && (dir_req_op_q == DIR_INSERT || dir_req_op_q == DIR_UPDATE)) begin
          dir_value_q[dir_req_key_q] <= dir_req_value_q;
        end
      end

      assign dir_req_ready = 1'b1;
      assign dir_rsp_valid = dir_rsp_valid_q;
      assign dir_rsp_hit   = dir_rsp_hit_q;
      assign dir_rsp_full  = 1'b0;
      assign dir_rsp_value = dir_rsp_value_q;
      assign lst_init_done = 1'b1;
      assign lst_occupied  = dir_valid_q;
    end else begin : g_hashed
      // Directory in the shared hashed index
      /* verilator lint_off UNUSEDSIGNAL */
      wire hix_rsp_tag;
      wire hix_rsp_duplicate;
      /* verilator lint_on UNUSEDSIGNAL */

      mdo_hash_index #(
          .KEY_W  (KEY_W),
          .VALUE_W(VALUE_W),
          .TAG_W  (1)
      ) u_index (
          .clk(clk),
          .rst_n(rst_n),
          .hix_init_done(lst_init_done),
          .hix_req_valid(dir_req_valid_q),
          .hix_req_ready(dir_req_ready),
          .hix_req_op(dir_req_op_q),
          .hix_req_key(dir_req_key_q),
          .hix_req_value(dir_req_value_q),
          .hix_req_tag(1'b0),
          .hix_rsp_valid(dir_rsp_valid),
          .hix_rsp_tag(hix_rsp_tag),
          .hix_rsp_hit(dir_rsp_hit),
          .hix_rsp_full(dir_rsp_full),
          .hix_rsp_duplicate(hix_rsp_duplicate),
          .hix_rsp_value(dir_rsp_value)
      );

      assign lst_occupied = {DIR_COUNT{1'b0}};
    end
  endgenerate

endmodule
