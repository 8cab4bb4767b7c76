// Check counters and the reference model imports shared by the testbench.
package tb_pkg;

  `include "nd_model_dpi.svh"

  // AXI bursts of up to 256 beats
  localparam int unsigned MaxBeats = 256;
  typedef logic [63:0] burst_data_t[MaxBeats];
  typedef logic [7:0] burst_strb_t[MaxBeats];
  typedef logic [1:0] burst_resp_t[MaxBeats];

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("%s", what);
    end
  endfunction

  // PLUSARG PARSING
  function automatic string next_field(ref string text);
    int cut = -1;
    string head;
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == ",") begin
        cut = i;
        break;
      end
    end
    if (cut < 0) begin
      head = text;
      text = "";
    end else begin
      head = text.substr(0, cut - 1);
      text = text.substr(cut + 1, text.len() - 1);
    end
    return head;
  endfunction

  // string::atohex stops at 32 bits, and lane and AGU values are wider.
  function automatic logic [63:0] hex64(string who, string text);
    logic [63:0] value = '0;
    for (int i = 0; i < text.len(); i++) begin
      int digit = int'(text.getc(i));
      if (digit >= "0" && digit <= "9") value = {value[59:0], 4'(digit - "0")};
      else if (digit >= "a" && digit <= "f") value = {value[59:0], 4'(digit - "a" + 10)};
      else if (digit >= "A" && digit <= "F") value = {value[59:0], 4'(digit - "A" + 10)};
      else if (digit != "_") $fatal(1, "%s: %s is not a hex number", who, text);
    end
    return value;
  endfunction

  // SECDED REFERENCE
  // Extended Hamming code of up to 40 data bits. Data bit n takes the n-th
  // position from 3 upwards that is not a power of two, Hamming bit b is the
  // parity of the data positions with bit b set, and the top bit is the
  // parity of the whole codeword.
  function automatic logic [6:0] secded_check(logic [39:0] data, int unsigned width);
    logic [5:0] hamming = '0;
    logic parity = 1'b0;
    int unsigned position = 3;
    for (int unsigned n = 0; n < width; n++) begin
      while ((position & (position - 1)) == 0) position++;
      if (data[n]) begin
        hamming ^= 6'(position);
        parity = !parity;
      end
      position++;
    end
    return {parity ^ (^hamming), hamming};
  endfunction

endpackage
