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
    input logic [NumEarly-1:0][Xlen-1:0] early_data,  // what each early source offers now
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
    input logic [NumAslots-1:0] rdy_e2,  // the result in E2 is final
    input logic [NumAslots-1:0] rdy_e3,
    input logic [NumAslots-1:0] rdy_e4,
    input logic hold_c,  // C and older stay, W takes a bubble
    input logic vote_active,  // the bundle in C is being voted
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
  localparam int unsigned NumPlaces = LoadPorts + NumAslots;  // sources of one stage, as in E4
  localparam int unsigned PlaceW = $clog2(NumPlaces);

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
  logic    [NumStages-1:0]                live;
  bundle_t [NumStages-1:0]                stage;
  logic    [NumAslots-1:0][     Xlen-1:0] slot  [NumStages];
  logic    [NumStages-1:0][NumAslots-1:0] ready;

  assign live  = {c_valid, e4_valid, e3_valid, e2_valid};
  assign ready = {{NumAslots{1'b1}}, rdy_e4, rdy_e3, rdy_e2};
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
  logic [NumOperands-1:0] bad_ready;  // the result is not final in the stage it was taken from
  logic [NumOperands-1:0] from_split;  // the producer is a marked split duplicate
  logic [NumOperands-1:0] from_pair;  // the producer is a member of a same-bundle pair
  logic [NumOperands-1:0][NumStages-1:0] from_stage;
  logic [NumOperands-1:0][NumStages-1:0] take_stage;  // any early source, loads included
  logic [NumOperands-1:0][PlaceW-1:0] take_place;  // its place in the stage, loads first

  assign bad_value = bad_own | bad_commit | bad_late;

  always_comb begin
    bad_writer = '0;
    bad_own    = '0;
    bad_commit = '0;
    bad_late   = '0;
    bad_ready  = '0;
    from_split = '0;
    from_pair  = '0;
    from_stage = '0;
    take_stage = '0;
    take_place = '0;
    for (int unsigned p = 0; p < NumOperands; p++) begin
      int unsigned n;
      n = 0;
      for (int unsigned st = 0; st < NumStages; st++) begin
        int unsigned first;  // number of the first source of the stage
        first = n;
        if (st >= 2) begin
          for (int l = NumLslots - 1; l >= 0; l--) begin
            if (early_first[p][n] && !(live[st] && stage[st].lop[l].valid
                && stage[st].lop[l].wr_pair
                && reg_idx(
                    reg_next(stage[st].lop[l].reg_idx)
                ) == opnd_idx[p])) begin
              bad_writer[p] = 1'b1;
            end
            if (early_first[p][n]) begin
              take_stage[p][st] = 1'b1;
              take_place[p] = PlaceW'(n - first);
            end
            if (early_first[p][n+1]) begin
              take_stage[p][st] = 1'b1;
              take_place[p] = PlaceW'(n + 1 - first);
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
            take_stage[p][st] = 1'b1;
            take_place[p] = PlaceW'(n - first + ((st >= 2) ? 0 : LoadPorts));
            if (!ready[st][s]) bad_ready[p] = 1'b1;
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
        bad_ready[p]  = 1'b0;
      end
    end
  end

  // VALUE AFTER W
  // An operand taken from E2 to C is kept with the bundle that supplied it and
  // moves on with that bundle. Once the bundle has written at W, the register
  // must hold exactly what E1 took. A voted bundle drops what was taken from
  // it, because the vote discards every bundle that took it.
`ifdef ND_CHECK_BYPASS
  // The proof follows one operand of one bundle, which the solver picks as it
  // leaves E1, on a register picked in reset. Any failure shows for the
  // operand it concerns, and no two operands meet in one record.
  localparam int unsigned NumWatched = 1;
  localparam int unsigned OperandW = $clog2(NumOperands);

  logic [RegAddrW-1:0] watch_pick;  // left undriven, so the proof makes it free
  logic [RegAddrW-1:0] watch_q;
  logic watch_take;  // undriven as well
  logic [OperandW-1:0] watch_operand;  // undriven as well
  logic watch_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watch_q <= watch_pick;
  end
`else
  localparam int unsigned NumWatched = NumRegs;
`endif

  logic [NumWatched-1:0][RegAddrW-1:0] watched;

  always_comb begin
    for (int unsigned i = 0; i < NumWatched; i++) begin
`ifdef ND_CHECK_BYPASS
      watched[i] = watch_q;
`else
      watched[i] = RegAddrW'(i);
`endif
    end
  end

  typedef struct packed {
    logic              valid;
    logic              clash;  // two operands took different values or places
    logic              split;  // taken from a marked split duplicate
    logic [PlaceW-1:0] place;
    logic [Xlen-1:0]   value;
  } taken_t;

  taken_t [NumStages-1:0][NumWatched-1:0] taken_q;
  taken_t [NumStages-1:0][NumWatched-1:0] taken;  // with what E1 takes now
  taken_t [NumWatched-1:0] taken_w_q;

  logic [NumOperands-1:0] follow;  // the operand is kept if taken from E2 to C

  always_comb begin
    for (int unsigned p = 0; p < NumOperands; p++) begin
`ifdef ND_CHECK_BYPASS
      follow[p] = watch_take && !watch_busy && OperandW'(p) == watch_operand;
`else
      follow[p] = 1'b1;
`endif
    end
  end

  always_comb begin
    for (int unsigned st = 0; st < NumStages; st++) begin
      for (int unsigned i = 0; i < NumWatched; i++) begin
        taken[st][i] = live[st] ? taken_q[st][i] : '0;
        if (st == NumStages - 1 && vote_active) taken[st][i] = '0;
      end
    end
    for (int unsigned p = 0; p < NumOperands; p++) begin
      for (int unsigned st = 0; st < NumStages; st++) begin
        for (int unsigned i = 0; i < NumWatched; i++) begin
          if (e1_leave && follow[p] && opnd_use[p] && take_stage[p][st]
              && opnd_idx[p] == watched[i]) begin
            if (taken[st][i].valid && (taken[st][i].value != opnd[p]
                || taken[st][i].place != take_place[p])) begin
              taken[st][i].clash = 1'b1;
            end
            taken[st][i].valid = 1'b1;
            taken[st][i].place = take_place[p];
            taken[st][i].value = opnd[p];
            if (from_split[p]) taken[st][i].split = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      taken_w_q <= '0;
    end else if (!hold_c) begin
      taken_w_q  <= commit_now ? taken[NumStages-1] : '0;
      taken_q[0] <= '0;
      for (int unsigned st = 1; st < NumStages; st++) taken_q[st] <= taken[st-1];
    end else begin
      taken_w_q <= '0;
      taken_q   <= taken;
    end
  end

`ifdef ND_CHECK_BYPASS
  always_comb begin
    watch_busy = taken_w_q[0].valid;
    for (int unsigned st = 0; st < NumStages; st++) begin
      if (taken_q[st][0].valid) watch_busy = 1'b1;
    end
  end
`endif

  // KEPT ON THE WAY
  // While the producer moves to W, the place it was taken from still writes
  // the register by the pair rules and keeps offering exactly what E1 took,
  // so the check at W needs only its last cycle. The value of a marked split
  // duplicate is left out, because the original that it follows may be of
  // another class, and its bundle then takes the schedule violation at C and
  // never reaches W.
  localparam int unsigned E2Base = 0;
  localparam int unsigned E3Base = NumAslots;
  localparam int unsigned E4Base = 2 * NumAslots;
  localparam int unsigned CBase = 3 * NumAslots + LoadPorts;

  function automatic logic place_writes(bundle_t b, logic [PlaceW-1:0] place,
                                        logic [RegAddrW-1:0] idx);
    logic writes;
    writes = 1'b0;
    for (int l = NumLslots - 1; l >= 0; l--) begin
      int unsigned high;  // place of the high word, the low word follows
      high = 2 * (NumLslots - 1 - l);
      if (32'(place) == high) begin
        writes = b.lop[l].valid && b.lop[l].wr_pair && reg_idx(reg_next(b.lop[l].reg_idx)) == idx;
      end
      if (32'(place) == high + 1) begin
        writes = b.lop[l].valid && b.lop[l].wr_reg && reg_idx(b.lop[l].reg_idx) == idx;
      end
    end
    for (int s = NumAslots - 1; s >= 0; s--) begin
      if (32'(place) == LoadPorts + NumAslots - 1 - s) begin
        writes = rule_writer(b, s) && reg_idx(b.aop[s].dst) == idx;
      end
    end
    return writes;
  endfunction

  logic [NumStages-1:0][NumWatched-1:0] bad_kept;

  always_comb begin
    for (int unsigned st = 0; st < NumStages; st++) begin
      int unsigned base;
      base = (st == 0) ? E2Base : (st == 1) ? E3Base : (st == 2) ? E4Base : CBase;
      for (int unsigned i = 0; i < NumWatched; i++) begin
        int unsigned source;
        logic no_source;  // a load place in E2 or E3
        no_source = st < 2 && 32'(taken[st][i].place) < LoadPorts;
        source = base + 32'(taken[st][i].place) - ((st < 2) ? LoadPorts : 0);
        bad_kept[st][i] = taken[st][i].valid &&
            (no_source || source >= NumEarly ||
             !place_writes(stage[st], taken[st][i].place, watched[i]) ||
             (!taken[st][i].split && early_data[source%NumEarly] != taken[st][i].value));
      end
    end
  end

  // REGISTERS AFTER W
  // The later port wins, as in the register file.
  logic [NumRegs-1:0] after_written;
  logic [NumRegs-1:0][Xlen-1:0] after_value;
  logic [NumWatched-1:0] bad_after;  // the register differs after W
  logic [NumOperands-1:0] bad_after_late;  // the same for a W port taken now
  logic after_wrong;
  logic after_checked;
  logic after_split;

  always_comb begin
    after_written = '0;
    after_value   = '0;
    for (int unsigned port = 0; port < NumWrPorts; port++) begin
      if (reg_wr_en[port] && reg_wr_addr[port] != '0) begin
        after_written[reg_wr_addr[port]] = 1'b1;
        after_value[reg_wr_addr[port]]   = reg_wr_data[port];
      end
    end
    for (int unsigned i = 0; i < NumWatched; i++) begin
      bad_after[i] = taken_w_q[i].valid && (taken_w_q[i].clash || !after_written[watched[i]]
          || after_value[watched[i]] != taken_w_q[i].value);
    end
    for (int unsigned p = 0; p < NumOperands; p++) begin
      bad_after_late[p] = opnd_use[p] && early_first[p] == '0 && late_first[p] != '0
          && (!after_written[opnd_idx[p]] || after_value[opnd_idx[p]] != opnd[p]);
    end
  end

  assign after_wrong = bad_after != '0 || (e1_leave && bad_after_late != '0);

  always_comb begin
    after_checked = 1'b0;
    after_split   = 1'b0;
    for (int unsigned i = 0; i < NumWatched; i++) begin
      if (taken_w_q[i].valid) after_checked = 1'b1;
      if (taken_w_q[i].valid && taken_w_q[i].split) after_split = 1'b1;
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
`ifdef ND_CHECK_BYPASS_W
      // The check after W and its helpers run in a task of their own, at a
      // lower depth, because they grow hard from the first W of a result
      // forwarded from E2.
      f_bypass_ready : assert (!(e1_leave && bad_ready != '0));
      f_bypass_kept : assert (bad_kept == '0);
      f_bypass_reg : assert (!after_wrong);
      f_bypass_reg_w : cover (after_checked);
      f_bypass_reg_split : cover (after_split);
`endif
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

  // The operand is what the register holds once its producer has passed W.
  a_bypass_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !after_wrong)
  else $error("E1 took a bypassed operand that the register does not hold after its producer's W");

  a_bypass_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_kept == '0)
  else $error("a producer no longer offers the operand that E1 took from it");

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
  c_bypass_reg :
  cover property (@(posedge clk_i) disable iff (!rst_ni) after_checked);
  c_bypass_reg_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) after_split);

`endif

endmodule
