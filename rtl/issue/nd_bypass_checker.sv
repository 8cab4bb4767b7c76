// Operands that E1 takes from the bypass, kept from the pair rules and bound into nd_core.
module nd_bypass_checker
  import nd_pkg::*;
  import nd_core_pkg::*;
#(
    parameter int unsigned NumOperands = 3 * NumAslots + 2 * NumLslots + 1,
    parameter int unsigned NumEarly    = 4 * NumAslots + 4 * NumLslots,
    parameter int unsigned NumLate     = NumWrPorts
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input logic e1_leave,  // E1 hands its bundle to E2
    input logic [NumOperands-1:0] opnd_use,
    input logic [NumOperands-1:0][RegAddrW-1:0] opnd_idx,
    input logic [NumOperands-1:0][Xlen-1:0] opnd,
    input logic [NumOperands-1:0][NumEarly-1:0] early_first,
    input logic [NumOperands-1:0][NumLate-1:0] late_first,
    input logic e2_valid,
    input bundle_t e2_bundle,
    input logic e3_valid,
    input bundle_t e3_bundle,
    input logic e4_valid,
    input bundle_t e4_bundle,
    input logic c_valid,
    input bundle_t c_bundle,
    input bundle_t w_bundle,
    input logic [NumAslots-1:0][AccW-1:0] slot_e2,  // results before duplicate forwarding
    input logic [NumAslots-1:0][AccW-1:0] slot_e3,
    input logic [NumAslots-1:0][AccW-1:0] slot_e4,
    input logic [NumAslots-1:0][AccW-1:0] slot_c,
    input logic commit_now,
    input logic [NumAslots-1:0] c_wb_en,
    input logic [NumAslots-1:0][AccW-1:0] c_wb_val,  // what W writes for the bundle in C
    input logic [NumAslots-1:0] c_fix,  // a vote's majority replaces the result
    input logic [NumWrPorts-1:0] reg_wr_en,
    input logic [NumWrPorts-1:0][RegAddrW-1:0] reg_wr_addr,
    input logic [NumWrPorts-1:0][Xlen-1:0] reg_wr_data
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NumStages = 4;  // E2, E3, E4, C
  localparam int unsigned LoadPorts = 2 * NumLslots;

  // WRITERS BY THE PAIR RULES
  // A same-bundle pair writes through the duplicate unless only the duplicate
  // is marked. A split original writes the TRF only, and its duplicate writes
  // the register at its own W.
  function automatic logic rule_writer(bundle_t b, int unsigned s);
    logic partner_marked;
    partner_marked = 1'b0;
    for (int unsigned p = 0; p < NumAslots; p++) begin
      if (32'(b.aop[s].reffu) == p) partner_marked = b.aop[p].err_opc;
    end
    if (!b.aop[s].valid || !b.aop[s].wr_reg) return 1'b0;
    if (!b.aop[s].same_bundle) return b.aop[s].mod;
    if (b.aop[s].mod) return !(b.aop[s].err_opc && !partner_marked);
    return partner_marked && !b.aop[s].err_opc;
  endfunction

  function automatic logic split_marked(bundle_t b, int unsigned s);
    return b.aop[s].mod && !b.aop[s].same_bundle && b.aop[s].err_opc;
  endfunction

  // EARLY SOURCES
  // Sources are numbered youngest first as in nd_operands: per stage the
  // loads of E4 and C (high word, then low word, later slot first), then
  // the arithmetic slots, later slot first.
  logic    [NumStages-1:0]           live;
  bundle_t [NumStages-1:0]           stage;
  logic    [NumAslots-1:0][Xlen-1:0] slot  [NumStages];

  assign live  = {c_valid, e4_valid, e3_valid, e2_valid};
  assign stage = {c_bundle, e4_bundle, e3_bundle, e2_bundle};

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      slot[0][s] = slot_e2[s][Xlen-1:0];
      slot[1][s] = slot_e3[s][Xlen-1:0];
      slot[2][s] = slot_e4[s][Xlen-1:0];
      slot[3][s] = slot_c[s][Xlen-1:0];
    end
  end

  logic [NumOperands-1:0] bad_writer;  // the producer may not write the register
  logic [NumOperands-1:0] bad_value;  // the value is not the producer's result at W
  logic [NumOperands-1:0] bad_own;  // differs from the slot's result in its stage
  logic [NumOperands-1:0] bad_commit;  // differs from what W writes for the bundle in C
  logic [NumOperands-1:0] bad_late;  // differs from the W port it was taken from
  logic [NumOperands-1:0] from_split;  // the producer is a marked split duplicate
  logic [NumOperands-1:0] from_pair;  // the producer is a member of a same-bundle pair
  logic [NumOperands-1:0][NumStages-1:0] from_stage;

  assign bad_value = bad_own | bad_commit | bad_late;

  always_comb begin
    bad_writer = '0;
    bad_own    = '0;
    bad_commit = '0;
    bad_late   = '0;
    from_split = '0;
    from_pair  = '0;
    from_stage = '0;
    for (int unsigned p = 0; p < NumOperands; p++) begin
      int unsigned n;
      n = 0;
      for (int unsigned st = 0; st < NumStages; st++) begin
        if (st >= 2) begin
          for (int l = NumLslots - 1; l >= 0; l--) begin
            if (early_first[p][n] && !(live[st] && stage[st].lop[l].valid
                && stage[st].lop[l].wr_pair
                && reg_idx(
                    reg_next(stage[st].lop[l].reg_idx)
                ) == opnd_idx[p])) begin
              bad_writer[p] = 1'b1;
            end
            if (early_first[p][n+1] && !(live[st] && stage[st].lop[l].valid
                && stage[st].lop[l].wr_reg
                && reg_idx(
                    stage[st].lop[l].reg_idx
                ) == opnd_idx[p])) begin
              bad_writer[p] = 1'b1;
            end
            n += 2;
          end
        end
        for (int s = NumAslots - 1; s >= 0; s--) begin
          if (early_first[p][n]) begin
            from_stage[p][st] = 1'b1;
            if (!live[st] || !rule_writer(
                    stage[st], s
                ) || reg_idx(
                    stage[st].aop[s].dst
                ) != opnd_idx[p]) begin
              bad_writer[p] = 1'b1;
            end
            if (split_marked(stage[st], s)) begin
              from_split[p] = 1'b1;
            end else if (opnd[p] != slot[st][s]) begin
              bad_own[p] = 1'b1;
            end
            if (stage[st].aop[s].same_bundle) from_pair[p] = 1'b1;
            // The value W will write is known once the bundle commits. After a vote
            // every younger bundle is discarded, so a voted result is left out.
            if (st == NumStages - 1 && commit_now && c_wb_en[s] && !c_fix[s]
                && opnd[p] != c_wb_val[s][Xlen-1:0]) begin
              bad_commit[p] = 1'b1;
            end
          end
          n++;
        end
      end

      // W write ports, latest port first
      for (int unsigned j = 0; j < NumLate; j++) begin
        int unsigned port;
        port = NumLate - 1 - j;
        if (late_first[p][j] && early_first[p] == '0) begin
          if (!reg_wr_en[port] || reg_wr_addr[port] != opnd_idx[p]
              || opnd[p] != reg_wr_data[port]) begin
            bad_late[p] = 1'b1;
          end
          if (port < NumAslots && !rule_writer(w_bundle, port)) bad_writer[p] = 1'b1;
          if (port >= NumAslots && port < NumAslots + LoadPorts && !w_bundle.lop[(port-NumAslots)/2].valid) begin
            bad_writer[p] = 1'b1;
          end
        end
      end

      if (!opnd_use[p]) begin
        bad_writer[p] = 1'b0;
        bad_own[p]    = 1'b0;
        bad_commit[p] = 1'b0;
        bad_late[p]   = 1'b0;
      end
    end
  end

  // The proof takes the same flags as immediate assertions.
`ifdef ND_CHECK_BYPASS
  logic [NumStages-1:0] stage_hit;

  always_comb begin
    stage_hit = '0;
    for (int unsigned p = 0; p < NumOperands; p++) begin
      if (opnd_use[p]) stage_hit |= from_stage[p];
    end
    if (rst_ni) begin
      f_bypass_writer : assert (!(e1_leave && bad_writer != '0));
      f_bypass_commit : assert (!(e1_leave && bad_commit != '0));
      f_bypass_late : assert (!(e1_leave && bad_late != '0));
      f_bypass_e2 : cover (e1_leave && stage_hit[0]);
      f_bypass_e3 : cover (e1_leave && stage_hit[1]);
      f_bypass_e4 : cover (e1_leave && stage_hit[2]);
      f_bypass_c : cover (e1_leave && stage_hit[3]);
      f_bypass_split : cover (e1_leave && (from_split & opnd_use) != '0);
      f_bypass_pair : cover (e1_leave && (from_pair & opnd_use) != '0);
    end
  end
`else
  // An operand that E1 passes on comes from an operation that the pair rules
  // let write the register, and it is the value that operation writes at W.
  a_bypass_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(e1_leave && bad_writer != '0))
  else $error("E1 took a bypassed operand from an operation that never writes the register");

  a_bypass_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(e1_leave && bad_value != '0))
  else $error("E1 took a bypassed operand that differs from the value written at W");

  // REACHED
  for (genvar st = 0; st < NumStages; st++) begin : g_cover
    logic hit;
    always_comb begin
      hit = 1'b0;
      for (int unsigned p = 0; p < NumOperands; p++) begin
        if (opnd_use[p] && from_stage[p][st]) hit = 1'b1;
      end
    end
    c_bypass_stage :
    cover property (@(posedge clk_i) disable iff (!rst_ni) e1_leave && hit);
  end

  c_bypass_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) e1_leave && (from_split & opnd_use) != '0);
  c_bypass_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) e1_leave && (from_pair & opnd_use) != '0);

`endif

endmodule
