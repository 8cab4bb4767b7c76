// Cover points of three stores of one bundle entering the store buffer, bound into nd_stbuf.
module tb_cover_stbuf
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic   [NumLslots-1:0]      ins_i,
    input dword_t [NumLslots-1:0]      ins_dword_i,
    input logic   [NumLslots-1:0][7:0] ins_strb_i
);

  logic       three;
  logic       one_dword;
  logic [7:0] bytes;  // every byte the three write

  assign three = ins_i == '1;
  assign one_dword = ins_dword_i[0] == ins_dword_i[1] && ins_dword_i[1] == ins_dword_i[2];
  assign bytes = ins_strb_i[0] | ins_strb_i[1] | ins_strb_i[2];

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); c_three_stores_one_byte :
  cover property (three && one_dword && $onehot(bytes));

  c_three_stores_one_word :
  cover property (three && one_dword && !$onehot(bytes) && (bytes[7:4] == '0 || bytes[3:0] == '0));

  c_three_stores_three_banks :
  cover property (three && ins_dword_i[0][BankW-1:0] != ins_dword_i[1][BankW-1:0]
      && ins_dword_i[0][BankW-1:0] != ins_dword_i[2][BankW-1:0]
      && ins_dword_i[1][BankW-1:0] != ins_dword_i[2][BankW-1:0]);

endmodule
