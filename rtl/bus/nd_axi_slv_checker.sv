// Invariants of the nd_axi_slv response slots and TCM ports.
module nd_axi_slv_checker #(
    parameter  int unsigned NumTcm   = 2,
    parameter  int unsigned RdSlots  = 8,
    parameter  int unsigned WrSlots  = 8,
    parameter  int unsigned SlotIdxW = 3,
    localparam int unsigned RdIdxW   = $clog2(RdSlots),
    localparam int unsigned WrIdxW   = $clog2(WrSlots)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [ NumTcm-1:0]               tcm_req,
    input logic [ NumTcm-1:0]               rd_rsp,
    input logic [ NumTcm-1:0]               wr_rsp,
    input logic [ NumTcm-1:0][SlotIdxW-1:0] rsp_slot,
    input logic [ RdIdxW-1:0]               r_head_q,
    input logic [   RdIdxW:0]               r_count_q,
    input logic [RdSlots-1:0]               r_done_q,
    input logic [ WrIdxW-1:0]               b_head_q,
    input logic [   WrIdxW:0]               b_count_q,
    input logic [WrSlots-1:0]               b_done_q
);

  int unsigned failures = 0;

  // SLOT STATE SEEN BY EACH ANSWER
  logic [NumTcm-1:0] rd_waiting;
  logic [NumTcm-1:0] wr_waiting;

  for (genvar t = 0; t < NumTcm; t++) begin : g_slot
    logic [RdIdxW-1:0] rd_age;
    logic [WrIdxW-1:0] wr_age;
    assign rd_age = RdIdxW'(rsp_slot[t]) - r_head_q;
    assign wr_age = WrIdxW'(rsp_slot[t]) - b_head_q;
    assign rd_waiting[t] = ({1'b0, rd_age} < r_count_q) && !r_done_q[RdIdxW'(rsp_slot[t])];
    assign wr_waiting[t] = ({1'b0, wr_age} < b_count_q) && !b_done_q[WrIdxW'(rsp_slot[t])];
  end

  a_rd_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_count_q <= (RdIdxW + 1)'(RdSlots))
  else begin
    failures++;
    $error("AXI slave: %0d read slots in use", r_count_q);
  end
  a_wr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_count_q <= (WrIdxW + 1)'(WrSlots))
  else begin
    failures++;
    $error("AXI slave: %0d write slots in use", b_count_q);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> tcm_req == '0)
  else begin
    failures++;
    $error("AXI slave: TCM request during reset");
  end
  a_rd_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_rsp & ~rd_waiting) == '0)
  else begin
    failures++;
    $error("AXI slave: TCM read answer for a slot that is not waiting");
  end
  a_wr_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_rsp & ~wr_waiting) == '0)
  else begin
    failures++;
    $error("AXI slave: TCM write answer for a burst slot that is not waiting");
  end

endmodule
