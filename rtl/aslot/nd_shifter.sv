// Barrel shifter of an arithmetic slot, with saturating shifts and bit counts.
module nd_shifter
  import nd_pkg::*;
(
    input  aop_e            opcode,
    input  logic [Xlen-1:0] a,
    // only the low bits give the amount
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [Xlen-1:0] b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [Xlen-1:0] result,
    output logic            sat
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned AmountW = $clog2(Xlen);
  localparam int unsigned LaneAmountW = $clog2(HalfW);
  localparam int unsigned CountW = $clog2(Xlen) + 1;
  localparam logic [Xlen-1:0] MaxPos = {1'b0, {(Xlen - 1) {1'b1}}};
  localparam logic [Xlen-1:0] MaxNeg = {1'b1, {(Xlen - 1) {1'b0}}};
  localparam logic [HalfW-1:0] LaneMaxPos = {1'b0, {(HalfW - 1) {1'b1}}};
  localparam logic [HalfW-1:0] LaneMaxNeg = {1'b1, {(HalfW - 1) {1'b0}}};

  // Leading zeros by halving steps, Xlen for a zero input.
  function automatic logic [CountW-1:0] leading_zeros(logic [Xlen-1:0] value);
    logic [  Xlen-1:0] rest;
    logic [CountW-1:0] count;
    rest  = value;
    count = '0;
    for (int step = Xlen / 2; step >= 1; step = step / 2) begin
      if ((rest >> (Xlen - step)) == '0) begin
        count = count + CountW'(step);
        rest  = rest << step;
      end
    end
    if (value == '0) count = CountW'(Xlen);
    return count;
  endfunction

  logic [    AmountW-1:0] amount;
  logic [LaneAmountW-1:0] lane_amount;

  assign amount = b[AmountW-1:0];
  assign lane_amount = b[LaneAmountW-1:0];

  // FULL-WIDTH SHIFTS
  logic [  Xlen-1:0] rotated;
  logic [2*Xlen-1:0] widened;
  logic              widened_overflow;

  assign rotated = Xlen'({a, a} >> amount);
  assign widened = {{Xlen{a[Xlen-1]}}, a} << amount;
  assign widened_overflow = (widened[2*Xlen-1:Xlen-1] != {(Xlen + 1) {1'b0}}) &&
      (widened[2*Xlen-1:Xlen-1] != {(Xlen + 1) {1'b1}});

  // LANE SHIFTS
  logic [NumLanes-1:0][HalfW-1:0] lane_left;
  logic [NumLanes-1:0][HalfW-1:0] lane_logical;
  logic [NumLanes-1:0][HalfW-1:0] lane_arith;
  logic [NumLanes-1:0][HalfW-1:0] lane_sat;
  logic [NumLanes-1:0]            lane_overflow;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [  HalfW-1:0] value;
    logic [2*HalfW-1:0] lane_widened;

    assign value = a[lane*HalfW+:HalfW];
    assign lane_widened = {{HalfW{value[HalfW-1]}}, value} << lane_amount;
    assign lane_left[lane] = lane_widened[HalfW-1:0];
    assign lane_logical[lane] = value >> lane_amount;
    assign lane_arith[lane] = $signed(value) >>> lane_amount;
    assign lane_overflow[lane] = (lane_widened[2*HalfW-1:HalfW-1] != {(HalfW + 1) {1'b0}}) &&
        (lane_widened[2*HalfW-1:HalfW-1] != {(HalfW + 1) {1'b1}});
    assign lane_sat[lane] = lane_overflow[lane] ?
        (value[HalfW-1] ? LaneMaxNeg : LaneMaxPos) : lane_left[lane];
  end

  // BIT COUNTS
  // Redundant sign bits are the leading zeros of the neighbour differences.
  // Bit 0 is forced, so that 0 and -1 count Xlen - 1.
  logic [CountW-1:0] zeros;
  logic [CountW-1:0] sign_bits;

  assign zeros = leading_zeros(a);
  assign sign_bits = leading_zeros((a ^ (a << 1)) | {{(Xlen - 1) {1'b0}}, 1'b1});

  // RESULT SELECT
  logic [Xlen-1:0] selected;

  always_comb begin
    selected = '0;
    sat = 1'b0;
    unique case (opcode)
      OpSll:   selected = widened[Xlen-1:0];
      OpSrl:   selected = a >> amount;
      OpSra:   selected = $signed(a) >>> amount;
      OpRor:   selected = rotated;
      OpSlls: begin
        selected = widened_overflow ? (a[Xlen-1] ? MaxNeg : MaxPos) : widened[Xlen-1:0];
        sat = widened_overflow;
      end
      OpSll2:  selected = lane_left;
      OpSrl2:  selected = lane_logical;
      OpSra2:  selected = lane_arith;
      OpSlls2: begin
        selected = lane_sat;
        sat = |lane_overflow;
      end
      OpCls:   selected = Xlen'(sign_bits);
      OpClz:   selected = Xlen'(zeros);
      default: selected = '0;
    endcase
  end

  assign result = selected;

endmodule
