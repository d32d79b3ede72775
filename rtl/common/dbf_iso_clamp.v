module dbf_iso_clamp #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] CLAMP_VALUE = {WIDTH{1'b0}}
) (
    input  wire             iso,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // a power-aware flow maps this onto isolation cells placed in the always-on slice
  assign q = iso ? CLAMP_VALUE : d;

endmodule
