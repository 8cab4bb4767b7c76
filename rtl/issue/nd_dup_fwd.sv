// Bypass value of a split duplicate on a marked operator.
module nd_dup_fwd
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic clk_i,

    // BUNDLES IN FLIGHT
    // verilator lint_off UNUSEDSIGNAL
    input logic    stages_move_i,  // E2 to C advance
    input bundle_t e1_bundle_i,
    input logic    e2_valid_i,
    input bundle_t e2_bundle_i,
    input logic    e3_valid_i,
    input bundle_t e3_bundle_i,
    input logic    e4_valid_i,
    input bundle_t e4_bundle_i,
    input logic    c_valid_i,
    input bundle_t c_bundle_i,
    // verilator lint_on UNUSEDSIGNAL

    // SLOT RESULTS AND COMMITTED TRF VALUES
    input logic [ NumAslots-1:0][AccW-1:0] res_e2_i,
    input logic [ NumAslots-1:0][AccW-1:0] res_e3_i,
    input logic [ NumAslots-1:0][AccW-1:0] res_e4_i,
    input logic [ NumAslots-1:0][AccW-1:0] res_c_i,
    input logic [TrfEntries-1:0][AccW-1:0] trf_value_i,

    // RESULTS FOR THE BYPASS
    output logic [NumAslots-1:0][AccW-1:0] res_e2_o,
    output logic [NumAslots-1:0][AccW-1:0] res_e3_o,
    output logic [NumAslots-1:0][AccW-1:0] res_e4_o,
    output logic [NumAslots-1:0][AccW-1:0] res_c_o
);

  // The original is older, so it stands a fixed number of stages ahead of
  // the duplicate from E2 on. The distance is found when the duplicate
  // leaves E1. While the original is in flight its own stage register
  // supplies the value, and once it has left C the value travels with the
  // duplicate. An original that committed before is read from the TRF.
  localparam int unsigned NumStages = 4;  // E2, E3, E4, C
  localparam int unsigned DistW = 3;
  localparam logic [DistW-1:0] Committed = '0;

  typedef struct packed {
    logic [DistW-1:0] distance;  // stages from the duplicate to its original, or Committed
    logic [AccW-1:0] value;  // the original's value once it has committed
  } track_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the pair fields of a syllable are read.
  function automatic logic marked_dup(aop_t op);
    return op.valid && op.mod && !op.same_bundle && op.err_opc;
  endfunction

  function automatic logic opens(aop_t op, logic [TrfIdxW-1:0] refreg);
    return op.valid && !op.mod && !op.same_bundle && op.refreg == refreg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [NumStages-1:0] live;
  bundle_t [NumStages-1:0] stage_bundle;
  logic [NumStages-1:0][NumAslots-1:0][AccW-1:0] stage_res;

  assign live = {c_valid_i, e4_valid_i, e3_valid_i, e2_valid_i};
  assign stage_bundle = {c_bundle_i, e4_bundle_i, e3_bundle_i, e2_bundle_i};
  assign stage_res = {res_c_i, res_e4_i, res_e3_i, res_e2_i};

  track_t [NumStages-1:0][NumAslots-1:0] track_q;
  track_t [NumAslots-1:0] track_e1;

  // DISTANCE AT E1
  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      aop_t dup;
      // verilator lint_on UNUSEDSIGNAL
      logic found;
      dup = e1_bundle_i.aop[s];
      found = 1'b0;
      track_e1[s] = '{distance: Committed, value: '0};
      for (int i = 0; i < TrfEntries; i++) begin
        if (32'(dup.refreg) == i) track_e1[s].value = trf_value_i[i];
      end
      // nearest older stage first, an original in C commits at this edge
      for (int st = 0; st < NumStages; st++) begin
        for (int p = 0; p < NumAslots; p++) begin
          if (!found && live[st] && 32'(dup.reffu) == p && opens(
                  stage_bundle[st].aop[p], dup.refreg
              )) begin
            found = 1'b1;
            if (st == NumStages - 1) begin
              track_e1[s].value = stage_res[st][p];
            end else begin
              track_e1[s].distance = DistW'(st + 1);
            end
          end
        end
      end
    end
  end

  // TRACKS, MOVED WITH THE STAGES
  always_ff @(posedge clk_i) begin
    if (stages_move_i) begin
      for (int s = 0; s < NumAslots; s++) begin
        track_q[0][s] <= track_e1[s];
        for (int st = 1; st < NumStages; st++) begin
          track_q[st][s] <= track_q[st-1][s];
          // the original leaves C at this edge: keep its value
          if (track_q[st-1][s].distance != Committed
              && 32'(track_q[st-1][s].distance) + st - 1 == NumStages - 1) begin
            track_q[st][s].distance <= Committed;
            for (int p = 0; p < NumAslots; p++) begin
              if (32'(stage_bundle[st-1].aop[s].reffu) == p) begin
                track_q[st][s].value <= res_c_i[p];
              end
            end
          end
        end
      end
    end
  end

  // SUBSTITUTION
  logic [NumStages-1:0][NumAslots-1:0][AccW-1:0] res_out;

  always_comb begin
    res_out = stage_res;
    for (int st = 0; st < NumStages; st++) begin
      for (int s = 0; s < NumAslots; s++) begin
        if (live[st] && marked_dup(stage_bundle[st].aop[s])) begin
          res_out[st][s] = track_q[st][s].value;
          for (int ahead = st + 1; ahead < NumStages; ahead++) begin
            for (int p = 0; p < NumAslots; p++) begin
              if (32'(track_q[st][s].distance) == ahead - st
                  && 32'(stage_bundle[st].aop[s].reffu) == p) begin
                res_out[st][s] = stage_res[ahead][p];
              end
            end
          end
        end
      end
    end
  end

  assign res_e2_o = res_out[0];
  assign res_e3_o = res_out[1];
  assign res_e4_o = res_out[2];
  assign res_c_o  = res_out[3];

endmodule
