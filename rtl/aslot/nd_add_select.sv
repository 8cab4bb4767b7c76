// Carry-select adder whose blocks are added for both carries and picked by the carry from below.
module nd_add_select #(
    parameter int unsigned Width  = 42,
    parameter int unsigned BlockW = 8
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  localparam int unsigned NumBlocks = (Width + BlockW - 1) / BlockW;

  // The carries are written out bit by bit. Synthesis merges the two sums of a block
  // into one adder with the select as its carry in when they are written as additions,
  // which gives back the ripple chain.
  logic [    Width-1:0] propagate;
  logic [    Width-1:0] generated;
  logic [NumBlocks:0] block_carry;

  assign propagate = a ^ b;
  assign generated = a & b;
  assign block_carry[0] = carry_in;

  for (genvar k = 0; k < NumBlocks; k++) begin : g_block
    localparam int unsigned Lsb = k * BlockW;
    localparam int unsigned PartW = (Width - Lsb < BlockW) ? Width - Lsb : BlockW;

    logic [PartW:0] carry_clear;
    logic [PartW:0] carry_set;

    // carry chains for a clear and a set carry in
    assign carry_clear[0] = 1'b0;
    assign carry_set[0]   = 1'b1;

    for (genvar i = 0; i < PartW; i++) begin : g_carry
      assign carry_clear[i+1] = generated[Lsb+i] || (propagate[Lsb+i] && carry_clear[i]);
      assign carry_set[i+1]   = generated[Lsb+i] || (propagate[Lsb+i] && carry_set[i]);
    end

    for (genvar i = 0; i < PartW; i++) begin : g_bit
      assign sum[Lsb+i] = propagate[Lsb+i] ^ (block_carry[k] ? carry_set[i] : carry_clear[i]);
    end

    assign block_carry[k+1] = block_carry[k] ? carry_set[PartW] : carry_clear[PartW];
  end

  // the carry out of the top block is not needed
  logic unused_carry;
  assign unused_carry = block_carry[NumBlocks];

endmodule
