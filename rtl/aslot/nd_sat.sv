// Signed saturation of a wide sum to a narrower two's complement width.
module nd_sat #(
    parameter int unsigned InW  = 42,
    parameter int unsigned OutW = 40
) (
    input  logic [ InW-1:0] value,
    output logic [OutW-1:0] result,
    output logic            sat
);

  logic fits;

  assign fits = (value[InW-1:OutW-1] == '0) || (value[InW-1:OutW-1] == '1);
  assign sat = !fits;
  assign result = fits ? value[OutW-1:0] :
      (value[InW-1] ? {1'b1, {(OutW - 1) {1'b0}}} : {1'b0, {(OutW - 1) {1'b1}}});

endmodule
