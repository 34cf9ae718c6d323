// Resolver completion queue

module mdo_resolver_cplq (
    clk,
    rst_n,
    cplq_in_valid,
    cplq_in_ready,
    cplq_in_vertex,
    cplq_in_sched,
    cplq_in_epoch,
    cplq_dq_enable,
    cplq_dq_valid,
    cplq_dq_vertex,
    cplq_dq_sched,
    cplq_dq_epoch
);

  `include "mdo_limits.vh"

  localparam ENTRY_W = MDO_VERTEX_W + MDO_SCHED_W + MDO_EPOCH_W;
  localparam EPOCH_LSB = 0;
  localparam SCHED_LSB = MDO_EPOCH_W;
  localparam VERTEX_LSB = MDO_EPOCH_W + MDO_SCHED_W;
  localparam QUEUE_DEPTH = MDO_VERTEX_PHYS / 2;
  localparam QUEUE_ADDR_W = MDO_VERTEX_W - 1;

  input wire clk;
  input wire rst_n;
  input wire cplq_in_valid;
  output wire cplq_in_ready;
  input wire [MDO_VERTEX_W-1:0] cplq_in_vertex;
  input wire [MDO_SCHED_W-1:0] cplq_in_sched;
  input wire [MDO_EPOCH_W-1:0] cplq_in_epoch;
  input wire cplq_dq_enable;
  output wire cplq_dq_valid;
  output wire [MDO_VERTEX_W-1:0] cplq_dq_vertex;
  output wire [MDO_SCHED_W-1:0] cplq_dq_sched;
  output wire [MDO_EPOCH_W-1:0] cplq_dq_epoch;

  // Two linked queues, one per vertex parity, each in its own link RAM. An
  // entry of a queue's RAM is indexed by a vertex of that parity and holds the
  // next queued completion, so an enqueue writes one RAM and a dequeue reads
  // the other. Order across the two queues is free.

  // arrival stage
  reg cplq_valid_i;
  reg [ENTRY_W-1:0] cplq_entry_i;
  reg cplq_turn_q;

  wire [ENTRY_W-1:0] queue_rdata[0:1];
  wire [ENTRY_W-1:0] queue_head[0:1];
  wire [1:0] queue_any;

  wire parity = cplq_entry_i[VERTEX_LSB];

  // choose dequeue and arrival handling
  reg [1:0] dq_sel;
  reg bypass;
  reg take;
  reg conflict;
  always @(*) begin
    dq_sel = 2'b00;
    bypass = 1'b0;
    take = 1'b0;
    conflict = 1'b0;
    if (cplq_valid_i) begin
      if (!cplq_dq_enable) begin
        take = 1'b1;
      end else if (queue_any[~parity]) begin
        dq_sel = parity ? 2'b01 : 2'b10;
        take   = 1'b1;
      end else if (!queue_any[parity]) begin
        bypass = 1'b1;
        take   = 1'b1;
      end else begin
        // Both would need the same link RAM, so alternate between serving
        // the queue and passing the arrival straight through.
        conflict = 1'b1;
        if (cplq_turn_q) begin
          dq_sel = parity ? 2'b10 : 2'b01;
        end else begin
          bypass = 1'b1;
          take   = 1'b1;
        end
      end
    end else if (cplq_dq_enable) begin
      if (queue_any[0] & (~queue_any[1] | ~cplq_turn_q)) begin
        dq_sel = 2'b01;
      end else if (queue_any[1]) begin
        dq_sel = 2'b10;
      end
    end
  end

  wire [1:0] enq_sel = (take & ~bypass) ? (parity ? 2'b10 : 2'b01) : 2'b00;
  wire [ENTRY_W-1:0] dq_entry = bypass ? cplq_entry_i : dq_sel[1] ? queue_head[1] : queue_head[0];

  assign cplq_in_ready  = ~cplq_valid_i | take;
  assign cplq_dq_valid  = bypass | (|dq_sel);
  assign cplq_dq_vertex = dq_entry[VERTEX_LSB+:MDO_VERTEX_W];
  assign cplq_dq_sched  = dq_entry[SCHED_LSB+:MDO_SCHED_W];
  assign cplq_dq_epoch  = dq_entry[EPOCH_LSB+:MDO_EPOCH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cplq_valid_i <= 1'b0;
      cplq_turn_q  <= 1'b0;
    end else begin
      if (cplq_in_valid & cplq_in_ready) begin
        cplq_valid_i <= 1'b1;
      end else if (take) begin
        cplq_valid_i <= 1'b0;
      end
      if (conflict | (~cplq_valid_i & (&queue_any) & cplq_dq_enable)) begin
        cplq_turn_q <= ~cplq_turn_q;
      end
    end
  end

  always @(posedge clk) begin
    if (cplq_in_valid & cplq_in_ready) begin
      cplq_entry_i <= {cplq_in_vertex, cplq_in_sched, cplq_in_epoch};
    end
  end

  // parity queues
  genvar queue;
  generate
    for (queue = 0; queue < 2; queue = queue + 1) begin : g_queue
      reg [MDO_VERTEX_W-1:0] queue_count_q;
      reg [ENTRY_W-1:0] queue_head_q;
      reg queue_fresh_q;
      reg [QUEUE_ADDR_W-1:0] queue_tail_q;

      wire enq = enq_sel[queue];
      wire deq = dq_sel[queue];
      wire empty = (queue_count_q == {MDO_VERTEX_W{1'b0}});
      wire single = (queue_count_q == {{(MDO_VERTEX_W - 1) {1'b0}}, 1'b1});
      wire link_wr = enq & ~empty;
      wire link_rd = deq & ~single;
      wire [QUEUE_ADDR_W-1:0] head_index = queue_head[queue][VERTEX_LSB+1+:QUEUE_ADDR_W];

      assign queue_head[queue] = queue_fresh_q ? queue_rdata[queue] : queue_head_q;
      assign queue_any[queue]  = ~empty;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_count_q <= {MDO_VERTEX_W{1'b0}};
          queue_fresh_q <= 1'b0;
        end else begin
          if (enq) begin
            queue_count_q <= queue_count_q + 1'b1;
          end else if (deq) begin
            queue_count_q <= queue_count_q - 1'b1;
          end
          if (enq & empty) begin
            queue_fresh_q <= 1'b0;
          end else if (deq) begin
            queue_fresh_q <= ~single;
          end else begin
            queue_fresh_q <= 1'b0;
          end
        end
      end

      // keep the head in flops once its read data has been used
      always @(posedge clk) begin
        if (enq & empty) begin
          queue_head_q <= cplq_entry_i;
        end else if (!deq && queue_fresh_q) begin
          queue_head_q <= queue_rdata[queue];
        end
        if (enq) begin
          queue_tail_q <= cplq_entry_i[VERTEX_LSB+1+:QUEUE_ADDR_W];
        end
      end

      // completion link RAM of this parity
      mdo_ram_sp #(
          .WIDTH (ENTRY_W),
          .DEPTH (QUEUE_DEPTH),
          .ADDR_W(QUEUE_ADDR_W)
      ) u_link_ram (
          .clk(clk),
          .ram_en(link_wr | link_rd),
          .ram_we(link_wr),
          .ram_addr(link_wr ? queue_tail_q : head_index),
          .ram_wdata(cplq_entry_i),
          .ram_rdata(queue_rdata[queue])
      );
    end
  endgenerate

endmodule
