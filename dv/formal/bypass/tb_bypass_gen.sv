// Generator answers of the bypass harness that follow the load-store unit's rules.
module tb_bypass_gen
  import nd_pkg::*;
(
    input logic                   rst_ni,
    input logic                   c_valid,
    input lop_t   [NumLslots-1:0] c_lop,
    input gen_c_t [NumLslots-1:0] c_gen
);

  // GENERATOR COMPARE AT C
  // Both values and the mismatch stay free, so any generator may be faulty
  // and every vote outcome can be reached. The values of an access that
  // compares equal are the same, which tb_core already assumes.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < NumLslots; l++) begin
        // Exactly the loads and stores of the bundle at C are compared.
        assume (c_gen[l].valid == (c_valid && c_lop[l].valid
                                   && (c_lop[l].opcode == OpLd || c_lop[l].opcode == OpSt)));

        // The marks are those that decode gave the syllable.
        if (c_gen[l].valid) begin
          assume (c_gen[l].agu_err == c_lop[l].agu_err);
          assume (c_gen[l].chk_err == c_lop[l].chk_err);
        end
      end
    end
  end

endmodule

bind tb_core tb_bypass_gen u_gen_rules (
    .rst_ni (rst_ni),
    .c_valid(dut.c_valid_q),
    .c_lop  (dut.c_q.lop),
    .c_gen  (lsu_gen_c)
);
