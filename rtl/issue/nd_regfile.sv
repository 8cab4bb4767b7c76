// Register file in flops, with SECDED per word.
module nd_regfile
  import nd_pkg::*;
#(
    parameter int unsigned NumReads  = 3 * NumAslots + 2 * NumLslots + 1,
    parameter int unsigned NumWrites = NumWrPorts
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [ NumReads-1:0]               rd_en_i,
    input  logic [ NumReads-1:0][RegAddrW-1:0] rd_addr_i,
    output logic [ NumReads-1:0][    Xlen-1:0] rd_data_o,
    output logic [ NumReads-1:0]               single_o,   // the read was corrected
    output logic [ NumReads-1:0]               double_o,   // the read is uncorrectable
    input  logic [NumWrites-1:0]               wr_en_i,
    input  logic [NumWrites-1:0][RegAddrW-1:0] wr_addr_i,
    input  logic [NumWrites-1:0][    Xlen-1:0] wr_data_i,
    input  logic [  NumRegs-1:0]               recheck_i,  // corrected reads taken at E1
    output logic                               fixed_o     // a re-check found a single-bit error
);

  localparam int unsigned CheckW = nd_secded_pkg::parity_bits(Xlen) + 1;

  typedef struct packed {
    logic [CheckW-1:0] check;
    logic [Xlen-1:0]   data;
  } word_t;

  word_t               words_q        [NumRegs];

  // RE-CHECK OF CORRECTED WORDS
  // Words marked at E1 are read again one per cycle, lowest first, and a word that still holds a
  // single-bit error is written back corrected. The W ports are applied after it, so a write in the
  // same cycle wins. The error is counted either way.
  logic  [NumRegs-1:0] pending_q;
  logic  [NumRegs-1:0] pick;
  word_t               recheck_word;
  logic  [   Xlen-1:0] recheck_data;
  logic  [ CheckW-1:0] recheck_check;
  logic                recheck_single;
  logic                recheck_double;
  logic                fixed_q;

  assign pick = pending_q & ~(pending_q - NumRegs'(1));

  always_comb begin
    recheck_word = '0;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      recheck_word = recheck_word | ({$bits(word_t) {pick[r]}} & words_q[r]);
    end
  end

  nd_secded_dec #(
      .DataW(Xlen)
  ) u_recheck_dec (
      .data_i  (recheck_word.data),
      .check_i (recheck_word.check),
      .data_o  (recheck_data),
      .single_o(recheck_single),
      .double_o(recheck_double)
  );

  nd_secded_enc #(
      .DataW(Xlen)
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
  // Ports are applied in order after the write-back, so the later port wins when two name one
  // register.
  logic [NumWrites-1:0][CheckW-1:0] wr_check;

  for (genvar w = 0; w < NumWrites; w++) begin : g_enc
    nd_secded_enc #(
        .DataW(Xlen)
    ) u_enc (
        .data_i (wr_data_i[w]),
        .check_o(wr_check[w])
    );
  end

  // The all-zero word is a valid codeword, so reset leaves every register
  // reading zero without an error.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NumRegs; r++) begin
        words_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NumRegs; r++) begin
        if (pick[r] && recheck_single) begin
          words_q[r] <= '{check: recheck_check, data: recheck_data};
        end
      end
      for (int unsigned w = 0; w < NumWrites; w++) begin
        if (wr_en_i[w] && wr_addr_i[w] != '0) begin
          words_q[wr_addr_i[w]] <= '{check: wr_check[w], data: wr_data_i[w]};
        end
      end
    end
  end

  // READ PORTS
  for (genvar p = 0; p < NumReads; p++) begin : g_read
    word_t            stored;
    logic  [Xlen-1:0] corrected;
    logic             fix;
    logic             fail;
    logic             through;
    logic  [Xlen-1:0] through_data;

    assign stored = words_q[rd_addr_i[p]];

    nd_secded_dec #(
        .DataW(Xlen)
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
      for (int unsigned w = 0; w < NumWrites; w++) begin
        if (wr_en_i[w] && wr_addr_i[w] == rd_addr_i[p]) begin
          through = 1'b1;
          through_data = wr_data_i[w];
        end
      end
    end

    always_comb begin
      rd_data_o[p] = through ? through_data : corrected;
      single_o[p]  = rd_en_i[p] && !through && fix;
      double_o[p]  = rd_en_i[p] && !through && fail;
      if (rd_addr_i[p] == '0) begin
        rd_data_o[p] = '0;
        single_o[p]  = 1'b0;
        double_o[p]  = 1'b0;
      end
    end
  end

endmodule
