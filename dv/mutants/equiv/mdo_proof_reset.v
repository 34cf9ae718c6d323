// Reset in the first cycle of a proof

module mdo_proof_reset (
    clk,
    rst_n,
    proof_rst_n
);

  input wire clk;
  input wire rst_n;
  output wire proof_rst_n;

  // Hold reset in the first cycle so both designs start from their reset state.
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign proof_rst_n = rst_n & started_q;

endmodule
