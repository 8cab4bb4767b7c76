// Leading-zero count of the FMA sum as a tree of two-input merges.
module nd_fma_lzc #(
    parameter  int unsigned Width  = 101,
    localparam int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] value,
    output logic [CountW-1:0] zeros
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Padded = 2 ** Levels;

  // A node of level l covers 2^l bits. The value sits at the top of the
  // padded word, so the zero padding below it never counts.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Padded >> level;
    logic [Nodes-1:0]             found;
    logic [Nodes-1:0][Levels-1:0] count;

    if (level == 0) begin : g_leaf
      assign found = Padded'(value) << (Padded - Width);
      assign count = '0;
    end else begin : g_merge
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        logic high;

        assign high = g_level[level-1].found[2*n+1];
        assign found[n] = high || g_level[level-1].found[2*n];
        assign count[n] = high ? g_level[level-1].count[2*n+1] :
            g_level[level-1].count[2*n] | (Levels'(1) << (level - 1));
      end
    end
  end

  assign zeros = g_level[Levels].found[0] ? CountW'(g_level[Levels].count[0]) : CountW'(Width);

endmodule
