// Resolver counter update pipeline

module mdo_resolver_count (
    clk,
    rst_n,
    cnt_edge_valid,
    cnt_edge_vertex,
    cnt_edge_sched,
    cnt_edge_epoch,
    cnt_ldr_valid,
    cnt_ldr_type,
    cnt_ldr_vertex,
    cnt_release_valid,
    cnt_release_sched,
    cnt_release_vertex,
    cnt_ack_valid,
    cnt_ack_first,
    cnt_busy
);

  `include "mdo_limits.vh"

  localparam OP_DEC = 2'd0;
  localparam OP_INC = 2'd1;
  localparam OP_SET = 2'd2;
  localparam OP_REWRITE = 2'd3;

  localparam INDEX_W = MDO_VERTEX_W - MDO_COUNTER_BANK_W;
  localparam WORD_W = 2 * MDO_INDEG_W + MDO_EPOCH_W;
  localparam EPOCH_LSB = 0;
  localparam LIVE_LSB = MDO_EPOCH_W;
  localparam INDEG_LSB = MDO_EPOCH_W + MDO_INDEG_W;

  input wire clk;
  input wire rst_n;
  input wire cnt_edge_valid;
  input wire [MDO_VERTEX_W-1:0] cnt_edge_vertex;
  input wire [MDO_SCHED_W-1:0] cnt_edge_sched;
  input wire [MDO_EPOCH_W-1:0] cnt_edge_epoch;
  input wire cnt_ldr_valid;
  input wire [1:0] cnt_ldr_type;
  input wire [MDO_VERTEX_W-1:0] cnt_ldr_vertex;
  output wire cnt_release_valid;
  output wire [MDO_SCHED_W-1:0] cnt_release_sched;
  output wire [MDO_VERTEX_W-1:0] cnt_release_vertex;
  output reg cnt_ack_valid;
  output reg cnt_ack_first;
  output wire [MDO_SCHED_COUNT-1:0] cnt_busy;

  function [MDO_SCHED_COUNT-1:0] sched_bit;
    input [MDO_SCHED_W-1:0] sched;
    begin
      sched_bit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, 1'b1} << sched;
    end
  endfunction

  // Edge RAM read data is registered here before any use, beside the loader
  // operations, which never arrive in the same cycle as an edge.
  reg cnt_valid_a;
  reg cnt_ldr_a;
  reg [1:0] cnt_ldr_type_a;
  reg [MDO_VERTEX_W-1:0] cnt_edge_vertex_a;
  reg [MDO_VERTEX_W-1:0] cnt_ldr_vertex_a;
  reg [MDO_SCHED_W-1:0] cnt_sched_a;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_a;

  // bank access stage
  reg cnt_valid_r;
  reg [1:0] cnt_type_r;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_r;
  reg [MDO_SCHED_W-1:0] cnt_sched_r;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_r;

  // bank data stage
  reg cnt_valid_d;
  reg [1:0] cnt_type_d;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_d;
  reg [MDO_SCHED_W-1:0] cnt_sched_d;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_d;

  // update stage
  reg cnt_valid_c;
  reg [1:0] cnt_type_c;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_c;
  reg [MDO_SCHED_W-1:0] cnt_sched_c;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_c;
  reg [MDO_COUNTER_BANK_W-1:0] cnt_bank_c;
  reg cnt_fwd1_c;
  reg cnt_fwd2_c;
  reg cnt_fwd3_c;

  // updates of the last three cycles, whose writes the bank read missed
  reg cnt_valid_u1;
  reg cnt_valid_u2;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_u1;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_u2;
  reg [WORD_W-1:0] cnt_word_u1;
  reg [WORD_W-1:0] cnt_word_u2;
  reg [WORD_W-1:0] cnt_word_u3;

  wire [WORD_W-1:0] bank_rd_data[0:MDO_COUNTER_BANKS-1];
  wire [WORD_W-1:0] cnt_new_word_c;

  wire [1:0] cnt_type_a = cnt_ldr_a ? cnt_ldr_type_a : OP_DEC;
  wire [MDO_VERTEX_W-1:0] cnt_vertex_a = cnt_ldr_a ? cnt_ldr_vertex_a : cnt_edge_vertex_a;

  // advance the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_a <= 1'b0;
      cnt_ldr_a <= 1'b0;
      cnt_valid_r <= 1'b0;
      cnt_valid_d <= 1'b0;
      cnt_valid_c <= 1'b0;
      cnt_valid_u1 <= 1'b0;
      cnt_valid_u2 <= 1'b0;
    end else begin
      cnt_valid_a <= cnt_edge_valid | cnt_ldr_valid;
      cnt_ldr_a <= cnt_ldr_valid;
      cnt_valid_r <= cnt_valid_a;
      cnt_valid_d <= cnt_valid_r;
      cnt_valid_c <= cnt_valid_d;
      cnt_valid_u1 <= cnt_valid_c;
      cnt_valid_u2 <= cnt_valid_u1;
    end
  end

  always @(posedge clk) begin
    cnt_ldr_type_a <= cnt_ldr_type;
    cnt_edge_vertex_a <= cnt_edge_vertex;
    cnt_ldr_vertex_a <= cnt_ldr_vertex;
    cnt_sched_a <= cnt_edge_sched;
    cnt_epoch_a <= cnt_edge_epoch;

    cnt_type_r <= cnt_type_a;
    cnt_vertex_r <= cnt_vertex_a;
    cnt_sched_r <= cnt_sched_a;
    cnt_epoch_r <= cnt_epoch_a;

    cnt_type_d <= cnt_type_r;
    cnt_vertex_d <= cnt_vertex_r;
    cnt_sched_d <= cnt_sched_r;
    cnt_epoch_d <= cnt_epoch_r;

    // Compare against the three older updates whose writes the bank read missed.
    cnt_type_c <= cnt_type_d;
    cnt_vertex_c <= cnt_vertex_d;
    cnt_sched_c <= cnt_sched_d;
    cnt_epoch_c <= cnt_epoch_d;
    cnt_bank_c <= cnt_vertex_d[MDO_COUNTER_BANK_W-1:0];
    cnt_fwd1_c <= cnt_valid_c & (cnt_vertex_c == cnt_vertex_d);
    cnt_fwd2_c <= cnt_valid_u1 & (cnt_vertex_u1 == cnt_vertex_d);
    cnt_fwd3_c <= cnt_valid_u2 & (cnt_vertex_u2 == cnt_vertex_d);

    cnt_vertex_u1 <= cnt_vertex_c;
    cnt_vertex_u2 <= cnt_vertex_u1;
    cnt_word_u1 <= cnt_new_word_c;
    cnt_word_u2 <= cnt_word_u1;
    cnt_word_u3 <= cnt_word_u2;
  end

  // select the newest word
  wire [WORD_W-1:0] cnt_base_c = cnt_fwd1_c ? cnt_word_u1 :
                                 cnt_fwd2_c ? cnt_word_u2 :
                                 cnt_fwd3_c ? cnt_word_u3 : bank_rd_data[cnt_bank_c];
  wire [MDO_INDEG_W-1:0] cnt_indeg_c = cnt_base_c[INDEG_LSB+:MDO_INDEG_W];
  wire [MDO_INDEG_W-1:0] cnt_live_c = cnt_base_c[LIVE_LSB+:MDO_INDEG_W];
  wire [MDO_EPOCH_W-1:0] cnt_word_epoch_c = cnt_base_c[EPOCH_LSB+:MDO_EPOCH_W];

  // A word last written in another run reads as its in-degree.
  wire cnt_current_c = (cnt_word_epoch_c == cnt_epoch_c);
  wire [MDO_INDEG_W-1:0] cnt_count_c = cnt_current_c ? cnt_live_c : cnt_indeg_c;
  wire [MDO_INDEG_W-1:0] cnt_indeg_inc_c = cnt_indeg_c + 1'b1;
  wire cnt_zero_next_c = cnt_current_c ? (cnt_live_c == {{(MDO_INDEG_W - 1) {1'b0}}, 1'b1}) :
                                         (cnt_indeg_c == {{(MDO_INDEG_W - 1) {1'b0}}, 1'b1});

  reg [WORD_W-1:0] cnt_new_word;
  always @(*) begin
    case (cnt_type_c)
      OP_DEC:  cnt_new_word = {cnt_indeg_c, cnt_count_c - 1'b1, cnt_epoch_c};
      OP_INC:  cnt_new_word = {cnt_indeg_inc_c, cnt_indeg_inc_c, {MDO_EPOCH_W{1'b0}}};
      OP_SET:  cnt_new_word = {WORD_W{1'b0}};
      default: cnt_new_word = {cnt_indeg_c, cnt_indeg_c, {MDO_EPOCH_W{1'b0}}};
    endcase
  end
  assign cnt_new_word_c = cnt_new_word;

  // counter banks
  genvar bank;
  generate
    for (bank = 0; bank < MDO_COUNTER_BANKS; bank = bank + 1) begin : g_bank
      localparam [MDO_COUNTER_BANK_W-1:0] BANK_ID = bank;
      mdo_resolver_bank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .bank_rd_en(cnt_valid_a & (cnt_vertex_a[MDO_COUNTER_BANK_W-1:0] == BANK_ID)),
          .bank_rd_index(cnt_vertex_a[MDO_VERTEX_W-1:MDO_COUNTER_BANK_W]),
          .bank_rd_data(bank_rd_data[bank]),
          .bank_wr_en(cnt_valid_c & (cnt_vertex_c[MDO_COUNTER_BANK_W-1:0] == BANK_ID)),
          .bank_wr_index(cnt_vertex_c[MDO_VERTEX_W-1:MDO_COUNTER_BANK_W]),
          .bank_wr_data(cnt_new_word_c)
      );
    end
  endgenerate

  // The release leaves from the update stage without a register of its own.
  // The dispatcher loads it straight into its kind RAM input flops, and a
  // register here would add a cycle to the release latency on top of the
  // vertex table's read data register.
  assign cnt_release_valid  = cnt_valid_c & (cnt_type_c == OP_DEC) & cnt_zero_next_c;
  assign cnt_release_sched  = cnt_sched_c;
  assign cnt_release_vertex = cnt_vertex_c;

  // in-degree acknowledge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_ack_valid <= 1'b0;
    end else begin
      cnt_ack_valid <= cnt_valid_c & (cnt_type_c == OP_INC);
    end
  end

  always @(posedge clk) begin
    cnt_ack_first <= (cnt_indeg_c == {MDO_INDEG_W{1'b0}});
  end

  // schedules with updates in flight
  assign cnt_busy = ((cnt_valid_a & ~cnt_ldr_a) ? sched_bit(
      cnt_sched_a
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((cnt_valid_r & (cnt_type_r == OP_DEC)) ? sched_bit(
      cnt_sched_r
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((cnt_valid_d & (cnt_type_d == OP_DEC)) ? sched_bit(
      cnt_sched_d
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((cnt_valid_c & (cnt_type_c == OP_DEC)) ? sched_bit(
      cnt_sched_c
  ) : {MDO_SCHED_COUNT{1'b0}});

endmodule
