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

  logic [NumBlocks:0] block_carry;

  assign block_carry[0] = carry_in;

  // The block adders keep their hierarchy. Synthesis otherwise merges the two sums of a
  // block into one adder with the select as its carry in, which gives back the ripple chain.
  for (genvar k = 0; k < NumBlocks; k++) begin : g_block
    localparam int unsigned Lsb = k * BlockW;
    localparam int unsigned PartW = (Width - Lsb < BlockW) ? Width - Lsb : BlockW;

    logic [PartW:0] sum_clear;
    logic [PartW:0] sum_set;

    (* keep, keep_hierarchy *)
    nd_add_block #(
        .Width(PartW)
    ) u_clear (
        .a       (a[Lsb+:PartW]),
        .b       (b[Lsb+:PartW]),
        .carry_in(1'b0),
        .sum     (sum_clear)
    );

    (* keep, keep_hierarchy *)
    nd_add_block #(
        .Width(PartW)
    ) u_set (
        .a       (a[Lsb+:PartW]),
        .b       (b[Lsb+:PartW]),
        .carry_in(1'b1),
        .sum     (sum_set)
    );

    assign sum[Lsb+:PartW]  = block_carry[k] ? sum_set[PartW-1:0] : sum_clear[PartW-1:0];
    assign block_carry[k+1] = block_carry[k] ? sum_set[PartW] : sum_clear[PartW];
  end

  // UNUSED CARRY OUT
  logic unused_carry;
  assign unused_carry = block_carry[NumBlocks];

endmodule
