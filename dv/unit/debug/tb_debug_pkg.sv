// Reference contents and expected values of the debug unit testbench.
package tb_debug_pkg;
  import nd_pkg::*;

  localparam int unsigned ItcmWords = 8192;  // 64 KiB of doublewords
  localparam int unsigned DtcmWords = 16384;  // 128 KiB

  // MEMORY CONTENTS
  function automatic logic [63:0] init_word(int unsigned tag, int unsigned index);
    int unsigned mix;
    mix = (index + 1) * 32'h9e37_79b1;
    return {mix ^ tag, ~mix ^ (tag << 8) ^ index};
  endfunction

  // CORE-SIDE VALUES
  // The behavioural core answers a fault select and a state access with
  // these values, so the testbench can predict prdata without the design.
  function automatic logic [31:0] fault_value(logic [7:0] sel);
    return {8'hfa, sel, ~sel, 8'h3c} ^ (32'(sel) << 1);
  endfunction

  function automatic logic [31:0] state_value(dbg_space_e space, logic [11:0] index);
    return 32'h5e00_0000 ^ (32'(space) << 20) ^ (32'(index) * 32'h0001_0203);
  endfunction

  // FAULT SELECT OF AN APB ADDRESS, FROM THE REGISTER MAP
  function automatic logic [7:0] fault_sel_of(logic [11:0] addr);
    if (addr >= 12'he00) return 8'h80 + 8'((addr - 12'he00) / 32 * 8 + (addr % 32) / 4);
    if (addr >= 12'hd00) return 8'h40 + 8'((addr - 12'hd00) / 16 * 4 + (addr % 16) / 4);
    if (addr >= 12'h2c0) return 8'h30 + 8'((addr - 12'h2c0) / 4);
    if (addr >= 12'h240) return 8'h10 + 8'((addr - 12'h240) / 16 * 4 + (addr % 16) / 4);
    if (addr >= 12'h220) return 8'h08 + 8'((addr - 12'h220) / 4);
    if (addr >= 12'h210) return 8'h04 + 8'((addr - 12'h210) / 4);
    return 8'((addr - 12'h200) / 4);
  endfunction

endpackage
