// Bound assertions on the DTCM arbitration, the store buffer and the external access.
module nd_mem_checker
  import nd_pkg::*;
  import nd_lsu_pkg::*;
#(
    parameter int unsigned DmaBound = 10,  // cycles a ready DMA request may wait
    parameter int unsigned DbgBound = 11,  // cycles a ready debug request may wait
    parameter int unsigned AgeLimit = 8,  // lost cycles after which the DMA or debug goes first
    parameter int unsigned LoadBound = 48,  // cycles a requesting load may wait
    parameter int unsigned DrainBound = 4,  // cycles an urgent drain may wait
    parameter int unsigned SbStuckBound = 16  // cycles a non-empty buffer may go without a drain
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [DtcmBanks-1:0][GntDbg:0] bank_gnt,
    input logic [DtcmBanks-1:0]           bank_locked,
    input logic [NumLslots-1:0]           ld_req,
    input logic [NumLslots-1:0]           ld_gnt,
    input logic [NumLslots-1:0][RowW-1:0] ld_row,
    input logic                           sb_req,
    input logic                           sb_urgent,
    input logic                           sb_gnt,
    input logic                           sb_rmw,
    input logic [          7:0]           sb_strb,
    input logic [    BankW-1:0]           sb_bank,
    input logic [     SbIdxW:0]           sb_count,
    input logic [NumLslots-1:0]           w_ins,
    input logic                           dma_req,
    input logic                           dma_we,
    input logic [          7:0]           dma_strb,
    input logic [    BankW-1:0]           dma_bank,
    input logic                           dma_block,
    input logic                           dma_gnt,
    input logic                           dbg_req,
    input logic                           dbg_we,
    input logic [          7:0]           dbg_strb,
    input logic [    BankW-1:0]           dbg_bank,
    input logic                           dbg_block,
    input logic                           dbg_gnt,
    input logic                           sb_dbg_hit,
    input logic                           ext_req,
    input logic                           ext_issued,
    input logic                           store_ecc_err,
    input logic                           sb_empty,
    input logic                           core_rst_ni,
    input logic                           sb_empty_o,
    input logic                           ext_idle,
    input logic [NumLslots-1:0]           fix_req,
    input logic                           dbg_ptr_req,
    input logic [NumLslots-1:0]           upd_w,
    input logic                           third_req,
    input logic                           third_valid,
    input logic                           r_valid,
    input logic                           v_e1,
    input logic                           v_e2,
    input logic                           v_e3,
    input logic                           v_e4,
    input logic [NumLslots-1:0]           c_gen_valid,
    input logic [NumLslots-1:0]           c_gen_diff
);

  // ONE GRANT PER BANK
  for (genvar b = 0; b < DtcmBanks; b++) begin : g_bank
    logic [4:0] owners;

    assign owners = {
      bank_gnt[b][GntDbg],
      bank_gnt[b][GntDma],
      bank_gnt[b][GntSb],
      bank_gnt[b][GntScrub],
      bank_gnt[b][GntLd+:NumLslots] != '0
    };

    a_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(owners));

    // Loads share a grant only when they read the same row.
    for (genvar i = 0; i < NumLslots; i++) begin : g_first
      for (genvar j = i + 1; j < NumLslots; j++) begin : g_second
        a_shared_row :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            bank_gnt[b][GntLd+i] && bank_gnt[b][GntLd+j] |-> ld_row[i] == ld_row[j]);
      end
    end

    // ATOMIC READ-MODIFY-WRITE
    a_locked_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_locked[b] |-> bank_gnt[b] == '0);
  end

  a_sb_rmw_locks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_gnt && sb_rmw |=> bank_locked[$past(
      sb_bank
  )]);

  a_sb_partial_is_rmw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_gnt && needs_rmw(sb_strb) |-> sb_rmw);

  a_dma_narrow_locks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_gnt && dma_we && needs_rmw(
      dma_strb
  ) |=> bank_locked[$past(
      dma_bank
  )]);

  a_dbg_narrow_locks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_gnt && dbg_we && needs_rmw(
      dbg_strb
  ) |=> bank_locked[$past(
      dbg_bank
  )]);

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ld_gnt & ~ld_req) == '0 && (!sb_gnt || sb_req) && (!dma_gnt || (dma_req && !dma_block)));

  a_dbg_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dbg_gnt || (dbg_req && !dbg_block));

  // A debug access that waits on a buffered entry makes the buffer drain from the next cycle.
  a_dbg_wait_urges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_req && sb_dbg_hit |=> sb_urgent);

  // NO WRITE LOST
  // A store reaching W always finds room, because C was held until it would.
  int unsigned w_stores;

  assign w_stores = $countones(w_ins);

  a_sb_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sb_count) + w_stores <= SbEntries);

  a_issue_then_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_issued |=> ext_req);

  a_issue_no_store_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ext_issued && store_ecc_err));

  a_ext_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(ext_req) |-> $past(sb_empty));

  // CORE RESET
  // From the second cycle of a core reset nothing of the core side reaches the banks, the
  // store buffer or the AXI master, and a core reset alone starts only with the master idle.
  a_sb_empty_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_empty_o == (sb_count == '0));
  a_core_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !core_rst_ni && $past(
      !core_rst_ni
  ) |-> ld_req == '0 && w_ins == '0 && fix_req == '0);
  a_core_reset_no_ext :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !core_rst_ni |-> !ext_req);
  a_core_reset_ext_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(core_rst_ni) |-> $past(ext_idle));

  // DEBUG POINTER ACCESS
  a_dbg_ptr_no_commit :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) dbg_ptr_req |-> upd_w == '0);

  // GENERATORS
  a_gen_diff_valid :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) (c_gen_diff & ~c_gen_valid) == '0);

  // A third generation answers exactly two cycles after its request, and is asked for only
  // while R to E4 hold nothing that could read or write the pointer file.
  a_third_answer :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) third_req |-> ##2 third_valid);

  a_third_asked :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) third_valid |-> $past(
      third_req, 2
  ) && $past(
      core_rst_ni, 2
  ));

  a_third_quiet :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      third_req |-> !(r_valid || v_e1 || v_e2 || v_e3 || v_e4));

  // BOUNDED WAITS
  int unsigned dma_wait_q;
  int unsigned dbg_wait_q;
  int unsigned drain_wait_q;
  int unsigned stuck_q;
  int unsigned load_wait_q  [NumLslots];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_wait_q <= 0;
      dbg_wait_q <= 0;
      drain_wait_q <= 0;
      stuck_q <= 0;
      load_wait_q <= '{default: 0};
    end else begin
      dma_wait_q <= (dma_req && !dma_block && !dma_gnt) ? dma_wait_q + 1 : 0;
      dbg_wait_q <= (dbg_req && !dbg_block && !dbg_gnt) ? dbg_wait_q + 1 : 0;
      drain_wait_q <= (sb_req && sb_urgent && !sb_gnt) ? drain_wait_q + 1 : 0;
      stuck_q <= (sb_count != '0 && !sb_gnt) ? stuck_q + 1 : 0;
      for (int s = 0; s < NumLslots; s++) begin
        load_wait_q[s] <= (ld_req[s] && !ld_gnt[s]) ? load_wait_q[s] + 1 : 0;
      end
    end
  end

  a_dma_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_wait_q <= DmaBound);

  // After 8 lost cycles debug can still lose to one aged DMA grant on its bank and to the
  // write cycles of the read-modify-writes just before and after it.
  a_dbg_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_wait_q <= DbgBound);

  // An aged DMA request loses its bank only to a locked cycle, and an aged debug request also
  // to an aged DMA request.
  a_dma_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req && !dma_block && dma_wait_q >= AgeLimit && !bank_locked[dma_bank] |-> dma_gnt);

  a_dbg_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_req && !dbg_block && dbg_wait_q >= AgeLimit && !bank_locked[dbg_bank] &&
      !(dma_req && !dma_block && dma_wait_q >= AgeLimit && dma_bank == dbg_bank) |-> dbg_gnt);

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_wait_q <= DrainBound);

  a_sb_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stuck_q <= SbStuckBound);

  for (genvar s = 0; s < NumLslots; s++) begin : g_load
    a_load_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_wait_q[s] <= LoadBound);
  end

endmodule
