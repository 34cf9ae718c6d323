// Send slot list with a pipelined directory

module mdo_send_list #(
    parameter KEY_W = 22,
    parameter DIRECT = 0,
    parameter DIR_COUNT = 64
) (
    clk,
    rst_n,
    lst_phase,
    lst_init_done,
    lst_req_valid,
    lst_req_insert,
    lst_req_key,
    lst_view_hit,
    lst_view_live,
    lst_view_head,
    lst_view_tail,
    lst_view_full,
    lst_read_valid,
    lst_read_slot,
    lst_link_prev_live,
    lst_link_prev,
    lst_link_next_live,
    lst_link_next,
    lst_commit_op,
    lst_commit_slot,
    lst_walk_valid,
    lst_walk_slot,
    lst_walk_next_live,
    lst_walk_next,
    lst_occupied
);

  `include "mdo_limits.vh"

  // commit operations
  localparam CM_NONE = 2'd0;
  localparam CM_APPEND = 2'd1;
  localparam CM_UNLINK = 2'd2;
  localparam CM_INSERT = 2'd3;

  // hashed index operation codes
  localparam HIX_LOOKUP = 2'd0;
  localparam HIX_INSERT = 2'd1;
  localparam HIX_DELETE = 2'd2;
  localparam HIX_UPDATE = 2'd3;

  // pipeline phases
  localparam PH_ISSUE = 2'd0;
  localparam PH_REQUEST = 2'd1;
  localparam PH_VIEW = 2'd2;
  localparam PH_COMMIT = 2'd3;

  // directory value {live, head, tail}
  localparam VALUE_W = 1 + 2 * MDO_SLOT_W;
  localparam LINK_W = 1 + MDO_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [1:0] lst_phase;
  output wire lst_init_done;
  input wire lst_req_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire lst_req_insert;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [KEY_W-1:0] lst_req_key;
  output wire lst_view_hit;
  output wire lst_view_live;
  output wire [MDO_SLOT_W-1:0] lst_view_head;
  output wire [MDO_SLOT_W-1:0] lst_view_tail;
  output wire lst_view_full;
  input wire lst_read_valid;
  input wire [MDO_SLOT_W-1:0] lst_read_slot;
  output wire lst_link_prev_live;
  output wire [MDO_SLOT_W-1:0] lst_link_prev;
  output wire lst_link_next_live;
  output wire [MDO_SLOT_W-1:0] lst_link_next;
  input wire [1:0] lst_commit_op;
  input wire [MDO_SLOT_W-1:0] lst_commit_slot;
  input wire lst_walk_valid;
  input wire [MDO_SLOT_W-1:0] lst_walk_slot;
  output wire lst_walk_next_live;
  output wire [MDO_SLOT_W-1:0] lst_walk_next;
  output wire [DIR_COUNT-1:0] lst_occupied;

  wire phase_request = (lst_phase == PH_REQUEST);

  // a request the index could not take, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire lst_index_stall;
  /* verilator lint_on UNUSEDSIGNAL */
  wire phase_view = (lst_phase == PH_VIEW);
  wire phase_commit = (lst_phase == PH_COMMIT);

  // ---------------------------------------------------------------
  // Operation windows: A is in stages 1 to 4, B in stages 5 to 8
  // ---------------------------------------------------------------

  reg lst_valid_a;
  reg lst_valid_b;
  reg [KEY_W-1:0] lst_key_a;
  reg [KEY_W-1:0] lst_key_b;
  reg lst_forward_a;
  reg lst_forward_b;
  reg lst_next_same_b;

  wire request_same = lst_req_valid & lst_valid_a & (lst_req_key == lst_key_a) & (DIRECT == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_valid_a <= 1'b0;
      lst_valid_b <= 1'b0;
      lst_forward_a <= 1'b0;
      lst_forward_b <= 1'b0;
      lst_next_same_b <= 1'b0;
    end else if (phase_request) begin
      lst_valid_a <= lst_req_valid;
      lst_valid_b <= lst_valid_a;
      lst_forward_a <= request_same;
      lst_forward_b <= lst_forward_a;
      lst_next_same_b <= request_same;
    end
  end

  always @(posedge clk) begin
    if (phase_request) begin
      lst_key_a <= lst_req_key;
      lst_key_b <= lst_key_a;
    end
  end

  // ---------------------------------------------------------------
  // Directory
  // ---------------------------------------------------------------

  reg dir_modify_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] dir_modify_op;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VALUE_W-1:0] dir_modify_value;

  // B's final directory entry, forwarded to the next operation on the same key
  reg final_live_q;
  reg [MDO_SLOT_W-1:0] final_head_q;
  reg [MDO_SLOT_W-1:0] final_tail_q;

  // directory answer at the view phase
  wire dir_hit;
  wire dir_inserted;
  wire dir_full;
  wire [VALUE_W-1:0] dir_value;

  generate
    if (DIRECT != 0) begin : g_direct
      // Directory in flops, read and written in B's own window
      reg [ DIR_COUNT-1:0] dir_live_q;
      reg [MDO_SLOT_W-1:0] dir_head_q [0:DIR_COUNT-1];
      reg [MDO_SLOT_W-1:0] dir_tail_q [0:DIR_COUNT-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dir_live_q <= {DIR_COUNT{1'b0}};
        end else if (dir_modify_valid) begin
          dir_live_q[lst_key_b] <= dir_modify_value[VALUE_W-1];
        end
      end

      always @(posedge clk) begin
        if (dir_modify_valid) begin
          dir_head_q[lst_key_b] <= dir_modify_value[MDO_SLOT_W+:MDO_SLOT_W];
          dir_tail_q[lst_key_b] <= dir_modify_value[MDO_SLOT_W-1:0];
        end
      end

      assign lst_index_stall = 1'b0;
      assign dir_hit = dir_live_q[lst_key_b];
      assign dir_inserted = 1'b0;
      assign dir_full = 1'b0;
      assign dir_value = {dir_live_q[lst_key_b], dir_head_q[lst_key_b], dir_tail_q[lst_key_b]};
      assign lst_init_done = 1'b1;
      assign lst_occupied = dir_live_q;
    end else begin : g_hashed
      // Directory in the shared hashed index. Lookups go out in the
      // request phase and modifications in the commit phase, so the index
      // never blocks either.
      wire hix_req_ready;
      wire hix_rsp_valid;
      wire hix_rsp_tag;
      wire hix_rsp_hit;
      wire hix_rsp_full;
      /* verilator lint_off UNUSEDSIGNAL */
      wire hix_rsp_duplicate;
      wire hix_valid_unused = hix_rsp_valid;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [VALUE_W-1:0] hix_rsp_value;

      wire hix_req_valid = (phase_request & lst_req_valid) | dir_modify_valid;
      wire [1:0] hix_req_op = dir_modify_valid ? dir_modify_op :
          (lst_req_insert ? HIX_INSERT : HIX_LOOKUP);
      wire [KEY_W-1:0] hix_req_key = dir_modify_valid ? lst_key_b : lst_req_key;
      wire [VALUE_W-1:0] hix_req_value = dir_modify_valid ? dir_modify_value : {VALUE_W{1'b0}};

      mdo_hash_index #(
          .KEY_W  (KEY_W),
          .VALUE_W(VALUE_W),
          .TAG_W  (1)
      ) u_index (
          .clk(clk),
          .rst_n(rst_n),
          .hix_init_done(lst_init_done),
          .hix_req_valid(hix_req_valid),
          .hix_req_ready(hix_req_ready),
          .hix_req_op(hix_req_op),
          .hix_req_key(hix_req_key),
          .hix_req_value(hix_req_value),
          .hix_req_tag(dir_modify_valid),
          .hix_rsp_valid(hix_rsp_valid),
          .hix_rsp_tag(hix_rsp_tag),
          .hix_rsp_hit(hix_rsp_hit),
          .hix_rsp_full(hix_rsp_full),
          .hix_rsp_duplicate(hix_rsp_duplicate),
          .hix_rsp_value(hix_rsp_value)
      );

      // An insert that missed and found room placed the key itself.
      reg insert_a;
      reg insert_b;
      always @(posedge clk) begin
        if (phase_request) begin
          insert_a <= lst_req_valid & lst_req_insert;
          insert_b <= insert_a;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire tag_unused = hix_rsp_tag;
      /* verilator lint_on UNUSEDSIGNAL */
      assign lst_index_stall = hix_req_valid & ~hix_req_ready;
      assign dir_hit = hix_rsp_hit;
      assign dir_inserted = insert_b & ~hix_rsp_hit & ~hix_rsp_full;
      assign dir_full = insert_b & hix_rsp_full;
      assign dir_value = hix_rsp_hit ? hix_rsp_value : {VALUE_W{1'b0}};
      assign lst_occupied = {DIR_COUNT{1'b0}};
    end
  endgenerate

  // view of B's list: the previous operation's result when it had the same key
  wire view_live = lst_forward_b ? final_live_q : dir_value[VALUE_W-1];
  wire [MDO_SLOT_W-1:0] view_head = lst_forward_b ? final_head_q :
      dir_value[MDO_SLOT_W+:MDO_SLOT_W];
  wire [MDO_SLOT_W-1:0] view_tail = lst_forward_b ? final_tail_q : dir_value[MDO_SLOT_W-1:0];

  assign lst_view_hit  = dir_hit | dir_inserted;
  assign lst_view_live = view_live;
  assign lst_view_head = view_head;
  assign lst_view_tail = view_tail;
  assign lst_view_full = dir_full;

  // hold the view into the commit phase
  reg present_q;
  reg live_q;
  reg [MDO_SLOT_W-1:0] head_q;
  reg [MDO_SLOT_W-1:0] tail_q;
  reg [MDO_SLOT_W-1:0] read_slot_q;
  always @(posedge clk) begin
    if (phase_view) begin
      present_q <= lst_valid_b & (dir_hit | dir_inserted | (DIRECT != 0));
      live_q <= view_live;
      head_q <= view_head;
      tail_q <= view_tail;
      read_slot_q <= lst_read_slot;
    end
  end

  // ---------------------------------------------------------------
  // Link RAMs
  // ---------------------------------------------------------------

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

  // An append writes no next link for its own slot, so the tail's next link
  // is stale and counts only when the slot read is not the tail.
  wire link_prev_live = prev_rdata[MDO_SLOT_W];
  wire link_next_live = next_rdata[MDO_SLOT_W] & (read_slot_q != tail_q);
  wire [MDO_SLOT_W-1:0] link_prev = prev_rdata[MDO_SLOT_W-1:0];
  wire [MDO_SLOT_W-1:0] link_next = next_rdata[MDO_SLOT_W-1:0];

  assign lst_link_prev_live = link_prev_live;
  assign lst_link_prev = link_prev;
  assign lst_link_next_live = link_next_live;
  assign lst_link_next = link_next;
  assign lst_walk_next_live = next_rdata[MDO_SLOT_W];
  assign lst_walk_next = link_next;

  wire commit_append = phase_commit & lst_valid_b & (lst_commit_op == CM_APPEND);
  wire commit_unlink = phase_commit & lst_valid_b & (lst_commit_op == CM_UNLINK);
  wire commit_insert = phase_commit & lst_valid_b & (lst_commit_op == CM_INSERT);

  // An insert places the commit slot ahead of the slot read in the view
  // phase. Each link RAM has one port, so the commit patches the two
  // neighbours and the new slot's own links follow in the next phase, which
  // only the walker of the matched list uses otherwise. An unlink clears the
  // leaving slot's prev link in that phase, so that a seek whose cursor has
  // left finds it without a live prev link.
  reg own_prev_write_q;
  reg own_next_write_q;
  reg [MDO_SLOT_W-1:0] own_slot_q;
  reg [LINK_W-1:0] own_prev_q;
  reg [MDO_SLOT_W-1:0] own_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_prev_write_q <= 1'b0;
      own_next_write_q <= 1'b0;
    end else begin
      own_prev_write_q <= commit_insert | commit_unlink;
      own_next_write_q <= commit_insert;
    end
  end

  always @(posedge clk) begin
    if (commit_insert || commit_unlink) begin
      own_slot_q <= lst_commit_slot;
      own_prev_q <= commit_insert ? {link_prev_live, link_prev} : {LINK_W{1'b0}};
      own_next_q <= read_slot_q;
    end
  end

  wire own_prev_write = own_prev_write_q & (lst_phase == PH_ISSUE);
  wire own_next_write = own_next_write_q & (lst_phase == PH_ISSUE);

  // View phase: read the links of a leaving slot. Commit phase: write the
  // links of an appended slot and patch the neighbours of a leaving one. An
  // op that may append learns only at commit whether it does, and its slot
  // can still be linked in another list of this kind until then, so nothing
  // is written before the commit. The walker reads in the two phases between.
  always @(*) begin
    prev_en = 1'b0;
    prev_we = 1'b0;
    prev_addr = lst_read_slot;
    prev_wdata = {live_q, tail_q};
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = lst_read_slot;
    next_wdata = {1'b1, lst_commit_slot};
    if (phase_view && lst_valid_b && lst_read_valid) begin
      prev_en = 1'b1;
      next_en = 1'b1;
    end
    if (commit_append) begin
      prev_en   = 1'b1;
      prev_we   = 1'b1;
      prev_addr = lst_commit_slot;
      next_en   = live_q;
      next_we   = 1'b1;
      next_addr = tail_q;
    end
    if (commit_unlink) begin
      prev_en = link_next_live;
      prev_we = 1'b1;
      prev_addr = link_next;
      prev_wdata = prev_rdata;
      next_en = link_prev_live;
      next_we = 1'b1;
      next_addr = link_prev;
      next_wdata = {link_next_live, link_next};
    end
    if (commit_insert) begin
      prev_en = 1'b1;
      prev_we = 1'b1;
      prev_addr = read_slot_q;
      prev_wdata = {1'b1, lst_commit_slot};
      next_en = link_prev_live;
      next_we = 1'b1;
      next_addr = link_prev;
    end
    if (own_prev_write) begin
      prev_en = 1'b1;
      prev_we = 1'b1;
      prev_addr = own_slot_q;
      prev_wdata = own_prev_q;
    end
    if (own_next_write) begin
      next_en = 1'b1;
      next_we = 1'b1;
      next_addr = own_slot_q;
      next_wdata = {1'b1, own_next_q};
    end
    if (lst_walk_valid) begin
      next_en   = 1'b1;
      next_addr = lst_walk_slot;
    end
  end

  // ---------------------------------------------------------------
  // Commit: B's final entry and the directory write
  // ---------------------------------------------------------------

  reg final_live;
  reg [MDO_SLOT_W-1:0] final_head;
  reg [MDO_SLOT_W-1:0] final_tail;

  always @(*) begin
    final_live = live_q;
    final_head = head_q;
    final_tail = tail_q;
    if (commit_append) begin
      final_live = 1'b1;
      final_head = live_q ? head_q : lst_commit_slot;
      final_tail = lst_commit_slot;
    end
    if (commit_unlink) begin
      final_live = link_prev_live | link_next_live;
      final_head = link_prev_live ? head_q : link_next;
      final_tail = link_next_live ? tail_q : link_prev;
    end
    if (commit_insert) begin
      final_head = link_prev_live ? head_q : lst_commit_slot;
    end
  end

  // A key that the next operation also uses stays in the index, empty, so
  // the next operation's own lookup, already on its way, stays true.
  always @(*) begin
    dir_modify_valid = phase_commit & present_q;
    dir_modify_op = (final_live | lst_next_same_b | (DIRECT != 0)) ? HIX_UPDATE : HIX_DELETE;
    dir_modify_value = {final_live, final_head, final_tail};
  end

  always @(posedge clk) begin
    if (phase_commit) begin
      final_live_q <= final_live;
      final_head_q <= final_head;
      final_tail_q <= final_tail;
    end
  end

endmodule
