// Significand multiplier of the FMA, reduced to a sum and a carry word without the final add.
module nd_fma_mul #(
    parameter  int unsigned SigW  = 24,
    localparam int unsigned ProdW = 2 * SigW
) (
    input  logic [ SigW-1:0] a,
    input  logic [ SigW-1:0] b,
    output logic [ProdW-1:0] sum,
    output logic [ProdW-1:0] carry
);

  // Each level replaces every three rows by a sum and a carry row, so a
  // 24-row array needs eight levels of full adders. Both words are kept
  // modulo 2^ProdW, which the product never reaches.
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows = SigW;
    for (int unsigned i = 0; i < level; i++) rows = rows - rows / 3;
    return rows;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned level = 0;
    while (rows_at(level) > 2) level++;
    return level;
  endfunction

  localparam int unsigned NumLevels = num_levels();

  for (genvar level = 0; level <= NumLevels; level++) begin : g_level
    localparam int unsigned Rows = rows_at(level);
    logic [Rows-1:0][ProdW-1:0] row;

    if (level == 0) begin : g_partial
      for (genvar r = 0; r < SigW; r++) begin : g_row
        assign row[r] = b[r] ? ProdW'(a) << r : '0;
      end
    end else begin : g_reduce
      localparam int unsigned Above = rows_at(level - 1);
      localparam int unsigned Groups = Above / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_counter
        logic [ProdW-1:0] x;
        logic [ProdW-1:0] y;
        logic [ProdW-1:0] z;

        assign x = g_level[level-1].row[3*g];
        assign y = g_level[level-1].row[3*g+1];
        assign z = g_level[level-1].row[3*g+2];
        assign row[2*g] = x ^ y ^ z;
        assign row[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar r = 3 * Groups; r < Above; r++) begin : g_pass
        assign row[r-Groups] = g_level[level-1].row[r];
      end
    end
  end

  assign sum   = g_level[NumLevels].row[0];
  assign carry = g_level[NumLevels].row[1];

endmodule
