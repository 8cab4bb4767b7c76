// Handshake and occupancy assertions for the fetch unit, bound into nd_fetch.
module nd_fetch_checker
  import nd_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_rst_ni,
    input logic                        itcm_req,
    input logic                        valid,
    input logic                        ready,
    input logic                        run,
    input logic                        redirect,
    input logic [   PcW-1:0]           pc,
    input logic [ NsylW-1:0]           nsyl,
    input logic [MaxSyl-1:0][SylW-1:0] syl,
    input logic                        fetch_fault,
    input logic                        dma_req,
    input logic                        dma_we,
    input logic [       7:0]           dma_strb,
    input logic                        dma_gnt,
    input logic                        dma_rsp_valid,
    input logic                        dbg_req,
    input logic                        dbg_we,
    input logic [       7:0]           dbg_strb,
    input logic                        dbg_gnt,
    input logic                        dbg_rsp_valid,
    input logic                        fetch_req,
    input logic                        fetch_gnt,
    input logic [       2:0]           count,
    input logic                        f2_valid,
    input logic [       1:0]           waiting
);

  localparam int unsigned QueueLines = 5;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned MaxLost = 8;
  localparam int unsigned DbgMaxLost = 10;
  localparam int unsigned RspLatency = 2;

  // BUNDLE HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      valid && !ready && !redirect |=> valid && $stable(
      {pc, nsyl, syl}
  ));

  a_nsyl_nonzero :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) valid |-> nsyl != '0);

  a_fault_single :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      valid && fetch_fault |-> nsyl == NsylW'(1));

  // Bundles queued before run fell still go out, but no new one is queued.
  a_run_low_no_new :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) !run |=> waiting <= $past(waiting));

  a_waiting_bound :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) waiting <= 2'(OutDepth) && valid == (waiting != '0));

  a_redirect_clears :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) redirect |=> !valid);

  // FETCH BUFFER
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) 32'(count) + 32'(f2_valid) <= QueueLines);

  // The ITCM and its arbiter stay out of the core reset, so fetch must not ask them then.
  a_no_fetch_in_core_reset :
  assert property (@(posedge clk_i) !core_rst_ni |-> !itcm_req);

  // DMA PORT
  a_gnt_needs_req :
  assert property (@(posedge clk_i) dma_gnt |-> dma_req);

  a_no_gnt_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dma_gnt);

  int unsigned lost_q;
  int unsigned outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= 0;
      outstanding_q <= 0;
    end else begin
      lost_q <= dma_req && !dma_gnt ? lost_q + 1 : 0;
      outstanding_q <= outstanding_q + 32'(dma_gnt) - 32'(dma_rsp_valid);
    end
  end

  // DEBUG PORT
  function automatic logic partial(logic [7:0] strb);
    return (strb[3:0] != 4'h0 && strb[3:0] != 4'hf) || (strb[7:4] != 4'h0 && strb[7:4] != 4'hf);
  endfunction

  a_dbg_gnt_needs_req :
  assert property (@(posedge clk_i) dbg_gnt |-> dbg_req);

  a_no_dbg_gnt_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dbg_gnt);

  // SHARED MACROS
  a_fetch_gnt_needs_req :
  assert property (@(posedge clk_i) fetch_gnt |-> fetch_req);

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({fetch_gnt, dma_gnt, dbg_gnt}));

  // the write cycle of a host read-modify-write
  logic dma_lock_q;
  logic dbg_lock_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_lock_q <= 1'b0;
      dbg_lock_q <= 1'b0;
    end else begin
      dma_lock_q <= dma_gnt && dma_we && partial(dma_strb);
      dbg_lock_q <= dbg_gnt && dbg_we && partial(dbg_strb);
    end
  end

  // BOUNDED WAITS
  a_locked_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_lock_q || dbg_lock_q |-> !fetch_gnt && !dma_gnt && !dbg_gnt);

  // A debug read-modify-write, which the debug unit never issues, can cost an aged DMA one
  // more cycle, so its write cycle does not count towards the DMA bound.
  int unsigned dma_bound_lost_q;
  int unsigned dbg_lost_q;
  int unsigned dbg_outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_bound_lost_q <= 0;
      dbg_lost_q <= 0;
      dbg_outstanding_q <= 0;
    end else begin
      dma_bound_lost_q <= dma_req && !dma_gnt ? dma_bound_lost_q + 32'(!dbg_lock_q) : 0;
      dbg_lost_q <= dbg_req && !dbg_gnt ? dbg_lost_q + 1 : 0;
      dbg_outstanding_q <= dbg_outstanding_q + 32'(dbg_gnt) - 32'(dbg_rsp_valid);
    end
  end

  a_dma_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_bound_lost_q <= MaxLost);

  a_dma_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req && lost_q >= MaxLost && !dma_lock_q && !dbg_lock_q |-> dma_gnt);

  // After 8 lost cycles debug can still lose to one aged DMA grant and the write cycle
  // behind it.
  a_dbg_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_req && dbg_lost_q >= MaxLost && !dma_lock_q && !dbg_lock_q &&
      !(dma_req && lost_q >= MaxLost) |-> dbg_gnt);

  a_dbg_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_lost_q <= DbgMaxLost);

  a_dbg_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_rsp_valid |-> dbg_outstanding_q != 0);

  a_dbg_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_gnt |-> ##RspLatency dbg_rsp_valid);

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dma_rsp_valid && dbg_rsp_valid));

  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_rsp_valid |-> outstanding_q != 0);

  a_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_gnt |-> ##RspLatency dma_rsp_valid);

endmodule
