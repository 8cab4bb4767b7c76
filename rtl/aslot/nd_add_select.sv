// Carry-select adder whose blocks are added for both carries and picked by the carry from below.
module nd_add_select #(
    parameter int unsigned Width  = 42,
    parameter int unsigned BlockW = 11
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned NumBlocks = (Width + BlockW - 1) / BlockW;

  logic [NumBlocks:0] carry;

  assign carry[0] = carry_in;

  for (genvar k = 0; k < NumBlocks; k++) begin : g_block
    localparam int unsigned Lsb = k * BlockW;
    localparam int unsigned PartW = (Width - Lsb < BlockW) ? Width - Lsb : BlockW;

    logic [PartW:0] sum_low;
    logic [PartW:0] sum_high;

    // carry clear and carry set
    assign sum_low  = {1'b0, a[Lsb+:PartW]} + {1'b0, b[Lsb+:PartW]};
    assign sum_high = {1'b0, a[Lsb+:PartW]} + {1'b0, b[Lsb+:PartW]} + (PartW + 1)'(1);

    assign sum[Lsb+:PartW] = carry[k] ? sum_high[PartW-1:0] : sum_low[PartW-1:0];
    assign carry[k+1] = carry[k] ? sum_high[PartW] : sum_low[PartW];
  end

  // the carry out of the top block is not needed
  logic unused_carry;
  assign unused_carry = carry[NumBlocks];

endmodule
