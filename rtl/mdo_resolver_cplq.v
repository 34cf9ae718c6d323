// Resolver completion queue

module mdo_resolver_cplq (
    clk,
    rst_n,
    cplq_in_valid,
    cplq_in_span,
    cplq_dq_enable,
    cplq_dq_head,
    cplq_dq_bypass,
    cplq_head_span
);

  `include "mdo_limits.vh"

  localparam ENTRY_W = MDO_EDGE_W + MDO_ECOUNT_W + MDO_SCHED_W + MDO_EPOCH_W;
  localparam QUEUE_DEPTH = MDO_VERTEX_PHYS;
  localparam COUNT_W = MDO_VERTEX_W + 1;
  localparam ROW_COUNT = QUEUE_DEPTH / 2;
  localparam ROW_W = MDO_VERTEX_W - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROW_COUNT[ROW_W-1:0] - 1'b1;
  localparam HEAD_DEPTH = 8;
  localparam HEAD_W = 3;

  input wire clk;
  input wire rst_n;
  input wire cplq_in_valid;
  input wire [ENTRY_W-1:0] cplq_in_span;
  input wire cplq_dq_enable;
  output wire cplq_dq_head;
  output wire cplq_dq_bypass;
  output wire [ENTRY_W-1:0] cplq_head_span;

  // A circular FIFO of one slot per physical vertex, split into two banks by
  // the low slot bit, so consecutive writes and consecutive reads alternate
  // banks. It cannot fill, because no vertex has two spans queued and a
  // schedule whose root span is queued has no vertex span queued. Dequeues
  // come from a head buffer in flops that the RAM refills ahead of use, or
  // straight from the input when the whole queue is empty.

  // head buffer, and a copy of its head slot
  reg [ENTRY_W-1:0] cplq_head_q[0:HEAD_DEPTH-1];
  reg [ENTRY_W-1:0] cplq_front_q;
  reg [HEAD_W-1:0] cplq_head_rd_q;
  reg [HEAD_W-1:0] cplq_head_wr_q;
  reg [HEAD_W:0] cplq_head_count_q;

  // RAM slots written and not yet read
  reg [COUNT_W-1:0] cplq_ram_count_q;
  reg cplq_wr_bank_q;
  reg [ROW_W-1:0] cplq_wr_row_q;
  reg cplq_rd_bank_q;
  reg [ROW_W-1:0] cplq_rd_row_q;

  // macro inputs, one set per bank and shared write data
  reg [1:0] cplq_ram_en_q;
  reg [1:0] cplq_ram_we_q;
  reg [ROW_W-1:0] cplq_ram_addr_q[0:1];
  reg [ENTRY_W-1:0] cplq_ram_wdata_q;

  // RAM reads: access (s1), read data (s2), registered data (s3)
  reg cplq_rd_valid_s1;
  reg cplq_rd_bank_s1;
  reg cplq_rd_valid_s2;
  reg cplq_rd_bank_s2;
  reg cplq_rd_valid_s3;
  reg cplq_rd_bank_s3;
  reg [ENTRY_W-1:0] cplq_rd_data_s3[0:1];

  wire [ENTRY_W-1:0] ram_rdata[0:1];

  wire [ENTRY_W-1:0] in_entry = cplq_in_span;
  wire [ENTRY_W-1:0] fill_entry = cplq_rd_bank_s3 ? cplq_rd_data_s3[1] : cplq_rd_data_s3[0];

  // choose the dequeue and the place of an arrival
  wire head_any = (cplq_head_count_q != {(HEAD_W + 1) {1'b0}});
  wire ram_any = (cplq_ram_count_q != {COUNT_W{1'b0}});
  wire [1:0] in_flight = {1'b0, cplq_rd_valid_s1} + {1'b0, cplq_rd_valid_s2} +
                         {1'b0, cplq_rd_valid_s3};
  wire tail_empty = ~ram_any & (in_flight == 2'd0);
  wire dq_head = cplq_dq_enable & head_any;
  wire bypass = cplq_dq_enable & ~head_any & tail_empty & cplq_in_valid;
  wire head_room = (cplq_head_count_q != HEAD_DEPTH[HEAD_W:0]) | dq_head;
  wire to_head = cplq_in_valid & ~bypass & tail_empty & head_room;
  wire to_ram = cplq_in_valid & ~bypass & ~to_head;

  // Refill the head buffer while the buffer and the reads in flight leave a
  // place. A read gives way to a write of the same bank and takes the other
  // bank a cycle later.
  wire [HEAD_W+1:0] head_claim = {1'b0, cplq_head_count_q} + {{HEAD_W{1'b0}}, in_flight};
  wire refill_room = (head_claim < HEAD_DEPTH[HEAD_W+1:0]) |
                     (dq_head & (head_claim == HEAD_DEPTH[HEAD_W+1:0]));
  wire rd_issue = ram_any & refill_room & ~(to_ram & (cplq_wr_bank_q == cplq_rd_bank_q));
  wire head_push = to_head | cplq_rd_valid_s3;
  wire [ENTRY_W-1:0] push_entry = to_head ? in_entry : fill_entry;

  assign cplq_dq_head   = dq_head;
  assign cplq_dq_bypass = bypass;
  assign cplq_head_span = cplq_front_q;

  // head buffer pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cplq_head_rd_q <= {HEAD_W{1'b0}};
      cplq_head_wr_q <= {HEAD_W{1'b0}};
      cplq_head_count_q <= {(HEAD_W + 1) {1'b0}};
    end else begin
      if (dq_head) begin
        cplq_head_rd_q <= cplq_head_rd_q + 1'b1;
      end
      if (head_push) begin
        cplq_head_wr_q <= cplq_head_wr_q + 1'b1;
      end
      if (head_push & ~dq_head) begin
        cplq_head_count_q <= cplq_head_count_q + 1'b1;
      end else if (dq_head & ~head_push) begin
        cplq_head_count_q <= cplq_head_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (head_push) begin
      cplq_head_q[cplq_head_wr_q] <= push_entry;
    end
  end

  // Keep the head slot in flops, so that the walker checks a queued span
  // from a register. The copy follows a dequeue to the next slot, and a
  // push into the slot that is or becomes the head.
  wire [HEAD_W-1:0] head_rd_after = cplq_head_rd_q + 1'b1;
  wire push_after = head_push & (cplq_head_wr_q == head_rd_after);
  wire push_front = head_push & (cplq_head_wr_q == cplq_head_rd_q);

  always @(posedge clk) begin
    if (dq_head) begin
      cplq_front_q <= push_after ? push_entry : cplq_head_q[head_rd_after];
    end else if (push_front) begin
      cplq_front_q <= push_entry;
    end
  end

  // slot pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cplq_ram_count_q <= {COUNT_W{1'b0}};
      cplq_wr_bank_q <= 1'b0;
      cplq_wr_row_q <= {ROW_W{1'b0}};
      cplq_rd_bank_q <= 1'b0;
      cplq_rd_row_q <= {ROW_W{1'b0}};
    end else begin
      if (to_ram & ~rd_issue) begin
        cplq_ram_count_q <= cplq_ram_count_q + 1'b1;
      end else if (rd_issue & ~to_ram) begin
        cplq_ram_count_q <= cplq_ram_count_q - 1'b1;
      end
      if (to_ram) begin
        cplq_wr_bank_q <= ~cplq_wr_bank_q;
        if (cplq_wr_bank_q) begin
          cplq_wr_row_q <= (cplq_wr_row_q == ROW_LAST) ? {ROW_W{1'b0}} : cplq_wr_row_q + 1'b1;
        end
      end
      if (rd_issue) begin
        cplq_rd_bank_q <= ~cplq_rd_bank_q;
        if (cplq_rd_bank_q) begin
          cplq_rd_row_q <= (cplq_rd_row_q == ROW_LAST) ? {ROW_W{1'b0}} : cplq_rd_row_q + 1'b1;
        end
      end
    end
  end

  // register the macro inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cplq_ram_en_q <= 2'b00;
      cplq_ram_we_q <= 2'b00;
    end else begin
      cplq_ram_en_q[0] <= (to_ram & ~cplq_wr_bank_q) | (rd_issue & ~cplq_rd_bank_q);
      cplq_ram_en_q[1] <= (to_ram & cplq_wr_bank_q) | (rd_issue & cplq_rd_bank_q);
      cplq_ram_we_q[0] <= to_ram & ~cplq_wr_bank_q;
      cplq_ram_we_q[1] <= to_ram & cplq_wr_bank_q;
    end
  end

  always @(posedge clk) begin
    cplq_ram_addr_q[0] <= (to_ram & ~cplq_wr_bank_q) ? cplq_wr_row_q : cplq_rd_row_q;
    cplq_ram_addr_q[1] <= (to_ram & cplq_wr_bank_q) ? cplq_wr_row_q : cplq_rd_row_q;
    cplq_ram_wdata_q   <= in_entry;
  end

  // follow the reads and register both banks' read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cplq_rd_valid_s1 <= 1'b0;
      cplq_rd_valid_s2 <= 1'b0;
      cplq_rd_valid_s3 <= 1'b0;
    end else begin
      cplq_rd_valid_s1 <= rd_issue;
      cplq_rd_valid_s2 <= cplq_rd_valid_s1;
      cplq_rd_valid_s3 <= cplq_rd_valid_s2;
    end
  end

  always @(posedge clk) begin
    cplq_rd_bank_s1 <= cplq_rd_bank_q;
    cplq_rd_bank_s2 <= cplq_rd_bank_s1;
    cplq_rd_bank_s3 <= cplq_rd_bank_s2;
    cplq_rd_data_s3[0] <= ram_rdata[0];
    cplq_rd_data_s3[1] <= ram_rdata[1];
  end

  // slot banks
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      mdo_ram_sp #(
          .WIDTH (ENTRY_W),
          .DEPTH (ROW_COUNT),
          .ADDR_W(ROW_W)
      ) u_slot_ram (
          .clk(clk),
          .ram_en(cplq_ram_en_q[bank]),
          .ram_we(cplq_ram_we_q[bank]),
          .ram_addr(cplq_ram_addr_q[bank]),
          .ram_wdata(cplq_ram_wdata_q),
          .ram_rdata(ram_rdata[bank])
      );
    end
  endgenerate

endmodule
