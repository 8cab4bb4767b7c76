// Accumulator file in flops, with SECDED per word.
module nd_accfile
  import nd_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NumAslots-1:0]              rd_en_i,
    input  logic [NumAslots-1:0][AccIdxW-1:0] rd_addr_i,
    output logic [NumAslots-1:0][   AccW-1:0] rd_data_o,
    output logic [NumAslots-1:0]              single_o,
    output logic [NumAslots-1:0]              double_o,
    input  logic [NumAslots-1:0]              wr_en_i,
    input  logic [NumAslots-1:0][AccIdxW-1:0] wr_addr_i,
    input  logic [NumAslots-1:0][   AccW-1:0] wr_data_i,
    input  logic [   NumAcc-1:0]              recheck_i,  // corrected reads taken at E1
    output logic                              fixed_o     // a re-check found a single-bit error
);

  localparam int unsigned CheckW = nd_secded_pkg::parity_bits(AccW) + 1;

  typedef struct packed {
    logic [CheckW-1:0] check;
    logic [AccW-1:0]   data;
  } word_t;

  word_t              words_q        [NumAcc];

  // RE-CHECK OF CORRECTED WORDS
  // Words marked at E1 are read again one per cycle, lowest first, and a word that still holds a
  // single-bit error is written back corrected. The W ports are applied after it, so a write in the
  // same cycle wins. The error is counted either way.
  logic  [NumAcc-1:0] pending_q;
  logic  [NumAcc-1:0] pick;
  word_t              recheck_word;
  logic  [  AccW-1:0] recheck_data;
  logic  [CheckW-1:0] recheck_check;
  logic               recheck_single;
  logic               recheck_double;
  logic               fixed_q;

  assign pick = pending_q & ~(pending_q - NumAcc'(1));

  always_comb begin
    recheck_word = '0;
    for (int unsigned r = 0; r < NumAcc; r++) begin
      recheck_word = recheck_word | ({$bits(word_t) {pick[r]}} & words_q[r]);
    end
  end

  nd_secded_dec #(
      .DataW(AccW)
  ) u_recheck_dec (
      .data_i  (recheck_word.data),
      .check_i (recheck_word.check),
      .data_o  (recheck_data),
      .single_o(recheck_single),
      .double_o(recheck_double)
  );

  nd_secded_enc #(
      .DataW(AccW)
  ) u_recheck_enc (
      .data_i (recheck_data),
      .check_o(recheck_check)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      fixed_q   <= 1'b0;
    end else begin
      pending_q <= (pending_q & ~pick) | recheck_i;
      fixed_q   <= recheck_single;
    end
  end

  assign fixed_o = fixed_q;

  // A double-bit error is left for the next reader, which raises the machine check.
  logic unused_recheck_double;
  assign unused_recheck_double = recheck_double;

  // WRITE PORTS
  logic [NumAslots-1:0][CheckW-1:0] wr_check;

  for (genvar w = 0; w < NumAslots; w++) begin : g_enc
    nd_secded_enc #(
        .DataW(AccW)
    ) u_enc (
        .data_i (wr_data_i[w]),
        .check_o(wr_check[w])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < NumAcc; a++) begin
        words_q[a] <= '0;
      end
    end else begin
      for (int unsigned a = 0; a < NumAcc; a++) begin
        if (pick[a] && recheck_single) begin
          words_q[a] <= '{check: recheck_check, data: recheck_data};
        end
      end
      for (int unsigned w = 0; w < NumAslots; w++) begin
        if (wr_en_i[w]) begin
          words_q[wr_addr_i[w]] <= '{check: wr_check[w], data: wr_data_i[w]};
        end
      end
    end
  end

  // READ PORTS
  for (genvar p = 0; p < NumAslots; p++) begin : g_read
    word_t            stored;
    logic  [AccW-1:0] corrected;
    logic             fix;
    logic             fail;
    logic             through;
    logic  [AccW-1:0] through_data;

    assign stored = words_q[rd_addr_i[p]];

    nd_secded_dec #(
        .DataW(AccW)
    ) u_dec (
        .data_i  (stored.data),
        .check_i (stored.check),
        .data_o  (corrected),
        .single_o(fix),
        .double_o(fail)
    );

    always_comb begin
      through = 1'b0;
      through_data = '0;
      for (int unsigned w = 0; w < NumAslots; w++) begin
        if (wr_en_i[w] && wr_addr_i[w] == rd_addr_i[p]) begin
          through = 1'b1;
          through_data = wr_data_i[w];
        end
      end
    end

    assign rd_data_o[p] = through ? through_data : corrected;
    assign single_o[p]  = rd_en_i[p] && !through && fix;
    assign double_o[p]  = rd_en_i[p] && !through && fail;
  end

endmodule
