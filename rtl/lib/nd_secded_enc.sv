// SECDED check bits of a data word, with the overall parity in the top bit.
module nd_secded_enc #(
    parameter  int unsigned DataW  = 32,
    localparam int unsigned CheckW = nd_secded_pkg::parity_bits(DataW) + 1
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  localparam int unsigned HamW = CheckW - 1;

  always_comb begin
    logic [HamW-1:0] hamming;
    hamming = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        if (((nd_secded_pkg::data_pos(i) >> b) & 1) != 0) begin
          hamming[b] ^= data_i[i];
        end
      end
    end
    check_o = {(^data_i) ^ (^hamming), hamming};
  end

endmodule
