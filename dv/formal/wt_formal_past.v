// Value of a vector one proof step earlier, zero in the first step.
module wt_formal_past (
    input      [127:0] d,
    output reg [127:0] q
);
  initial q = 128'd0;
  always @($global_clock) q <= d;
endmodule
