// Round-robin arbiter

module mdo_rr_arb #(
    parameter N = 4,
    parameter INDEX_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] arb_request,
    input wire arb_advance,
    output reg [N-1:0] arb_grant,
    output reg [INDEX_W-1:0] arb_grant_index,
    output wire arb_grant_valid
);

  reg [INDEX_W-1:0] last_q;
  reg found;
  integer offset;
  integer candidate;

  assign arb_grant_valid = |arb_request;

  // pick the first requester after the last grant
  always @(*) begin
    arb_grant = {N{1'b0}};
    arb_grant_index = {INDEX_W{1'b0}};
    found = 1'b0;
    for (offset = 1; offset <= N; offset = offset + 1) begin
      candidate = last_q + offset;
      if (candidate >= N) begin
        candidate = candidate - N;
      end
      if (!found && arb_request[candidate]) begin
        found = 1'b1;
        arb_grant[candidate] = 1'b1;
        arb_grant_index = candidate[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= N[INDEX_W-1:0] - 1'b1;
    end else if (arb_advance && arb_grant_valid) begin
      last_q <= arb_grant_index;
    end
  end

endmodule
