// One 32-bit debug access at a time into the ITCM or the DTCM.
module nd_debug_tcm
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,  // one cycle, never while busy
    input  logic        we_i,
    input  logic [17:2] addr_i,   // AXI slave view, never the hole
    input  logic [31:0] wdata_i,
    output logic        done_o,   // one cycle, the response of the access
    output logic [31:0] rdata_o,
    output logic        err_o,

    nd_tcm_if.host itcm,
    nd_tcm_if.host dtcm
);

  // REQUEST
  logic             itcm_req_q;
  logic             dtcm_req_q;
  logic             wait_q;  // granted, response not yet back
  logic             dtcm_q;
  logic             high_q;  // upper half of the doubleword
  logic             we_q;
  logic [AddrW-1:0] offset_q;
  logic [     31:0] wdata_q;
  logic             granted;
  logic             rsp_valid;

  assign granted   = (itcm_req_q && itcm.gnt) || (dtcm_req_q && dtcm.gnt);
  assign rsp_valid = wait_q && (dtcm_q ? dtcm.rsp_valid : itcm.rsp_valid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      itcm_req_q <= 1'b0;
      dtcm_req_q <= 1'b0;
      wait_q     <= 1'b0;
    end else begin
      if (start_i) begin
        itcm_req_q <= !addr_i[17];
        dtcm_req_q <= addr_i[17];
      end else if (granted) begin
        itcm_req_q <= 1'b0;
        dtcm_req_q <= 1'b0;
      end

      if (granted) begin
        wait_q <= 1'b1;
      end else if (rsp_valid) begin
        wait_q <= 1'b0;
      end
    end
  end

  // The ITCM decodes offset bits 15:3 and the DTCM bits 16:3, as for the AXI slave.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dtcm_q   <= addr_i[17];
      high_q   <= addr_i[2];
      we_q     <= we_i;
      wdata_q  <= wdata_i;
      offset_q <= addr_i[17] ? AddrW'({addr_i[16:3], 3'b000}) : AddrW'({addr_i[15:3], 3'b000});
    end
  end

  // PORTS
  assign itcm.req   = itcm_req_q;
  assign itcm.we    = we_q;
  assign itcm.addr  = offset_q;
  assign itcm.wdata = {wdata_q, wdata_q};
  assign itcm.strb  = high_q ? 8'hf0 : 8'h0f;

  assign dtcm.req   = dtcm_req_q;
  assign dtcm.we    = we_q;
  assign dtcm.addr  = offset_q;
  assign dtcm.wdata = {wdata_q, wdata_q};
  assign dtcm.strb  = high_q ? 8'hf0 : 8'h0f;

  // RESPONSE
  logic [63:0] rsp_rdata;

  assign rsp_rdata = dtcm_q ? dtcm.rsp_rdata : itcm.rsp_rdata;
  assign done_o    = rsp_valid;
  assign err_o     = dtcm_q ? dtcm.rsp_err : itcm.rsp_err;
  assign rdata_o   = we_q ? 32'h0 : (high_q ? rsp_rdata[63:32] : rsp_rdata[31:0]);

endmodule
