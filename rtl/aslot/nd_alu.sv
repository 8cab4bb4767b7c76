// Integer ALU of an arithmetic slot, full width and two-lane operations.
module nd_alu
  import nd_pkg::*;
(
    input  aop_e            opcode,
    input  logic [Xlen-1:0] a,
    input  logic [Xlen-1:0] b,
    input  logic [Xlen-1:0] c,
    output logic [Xlen-1:0] result,
    output logic            sat
);

  localparam int unsigned NumLanes = 2;
  localparam logic [Xlen-1:0] MaxPos = {1'b0, {(Xlen - 1) {1'b1}}};
  localparam logic [Xlen-1:0] MaxNeg = {1'b1, {(Xlen - 1) {1'b0}}};
  localparam logic [HalfW-1:0] LaneMaxPos = {1'b0, {(HalfW - 1) {1'b1}}};
  localparam logic [HalfW-1:0] LaneMaxNeg = {1'b1, {(HalfW - 1) {1'b0}}};

  // ADDER AND SUBTRACTOR
  // Both run in parallel and the opcode picks one at the end, because the
  // opcode decode is as slow as the operands that come through the bypass.
  logic            subtract;
  logic [Xlen-1:0] addend;
  logic [  Xlen:0] sum_plus;
  logic [  Xlen:0] sum_minus;
  logic [  Xlen:0] sum;
  logic            overflow;
  logic            less_signed;
  logic            less_unsigned;

  assign subtract = opcode inside {OpSub, OpSubs, OpCmplt, OpCmpltu, OpMin, OpMax, OpMinu, OpMaxu,
                                   OpSub2, OpSubs2};
  assign addend = subtract ? ~b : b;

  nd_add_select #(
      .Width(Xlen + 1)
  ) u_add (
      .a       ({1'b0, a}),
      .b       ({1'b0, b}),
      .carry_in(1'b0),
      .sum     (sum_plus)
  );

  nd_add_select #(
      .Width(Xlen + 1)
  ) u_subtract (
      .a       ({1'b0, a}),
      .b       ({1'b0, ~b}),
      .carry_in(1'b1),
      .sum     (sum_minus)
  );

  assign sum = subtract ? sum_minus : sum_plus;
  assign overflow = (a[Xlen-1] == addend[Xlen-1]) && (sum[Xlen-1] != a[Xlen-1]);
  assign less_signed = sum[Xlen-1] ^ overflow;
  assign less_unsigned = !sum[Xlen];

  // ABSOLUTE VALUE
  logic [Xlen-1:0] negated;
  logic [Xlen-1:0] magnitude;
  logic            abs_overflow;

  assign negated = ~a + 1'b1;
  assign magnitude = a[Xlen-1] ? negated : a;
  assign abs_overflow = (a == MaxNeg);

  // LANE ADDERS
  logic [NumLanes-1:0][HalfW-1:0] lane_sum;
  logic [NumLanes-1:0][HalfW-1:0] lane_sat;
  logic [NumLanes-1:0]            lane_overflow;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [HalfW-1:0] lane_a;
    logic [HalfW-1:0] lane_addend;
    logic [HalfW-1:0] lane_plus;
    logic [HalfW-1:0] lane_minus;

    assign lane_a = a[lane*HalfW+:HalfW];
    assign lane_addend = subtract ? ~b[lane*HalfW+:HalfW] : b[lane*HalfW+:HalfW];

    nd_add_select #(
        .Width(HalfW)
    ) u_add (
        .a       (lane_a),
        .b       (b[lane*HalfW+:HalfW]),
        .carry_in(1'b0),
        .sum     (lane_plus)
    );

    nd_add_select #(
        .Width(HalfW)
    ) u_subtract (
        .a       (lane_a),
        .b       (~b[lane*HalfW+:HalfW]),
        .carry_in(1'b1),
        .sum     (lane_minus)
    );

    assign lane_sum[lane] = subtract ? lane_minus : lane_plus;
    assign lane_overflow[lane] = (lane_a[HalfW-1] == lane_addend[HalfW-1]) &&
        (lane_sum[lane][HalfW-1] != lane_a[HalfW-1]);
    assign lane_sat[lane] = lane_overflow[lane] ?
        (lane_a[HalfW-1] ? LaneMaxNeg : LaneMaxPos) : lane_sum[lane];
  end

  // RESULT SELECT
  logic [Xlen-1:0] selected;

  always_comb begin
    selected = '0;
    sat = 1'b0;
    unique case (opcode)
      OpAdd, OpSub: selected = sum[Xlen-1:0];
      OpAdds, OpSubs: begin
        selected = overflow ? (a[Xlen-1] ? MaxNeg : MaxPos) : sum[Xlen-1:0];
        sat = overflow;
      end
      OpAnd: selected = a & b;
      OpOr: selected = a | b;
      OpXor: selected = a ^ b;
      OpAndn: selected = a & ~b;
      OpCmpeq: selected = {{(Xlen - 1) {1'b0}}, a == b};
      OpCmplt: selected = {{(Xlen - 1) {1'b0}}, less_signed};
      OpCmpltu: selected = {{(Xlen - 1) {1'b0}}, less_unsigned};
      OpMin: selected = less_signed ? a : b;
      OpMax: selected = less_signed ? b : a;
      OpMinu: selected = less_unsigned ? a : b;
      OpMaxu: selected = less_unsigned ? b : a;
      OpAbs: selected = magnitude;
      OpAbss: begin
        selected = abs_overflow ? MaxPos : magnitude;
        sat = abs_overflow;
      end
      OpSel: selected = (c != '0) ? a : b;
      OpAdd2, OpSub2: selected = lane_sum;
      OpAdds2, OpSubs2: begin
        selected = lane_sat;
        sat = |lane_overflow;
      end
      OpLui: selected = {b[HalfW-1:0], {HalfW{1'b0}}};
      default: selected = '0;
    endcase
  end

  assign result = selected;

endmodule
