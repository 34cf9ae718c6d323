// Free constant for proof harnesses

module mdo_formal_const (
    output wire [31:0] value
);

  // read with read_verilog -formal, which read_slang cannot replace
  (* anyconst *) reg [31:0] value_q;

  assign value = value_q;

endmodule
