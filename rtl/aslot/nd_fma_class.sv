// Unpacks one floating-point operand and classifies it.
module nd_fma_class #(
    parameter int unsigned ExpW  = 8,
    parameter int unsigned FracW = 23
) (
    input  logic [ExpW+FracW:0] value,
    output logic                sign,
    output logic [    ExpW-1:0] exponent,     // a subnormal reads as 1
    output logic [     FracW:0] significand,
    output logic                zero,
    output logic                infinite,
    output logic                nan,
    output logic                signalling
);

  logic [ ExpW-1:0] field;
  logic [FracW-1:0] fraction;
  logic             field_zero;
  logic             field_ones;

  assign field       = value[FracW+:ExpW];
  assign fraction    = value[FracW-1:0];
  assign field_zero  = field == '0;
  assign field_ones  = &field;

  assign sign        = value[ExpW+FracW];
  assign exponent    = field_zero ? ExpW'(1) : field;
  assign significand = {!field_zero, fraction};
  assign zero        = field_zero && fraction == '0;
  assign infinite    = field_ones && fraction == '0;
  assign nan         = field_ones && fraction != '0;
  assign signalling  = nan && !fraction[FracW-1];

endmodule
