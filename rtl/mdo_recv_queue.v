// Receive slot number queue in a single-port RAM

module mdo_recv_queue (
    clk,
    rst_n,
    que_push,
    que_push_slot,
    que_head_valid,
    que_head_slot,
    que_pop,
    que_count
);

  `include "mdo_limits.vh"

  localparam HEAD_DEPTH = 4;
  localparam HEAD_W = 2;

  input wire clk;
  input wire rst_n;
  input wire que_push;
  input wire [MDO_SLOT_W-1:0] que_push_slot;
  output wire que_head_valid;
  output wire [MDO_SLOT_W-1:0] que_head_slot;
  input wire que_pop;
  output wire [MDO_SLOT_W:0] que_count;

  // The RAM holds the entries behind a short head queue in flops. A push
  // goes straight to the head queue only while the RAM and its reads are
  // empty, which keeps the order. Writes take the port before reads.

  reg [MDO_SLOT_W-1:0] write_ptr_q;
  reg [MDO_SLOT_W-1:0] read_ptr_q;
  reg [MDO_SLOT_W:0] ram_count_q;
  reg [MDO_SLOT_W:0] count_q;
  reg [1:0] reads_q;
  reg read1_q;
  reg read2_q;
  reg read3_q;

  reg ram_en_q;
  reg ram_we_q;
  reg [MDO_SLOT_W-1:0] ram_addr_q;
  reg [MDO_SLOT_W-1:0] ram_wdata_q;
  wire [MDO_SLOT_W-1:0] ram_rdata;
  reg [MDO_SLOT_W-1:0] read_data_q;

  wire [HEAD_W:0] head_count;
  wire head_in_ready;
  wire head_in_valid;
  wire [MDO_SLOT_W-1:0] head_in_slot;

  // head queue room, counting the reads on their way
  wire [HEAD_W+1:0] head_held = {1'b0, head_count} + {2'b00, reads_q};
  wire head_room = (head_held < HEAD_DEPTH[HEAD_W+1:0]);
  wire ram_empty = (ram_count_q == {(MDO_SLOT_W + 1) {1'b0}});

  // choose the path of a push and the use of the port
  wire bypass = que_push & ram_empty & (reads_q == 2'd0) & head_room;
  wire ram_write = que_push & ~bypass;
  wire ram_read = ~que_push & ~ram_empty & head_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {MDO_SLOT_W{1'b0}};
      read_ptr_q <= {MDO_SLOT_W{1'b0}};
      ram_count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      count_q <= {(MDO_SLOT_W + 1) {1'b0}};
      reads_q <= 2'd0;
      read1_q <= 1'b0;
      read2_q <= 1'b0;
      read3_q <= 1'b0;
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= ram_write | ram_read;
      ram_we_q <= ram_write;
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + {{MDO_SLOT_W{1'b0}}, ram_write} - {{MDO_SLOT_W{1'b0}}, ram_read};
      count_q <= count_q + {{MDO_SLOT_W{1'b0}}, que_push} - {{MDO_SLOT_W{1'b0}}, que_pop};
      read1_q <= ram_read;
      read2_q <= read1_q;
      read3_q <= read2_q;
      reads_q <= reads_q + {1'b0, ram_read} - {1'b0, read3_q};
    end
  end

  always @(posedge clk) begin
    ram_addr_q <= ram_write ? write_ptr_q : read_ptr_q;
    ram_wdata_q <= que_push_slot;
    read_data_q <= ram_rdata;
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

  // A read lands three cycles after it was chosen. A bypass never meets a
  // landing read, because it waits for the reads to drain.
  assign head_in_valid = read3_q | bypass;
  assign head_in_slot = read3_q ? read_data_q : que_push_slot;

  mdo_fifo #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (HEAD_DEPTH),
      .ADDR_W(HEAD_W)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(head_in_valid),
      .fifo_in_ready(head_in_ready),
      .fifo_in_data(head_in_slot),
      .fifo_out_valid(que_head_valid),
      .fifo_out_ready(que_pop),
      .fifo_out_data(que_head_slot),
      .fifo_count(head_count)
  );

  assign que_count = count_q;

  wire unused_queue = head_in_ready;

endmodule
