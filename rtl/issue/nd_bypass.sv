// Operand bypass at E1, where the youngest matching result replaces the value read in R.
module nd_bypass #(
    parameter int unsigned Width     = 32,
    parameter int unsigned IdxW      = 6,
    parameter int unsigned NumEarly  = 1,
    parameter int unsigned NumLate   = 4,
    parameter bit          LateGiven = 1'b0  // the late match was found a cycle earlier
) (
    input  logic                           use_i,
    input  logic [    IdxW-1:0]            idx_i,
    input  logic [   Width-1:0]            read_i,
    // sources whose match was found a cycle earlier, one-hot, youngest
    input  logic [NumEarly-1:0]            early_first_i,
    input  logic [NumEarly-1:0][Width-1:0] early_data_i,
    input  logic [NumEarly-1:0]            early_ready_i,  // the value is final
    input  logic                           early_hit_i,    // any early_first_i, from a flop
    // sources compared here, all older than the early ones, youngest first
    input  logic [ NumLate-1:0]            late_valid_i,
    input  logic [ NumLate-1:0][ IdxW-1:0] late_idx_i,
    input  logic [ NumLate-1:0][Width-1:0] late_data_i,
    input  logic [ NumLate-1:0]            late_first_i,   // one-hot, with LateGiven
    output logic [   Width-1:0]            data_o,
    output logic                           wait_o,         // the youngest match is not final yet
    output logic                           hit_o           // a source replaced the value read in R
);

  logic [NumLate-1:0] first;
  logic               early_hit;
  logic               late_hit;

  if (LateGiven) begin : g_given
    assign first = late_first_i;

    logic unused_compare;
    assign unused_compare = ^{use_i, idx_i, late_valid_i, late_idx_i};
  end else begin : g_compare
    logic [NumLate-1:0] match;

    always_comb begin
      for (int unsigned s = 0; s < NumLate; s++) begin
        match[s] = use_i && late_valid_i[s] && late_idx_i[s] == idx_i;
      end
    end

    // Each select and each output bit is a reduction of its own, so synthesis
    // builds trees instead of a priority chain.
    always_comb begin
      for (int unsigned s = 0; s < NumLate; s++) begin
        first[s] = match[s] && ((match & ((NumLate'(1) << s) - NumLate'(1))) == '0);
      end
    end

    logic unused_given;
    assign unused_given = ^late_first_i;
  end

  // The caller registers the early hit beside the select, so the reduction over the early
  // selects stays out of the data mux.
  assign early_hit = early_hit_i;
  assign late_hit = |first;
  assign hit_o = early_hit || late_hit;
  assign wait_o = |(early_first_i & ~early_ready_i);

  always_comb begin
    for (int unsigned b = 0; b < Width; b++) begin
      logic [NumEarly-1:0] early_bits;
      logic [NumLate:0] late_bits;
      for (int unsigned s = 0; s < NumEarly; s++) begin
        early_bits[s] = early_first_i[s] && early_data_i[s][b];
      end
      for (int unsigned s = 0; s < NumLate; s++) begin
        late_bits[s] = first[s] && late_data_i[s][b];
      end
      late_bits[NumLate] = !late_hit && read_i[b];
      data_o[b] = |early_bits || (!early_hit && |late_bits);
    end
  end

endmodule
