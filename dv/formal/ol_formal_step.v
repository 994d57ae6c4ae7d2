// Value of a bit in the previous solver step, for proofs with several clocks

module ol_formal_step (
    input      d,
    output reg q
);

  (* gclk *) wire step;

  always @(posedge step) begin
    q <= d;
  end

endmodule
