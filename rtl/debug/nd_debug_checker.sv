// Bound assertions on the APB port and the commands of the debug unit.
module nd_debug_checker
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    // RUN CONTROL
    input logic halted,
    input logic halt_req,
    input logic resume,
    input logic step,
    input logic dpc_we,
    input logic halt_cmd_q,
    input logic halt_keep_q,
    input logic soft_pending,

    // CORE STATE AND GROUND
    input logic                 state_req,
    input logic                 state_done,
    input logic [         47:0] state_fields,   // we, space, idx and wdata
    input logic                 ground_req,
    input logic                 ground_done,
    input logic [  GroundOpW:0] ground_fields,  // set and operator
    input logic [FaultSelW-1:0] fault_sel,

    // TCM PORTS, index 0 ITCM and 1 DTCM
    input logic [1:0]        tcm_req,
    input logic [1:0]        tcm_gnt,
    input logic [1:0]        tcm_rsp_valid,
    input logic [1:0][104:0] tcm_fields,     // we, addr, wdata and strb

    // SOFT RESET
    input logic sb_empty_i,
    input logic ext_idle_i,
    input logic soft_rst_no
);

  int unsigned failures = 0;

  // APB
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready && !pslverr)
  else begin
    failures++;
    $error("debug: pready or pslverr while rst_ni is low");
  end

  a_err_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr |-> psel && penable && pready)
  else begin
    failures++;
    $error("debug: pslverr outside the last access cycle");
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pready, pslverr, halt_req, resume, step, dpc_we, state_req, ground_req, tcm_req, soft_rst_no}
  ))
  else begin
    failures++;
    $error("debug: unknown control output");
  end

  // TCM REQUESTS
  // The window has one access in flight, so its single response is in order.
  for (genvar t = 0; t < 2; t++) begin : g_tcm
    int unsigned open_grants = 0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        open_grants <= 0;
      end else begin
        open_grants <= open_grants + 32'(tcm_req[t] && tcm_gnt[t]) - 32'(tcm_rsp_valid[t]);
      end
    end

    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tcm_req[t] && !tcm_gnt[t] |=> tcm_req[t] && $stable(
        tcm_fields[t]
    ))
    else begin
      failures++;
      $error("debug: TCM %0d request dropped or changed before its grant", t);
    end

    a_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tcm_req[t] |-> open_grants == 0 && !tcm_req[1-t])
    else begin
      failures++;
      $error("debug: TCM %0d request while an access is in flight", t);
    end

    a_rsp_per_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_rsp_valid[t] |-> open_grants == 1)
    else begin
      failures++;
      $error("debug: TCM %0d response without a grant", t);
    end
  end

  // RUN CONTROL
  a_commands_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume || step || dpc_we |-> halted)
  else begin
    failures++;
    $error("debug: resume, step or DPC write while the core runs");
  end

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resume && step))
  else begin
    failures++;
    $error("debug: resume and step together");
  end

  a_halt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halt_cmd_q && !halted |=> halt_cmd_q && halt_req)
  else begin
    failures++;
    $error("debug: DCTRL halt request dropped before the halt");
  end

  a_state_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_req && !state_done |=> state_req && $stable(
      state_fields
  ))
  else begin
    failures++;
    $error("debug: core state request dropped or changed before state_done");
  end

  a_state_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      state_req
  ) |-> $past(
      halted
  ) && !$past(
      soft_pending
  ))
  else begin
    failures++;
    $error("debug: core state request while the core runs or a soft reset waits");
  end

  a_ground_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ground_req && !ground_done |=> ground_req && $stable(
      ground_fields
  ))
  else begin
    failures++;
    $error("debug: ground command dropped or changed before ground_done");
  end

  a_ground_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ground_req |-> 32'(ground_fields[GroundOpW-1:0]) < GenFaultLsb + NumGens)
  else begin
    failures++;
    $error("debug: ground command names no operator");
  end

  a_fault_sel_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !psel |-> fault_sel == '0)
  else begin
    failures++;
    $error("debug: fault_sel not zero between transfers");
  end

  // SOFT RESET
  a_soft_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      soft_rst_no
  ) |-> $past(
      halted && sb_empty_i && ext_idle_i && soft_pending
  ))
  else begin
    failures++;
    $error("debug: soft reset entered before the core halted and drained");
  end

  a_soft_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      soft_rst_no
  ) |-> !soft_rst_no [* SoftResetCycles] ##1 soft_rst_no)
  else begin
    failures++;
    $error("debug: soft reset not exactly %0d cycles long", SoftResetCycles);
  end

  a_soft_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !soft_rst_no |-> sb_empty_i && ext_idle_i)
  else begin
    failures++;
    $error("debug: store buffer or AXI master busy during the soft reset");
  end

  // Only a DCTRL halt written during the soft reset outlives it.
  a_soft_no_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      soft_rst_no
  ) |-> halt_req == halt_cmd_q && halt_cmd_q == $past(
      halt_keep_q
  ))
  else begin
    failures++;
    $error("debug: halt request after the soft reset differs from the kept DCTRL halt");
  end

  a_keep_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halt_keep_q |-> halt_cmd_q && (soft_pending || $past(
      soft_pending
  )))
  else begin
    failures++;
    $error("debug: kept DCTRL halt outside a soft reset");
  end

  a_soft_requests_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_pending && soft_rst_no && !halted && !$past(
      halted
  ) |-> halt_req)
  else begin
    failures++;
    $error("debug: soft reset waiting without a halt request");
  end

endmodule
