// SECDED check bits over a data word: Hamming bits plus overall parity in the top bit.
module nd_secded_enc #(
    parameter  int unsigned DataW  = 32,
    localparam int unsigned CheckW = nd_secded_pkg::parity_bits(DataW) + 1
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  localparam int unsigned HamW = CheckW - 1;

  always_comb begin
    logic [HamW-1:0] ham;
    ham = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        if (((nd_secded_pkg::data_pos(i) >> b) & 1) != 0) begin
          ham[b] ^= data_i[i];
        end
      end
    end
    check_o = {(^data_i) ^ (^ham), ham};
  end

endmodule
