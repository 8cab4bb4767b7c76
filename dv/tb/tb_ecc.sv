// Flips bits of stored SECDED words through the hook paths and tells the reference model.
module tb_ecc
  import nd_pkg::*;
();

  localparam int MaxErrors = 10;
  localparam int SingleBit = 5;  // data bit flipped for a correctable error
  localparam int SecondBit = 22;  // second data bit of an uncorrectable one

  // SETTINGS
  // +ECC<n>=SPACE:ADDRESS:BITS[:PC] with SPACE itcm, dtcm, reg, acc or ptr,
  // ADDRESS a hex byte address, register number or pointer-file index
  // (8 * kind + register, kind 0 P, 1 M, 2 B, 3 L) and BITS 1 or 2. With PC
  // the error is made on the falling edge after the first commit of the
  // bundle at PC, otherwise before fetch starts.
  string space[MaxErrors];
  logic [31:0] address[MaxErrors];
  int bits[MaxErrors];
  bit timed[MaxErrors];
  logic [31:0] timed_pc[MaxErrors];
  bit done[MaxErrors];
  int count = 0;

  initial begin
    for (int n = 0; n < MaxErrors; n++) begin
      string text;
      string fields[4];
      int field;
      if (!$value$plusargs($sformatf("ECC%0d=%%s", n), text)) continue;
      field  = 0;
      fields = '{"", "", "", ""};
      foreach (text[i]) begin
        if (text[i] == ":") field++;
        else if (field < 4) fields[field] = {fields[field], string'(text[i])};
      end
      if (field != 2 && field != 3)
        $fatal(1, "ecc: +ECC%0d=%s is not SPACE:ADDRESS:BITS[:PC]", n, text);
      space[count] = fields[0];
      address[count] = fields[1].atohex();
      bits[count] = fields[2].atoi();
      timed[count] = field == 3;
      timed_pc[count] = fields[3].atohex();
      done[count] = 1'b0;
      if (bits[count] < 1 || bits[count] > 2) $fatal(1, "ecc: +ECC%0d flips 1 or 2 bits", n);
      if (space[count] == "ptr" && address[count] >= 32)
        $fatal(1, "ecc: +ECC%0d names pointer-file index %0h", n, address[count]);
      count++;
    end
  end

  function automatic bit names_dtcm();
    for (int n = 0; n < count; n++) if (space[n] == "dtcm") return 1'b1;
    return 1'b0;
  endfunction

  // A DMA read of a DTCM doubleword that still holds an uncorrectable half
  // answers with an error.
  function automatic bit uncorrectable_dtcm(logic [31:0] addr);
    for (int n = 0; n < count; n++)
    if (space[n] == "dtcm" && bits[n] == 2 && address[n][31:3] == addr[31:3]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [63:0] flip_mask(int nbits);
    return (nbits == 2) ? (64'd1 << SingleBit) | (64'd1 << SecondBit) : 64'd1 << SingleBit;
  endfunction

  // INJECTION
  // Called after the image is loaded and the model reset, before fetch.
  function automatic void inject_all();
    for (int n = 0; n < count; n++) begin
      done[n] = 1'b0;
      if (!timed[n]) inject(n);
    end
  endfunction

  // The trace lists a bundle at W, so younger bundles may already have read
  // the word. A program gives the timed word no reader for some bundles.
  always @(negedge tb_top.clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (tb_top.rst_ni && tb_top.running && trace.valid) begin
      for (int n = 0; n < count; n++) begin
        if (timed[n] && !done[n] && trace.pc == timed_pc[n]) inject(n);
      end
    end
  end

  function automatic void inject(int n);
    begin
      done[n] = 1'b1;
      case (space[n])
        "itcm": flip_itcm(address[n], flip_mask(bits[n]));
        "dtcm": flip_dtcm(address[n], flip_mask(bits[n]));
        "reg":
        tb_top.u_dut.u_core.u_operands.u_regfile.words_q[address[n]] ^=
            (Xlen + EccCheckW)'(flip_mask(
            bits[n]
        ));
        "acc":
        tb_top.u_dut.u_core.u_operands.u_accfile.words_q[address[n]] ^=
            (AccW + EccCheckW)'(flip_mask(
            bits[n]
        ));
        "ptr":
        tb_top.u_dut.u_mem.u_ptrfile.regs_q[address[n]] ^= (AddrW + EccCheckW)'(flip_mask(bits[n]));
        default: $fatal(1, "ecc: unknown space %s", space[n]);
      endcase
      case (space[n])
        "itcm", "dtcm": tb_pkg::nd_model_ecc_error(address[n], bits[n]);
        "reg": tb_pkg::nd_model_reg_ecc_error(int'(address[n]), bits[n]);
        "ptr": tb_pkg::nd_model_ptr_ecc_error(int'(address[n]), bits[n]);
        default: tb_pkg::nd_model_reg_ecc_error('h100 + int'(address[n]), bits[n]);
      endcase
      $display("ecc: %0d-bit error in %s %h%s", bits[n], space[n], address[n], timed[n] ? $sformatf
               (" after the commit of %h", timed_pc[n]) : "");
    end
  endfunction

  // WRITE-BACK
  // Once the program has halted, a register or accumulator whose single-bit
  // error the model has counted must hold a clean codeword of its value.
  function automatic void check_repaired();
    for (int n = 0; n < count; n++) begin
      logic [AccW-1:0] data;
      logic [AccW-1:0] value;
      logic [EccCheckW-1:0] check;
      int width;
      if (space[n] == "ptr") begin
        check_pointer(n);
        continue;
      end
      if (bits[n] != 1 || (space[n] != "reg" && space[n] != "acc")) continue;
      if (space[n] == "reg") begin
        if (tb_pkg::nd_model_get_reg_ecc(int'(address[n])) != 0) continue;
        data  = AccW'(tb_top.u_dut.u_core.u_operands.u_regfile.words_q[address[n]][Xlen-1:0]);
        check = tb_top.u_dut.u_core.u_operands.u_regfile.words_q[address[n]][Xlen+:EccCheckW];
        value = AccW'(tb_pkg::nd_model_get_reg(int'(address[n])));
        width = Xlen;
      end else begin
        if (tb_pkg::nd_model_get_reg_ecc('h100 + int'(address[n])) != 0) continue;
        data  = tb_top.u_dut.u_core.u_operands.u_accfile.words_q[address[n]][AccW-1:0];
        check = tb_top.u_dut.u_core.u_operands.u_accfile.words_q[address[n]][AccW+:EccCheckW];
        value = AccW'(tb_pkg::nd_model_get_acc(int'(address[n])));
        width = AccW;
      end
      tb_pkg::check(data == value && check == EccCheckW'(tb_pkg::secded_check(40'(value), width)),
                    $sformatf(
                    "ecc: %s %h holds %h check %h after its correction, expected %h",
                    space[n],
                    address[n],
                    data,
                    check,
                    value
                    ));
    end
  endfunction

  // A pointer word with a single-bit error is rewritten by the scrubber, and
  // one with two bad bits stays bad until the program writes it.
  function automatic void check_pointer(int n);
    logic [AddrW+EccCheckW-1:0] word;
    logic [AddrW-1:0] value;
    int kind;
    int index;
    kind  = int'(address[n]) / 8;
    index = int'(address[n]) % 8;
    tb_pkg::check(done[n], $sformatf("ecc: ptr %h was never injected", address[n]));
    if (!done[n] || tb_pkg::nd_model_get_ptr_ecc(int'(address[n])) != 0) return;
    word  = tb_top.u_dut.u_mem.u_ptrfile.regs_q[address[n]];
    value = tb_pkg::nd_model_get_ptr(kind, index);
    tb_pkg::check(
        word[AddrW-1:0] == value && word[AddrW+:EccCheckW] == EccCheckW'(tb_pkg::secded_check(
        40'(value), AddrW)), $sformatf(
        "ecc: ptr %h holds %h check %h at the end, expected %h",
        address[n],
        word[AddrW-1:0],
        word[AddrW+:EccCheckW],
        value
        ));
  endfunction

  initial begin
    wait (tb_top.u_monitor.halted);
    check_repaired();
  end

  // ITCM word w = a[4:2] of line a[15:5]
  function automatic void flip_itcm(logic [31:0] addr, logic [63:0] mask);
    logic [31:0] offset = addr - ItcmBase;
    int word = int'(offset[4:2]);
    int line = int'(offset[15:5]);
    case (word)
      0: tb_top.u_dut.u_fetch.u_itcm.g_bank[0].u_ram.mem_q[line] ^= mask[38:0];
      1: tb_top.u_dut.u_fetch.u_itcm.g_bank[1].u_ram.mem_q[line] ^= mask[38:0];
      2: tb_top.u_dut.u_fetch.u_itcm.g_bank[2].u_ram.mem_q[line] ^= mask[38:0];
      3: tb_top.u_dut.u_fetch.u_itcm.g_bank[3].u_ram.mem_q[line] ^= mask[38:0];
      4: tb_top.u_dut.u_fetch.u_itcm.g_bank[4].u_ram.mem_q[line] ^= mask[38:0];
      5: tb_top.u_dut.u_fetch.u_itcm.g_bank[5].u_ram.mem_q[line] ^= mask[38:0];
      6: tb_top.u_dut.u_fetch.u_itcm.g_bank[6].u_ram.mem_q[line] ^= mask[38:0];
      default: tb_top.u_dut.u_fetch.u_itcm.g_bank[7].u_ram.mem_q[line] ^= mask[38:0];
    endcase
  endfunction

  // DTCM half A[2] of bank A[5:3], row A[16:6]
  function automatic void flip_dtcm(logic [31:0] addr, logic [63:0] mask);
    logic [31:0] offset = addr - DtcmBase;
    int macro = int'({offset[5:3], offset[2]});
    int row = int'(offset[16:6]);
    `define TB_DTCM_WORD(B, H) tb_top.u_dut.u_mem.u_dtcm.g_bank[B].u_bank.g_half[H].u_ram.mem_q[row]
    case (macro)
      0: `TB_DTCM_WORD(0, 0) ^= mask[38:0];
      1: `TB_DTCM_WORD(0, 1) ^= mask[38:0];
      2: `TB_DTCM_WORD(1, 0) ^= mask[38:0];
      3: `TB_DTCM_WORD(1, 1) ^= mask[38:0];
      4: `TB_DTCM_WORD(2, 0) ^= mask[38:0];
      5: `TB_DTCM_WORD(2, 1) ^= mask[38:0];
      6: `TB_DTCM_WORD(3, 0) ^= mask[38:0];
      7: `TB_DTCM_WORD(3, 1) ^= mask[38:0];
      8: `TB_DTCM_WORD(4, 0) ^= mask[38:0];
      9: `TB_DTCM_WORD(4, 1) ^= mask[38:0];
      10: `TB_DTCM_WORD(5, 0) ^= mask[38:0];
      11: `TB_DTCM_WORD(5, 1) ^= mask[38:0];
      12: `TB_DTCM_WORD(6, 0) ^= mask[38:0];
      13: `TB_DTCM_WORD(6, 1) ^= mask[38:0];
      14: `TB_DTCM_WORD(7, 0) ^= mask[38:0];
      default: `TB_DTCM_WORD(7, 1) ^= mask[38:0];
    endcase
    `undef TB_DTCM_WORD
  endfunction

endmodule
