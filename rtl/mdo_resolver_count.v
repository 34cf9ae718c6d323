// Resolver counter update pipeline

module mdo_resolver_count (
    clk,
    rst_n,
    cnt_op_valid,
    cnt_op_type,
    cnt_op_vertex,
    cnt_op_sched,
    cnt_op_epoch,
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
  input wire cnt_op_valid;
  input wire [1:0] cnt_op_type;
  input wire [MDO_VERTEX_W-1:0] cnt_op_vertex;
  input wire [MDO_SCHED_W-1:0] cnt_op_sched;
  input wire [MDO_EPOCH_W-1:0] cnt_op_epoch;
  output reg cnt_release_valid;
  output reg [MDO_SCHED_W-1:0] cnt_release_sched;
  output reg [MDO_VERTEX_W-1:0] cnt_release_vertex;
  output reg cnt_ack_valid;
  output reg cnt_ack_first;
  output wire [MDO_SCHED_COUNT-1:0] cnt_busy;

  function [MDO_SCHED_COUNT-1:0] sched_bit;
    input [MDO_SCHED_W-1:0] sched;
    begin
      sched_bit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, 1'b1} << sched;
    end
  endfunction

  // read stage
  reg cnt_valid_a;
  reg [1:0] cnt_type_a;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_a;
  reg [MDO_SCHED_W-1:0] cnt_sched_a;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_a;

  // data stage
  reg cnt_valid_b;
  reg [1:0] cnt_type_b;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_b;
  reg [MDO_SCHED_W-1:0] cnt_sched_b;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_b;

  // update stage
  reg cnt_valid_c;
  reg [1:0] cnt_type_c;
  reg [MDO_VERTEX_W-1:0] cnt_vertex_c;
  reg [MDO_SCHED_W-1:0] cnt_sched_c;
  reg [MDO_EPOCH_W-1:0] cnt_epoch_c;
  reg [WORD_W-1:0] cnt_word_c;
  reg cnt_fwd_near_c;
  reg cnt_fwd_far_c;

  // words written in the last two cycles
  reg cnt_near_valid_q;
  reg [MDO_VERTEX_W-1:0] cnt_near_vertex_q;
  reg [WORD_W-1:0] cnt_near_word_q;
  reg [WORD_W-1:0] cnt_far_word_q;

  wire [WORD_W-1:0] bank_rd_data[0:MDO_COUNTER_BANKS-1];
  wire [WORD_W-1:0] cnt_new_word_c;

  // advance the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_a <= 1'b0;
      cnt_valid_b <= 1'b0;
      cnt_valid_c <= 1'b0;
      cnt_near_valid_q <= 1'b0;
    end else begin
      cnt_valid_a <= cnt_op_valid;
      cnt_valid_b <= cnt_valid_a;
      cnt_valid_c <= cnt_valid_b;
      cnt_near_valid_q <= cnt_valid_c;
    end
  end

  always @(posedge clk) begin
    cnt_type_a <= cnt_op_type;
    cnt_vertex_a <= cnt_op_vertex;
    cnt_sched_a <= cnt_op_sched;
    cnt_epoch_a <= cnt_op_epoch;

    cnt_type_b <= cnt_type_a;
    cnt_vertex_b <= cnt_vertex_a;
    cnt_sched_b <= cnt_sched_a;
    cnt_epoch_b <= cnt_epoch_a;

    // Compare against the two older updates whose writes the bank read missed.
    cnt_type_c <= cnt_type_b;
    cnt_vertex_c <= cnt_vertex_b;
    cnt_sched_c <= cnt_sched_b;
    cnt_epoch_c <= cnt_epoch_b;
    cnt_word_c <= bank_rd_data[cnt_vertex_b[MDO_COUNTER_BANK_W-1:0]];
    cnt_fwd_near_c <= cnt_valid_c & (cnt_vertex_c == cnt_vertex_b);
    cnt_fwd_far_c <= cnt_near_valid_q & (cnt_near_vertex_q == cnt_vertex_b);

    cnt_near_vertex_q <= cnt_vertex_c;
    cnt_near_word_q <= cnt_new_word_c;
    cnt_far_word_q <= cnt_near_word_q;
  end

  // select the newest word
  wire [WORD_W-1:0] cnt_base_c = cnt_fwd_near_c ? cnt_near_word_q :
                                 cnt_fwd_far_c ? cnt_far_word_q : cnt_word_c;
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
          .bank_rd_en(cnt_valid_a & (cnt_vertex_a[MDO_COUNTER_BANK_W-1:0] == BANK_ID)),
          .bank_rd_index(cnt_vertex_a[MDO_VERTEX_W-1:MDO_COUNTER_BANK_W]),
          .bank_rd_data(bank_rd_data[bank]),
          .bank_wr_en(cnt_valid_c & (cnt_vertex_c[MDO_COUNTER_BANK_W-1:0] == BANK_ID)),
          .bank_wr_index(cnt_vertex_c[MDO_VERTEX_W-1:MDO_COUNTER_BANK_W]),
          .bank_wr_data(cnt_new_word_c)
      );
    end
  endgenerate

  // release and in-degree acknowledge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_release_valid <= 1'b0;
      cnt_ack_valid <= 1'b0;
    end else begin
      cnt_release_valid <= cnt_valid_c & (cnt_type_c == OP_DEC) & cnt_zero_next_c;
      cnt_ack_valid <= cnt_valid_c & (cnt_type_c == OP_INC);
    end
  end

  always @(posedge clk) begin
    cnt_release_sched <= cnt_sched_c;
    cnt_release_vertex <= cnt_vertex_c;
    cnt_ack_first <= (cnt_indeg_c == {MDO_INDEG_W{1'b0}});
  end

  // schedules with updates in flight
  assign cnt_busy = ((cnt_valid_a & (cnt_type_a == OP_DEC)) ? sched_bit(
      cnt_sched_a
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((cnt_valid_b & (cnt_type_b == OP_DEC)) ? sched_bit(
      cnt_sched_b
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((cnt_valid_c & (cnt_type_c == OP_DEC)) ? sched_bit(
      cnt_sched_c
  ) : {MDO_SCHED_COUNT{1'b0}});

endmodule
