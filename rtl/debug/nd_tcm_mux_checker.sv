// Bound assertions on the grant, fairness and response routing of nd_tcm_mux.
module nd_tcm_mux_checker #(
    parameter  int unsigned Outstanding = 2,
    localparam int unsigned CountW      = $clog2(Outstanding + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              axi_req,
    input logic              axi_gnt,
    input logic              axi_rsp_valid,
    input logic              debug_req,
    input logic              debug_gnt,
    input logic              debug_rsp_valid,
    input logic              tcm_req,
    input logic              tcm_gnt,
    input logic              tcm_rsp_valid,
    input logic              pick_debug,
    input logic [CountW-1:0] count_q
);

  int unsigned failures = 0;

  // SHADOW OWNERS
  // An independent queue of grant owners, popped by every memory response.
  bit owners[$];
  bit last_debug = 1'b0;
  int unsigned axi_passed = 0;  // grants to the debug unit while the AXI slave waits
  int unsigned debug_passed = 0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owners.delete();
      last_debug   <= 1'b0;
      axi_passed   <= 0;
      debug_passed <= 0;
    end else begin
      if (tcm_rsp_valid && owners.size() != 0) begin
        void'(owners.pop_front());
      end
      if (tcm_req && tcm_gnt) begin
        owners.push_back(debug_gnt);
        last_debug <= debug_gnt;
      end
      axi_passed   <= (axi_req && !axi_gnt) ? axi_passed + 32'(debug_gnt) : 0;
      debug_passed <= (debug_req && !debug_gnt) ? debug_passed + 32'(axi_gnt) : 0;
    end
  end

  // GRANTS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(axi_gnt && debug_gnt))
  else begin
    failures++;
    $error("TCM mux: both hosts granted");
  end

  a_grant_to_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_gnt |-> axi_req) and (debug_gnt |-> debug_req))
  else begin
    failures++;
    $error("TCM mux: grant to a host without a request");
  end

  a_grant_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tcm_req && tcm_gnt |-> axi_gnt || debug_gnt)
  else begin
    failures++;
    $error("TCM mux: memory grant not passed to a host");
  end

  a_request_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_req == (axi_req || debug_req))
  else begin
    failures++;
    $error("TCM mux: memory request differs from the host requests");
  end

  // FAIRNESS
  a_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req && debug_req |-> pick_debug != last_debug)
  else begin
    failures++;
    $error("TCM mux: the host granted last goes first");
  end

  a_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_passed <= 1 && debug_passed <= 1)
  else begin
    failures++;
    $error("TCM mux: a waiting host passed over twice");
  end

  // RESPONSES
  a_rsp_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_rsp_valid |-> owners.size() != 0)
  else begin
    failures++;
    $error("TCM mux: memory response without a grant");
  end

  a_rsp_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tcm_rsp_valid && owners.size() != 0 |->
      debug_rsp_valid == owners[0] && axi_rsp_valid == !owners[0])
  else begin
    failures++;
    $error("TCM mux: response routed to the wrong host");
  end

  a_rsp_only_from_tcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_valid || debug_rsp_valid |-> tcm_rsp_valid)
  else begin
    failures++;
    $error("TCM mux: host response without a memory response");
  end

  a_owner_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Outstanding))
  else begin
    failures++;
    $error("TCM mux: owner count above %0d", Outstanding);
  end

  a_owner_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tcm_req && tcm_gnt && count_q == CountW'(Outstanding) |-> tcm_rsp_valid)
  else begin
    failures++;
    $error("TCM mux: more than %0d grants unanswered", Outstanding);
  end

endmodule
