// Traffic across rst_ni and the core soft reset, and the port checks of both.
module tb_reset
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam logic [11:0] AddrDctrl = 12'h000;
  localparam logic [11:0] AddrDstatus = 12'h004;
  localparam logic [11:0] AddrReg1 = 12'h404;
  localparam int unsigned CmdResume = 1;
  localparam int unsigned CmdSoftReset = 3;
  localparam int unsigned StatusMcheck = 16;
  localparam int unsigned StatusPending = 18;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned FlightLead = 24;  // burst start ahead of +RESET_AT
  localparam int unsigned StallLead = 80;  // external memory stalled ahead of +RESET_AT
  localparam int unsigned FlightDelay = 6;  // DMA idle cycles per beat while bursts must overlap
  localparam int unsigned FlightStall = 100_000;  // external response latency before the reset

  // The specification gives no figure for "at once". We allow the write's own
  // edge, one edge for the debug unit to register the command and one for
  // the reset flop.
  localparam int unsigned ImmediateEdges = 3;

  // SETTINGS
  // +RST_FLIGHT=ADDR     DMA write and read bursts at ADDR, APB reads and the
  //                      external transfers of the program cut by +RESET_AT
  // +RST_HOLD            after a reset in mid-run the core commits nothing until
  //                      the script resumes it or raises fetch_enable_i
  // +SOFT_DMA=KIND,ADDR[,N]
  //                      a 16-beat DMA read, write or narrow write (bytes 0
  //                      and 4 of each beat) at ADDR across the soft reset,
  //                      started after N commits or with the write
  // +SOFT_EXT            the soft reset is requested with a master transfer open
  // +SOFT_FIRST          an APB and a DMA access in the first cycle after each
  //                      soft reset
  // +SOFT_CHECK=ADDR,N   that DMA access reads N doublewords at ADDR, else it
  //                      writes the word at +SOFT_SCRATCH
  // +SOFT_HOLD[=N]       fetch_enable_i low from the soft-reset write until the
  //                      APB resume, or for N cycles after the reset
  // +SOFT_IMMEDIATE      the core is halted at the write, the reset follows at once
  // +SOFT_REPEAT         a second SOFTRESET write lands while the first waits
  // +SOFT_CUT            rst_ni falls while a soft reset waits
  // +SOFT_APB            DSTATUS reads back to back from the SOFTRESET write to
  //                      the end of the reset
  // +SOFT_RESETS=N       soft resets the test must see
  // +SOFT_DMA_IN_RESET   the +SOFT_DMA burst starts in the first soft-reset
  //                      cycle instead, and its address must come in a reset
  //                      cycle
  // +SOFT_VOTE           every SOFTRESET write must come while a vote runs
  // +SOFT_IRQ            an interrupt line must be high at every soft reset
  // +SOFT_RST_IN         rst_ni must fall in a soft-reset cycle
  // +SOFT_RST_AT=N       rst_ni falls in cycle N of the soft reset, 3 being the
  //                      first cycle after it, and the program runs again
  // +SOFT_STORES         the store buffer must hold a store at every SOFTRESET
  //                      write, so that the reset waits for its drain
  // +SOFT_ECC[=N]        ECCCOUNT after the last soft reset lies within the
  //                      bounds of the register map (see ECCCOUNT below), and
  //                      at least N corrections are made in soft-reset cycles
  logic [31:0] flight_addr = '0;
  bit flight_enable = 1'b0;
  bit hold_enable = 1'b0;
  bit soft_dma_enable = 1'b0;
  bit soft_dma_read = 1'b0;
  logic [7:0] soft_dma_strobe = 8'hff;
  logic [31:0] soft_dma_addr = '0;
  int unsigned soft_dma_commits = 0;
  bit soft_ext = 1'b0;
  bit soft_first = 1'b0;
  bit soft_check_enable = 1'b0;
  logic [31:0] soft_check_addr = '0;
  int unsigned soft_check_beats = 0;
  logic [31:0] scratch_addr = DtcmBase + DtcmBytes - 32'h100;
  bit soft_hold = 1'b0;
  int unsigned soft_hold_cycles = 0;
  bit soft_immediate = 1'b0;
  bit soft_repeat = 1'b0;
  bit soft_cut = 1'b0;
  bit soft_apb = 1'b0;
  int expect_resets = -1;
  bit soft_ecc = 1'b0;
  bit soft_dma_in_reset = 1'b0;
  bit soft_vote = 1'b0;
  bit soft_irq = 1'b0;
  bit soft_rst_in = 1'b0;
  int unsigned soft_rst_at = 0;
  bit soft_stores = 1'b0;
  int unsigned ecc_in_reset_min = 0;

  initial begin
    string spec;
    if ($value$plusargs("RST_FLIGHT=%h", flight_addr)) flight_enable = 1'b1;
    hold_enable = $test$plusargs("RST_HOLD");
    if ($value$plusargs("SOFT_DMA=%s", spec)) begin
      string kind;
      kind = tb_pkg::next_field(spec);
      soft_dma_enable = 1'b1;
      soft_dma_read = (kind == "read");
      if (kind == "narrow") soft_dma_strobe = 8'h11;
      else if (kind != "read" && kind != "write") $fatal(1, "reset: +SOFT_DMA kind %s", kind);
      soft_dma_addr = 32'(tb_pkg::hex64("reset", tb_pkg::next_field(spec)));
      soft_dma_commits = tb_pkg::next_field(spec).atoi();
    end
    soft_ext   = $test$plusargs("SOFT_EXT");
    soft_first = $test$plusargs("SOFT_FIRST");
    if ($value$plusargs("SOFT_CHECK=%s", spec)) begin
      soft_check_enable = 1'b1;
      soft_check_addr   = 32'(tb_pkg::hex64("reset", tb_pkg::next_field(spec)));
      soft_check_beats  = tb_pkg::next_field(spec).atoi();
      if (soft_check_beats == 0 || soft_check_beats > tb_pkg::MaxBeats)
        $fatal(1, "reset: +SOFT_CHECK takes 1 to %0d doublewords", tb_pkg::MaxBeats);
    end
    void'($value$plusargs("SOFT_SCRATCH=%h", scratch_addr));
    if ($test$plusargs("SOFT_HOLD")) begin
      soft_hold = 1'b1;
      void'($value$plusargs("SOFT_HOLD=%d", soft_hold_cycles));
    end
    soft_immediate = $test$plusargs("SOFT_IMMEDIATE");
    soft_repeat = $test$plusargs("SOFT_REPEAT");
    soft_cut = $test$plusargs("SOFT_CUT");
    soft_apb = $test$plusargs("SOFT_APB");
    void'($value$plusargs("SOFT_RESETS=%d", expect_resets));
    soft_ecc = $test$plusargs("SOFT_ECC");
    void'($value$plusargs("SOFT_ECC=%d", ecc_in_reset_min));
    soft_dma_in_reset = $test$plusargs("SOFT_DMA_IN_RESET");
    soft_vote = $test$plusargs("SOFT_VOTE");
    soft_irq = $test$plusargs("SOFT_IRQ");
    soft_rst_in = $test$plusargs("SOFT_RST_IN");
    void'($value$plusargs("SOFT_RST_AT=%d", soft_rst_at));
    if (soft_rst_at > 3) $fatal(1, "reset: +SOFT_RST_AT takes 1 to 3");
    soft_stores = $test$plusargs("SOFT_STORES");
    if (soft_dma_enable && soft_first && soft_check_enable == soft_dma_read)
      $fatal(1, "reset: +SOFT_CHECK and +SOFT_DMA want the same DMA channel");
    if (flight_enable || soft_dma_enable) tb_top.u_dma.split_channels = 1'b1;
  end

  // OBSERVED PORTS
  wire rst_ni = tb_top.rst_ni;
  wire soft_rst_n = tb_top.u_dut.soft_rst_n;
  wire apb_done = tb_top.psel && tb_top.penable && tb_top.pready;
  wire apb_setup = tb_top.psel && !tb_top.penable;
  wire [11:0] apb_word = {tb_top.paddr[11:2], 2'b00};
  wire master_quiet = !tb_top.m_axi_awvalid && !tb_top.m_axi_wvalid && !tb_top.m_axi_arvalid &&
      !tb_top.m_axi_bready && !tb_top.m_axi_rready;

  // AXI MASTER TRANSFERS
  // A transfer is open from its AW or AR handshake to its B or R handshake.
  int open_transfers = 0;
  wire master_busy = open_transfers > 0 || tb_top.m_axi_awvalid || tb_top.m_axi_wvalid ||
      tb_top.m_axi_arvalid;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_transfers <= 0;
    end else begin
      open_transfers <= open_transfers + int'(tb_top.m_axi_awvalid && tb_top.m_axi_awready) +
          int'(tb_top.m_axi_arvalid && tb_top.m_axi_arready) -
          int'(tb_top.m_axi_bvalid && tb_top.m_axi_bready) -
          int'(tb_top.m_axi_rvalid && tb_top.m_axi_rready && tb_top.m_axi_rlast);
    end
  end

  // RST_NI
  // tb_top checks the slave readies and the valid outputs. The master's
  // bready and rready are checked here.
  bit reset_seen = 1'b0;
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_edges++;
    if (!rst_ni && reset_seen)
      tb_pkg::check(!tb_top.m_axi_bready && !tb_top.m_axi_rready, $sformatf(
                    "reset: bready %0b rready %0b while rst_ni is low",
                    tb_top.m_axi_bready,
                    tb_top.m_axi_rready
                    ));
    reset_seen = !rst_ni;
  end

  // SOFT RESET STATE
  bit soft_requested = 1'b0;  // a SOFTRESET write completed and its reset has not ended
  int unsigned request_edge = 0;
  bit request_while_halted = 1'b0;
  bit request_while_busy = 1'b0;
  // SOFTRESET writes while one waits behind an open master transfer, so
  // certainly before the halt that the model takes the reset with
  int unsigned repeated_requests = 0;
  int unsigned soft_resets = 0;
  int unsigned requests_cut = 0;  // soft resets still waiting when rst_ni fell
  int unsigned reads_in_reset = 0;  // APB transfers that completed in a soft-reset cycle
  int unsigned low_edges = 0;
  bit in_soft_reset = 1'b0;
  bit halted_before = 1'b0;
  int unsigned cycle = 0;
  bit await_first_event = 1'b0;
  event soft_write_setup;
  event soft_reset_start;
  event soft_reset_end;
  int unsigned resumes = 0;
  event resume_written;

  // Bits 18 of DSTATUS and 3 of DCTRL are compared only where the
  // specification leaves no doubt. A read that ends on the first edge after a
  // soft reset may show the flag either way.
  function automatic void check_pending_flag(string name, logic flag, bit counts_window);
    if (in_soft_reset && soft_rst_n) return;
    if (soft_requested && (counts_window || !in_soft_reset))
      tb_pkg::check(flag === 1'b1, $sformatf("reset: %s shows no soft reset pending", name));
    else if (!soft_requested)
      tb_pkg::check(flag === 1'b0, $sformatf("reset: %s shows a soft reset pending", name));
  endfunction

  task automatic end_soft_reset();
    tb_pkg::check(low_edges == SoftResetCycles, $sformatf(
                  "reset: soft reset lasted %0d cycles", low_edges));
    tb_pkg::check(!tb_top.machine_check_o,
                  "reset: machine_check_o still high after the soft reset");
    in_soft_reset = 1'b0;
    soft_requested = 1'b0;
    await_first_event = 1'b1;
    soft_resets++;
    $display("reset: soft reset %0d ended in cycle %0d, %0d cycles after the write", soft_resets,
             tb_top.u_watchdog.cycles, cycle - request_edge);
    ->soft_reset_end;
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      // A soft reset that ended at the edge before this one is complete,
      // and one that rst_ni meets in its first cycle was no longer waiting.
      if (in_soft_reset && soft_rst_n) end_soft_reset();
      else if (soft_requested && !in_soft_reset && soft_rst_n) requests_cut++;
      soft_requested = 1'b0;
      in_soft_reset = 1'b0;
      low_edges = 0;
    end else begin
      // APB transfers
      if (expect_resets >= 0 && apb_done && tb_top.pwrite && apb_word == AddrDctrl &&
          tb_top.pwdata[3:0] == 4'(1 << CmdSoftReset))
        tb_pkg::check(!tb_top.pslverr, "reset: SOFTRESET write answered pslverr");
      if (apb_setup && tb_top.pwrite && apb_word == AddrDctrl && tb_top.pwdata[CmdSoftReset])
        ->soft_write_setup;
      if (apb_done && !tb_top.pslverr) begin
        if (tb_top.pwrite && apb_word == AddrDctrl && tb_top.pwdata[CmdSoftReset]) begin
          if (!soft_requested) begin
            request_edge = cycle;
            request_while_halted = tb_top.core_halted_o;
            request_while_busy = master_busy;
          end else if (!in_soft_reset && master_busy) begin
            repeated_requests++;
          end
          soft_requested = 1'b1;
        end
        if (tb_top.pwrite && apb_word == AddrDctrl && tb_top.pwdata[CmdResume]) begin
          resumes++;
          ->resume_written;
        end
        if (!tb_top.pwrite && apb_word == AddrDstatus)
          check_pending_flag("DSTATUS bit 18", tb_top.prdata[StatusPending], 1'b1);
        if (!tb_top.pwrite && apb_word == AddrDctrl)
          check_pending_flag("DCTRL bit 3", tb_top.prdata[CmdSoftReset], 1'b0);
      end

      // Reset cycles
      if (!soft_rst_n && apb_done) reads_in_reset++;
      if (!soft_rst_n) begin
        if (!in_soft_reset) begin
          tb_pkg::check(soft_requested, "reset: soft reset without a SOFTRESET write");
          tb_pkg::check(halted_before || tb_top.core_halted_o,
                        "reset: soft reset began while the core was not halted");
          tb_pkg::check(open_transfers == 0, $sformatf(
                        "reset: soft reset began with %0d master transfers open", open_transfers));
          if (soft_immediate)
            tb_pkg::check(request_while_halted && cycle - request_edge <= ImmediateEdges, $sformatf(
                          "reset: soft reset %0d edges after the write (halted %0b)",
                          cycle - request_edge,
                          request_while_halted
                          ));
          in_soft_reset = 1'b1;
          low_edges = 0;
          ->soft_reset_start;
        end
        low_edges++;
        tb_pkg::check(master_quiet, $sformatf(
                      "reset: master aw %0b w %0b ar %0b b %0b r %0b in a soft-reset cycle",
                      tb_top.m_axi_awvalid,
                      tb_top.m_axi_wvalid,
                      tb_top.m_axi_arvalid,
                      tb_top.m_axi_bready,
                      tb_top.m_axi_rready
                      ));
      end else if (in_soft_reset) begin
        end_soft_reset();
      end
      halted_before = tb_top.core_halted_o;

      // Fetch restarts at DPC 0, which these tests never write
      if ((expect_resets >= 0 || hold_enable) && await_first_event &&
          (tb_top.u_dut.u_core.trace.valid || tb_top.u_dut.u_core.trace.trap)) begin
        tb_pkg::check(tb_top.u_dut.u_core.trace.valid && tb_top.u_dut.u_core.trace.pc == '0,
                      $sformatf(
                      "reset: first bundle after the reset at pc %h (trap %0b)",
                      tb_top.u_dut.u_core.trace.pc,
                      tb_top.u_dut.u_core.trace.trap
                      ));
        await_first_event = 1'b0;
      end
    end
  end

  // HOLD IN THE RESET STATE
  // The core must stay halted and commit nothing until it is started. The
  // check begins one edge after the hold, so the first edge after a reset
  // is not judged.
  bit holding = 1'b0;
  bit holding_q = 1'b0;

  int unsigned held_cycles = 0;

  always @(posedge clk_i) begin
    if (holding && holding_q && rst_ni && !in_soft_reset && !soft_requested) begin
      held_cycles++;
      if (tb_top.u_dut.u_core.trace.valid || tb_top.u_dut.u_core.trace.trap)
        tb_pkg::check(1'b0, $sformatf(
                      "reset: bundle at pc %h while the core waits in the reset state",
                      tb_top.u_dut.u_core.trace.pc
                      ));
      if (!tb_top.core_halted_o) tb_pkg::check(1'b0, "reset: core_halted_o low in the reset state");
    end
    if (holding_q && !holding) begin
      tb_pkg::check(held_cycles > 0, "reset: the core was started in the first cycle");
      $display("reset: the core waited %0d cycles in the reset state", held_cycles);
      held_cycles = 0;
    end
    holding_q = holding;
  end

  // Dropped at the write's setup phase, so that the reset, which follows the
  // access phase at the earliest, finds it low. The model is told at once,
  // because it takes its soft reset with the halt on the trace. After a
  // resume it stays low, because a rising edge would arm the fault
  // injections a second time.
  initial begin
    if (soft_hold) begin
      forever begin
        @(soft_write_setup);
        @(negedge clk_i);
        tb_top.fetch_enable_i = 1'b0;
        tb_pkg::nd_model_fetch_enable(0);
        @(soft_reset_end);
        holding = 1'b1;
        if (soft_hold_cycles != 0) begin
          repeat (soft_hold_cycles) @(posedge clk_i);
          holding = 1'b0;
          tb_top.drive_fetch_enable(1'b1);
        end else begin
          @(resume_written);
          holding = 1'b0;
        end
      end
    end
  end

  // FIRST CYCLE AFTER A SOFT RESET
  // rst_ni is taken from the last rising edge, because +SOFT_RST_AT=3 pulls it
  // at this falling edge and the accesses must start either way. An access
  // that rst_ni cuts is counted but not judged.
  logic soft_last = 1'b1;
  logic rst_at_edge = 1'b0;
  int unsigned first_accesses = 0;
  int unsigned first_cut = 0;

  always @(posedge clk_i) rst_at_edge <= rst_ni;

  always @(negedge clk_i) begin
    if (soft_first && rst_at_edge && soft_rst_n && !soft_last) begin
      tb_pkg::check(!tb_top.u_apb.locked,
                    "reset: APB port busy in the first cycle after the soft reset");
      tb_pkg::check(!tb_top.u_dma.queue_busy[tb_top.u_dma.queue_for(soft_check_enable)],
                    "reset: DMA channel busy in the first cycle after the soft reset");
      tb_top.u_apb.drive_now = 1'b1;
      tb_top.u_dma.drive_now = 1'b1;
      fork
        first_apb_access();
        first_dma_access();
      join_none
    end
    soft_last = soft_rst_n;
  end

  // A held core is halted in the reset state, so a register reads zero.
  // A running one may already have left it, so only the flags are compared.
  task automatic first_apb_access();
    logic [31:0] data;
    logic error;
    bit timeout;
    int unsigned edges = reset_edges;
    tb_top.u_apb.read(soft_hold ? AddrReg1 : AddrDstatus, data, error, timeout);
    first_accesses++;
    if (reset_edges != edges || !rst_ni) begin
      first_cut++;
    end else if (soft_hold) begin
      tb_pkg::check(!timeout && !error && data == '0, $sformatf(
                    "reset: first-cycle R1 read gave %h error %0b timeout %0b", data, error, timeout
                    ));
    end else begin
      tb_pkg::check(
          !timeout && !error && !data[StatusPending] && !data[StatusMcheck], $sformatf(
          "reset: first-cycle DSTATUS read gave %h error %0b timeout %0b", data, error, timeout));
    end
  endtask

  task automatic first_dma_access();
    int unsigned saved_delay = tb_top.u_dma.max_delay;
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    tb_pkg::burst_resp_t read_resp;
    logic [1:0] resp;
    bit ok;
    int unsigned edges = reset_edges;
    tb_top.u_dma.max_delay = 0;
    if (soft_check_enable) begin
      tb_top.u_dma.read_burst(soft_check_addr, soft_check_beats, 3'd3, data, read_resp, ok);
      tb_top.u_dma.max_delay = saved_delay;
    end else begin
      data[0] = {$urandom(), $urandom()};
      strb[0] = 8'hff;
      tb_top.u_dma.write_burst(scratch_addr, 1, 3'd3, data, strb, resp, ok);
      tb_top.u_dma.max_delay = saved_delay;
    end
    first_accesses++;
    if (reset_edges != edges || !rst_ni) begin
      first_cut++;
    end else if (soft_check_enable) begin
      tb_pkg::check(ok, $sformatf(
                    "reset: DMA read at %h after the soft reset broken", soft_check_addr));
      for (int beat = 0; beat < soft_check_beats; beat++) begin
        logic [31:0] addr = soft_check_addr + 32'(beat * 8);
        logic [63:0] expected = tb_pkg::nd_model_mem_read(addr);
        tb_pkg::check(read_resp[beat] == 2'b00 && data[beat] == expected, $sformatf(
                      "reset: DMA read of %h after the soft reset gave %h resp %0d, expected %h",
                      addr,
                      data[beat],
                      read_resp[beat],
                      expected
                      ));
      end
    end else begin
      tb_pkg::check(ok && resp == 2'b00, $sformatf(
                    "reset: DMA write of %h after the soft reset answered %0d", scratch_addr, resp
                    ));
      tb_pkg::nd_model_mem_write(scratch_addr, data[0], 'hff);
    end
  endtask

  // DMA BURST ACROSS THE SOFT RESET
  // The burst starts a few commits ahead of the script's SOFTRESET write, or
  // with the write itself, so that the halt, the drain and the reset cycles
  // all fall inside it. It counts as spanning the reset when its address and
  // at least one data beat were taken before the first reset cycle and at
  // least one beat after the last.
  bit burst_active = 1'b0;
  bit burst_addressed = 1'b0;
  int unsigned burst_beats = 0;
  bit burst_done = 1'b0;
  bit burst_addressed_at_reset = 1'b0;
  int unsigned burst_beats_at_reset = 0;
  int unsigned burst_resets_before = 0;
  bit burst_spanned = 1'b0;
  bit burst_addressed_in_reset = 1'b0;

  always @(posedge clk_i) begin
    if (burst_active && rst_ni) begin
      if ((soft_dma_read ? tb_top.s_axi_arvalid && tb_top.s_axi_arready :
           tb_top.s_axi_awvalid && tb_top.s_axi_awready) && !soft_rst_n)
        burst_addressed_in_reset = 1'b1;
      if (soft_dma_read) begin
        if (tb_top.s_axi_arvalid && tb_top.s_axi_arready) burst_addressed = 1'b1;
        if (tb_top.s_axi_rvalid && tb_top.s_axi_rready) burst_beats++;
      end else begin
        if (tb_top.s_axi_awvalid && tb_top.s_axi_awready) burst_addressed = 1'b1;
        if (tb_top.s_axi_wvalid && tb_top.s_axi_wready) burst_beats++;
      end
    end
  end

  always @(soft_reset_start) begin
    burst_addressed_at_reset = burst_addressed;
    burst_beats_at_reset = burst_beats;
  end

  // The address and the first beat go without delay, because a running core
  // may be reset five cycles after the write. The rest take +DMA_DELAY.
  initial begin
    if (soft_dma_enable) begin
      int unsigned delay;
      if (soft_dma_in_reset) @(soft_reset_start);
      else if (soft_dma_commits != 0)
        wait (tb_top.running && tb_top.u_monitor.commits >= soft_dma_commits);
      else @(soft_write_setup);
      burst_resets_before = soft_resets;
      burst_active = 1'b1;
      delay = tb_top.u_dma.max_delay;
      tb_top.u_dma.max_delay = 0;
      fork
        begin
          wait (burst_addressed);
          tb_top.u_dma.max_delay = delay;
        end
      join_none
      if (soft_dma_read) soft_read_burst();
      else soft_write_burst();
      burst_done = 1'b1;
    end
  end

  // Called when the burst has ended, before any read-back.
  function automatic void burst_ended();
    burst_active = 1'b0;
    if (soft_dma_in_reset) burst_spanned = burst_addressed_in_reset;
    else
      burst_spanned = soft_resets > burst_resets_before && burst_addressed_at_reset &&
          burst_beats_at_reset > 0 && burst_beats_at_reset < BurstBeats;
    $display("reset: %s burst addressed before the soft reset %0b, %0d of %0d beats before it",
             soft_dma_read ? "read" : "write", burst_addressed_at_reset, burst_beats_at_reset,
             BurstBeats);
  endfunction

  task automatic soft_read_burst();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_resp_t resp;
    logic [63:0] expected[BurstBeats];
    bit ok;
    for (int beat = 0; beat < BurstBeats; beat++)
      expected[beat] = tb_pkg::nd_model_mem_read(soft_dma_addr + 32'(beat * 8));
    tb_top.u_dma.read_burst(soft_dma_addr, BurstBeats, 3'd3, data, resp, ok);
    burst_ended();
    tb_pkg::check(ok, $sformatf("reset: DMA read at %h across the soft reset broken", soft_dma_addr
                  ));
    for (int beat = 0; beat < BurstBeats; beat++)
      tb_pkg::check(resp[beat] == 2'b00 && data[beat] == expected[beat], $sformatf(
                    "reset: beat %0d read across the soft reset gave %h resp %0d, expected %h",
                    beat,
                    data[beat],
                    resp[beat],
                    expected[beat]
                    ));
  endtask

  task automatic soft_write_burst();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    tb_pkg::burst_data_t back;
    tb_pkg::burst_resp_t back_resp;
    logic [1:0] resp;
    bit ok;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      data[beat] = {$urandom(), $urandom()};
      strb[beat] = soft_dma_strobe;
    end
    tb_top.u_dma.write_burst(soft_dma_addr, BurstBeats, 3'd3, data, strb, resp, ok);
    burst_ended();
    tb_pkg::check(ok && resp == 2'b00, $sformatf(
                  "reset: DMA write at %h across the soft reset answered %0d", soft_dma_addr, resp
                  ));
    for (int beat = 0; beat < BurstBeats; beat++)
      tb_pkg::nd_model_mem_write(soft_dma_addr + 32'(beat * 8), data[beat], soft_dma_strobe);
    tb_top.u_dma.read_burst(soft_dma_addr, BurstBeats, 3'd3, back, back_resp, ok);
    tb_pkg::check(ok, $sformatf("reset: read-back at %h broken", soft_dma_addr));
    for (int beat = 0; beat < BurstBeats; beat++) begin
      logic [63:0] expected = tb_pkg::nd_model_mem_read(soft_dma_addr + 32'(beat * 8));
      tb_pkg::check(back_resp[beat] == 2'b00 && back[beat] == expected, $sformatf(
                    "reset: beat %0d written across the soft reset reads %h, expected %h",
                    beat,
                    back[beat],
                    expected
                    ));
    end
  endtask

  // SOFT RESET BEHIND A MASTER TRANSFER
  // DSTATUS and DCTRL are read for as long as the transfer is open, and
  // the pending flags are checked by the APB monitor above.
  int unsigned polls_while_open = 0;

  initial begin
    if (soft_ext) begin
      logic [31:0] data;
      logic error;
      bit timeout;
      wait (soft_requested);
      while (master_busy && soft_requested && !in_soft_reset) begin
        int unsigned edges;
        edges = reset_edges;
        tb_top.u_apb.read(polls_while_open % 2 == 0 ? AddrDstatus : AddrDctrl, data, error,
                          timeout);
        // A read that a reset cut, or that began during one, proves nothing.
        if (reset_edges != edges || !rst_ni) break;
        tb_pkg::check(!error && !timeout, $sformatf(
                      "reset: status read while the soft reset waits gave error %0b timeout %0b",
                      error,
                      timeout
                      ));
        polls_while_open++;
      end
    end
  end

  // APB DURING THE SOFT RESET
  // The reads follow each other without a gap, so that some complete in the
  // two reset cycles. The monitor above checks bit 18 of each.
  initial begin
    if (soft_apb) begin
      logic [31:0] data;
      logic error;
      bit timeout;
      int unsigned resets_before;
      wait (soft_requested);
      resets_before = soft_resets;
      tb_top.u_apb.max_gap = 0;
      while (soft_resets == resets_before && rst_ni) begin
        tb_top.u_apb.read(AddrDstatus, data, error, timeout);
        tb_pkg::check(
            !error && !timeout, $sformatf(
            "reset: DSTATUS read around the soft reset gave error %0b timeout %0b", error, timeout
            ));
        tb_top.u_apb.drive_now = 1'b1;
      end
      tb_top.u_apb.drive_now = 1'b0;
    end
  end

  // TRAFFIC CUT BY RST_NI
  bit flight_write_open = 1'b0;
  bit flight_read_open = 1'b0;
  bit flight_apb_open = 1'b0;
  bit flight_checked = 1'b0;

  // The external memory answers nothing that it takes from then on, so the
  // program's next external access is still open at the reset. Its settings
  // return once the reset has dropped the access.
  initial begin
    if (flight_enable) begin
      int unsigned ready_percent;
      int unsigned max_latency;
      wait (tb_top.fetch_enable_i);
      repeat (tb_top.reset_at - StallLead) @(posedge clk_i);
      ready_percent = tb_top.u_memory.ready_percent;
      max_latency = tb_top.u_memory.max_latency;
      tb_top.u_memory.ready_percent = 100;
      tb_top.u_memory.max_latency = FlightStall;
      repeat (StallLead - FlightLead) @(posedge clk_i);
      tb_top.u_dma.max_delay = FlightDelay;
      fork
        flight_write();
        flight_read();
        flight_apb();
      join_none
      wait (!rst_ni);
      wait (rst_ni);
      tb_top.u_memory.ready_percent = ready_percent;
      tb_top.u_memory.max_latency   = max_latency;
    end
  end

  task automatic flight_write();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    logic [1:0] resp;
    bit ok;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      data[beat] = {$urandom(), $urandom()};
      strb[beat] = 8'($urandom());
    end
    flight_write_open = 1'b1;
    tb_top.u_dma.write_burst(flight_addr, BurstBeats, 3'd3, data, strb, resp, ok);
    flight_write_open = 1'b0;
    tb_pkg::check(!ok, "reset: DMA write burst finished before rst_ni");
  endtask

  task automatic flight_read();
    tb_pkg::burst_data_t data;
    tb_pkg::burst_resp_t resp;
    bit ok;
    flight_read_open = 1'b1;
    tb_top.u_dma.read_burst(flight_addr + 32'(BurstBeats * 8), BurstBeats, 3'd3, data, resp, ok);
    flight_read_open = 1'b0;
    tb_pkg::check(!ok, "reset: DMA read burst finished before rst_ni");
  endtask

  task automatic flight_apb();
    logic [31:0] data;
    logic error;
    bit timeout;
    // Back to back from the first transfer on, so that psel never drops.
    flight_apb_open = 1'b1;
    while (rst_ni) begin
      tb_top.u_apb.read(AddrDstatus, data, error, timeout);
      tb_top.u_apb.drive_now = 1'b1;
    end
    tb_top.u_apb.drive_now = 1'b0;
    flight_apb_open = 1'b0;
  endtask

  // Everything started above must still be open at the last edge before
  // the reset, because rst_ni falls between edges.
  bit [3:0] open_before;

  always @(posedge clk_i) begin
    if (flight_enable && !rst_ni && !flight_checked && tb_top.u_monitor.commits > 0) begin
      flight_checked = 1'b1;
      tb_pkg::check(
          open_before[0] && open_before[1], $sformatf(
          "reset: DMA write open %0b, read open %0b at rst_ni", open_before[0], open_before[1]));
      tb_pkg::check(open_before[2], "reset: no APB transfer open at rst_ni");
      tb_pkg::check(open_before[3], "reset: no master transfer waiting for its response at rst_ni");
      $display("reset: rst_ni in cycle %0d with %0d master transfers open, irq_i %h",
               tb_top.u_watchdog.cycles, open_transfers, tb_top.irq_i);
    end
    open_before = {
      open_transfers > 0, flight_apb_open && tb_top.psel, flight_read_open, flight_write_open
    };
  end

  // RST_NI AROUND THE SOFT RESET
  // Pulled at the falling edge of the chosen cycle, so that the edge ending it
  // is the first to see rst_ni low. The edge is judged apart, from soft_rst_n
  // at that edge and the two before it.
  localparam int unsigned CutCycles = 3;

  logic [1:0] soft_history = 2'b11;  // soft_rst_n at the last two edges, newest in bit 0
  logic rst_before = 1'b0;
  int unsigned rst_fall_cycle = 0;
  bit apb_at_fall = 1'b0;
  bit dma_at_fall = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni && rst_before) begin
      if (!soft_rst_n) rst_fall_cycle = soft_history[0] ? 1 : 2;
      else if (soft_history == 2'b00) rst_fall_cycle = 3;
      else rst_fall_cycle = 0;
      apb_at_fall = tb_top.psel;
      dma_at_fall = tb_top.s_axi_awvalid || tb_top.s_axi_wvalid || tb_top.s_axi_arvalid;
    end
    soft_history = {soft_history[0], soft_rst_n};
    rst_before   = rst_ni;
  end

  initial begin
    if (soft_rst_at != 0) begin
      @(soft_write_setup);
      @(negedge soft_rst_n);
      if (soft_rst_at == 2) @(posedge clk_i);
      if (soft_rst_at == 3) @(posedge soft_rst_n);
      tb_top.reset_and_reload(CutCycles);
    end
  end

  // START AFTER RST_NI
  // With +HOLD_FETCH the testbench leaves fetch_enable_i low after a reset in
  // mid-run, and the script starts the core by a resume or by raising it.
  initial begin
    if (hold_enable) begin
      int unsigned resumes_before;
      wait (tb_top.u_monitor.commits > 0);
      wait (!rst_ni);
      wait (rst_ni && tb_top.running);
      resumes_before = resumes;
      holding = 1'b1;
      while (resumes == resumes_before && !tb_top.fetch_enable_i) @(posedge clk_i);
      holding = 1'b0;
      await_first_event = 1'b1;
    end
  end

  // ECCCOUNT
  // The corrections are counted where they are made: ITCM repairs by the
  // scrubber and by read-modify-writes, DTCM and pointer corrections, and the
  // register and accumulator corrections as the files pass them on. After a
  // soft reset ECCCOUNT must lie between the corrections made since it ended
  // and that plus the ITCM repairs that had not reached the counter when it
  // began or that were made during it. It is sampled once no correction has
  // been made for QuietCycles cycles, so that every queue has drained.
  localparam int unsigned QuietCycles = 64;

  wire [2:0] itcm_made_now = 3'(tb_top.u_dut.u_fetch.u_itcm.fix_add);
  wire itcm_passed_now = tb_top.u_dut.u_fetch.ecc_fix_o;
  wire [5:0] dtcm_made_now = 6'(tb_top.u_dut.u_mem.fix_count) + 6'(tb_top.u_dut.u_mem.ptr_fix);
  wire file_passed_now = tb_top.u_dut.u_core.file_fix;
  wire [31:0] ecc_count = 32'(tb_top.u_dut.u_core.u_commit.u_csr.ecc_count_q);

  int unsigned itcm_waiting = 0;  // ITCM repairs made and not yet passed on
  int unsigned ecc_made_after = 0;  // corrections since the last soft reset ended
  int unsigned ecc_spare = 0;  // earlier ITCM repairs that may still be counted
  int unsigned dtcm_lost = 0;  // DTCM corrections made during soft resets
  int unsigned itcm_in_reset = 0;  // ITCM repairs made during soft resets
  int unsigned ecc_quiet = 0;
  bit ecc_after_reset = 1'b0;
  bit ecc_sampled = 1'b0;
  bit soft_rst_n_q = 1'b1;
  int unsigned sample_count;
  int unsigned sample_low;
  int unsigned sample_high;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      itcm_waiting = 0;
      ecc_after_reset = 1'b0;
      ecc_sampled = 1'b0;
      soft_rst_n_q = 1'b1;
    end else if (soft_ecc) begin
      if (!soft_rst_n) begin
        if (soft_rst_n_q) ecc_spare = itcm_waiting;
        ecc_spare += itcm_made_now;
        itcm_in_reset += itcm_made_now;
        dtcm_lost += dtcm_made_now;
        ecc_made_after = 0;
        ecc_after_reset = 1'b1;
        ecc_sampled = 1'b0;
      end else if (ecc_after_reset) begin
        ecc_made_after += itcm_made_now + dtcm_made_now + file_passed_now;
      end
      itcm_waiting = itcm_waiting + itcm_made_now - itcm_passed_now;
      if (itcm_made_now != 0 || dtcm_made_now != 0 || file_passed_now) ecc_quiet = 0;
      else if (ecc_quiet < QuietCycles) ecc_quiet++;
      if (ecc_after_reset && soft_rst_n && ecc_quiet == QuietCycles) begin
        ecc_sampled  = 1'b1;
        sample_count = ecc_count;
        sample_low   = ecc_made_after;
        sample_high  = ecc_made_after + ecc_spare;
      end
      soft_rst_n_q = soft_rst_n;
    end
  end

  // EVENTS AROUND THE SOFT RESET
  int unsigned soft_writes = 0;
  int unsigned soft_writes_in_vote = 0;
  int unsigned resets_with_irq = 0;
  int unsigned rst_in_soft_reset = 0;
  int unsigned soft_writes_over_stores = 0;

  always @(soft_write_setup) begin
    soft_writes++;
    if (!tb_top.u_dut.u_mem.sb_empty_o) soft_writes_over_stores++;
    if (tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o != '0) soft_writes_in_vote++;
  end

  always @(soft_reset_start) begin
    if (tb_top.irq_i != '0) resets_with_irq++;
  end

  always @(negedge rst_ni) begin
    if (soft_rst_n === 1'b0) rst_in_soft_reset++;
  end

  // END OF TEST
  always @(posedge tb_top.traffic_stop) begin
    if (soft_vote)
      tb_pkg::check(
          soft_writes > 0 && soft_writes_in_vote == soft_writes, $sformatf(
          "reset: %0d of %0d SOFTRESET writes came during a vote", soft_writes_in_vote, soft_writes
          ));
    if (soft_irq)
      tb_pkg::check(soft_resets > 0 && resets_with_irq == soft_resets, $sformatf(
                    "reset: %0d of %0d soft resets began with an interrupt line high",
                    resets_with_irq,
                    soft_resets
                    ));
    if (soft_rst_in)
      tb_pkg::check(rst_in_soft_reset > 0, "reset: rst_ni never fell in a soft-reset cycle");
    if (soft_rst_at != 0) begin
      tb_pkg::check(rst_fall_cycle == soft_rst_at, $sformatf(
                    "reset: rst_ni fell in cycle %0d of the soft reset, expected %0d",
                    rst_fall_cycle,
                    soft_rst_at
                    ));
      if (soft_first)
        tb_pkg::check(soft_rst_at != 3 || first_cut == 2, $sformatf(
                      "reset: rst_ni cut %0d of the first-cycle accesses, expected both", first_cut
                      ));
    end
    if (soft_stores)
      tb_pkg::check(soft_writes > 0 && soft_writes_over_stores == soft_writes, $sformatf(
                    "reset: %0d of %0d SOFTRESET writes found stores in the buffer",
                    soft_writes_over_stores,
                    soft_writes
                    ));
    if (soft_ecc) begin
      tb_pkg::check(ecc_sampled, "reset: ECCCOUNT was never sampled after a quiet soft reset");
      tb_pkg::check(itcm_in_reset + dtcm_lost >= ecc_in_reset_min, $sformatf(
                    "reset: %0d corrections in soft-reset cycles, expected at least %0d",
                    itcm_in_reset + dtcm_lost,
                    ecc_in_reset_min
                    ));
      if (ecc_sampled)
        tb_pkg::check(sample_count >= sample_low && sample_count <= sample_high, $sformatf(
                      "reset: ECCCOUNT %0d after the soft reset, expected %0d to %0d",
                      sample_count,
                      sample_low,
                      sample_high
                      ));
      $display("reset: ECCCOUNT %0d, %0d corrections after the soft reset, %0d %s, %0d %s, %0d %s",
               sample_count, sample_low, sample_high - sample_low,
               "earlier ITCM repairs may count", itcm_in_reset, "ITCM repairs during soft resets",
               dtcm_lost, "DTCM corrections lost in them");
    end

    if (expect_resets >= 0)
      tb_pkg::check(soft_resets == expect_resets, $sformatf(
                    "reset: %0d soft resets, expected %0d", soft_resets, expect_resets));
    tb_pkg::check(!soft_requested, "reset: a soft reset still waits at the end");
    if (soft_dma_enable)
      tb_pkg::check(burst_done && burst_spanned, $sformatf(
                    "reset: the %s burst did not span a soft reset (done %0b)",
                    soft_dma_read ? "read" : "write",
                    burst_done
                    ));
    if (soft_first)
      tb_pkg::check(
          first_accesses == 2 * soft_resets, $sformatf(
          "reset: %0d first-cycle accesses for %0d soft resets", first_accesses, soft_resets));
    if (soft_ext) begin
      tb_pkg::check(request_while_busy, "reset: no master transfer open at the soft-reset write");
      tb_pkg::check(polls_while_open > 0,
                    "reset: no status read while the master transfer was open");
    end
    if (soft_repeat)
      tb_pkg::check(repeated_requests > 0,
                    "reset: no second SOFTRESET write while the first waited on the master");
    if (soft_cut) tb_pkg::check(requests_cut > 0, "reset: rst_ni never met a waiting soft reset");
    if (soft_apb)
      tb_pkg::check(reads_in_reset > 0, "reset: no APB read completed in a soft-reset cycle");
    if (flight_enable) tb_pkg::check(flight_checked, "reset: rst_ni never came");
    if (hold_enable) tb_pkg::check(!holding, "reset: the core was never started again");
    if (expect_resets >= 0)
      $display(
          "reset: %0d soft resets, %0d status reads while a transfer was open, %0d APB %s",
          soft_resets,
          polls_while_open,
          reads_in_reset,
          "transfers completed in soft-reset cycles"
      );
    if (soft_rst_at != 0)
      $display(
          "reset: rst_ni fell in cycle %0d of the soft reset, psel %0b, DMA valid %0b, %0d %s",
          rst_fall_cycle,
          apb_at_fall,
          dma_at_fall,
          first_cut,
          "first-cycle accesses cut"
      );
  end

endmodule

bind tb_top tb_reset u_reset (.clk_i(clk_i));
