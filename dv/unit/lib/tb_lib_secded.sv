// SECDED encoder and decoder checks for one data width.
module tb_lib_secded #(
    parameter int unsigned DataW = 32,
    parameter int unsigned Words = 6    // random data words per error sweep
);

  // REFERENCE CODE
  // Extended Hamming code built position by position: data bits fill the
  // positions that are not powers of two, from 3 upwards.
  function automatic int unsigned ham_bits();
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < DataW + bits + 1) bits++;
    return bits;
  endfunction

  localparam int unsigned HamW = ham_bits();
  localparam int unsigned CheckW = HamW + 1;
  localparam int unsigned CodeW = DataW + CheckW;

  function automatic logic [CheckW-1:0] reference_check(logic [DataW-1:0] data);
    logic [127:0] position;
    logic [HamW-1:0] ham;
    int unsigned next_bit;
    position = '0;
    next_bit = 0;
    for (int unsigned pos = 1; next_bit < DataW; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        position[pos] = data[next_bit];
        next_bit++;
      end
    end
    for (int unsigned b = 0; b < HamW; b++) begin
      ham[b] = 1'b0;
      for (int unsigned pos = 3; pos < 128; pos++) begin
        if ((pos & (pos - 1)) != 0 && ((pos >> b) & 1) != 0) ham[b] ^= position[pos];
      end
    end
    return {(^data) ^ (^ham), ham};
  endfunction

  // DESIGN UNDER TEST
  logic [DataW-1:0] enc_data;
  logic [CheckW-1:0] enc_check;
  logic [DataW-1:0] dec_data;
  logic [CheckW-1:0] dec_check;
  logic [DataW-1:0] dec_out;
  logic dec_single;
  logic dec_double;

  nd_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  nd_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .data_i  (dec_data),
      .check_i (dec_check),
      .data_o  (dec_out),
      .single_o(dec_single),
      .double_o(dec_double)
  );

  int passed = 0;
  int failed = 0;
  bit done = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL secded %0d: %s", DataW, what);
    end
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] data;
    for (int unsigned i = 0; i < DataW; i++) data[i] = 1'($urandom());
    return data;
  endfunction

  task automatic apply(logic [CodeW-1:0] code);
    dec_data  = code[DataW-1:0];
    dec_check = code[CodeW-1:DataW];
    #1;
  endtask

  initial begin
    logic [DataW-1:0] data;
    logic [CodeW-1:0] code;
    int unsigned errors_ok;
    #1;

    // ENCODER
    for (int n = 0; n < 200 + DataW; n++) begin
      data = (n < DataW) ? (DataW'(1) << n) : random_data();
      enc_data = data;
      #1;
      check(enc_check == reference_check(data), $sformatf(
            "check bits of %h: %h, expected %h", data, enc_check, reference_check(data)));
    end

    for (int word = 0; word < Words; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      code = {reference_check(data), data};

      // CLEAN WORD
      apply(code);
      check(dec_out == data && !dec_single && !dec_double, $sformatf(
            "clean word %h: out %h single %b double %b", data, dec_out, dec_single, dec_double));

      // EVERY SINGLE ERROR
      errors_ok = 0;
      for (int unsigned bit_a = 0; bit_a < CodeW; bit_a++) begin
        apply(code ^ (CodeW'(1) << bit_a));
        if (dec_out == data && dec_single && !dec_double) begin
          errors_ok++;
        end else if (failed < 20) begin
          $display("single error at bit %0d of %h: out %h single %b double %b", bit_a, data,
                   dec_out, dec_single, dec_double);
        end
      end
      check(errors_ok == CodeW, $sformatf("%0d of %0d single errors corrected", errors_ok, CodeW));

      // EVERY DOUBLE ERROR
      errors_ok = 0;
      for (int unsigned bit_a = 0; bit_a < CodeW; bit_a++) begin
        for (int unsigned bit_b = bit_a + 1; bit_b < CodeW; bit_b++) begin
          apply(code ^ (CodeW'(1) << bit_a) ^ (CodeW'(1) << bit_b));
          if (!dec_single && dec_double) begin
            errors_ok++;
          end else if (failed < 20) begin
            $display("double error at bits %0d and %0d of %h: single %b double %b", bit_a, bit_b,
                     data, dec_single, dec_double);
          end
        end
      end
      check(errors_ok == CodeW * (CodeW - 1) / 2, $sformatf(
            "%0d of %0d double errors flagged", errors_ok, CodeW * (CodeW - 1) / 2));
    end
    done = 1'b1;
  end

endmodule
