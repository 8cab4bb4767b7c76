// Writes program images straight into the TCM macros, or leaves the load to the AXI slave.
module tb_loader
  import nd_pkg::*;
();

  localparam int unsigned ItcmWords = ItcmBytes / 8;
  localparam int unsigned DtcmWords = DtcmBytes / 8;
  localparam int unsigned ItcmBanks = 8;
  localparam int unsigned MacroWords = 2048;

  // SETTINGS
  // +LOAD=axi loads through the AXI slave, +LOAD=backdoor or none writes the
  // macros directly.
  bit through_slave = 1'b0;

  initial begin
    string how;
    if ($value$plusargs("LOAD=%s", how)) begin
      if (how == "axi") through_slave = 1'b1;
      else if (how != "backdoor") $fatal(1, "loader: +LOAD=%s is neither axi nor backdoor", how);
    end
  end

  function automatic logic [RamDataW-1:0] codeword(logic [EccDataW-1:0] data);
    logic [6:0] check = tb_pkg::secded_check(40'(data), EccDataW);
    return {check[EccCheckW-1:0], data};
  endfunction

  // BACKDOOR
  // ITCM word w = a[4:2] of line a[15:5]. DTCM half a[2] of bank a[5:3],
  // row a[16:6], low half first.
  logic [RamDataW-1:0] itcm_macro[ItcmBanks][MacroWords];
  logic [RamDataW-1:0] dtcm_macro[DtcmBanks][2][MacroWords];

  function automatic void write_tcms(input logic [63:0] itcm_image[ItcmWords],
                                     input logic [63:0] dtcm_image[DtcmWords]);
    for (int word = 0; word < ItcmWords; word++) begin
      itcm_macro[2*(word%4)][word/4]   = codeword(itcm_image[word][31:0]);
      itcm_macro[2*(word%4)+1][word/4] = codeword(itcm_image[word][63:32]);
    end
    for (int word = 0; word < DtcmWords; word++) begin
      dtcm_macro[word%DtcmBanks][0][word/DtcmBanks] = codeword(dtcm_image[word][31:0]);
      dtcm_macro[word%DtcmBanks][1][word/DtcmBanks] = codeword(dtcm_image[word][63:32]);
    end

    `define TB_ITCM(W) \
    for (int row = 0; row < MacroWords; row++) \
      tb_top.u_dut.u_fetch.u_itcm.g_bank[W].u_ram.mem_q[row] = itcm_macro[W][row];
    `TB_ITCM(0)
    `TB_ITCM(1)
    `TB_ITCM(2)
    `TB_ITCM(3)
    `TB_ITCM(4)
    `TB_ITCM(5)
    `TB_ITCM(6)
    `TB_ITCM(7)
    `undef TB_ITCM

    `define TB_DTCM(B, H) \
    for (int row = 0; row < MacroWords; row++) \
      tb_top.u_dut.u_mem.u_dtcm.g_bank[B].u_bank.g_half[H].u_ram.mem_q[row] = dtcm_macro[B][H][row];
    `TB_DTCM(0, 0)
    `TB_DTCM(0, 1)
    `TB_DTCM(1, 0)
    `TB_DTCM(1, 1)
    `TB_DTCM(2, 0)
    `TB_DTCM(2, 1)
    `TB_DTCM(3, 0)
    `TB_DTCM(3, 1)
    `TB_DTCM(4, 0)
    `TB_DTCM(4, 1)
    `TB_DTCM(5, 0)
    `TB_DTCM(5, 1)
    `TB_DTCM(6, 0)
    `TB_DTCM(6, 1)
    `TB_DTCM(7, 0)
    `TB_DTCM(7, 1)
    `undef TB_DTCM
  endfunction

  // The DTCM as its macros hold it, for runs that skip the read-back through
  // the AXI slave. A half whose check bits do not match its data counts in
  // bad_halves.
  function automatic void read_dtcm(output logic [63:0] dtcm_image[DtcmWords],
                                    output int unsigned bad_halves);
    `define TB_DTCM(B, H) \
    for (int row = 0; row < MacroWords; row++) \
      dtcm_macro[B][H][row] = tb_top.u_dut.u_mem.u_dtcm.g_bank[B].u_bank.g_half[H].u_ram.mem_q[row];
    `TB_DTCM(0, 0)
    `TB_DTCM(0, 1)
    `TB_DTCM(1, 0)
    `TB_DTCM(1, 1)
    `TB_DTCM(2, 0)
    `TB_DTCM(2, 1)
    `TB_DTCM(3, 0)
    `TB_DTCM(3, 1)
    `TB_DTCM(4, 0)
    `TB_DTCM(4, 1)
    `TB_DTCM(5, 0)
    `TB_DTCM(5, 1)
    `TB_DTCM(6, 0)
    `TB_DTCM(6, 1)
    `TB_DTCM(7, 0)
    `TB_DTCM(7, 1)
    `undef TB_DTCM

    bad_halves = 0;
    for (int word = 0; word < DtcmWords; word++) begin
      for (int half = 0; half < 2; half++) begin
        logic [RamDataW-1:0] stored = dtcm_macro[word%DtcmBanks][half][word/DtcmBanks];
        if (stored != codeword(stored[EccDataW-1:0])) bad_halves++;
        dtcm_image[word][32*half+:32] = stored[31:0];
      end
    end
  endfunction

endmodule
