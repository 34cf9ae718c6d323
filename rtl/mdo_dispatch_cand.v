// Dispatcher pick candidate of one kind

module mdo_dispatch_cand (
    clk,
    rst_n,
    cnd_ready,
    cnd_idle,
    cnd_last_weight,
    cnd_weight_more,
    cnd_picked,
    cnd_valid,
    cnd_round,
    cnd_onehot,
    cnd_sched,
    cnd_credit
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"

  localparam WEIGHT_W = MDO_SQE_WEIGHT_W;
  localparam [WEIGHT_W-1:0] ONE = 1;
  localparam [WEIGHT_W-1:0] TWO = 2;

  input wire clk;
  input wire rst_n;
  input wire [MDO_SCHED_COUNT-1:0] cnd_ready;
  input wire [MDO_SCHED_COUNT-1:0] cnd_idle;
  input wire [MDO_SCHED_COUNT*WEIGHT_W-1:0] cnd_last_weight;
  input wire [MDO_SCHED_COUNT-1:0] cnd_weight_more;
  input wire cnd_picked;
  output wire cnd_valid;
  output wire cnd_round;
  output wire [MDO_SCHED_COUNT-1:0] cnd_onehot;
  output wire [MDO_SCHED_W-1:0] cnd_sched;
  output wire [MDO_SCHED_COUNT-1:0] cnd_credit;

  integer i;
  genvar gs;

  // bits above the lowest set bit
  function [MDO_SCHED_COUNT-1:0] above;
    input [MDO_SCHED_COUNT-1:0] vec;
    integer shift;
    begin
      above = vec << 1;
      for (shift = 1; shift < MDO_SCHED_COUNT; shift = shift * 2) begin
        above = above | (above << shift);
      end
    end
  endfunction

  // first set bit inside the after mask, else the first set bit, as
  // {found, one-hot}
  function [MDO_SCHED_COUNT:0] first_after;
    input [MDO_SCHED_COUNT-1:0] vec;
    input [MDO_SCHED_COUNT-1:0] after;
    reg [MDO_SCHED_COUNT-1:0] masked;
    begin
      masked = vec & after;
      if (|masked) begin
        first_after = {1'b1, masked & ~above(masked)};
      end else begin
        first_after = {|vec, vec & ~above(vec)};
      end
    end
  endfunction

  // one-hot to index
  function [MDO_SCHED_W-1:0] encode;
    input [MDO_SCHED_COUNT-1:0] one_hot;
    integer bit_index;
    integer j;
    begin
      encode = {MDO_SCHED_W{1'b0}};
      for (bit_index = 0; bit_index < MDO_SCHED_W; bit_index = bit_index + 1) begin
        for (j = 0; j < MDO_SCHED_COUNT; j = j + 1) begin
          encode[bit_index] = encode[bit_index] | (one_hot[j] & j[bit_index]);
        end
      end
    end
  endfunction

  reg cand_valid_q;
  reg cand_round_q;
  reg [MDO_SCHED_COUNT-1:0] cand_q;
  reg [MDO_SCHED_W-1:0] cand_sched_q;
  reg [MDO_SCHED_COUNT-1:0] last_q;
  reg [WEIGHT_W-1:0] credit_q[0:MDO_SCHED_COUNT-1];

  // A pick is charged in the cycle after it, from copies of the candidate
  // taken in every cycle, so that the pick drives only the candidate flops.
  // The scans see the credits and the last pick with the charge applied.
  reg charge_q;
  reg charge_round_q;
  reg [MDO_SCHED_COUNT-1:0] charge_cand_q;
  reg [WEIGHT_W-1:0] credit_now[0:MDO_SCHED_COUNT-1];
  wire reload = charge_q & charge_round_q;
  wire [MDO_SCHED_COUNT-1:0] last_now = charge_q ? charge_cand_q : last_q;
  wire [MDO_SCHED_COUNT-1:0] credit;
  wire [MDO_SCHED_COUNT-1:0] credit_more;

  // charge the last pick, or open a round with it
  always @(*) begin
    for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
      if (reload) begin
        credit_now[i] = cnd_last_weight[i*WEIGHT_W+:WEIGHT_W] - {{(WEIGHT_W - 1) {1'b0}}, charge_cand_q[i]};
      end else if (charge_q & charge_cand_q[i]) begin
        credit_now[i] = credit_q[i] - 1'b1;
      end else begin
        credit_now[i] = credit_q[i];
      end
    end
  end

  // Find the credit flags of the charged credits from the flops directly.
  // A weight is never 0.
  generate
    for (gs = 0; gs < MDO_SCHED_COUNT; gs = gs + 1) begin : g_credit
      wire [WEIGHT_W-1:0] weight = cnd_last_weight[gs*WEIGHT_W+:WEIGHT_W];
      wire weight_more = (weight > ONE);
      wire weight_over_two = (weight > TWO);
      wire credit_any = (credit_q[gs] != {WEIGHT_W{1'b0}});
      wire credit_one = (credit_q[gs] == ONE);
      wire credit_two = (credit_q[gs] == TWO);
      wire charged = charge_q & charge_cand_q[gs];

      assign credit[gs] = reload ? (!charge_cand_q[gs] | weight_more) : charged ? !credit_one : credit_any;
      assign credit_more[gs] = reload ? (charge_cand_q[gs] ? weight_over_two : weight_more) :
          charged ? !credit_one & !credit_two : credit_any & !credit_one;
    end
  endgenerate

  // scan as if the candidate stays
  wire stay_credit = |(cnd_ready & credit);
  wire [MDO_SCHED_COUNT-1:0] stay_vec = cnd_idle & (stay_credit ? credit : {MDO_SCHED_COUNT{1'b1}});
  wire [MDO_SCHED_COUNT:0] stay_scan = first_after(stay_vec, above(last_now));

  // scan as if the candidate is taken, with its credit spent and the
  // credits reloaded if it opens a round
  wire [MDO_SCHED_COUNT-1:0] taken_left = cand_round_q ? ~cand_q : credit & ~cand_q;
  wire taken_more = |(cand_q & cnd_ready & (cand_round_q ? cnd_weight_more : credit_more));
  wire taken_credit = (|(cnd_ready & taken_left)) | taken_more;
  wire [MDO_SCHED_COUNT-1:0] taken_vec = cnd_idle & ~cand_q & (taken_credit ? taken_left : {MDO_SCHED_COUNT{1'b1}});
  wire [MDO_SCHED_COUNT:0] taken_scan = first_after(taken_vec, above(cand_q));

  wire [MDO_SCHED_COUNT:0] next_scan = cnd_picked ? taken_scan : stay_scan;
  wire next_round = cnd_picked ? !taken_credit : !stay_credit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_round_q <= 1'b0;
      cand_q <= {MDO_SCHED_COUNT{1'b0}};
      cand_sched_q <= {MDO_SCHED_W{1'b0}};
      last_q <= {MDO_SCHED_COUNT{1'b0}};
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        credit_q[i] <= {WEIGHT_W{1'b0}};
      end
      charge_q <= 1'b0;
      charge_round_q <= 1'b0;
      charge_cand_q <= {MDO_SCHED_COUNT{1'b0}};
    end else begin
      cand_valid_q <= next_scan[MDO_SCHED_COUNT];
      cand_round_q <= next_round;
      cand_q <= next_scan[MDO_SCHED_COUNT-1:0];
      cand_sched_q <= cnd_picked ? encode(taken_scan[MDO_SCHED_COUNT-1:0]) : encode(stay_scan[MDO_SCHED_COUNT-1:0]);
      charge_q <= cnd_picked;
      charge_round_q <= cand_round_q;
      charge_cand_q <= cand_q;
      last_q <= last_now;
      for (i = 0; i < MDO_SCHED_COUNT; i = i + 1) begin
        credit_q[i] <= credit_now[i];
      end
    end
  end

  assign cnd_valid  = cand_valid_q;
  assign cnd_round  = cand_round_q;
  assign cnd_onehot = cand_q;
  assign cnd_sched  = cand_sched_q;
  assign cnd_credit = credit;

endmodule
