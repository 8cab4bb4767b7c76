// Shares one TCM DMA port between the AXI slave and the debug unit.
module nd_tcm_mux #(
    parameter int unsigned Outstanding = 2  // grants the memory may hold unanswered
) (
    input logic clk_i,
    input logic rst_ni,

    nd_tcm_if.mem  axi,
    nd_tcm_if.mem  debug,
    nd_tcm_if.host tcm
);

  localparam int unsigned PtrW = (Outstanding > 1) ? $clog2(Outstanding) : 1;
  localparam int unsigned CountW = $clog2(Outstanding + 1);

  // SELECTION
  // The host that was not granted last goes first. The pick depends on the
  // requests and on last_debug_q only, never on gnt.
  logic last_debug_q;
  logic pick_debug;
  logic granted;

  assign pick_debug = debug.req && (!axi.req || !last_debug_q);
  assign granted    = tcm.req && tcm.gnt;

  assign tcm.req    = axi.req || debug.req;
  assign tcm.we     = pick_debug ? debug.we : axi.we;
  assign tcm.addr   = pick_debug ? debug.addr : axi.addr;
  assign tcm.wdata  = pick_debug ? debug.wdata : axi.wdata;
  assign tcm.strb   = pick_debug ? debug.strb : axi.strb;

  assign axi.gnt    = tcm.gnt && axi.req && !pick_debug;
  assign debug.gnt  = tcm.gnt && pick_debug;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_debug_q <= 1'b0;
    end else if (granted) begin
      last_debug_q <= pick_debug;
    end
  end

  // OWNER FIFO
  // One bit per unanswered grant, 1 for the debug unit. A push and a pop in
  // the same cycle are allowed when the FIFO is full.
  logic [Outstanding-1:0] owner_q;
  logic [       PtrW-1:0] head_q;
  logic [       PtrW-1:0] tail_q;
  logic [     CountW-1:0] count_q;
  logic                   owner_debug;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Outstanding - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (granted) begin
        tail_q <= advance(tail_q);
      end
      if (tcm.rsp_valid) begin
        head_q <= advance(head_q);
      end
      if (granted && !tcm.rsp_valid) begin
        count_q <= count_q + 1'b1;
      end else if (tcm.rsp_valid && !granted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted) begin
      owner_q[tail_q] <= pick_debug;
    end
  end

  assign owner_debug     = owner_q[head_q];

  // RESPONSES
  assign axi.rsp_valid   = tcm.rsp_valid && !owner_debug;
  assign axi.rsp_rdata   = tcm.rsp_rdata;
  assign axi.rsp_err     = tcm.rsp_err;
  assign debug.rsp_valid = tcm.rsp_valid && owner_debug;
  assign debug.rsp_rdata = tcm.rsp_rdata;
  assign debug.rsp_err   = tcm.rsp_err;

endmodule
