// SECDED check and correction of one word.
module nd_secded_dec #(
    parameter  int unsigned DataW  = 32,
    localparam int unsigned CheckW = nd_secded_pkg::parity_bits(DataW) + 1
) (
    input  logic [ DataW-1:0] data_i,
    input  logic [CheckW-1:0] check_i,
    output logic [ DataW-1:0] data_o,
    output logic              single_o,  // corrected, data_o is good
    output logic              double_o   // uncorrectable
);

  localparam int unsigned HamW = CheckW - 1;

  logic [CheckW-1:0] recomputed;
  logic [  HamW-1:0] syndrome;
  logic              parity_err;

  nd_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome   = recomputed[HamW-1:0] ^ check_i[HamW-1:0];
  // The recomputed overall bit covers only the data, so the recomputed Hamming
  // bits and the received check bits are added to give the codeword parity.
  assign parity_err = recomputed[HamW] ^ (^recomputed[HamW-1:0]) ^ (^check_i);

  always_comb begin
    data_o = data_i;
    for (int unsigned i = 0; i < DataW; i++) begin
      if (parity_err && syndrome == HamW'(nd_secded_pkg::data_pos(i))) begin
        data_o[i] = ~data_i[i];
      end
    end
  end

  assign single_o = parity_err;
  assign double_o = !parity_err && (syndrome != '0);

endmodule
