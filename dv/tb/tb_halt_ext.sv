// Follows every halt request that finds a transfer open on the AXI master.
module tb_halt_ext (
    input logic clk_i
);

  localparam logic [11:0] AddrDctrl = 12'h000;
  localparam int unsigned CmdHalt = 0;
  localparam int unsigned CmdSoftReset = 3;

  // SETTINGS
  // +HALT_EXT=N          at least N DCTRL.HALT or SOFTRESET writes must find a
  //                      master transfer open while the core runs
  bit enable = 1'b0;
  int unsigned min_meets = 0;

  initial enable = $value$plusargs("HALT_EXT=%d", min_meets);

  // MASTER TRANSFERS
  // A transfer is open from its AR or AW valid to its R or B handshake.
  wire rst_ni = tb_top.rst_ni;
  wire request_valid = tb_top.m_axi_arvalid || tb_top.m_axi_awvalid;
  wire response_taken = (tb_top.m_axi_rvalid && tb_top.m_axi_rready) ||
      (tb_top.m_axi_bvalid && tb_top.m_axi_bready);
  int open_transfers = 0;
  logic request_valid_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_transfers  <= 0;
      request_valid_q <= 1'b0;
    end else begin
      open_transfers <= open_transfers + int'(tb_top.m_axi_arvalid && tb_top.m_axi_arready) +
          int'(tb_top.m_axi_awvalid && tb_top.m_axi_awready) - int'(response_taken);
      request_valid_q <= request_valid;
    end
  end

  wire master_open = open_transfers > 0 || request_valid;

  // REQUESTS
  // The request is seen in the setup phase of its write, where the debug unit
  // takes it. From there the bundle that owns the transfer must get exactly
  // one response, start nothing new and commit or trap once, and the next
  // bundle at C must be the one halted.
  wire halt_setup = tb_top.psel && !tb_top.penable && tb_top.pwrite &&
      tb_top.paddr[11:2] == AddrDctrl[11:2] &&
      (tb_top.pwdata[CmdHalt] || tb_top.pwdata[CmdSoftReset]);

  bit watching = 1'b0;
  int unsigned meets = 0;
  int unsigned meets_closed = 0;
  int unsigned responses = 0;
  int unsigned new_requests = 0;
  int unsigned events = 0;
  logic [31:0] event_pc = '0;
  int unsigned wait_cycles = 0;
  int unsigned longest_wait = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      watching = 1'b0;
    end else if (enable) begin
      if (watching) begin
        wait_cycles++;
        if (response_taken) responses++;
        if (request_valid && !request_valid_q) new_requests++;
        if (tb_top.u_dut.u_core.trace.valid || tb_top.u_dut.u_core.trace.trap) begin
          events++;
          event_pc = tb_top.u_dut.u_core.trace.pc;
        end
        if (tb_top.u_dut.u_core.trace.debug) begin
          tb_pkg::check(responses == 1 && new_requests == 0 && events == 1, $sformatf(
                        "halt ext: halt at %h after %0d responses, %0d new requests, %0d %s",
                        tb_top.u_dut.u_core.trace.pc,
                        responses,
                        new_requests,
                        events,
                        "bundles committed or trapped"
                        ));
          $display("halt ext: halt at %h, %0d cycles after the request, behind bundle %h",
                   tb_top.u_dut.u_core.trace.pc, wait_cycles, event_pc);
          if (wait_cycles > longest_wait) longest_wait = wait_cycles;
          meets_closed++;
          watching = 1'b0;
        end
      end else if (halt_setup && !tb_top.core_halted_o && master_open) begin
        watching = 1'b1;
        meets++;
        responses = 0;
        new_requests = 0;
        events = 0;
        wait_cycles = 0;
      end
    end
  end

  // END OF TEST
  always @(posedge tb_top.traffic_stop) begin
    if (enable) begin
      $display("halt ext: %0d halt requests met an open transfer, the longest wait %0d cycles",
               meets, longest_wait);
      tb_pkg::check(meets >= min_meets, $sformatf(
                    "halt ext: %0d halt requests met an open transfer, expected at least %0d",
                    meets,
                    min_meets
                    ));
      tb_pkg::check(meets_closed == meets, $sformatf(
                    "halt ext: %0d of %0d such requests ended in a halt", meets_closed, meets));
    end
  end

endmodule

bind tb_top tb_halt_ext u_halt_ext (.clk_i(clk_i));
