// Burst records and the reference rules of the AXI slave testbench.
package tb_axi_pkg;

  localparam int unsigned WinBytes = 1 << 18;
  localparam int unsigned BusBytes = 8;
  localparam int unsigned HotBytes = 4096;

  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [1:0] RespDecErr = 2'b11;

  typedef enum int {
    RegionItcm,
    RegionDtcm,
    RegionNone
  } region_e;

  class axi_burst;
    bit            wr;
    bit     [ 3:0] id;
    bit     [31:0] addr;
    bit     [ 7:0] len;
    bit     [ 2:0] size;
    bit     [ 1:0] kind;
    bit     [63:0] data                                   [$];
    bit     [ 7:0] strb                                   [$];
    int            beat;  // R beats seen, or W beats sent
    bit            bad;
    bit            w_done;
    longint        first_cycle;
    longint        last_cycle;
  endclass

  // MEMORY CONTENTS
  function automatic bit [7:0] init_byte(int unsigned addr);
    int unsigned mix;
    mix = addr * 32'h9e37_79b1;
    return mix[23:16] ^ addr[7:0];
  endfunction

  function automatic region_e region_of(int unsigned addr);
    int unsigned window;
    window = addr % WinBytes;
    if (window >= 32'h2_0000) return RegionDtcm;
    if (window >= 32'h1_0000) return RegionNone;
    return RegionItcm;
  endfunction

  // A few words in the first 4 KiB of each TCM answer every access with
  // an uncorrectable error.
  function automatic bit poisoned(int unsigned addr);
    int unsigned window;
    int unsigned word;
    window = addr % WinBytes;
    if (region_of(window) == RegionNone) return 1'b0;
    if ((window % 32'h1_0000) >= HotBytes) return 1'b0;
    word = window / BusBytes;
    return ((word * 37 + 11) % 53) == 0;
  endfunction

  // BURST ADDRESSES
  // Written after the address and byte-lane equations of the AXI
  // specification, with division and multiplication.
  function automatic int unsigned beat_addr(axi_burst b, int n);
    int unsigned bytes;
    int unsigned beats;
    int unsigned start;
    int unsigned aligned;
    int unsigned total;
    int unsigned boundary;
    int unsigned addr;
    bytes   = 1 << b.size;
    beats   = int'(b.len) + 1;
    start   = b.addr;
    aligned = (start / bytes) * bytes;
    if (b.kind == BurstFixed || n == 0) return start;
    addr = aligned + n * bytes;
    if (b.kind == BurstWrap) begin
      total = bytes * beats;
      boundary = (start / total) * total;
      if (addr >= boundary + total) addr = addr - total;
    end
    return addr;
  endfunction

  function automatic void beat_lanes(axi_burst b, int n, output int lower, output int upper);
    int unsigned bytes;
    int unsigned addr;
    int unsigned aligned;
    int unsigned base;
    bytes = 1 << b.size;
    addr = beat_addr(b, n);
    aligned = (addr / bytes) * bytes;
    base = (addr / BusBytes) * BusBytes;
    lower = addr - base;
    upper = aligned + bytes - 1 - base;
  endfunction

  function automatic bit [7:0] lane_bits(axi_burst b, int n);
    int lower;
    int upper;
    bit [7:0] bits;
    beat_lanes(b, n, lower, upper);
    bits = '0;
    for (int lane = lower; lane <= upper; lane++) bits[lane] = 1'b1;
    return bits;
  endfunction

  // byte range [low, high] of the decoded window that the burst touches
  function automatic void burst_span(axi_burst b, output int unsigned low,
                                     output int unsigned high);
    int unsigned addr;
    low  = WinBytes;
    high = 0;
    for (int n = 0; n <= b.len; n++) begin
      addr = (beat_addr(b, n) % WinBytes) / BusBytes * BusBytes;
      if (addr < low) low = addr;
      if (addr + BusBytes - 1 > high) high = addr + BusBytes - 1;
    end
  endfunction

  function automatic bit overlaps(axi_burst a, axi_burst b);
    int unsigned a_low;
    int unsigned a_high;
    int unsigned b_low;
    int unsigned b_high;
    burst_span(a, a_low, a_high);
    burst_span(b, b_low, b_high);
    return (a_low <= b_high) && (b_low <= a_high);
  endfunction

  // EXPECTED RESPONSES
  function automatic bit [1:0] read_resp(axi_burst b, int n);
    int unsigned addr;
    addr = beat_addr(b, n);
    if (region_of(addr) == RegionNone) return RespDecErr;
    if (poisoned(addr)) return RespSlvErr;
    return RespOkay;
  endfunction

  function automatic bit [1:0] write_resp(axi_burst b);
    int unsigned addr;
    if (region_of(b.addr) == RegionNone) return RespDecErr;
    for (int n = 0; n <= b.len; n++) begin
      addr = beat_addr(b, n);
      if (poisoned(addr) && ((b.strb[n] & lane_bits(b, n)) != 0)) return RespSlvErr;
    end
    return RespOkay;
  endfunction

endpackage
