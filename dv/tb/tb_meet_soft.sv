// Soft resets swept over the beats of DMA bursts, each with a master transfer open.
module tb_meet_soft
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned BurstBeats = 16;
  localparam int unsigned HoldCycles = 4;  // the soft reset waits on the master this long
  localparam logic [11:0] AddrDctrl = 12'h000;
  localparam logic [31:0] CommandSoftReset = 32'h8;

  // SETTINGS
  // +MEET_SOFT=ADDR,LEAD,LAG
  //     for every offset from -LEAD to LAG and in both directions, one soft
  //     reset requested while the program's external store (read bursts) or
  //     load (write bursts) is held on m_axi, and a 16-beat DMA burst at
  //     ADDR that starts OFFSET cycles after the access is let go (before it
  //     for a negative offset). Every beat must be right, and the resets must
  //     fall after every beat from the first to the fifteenth in both
  //     directions.
  bit enable = 1'b0;
  logic [31:0] burst_addr;
  int first_offset = 0;
  int last_offset = 0;

  initial begin
    string spec;
    if ($value$plusargs("MEET_SOFT=%s", spec)) begin
      enable = 1'b1;
      burst_addr = tb_pkg::next_field(spec).atohex();
      first_offset = -tb_pkg::next_field(spec).atoi();
      last_offset = tb_pkg::next_field(spec).atoi();
    end
  end

  // BEATS SEEN
  wire soft_rst_n = tb_top.u_dut.soft_rst_n;
  bit burst_read = 1'b0;
  bit counting = 1'b0;
  bit addressed = 1'b0;
  int unsigned beats = 0;
  bit addressed_at_reset;
  int unsigned beats_at_reset;
  bit reset_seen = 1'b0;
  bit soft_q = 1'b1;

  always @(posedge clk_i) begin
    if (counting) begin
      if (burst_read ? tb_top.s_axi_arvalid && tb_top.s_axi_arready :
                       tb_top.s_axi_awvalid && tb_top.s_axi_awready)
        addressed = 1'b1;
      if (burst_read ? tb_top.s_axi_rvalid && tb_top.s_axi_rready :
                       tb_top.s_axi_wvalid && tb_top.s_axi_wready)
        beats++;
    end
    if (soft_q && soft_rst_n === 1'b0 && counting && !reset_seen) begin
      reset_seen = 1'b1;
      addressed_at_reset = addressed;
      beats_at_reset = beats;
    end
    soft_q = soft_rst_n !== 1'b0;
  end

  // MASTER HOLD
  // The memory model drives ready on the rising edge, so the force is
  // placed and released on the falling edge. Only a store or only a load is
  // held, so that the reset follows the release after a fixed time.
  task automatic hold_master(bit store);
    do
      @(negedge clk_i);
    while (!(tb_top.rst_ni && (store ? tb_top.m_axi_awvalid : tb_top.m_axi_arvalid)));
    force tb_top.u_memory.m_axi_arready = 1'b0;
    force tb_top.u_memory.m_axi_awready = 1'b0;
  endtask

  task automatic release_master();
    @(negedge clk_i);
    release tb_top.u_memory.m_axi_arready;
    release tb_top.u_memory.m_axi_awready;
  endtask

  // BURST
  task automatic burst(bit read);
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    tb_pkg::burst_resp_t resp;
    tb_pkg::burst_data_t back;
    logic [63:0] expected[BurstBeats];
    logic [1:0] write_resp;
    bit ok;
    if (read) begin
      for (int beat = 0; beat < BurstBeats; beat++)
      expected[beat] = tb_pkg::nd_model_mem_read(burst_addr + 32'(8 * beat));
      tb_top.u_dma.read_burst(burst_addr, BurstBeats, 3'd3, data, resp, ok);
      counting = 1'b0;
      tb_pkg::check(ok, $sformatf("meet: DMA read at %h across the soft reset broken", burst_addr));
      for (int beat = 0; beat < BurstBeats; beat++)
      tb_pkg::check(resp[beat] == 2'b00 && data[beat] == expected[beat], $sformatf(
                    "meet: beat %0d read across the soft reset gave %h resp %0d, expected %h",
                    beat,
                    data[beat],
                    resp[beat],
                    expected[beat]
                    ));
    end else begin
      for (int beat = 0; beat < BurstBeats; beat++) begin
        data[beat] = {$urandom(), $urandom()};
        strb[beat] = 8'hff;
      end
      tb_top.u_dma.write_burst(burst_addr, BurstBeats, 3'd3, data, strb, write_resp, ok);
      counting = 1'b0;
      tb_pkg::check(
          ok && write_resp == 2'b00, $sformatf(
          "meet: DMA write at %h across the soft reset answered %0d", burst_addr, write_resp));
      for (int beat = 0; beat < BurstBeats; beat++)
      tb_pkg::nd_model_mem_write(burst_addr + 32'(8 * beat), data[beat], 'hff);
      tb_top.u_dma.read_burst(burst_addr, BurstBeats, 3'd3, back, resp, ok);
      for (int beat = 0; beat < BurstBeats; beat++)
      tb_pkg::check(ok && resp[beat] == 2'b00 && back[beat] == data[beat], $sformatf(
                    "meet: beat %0d written across the soft reset reads %h, expected %h",
                    beat,
                    back[beat],
                    data[beat]
                    ));
    end
  endtask

  // ONE SOFT RESET
  bit spans_read[BurstBeats+1];
  bit spans_write[BurstBeats+1];
  int unsigned resets = 0;

  task automatic soft_reset(int offset, bit read);
    logic error;
    bit timeout;
    int code;
    int unsigned commits = tb_top.u_monitor.commits;

    wait (tb_top.u_monitor.commits >= commits + 10);
    hold_master(read);
    tb_top.u_apb.write(AddrDctrl, CommandSoftReset, error, timeout);
    code = tb_pkg::nd_model_dbg_write(32'(AddrDctrl), CommandSoftReset);
    tb_pkg::check(
        !error && !timeout && code == 0, $sformatf(
        "meet: SOFTRESET write gave pslverr %0b timeout %0b, model %0d", error, timeout, code));
    tb_pkg::check(tb_top.m_axi_arvalid || tb_top.m_axi_awvalid,
                  "meet: no master transfer open at the SOFTRESET write");
    repeat (HoldCycles) @(posedge clk_i);

    burst_read = read;
    addressed = 1'b0;
    beats = 0;
    reset_seen = 1'b0;
    counting = 1'b1;
    fork
      begin
        repeat (offset - first_offset) @(posedge clk_i);
        burst(read);
      end
      begin
        repeat (-first_offset) @(posedge clk_i);
        release_master();
      end
    join
    if (reset_seen && addressed_at_reset) begin
      if (read) spans_read[beats_at_reset] = 1'b1;
      else spans_write[beats_at_reset] = 1'b1;
    end
    if ($test$plusargs("TRACE"))
      $display(
          "%t meet: %s burst at offset %0d, %0d beats before the soft reset",
          $time,
          read ? "read" : "write",
          offset,
          reset_seen ? beats_at_reset : BurstBeats
      );
    resets++;
  endtask

  initial begin
    if (enable) begin
      wait (tb_top.running);
      tb_top.u_dma.max_delay = 0;
      tb_top.u_apb.max_gap   = 0;
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        soft_reset(offset, 1'b1);
        soft_reset(offset, 1'b0);
      end
    end
  end

  // END OF TEST
  function automatic string missing(bit spans[BurstBeats+1]);
    string text = "";
    for (int beat = 1; beat < BurstBeats; beat++)
    if (!spans[beat]) text = {text, $sformatf(" %0d", beat)};
    return text;
  endfunction

  always @(posedge tb_top.traffic_stop) begin
    if (enable) begin
      automatic string read_missing = missing(spans_read);
      automatic string write_missing = missing(spans_write);
      $display("meet: %0d soft resets across DMA bursts with the master held", resets);
      tb_pkg::check(
          resets == 2 * (last_offset - first_offset + 1), $sformatf(
          "meet: %0d of %0d soft resets done", resets, 2 * (last_offset - first_offset + 1)));
      tb_pkg::check(read_missing == "", $sformatf(
                    "meet: no soft reset after read beat%s", read_missing));
      tb_pkg::check(write_missing == "", $sformatf(
                    "meet: no soft reset after write beat%s", write_missing));
    end
  end

endmodule

bind tb_top tb_meet_soft u_meet_soft (.clk_i(clk_i));
