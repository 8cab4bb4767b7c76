// Parallel-prefix adder with carry-in for the wide sums of the FMA.
module nd_fma_adder #(
    parameter int unsigned Width = 101
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);

  // Position 0 of the prefix tree holds the carry-in, so position i + 1
  // gives the carry out of bit i. Written as a Kogge-Stone tree, because
  // synthesis left long ripple stretches in the wide adders it built from +.
  localparam int unsigned Span = Width + 1;
  localparam int unsigned Levels = $clog2(Span);

  logic [Width-1:0] propagate;

  assign propagate = a ^ b;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    // The last level leaves its propagate terms and the carry out unread.
    // verilator lint_off UNUSEDSIGNAL
    logic [Span-1:0] generate_bits;
    logic [Span-1:0] propagate_bits;
    // verilator lint_on UNUSEDSIGNAL

    if (level == 0) begin : g_leaf
      assign generate_bits  = {a & b, carry_in};
      assign propagate_bits = {propagate, 1'b0};
    end else begin : g_merge
      localparam int unsigned Distance = 2 ** (level - 1);

      for (genvar i = 0; i < Span; i++) begin : g_node
        if (i < Distance) begin : g_keep
          assign generate_bits[i]  = g_level[level-1].generate_bits[i];
          assign propagate_bits[i] = g_level[level-1].propagate_bits[i];
        end else begin : g_combine
          assign generate_bits[i] = g_level[level-1].generate_bits[i]
              || (g_level[level-1].propagate_bits[i] && g_level[level-1].generate_bits[i-Distance]);
          assign propagate_bits[i] = g_level[level-1].propagate_bits[i]
              && g_level[level-1].propagate_bits[i-Distance];
        end
      end
    end
  end

  assign sum = propagate ^ g_level[Levels].generate_bits[Width-1:0];

endmodule
