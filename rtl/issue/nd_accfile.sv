// Accumulator file in flops with SECDED per word, one read and one write port per arithmetic slot.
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
    input  logic [NumAslots-1:0][   AccW-1:0] wr_data_i
);

  localparam int unsigned CheckW = nd_secded_pkg::parity_bits(AccW) + 1;

  typedef struct packed {
    logic [CheckW-1:0] check;
    logic [AccW-1:0]   data;
  } word_t;

  word_t words_q[NumAcc];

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
