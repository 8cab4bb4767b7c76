// DMA reads of the AXI slave's unmapped window while the program runs, each beside a mapped read.
module tb_dma_hole
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespDecerr = 2'b11;

  // SETTINGS
  // +DMA_HOLE=DELAY,ADDR starts the reads DELAY cycles after fetch starts.
  // ADDR is a DTCM doubleword that the program leaves alone, and the mapped
  // reads take up to 16 doublewords from it. Each pair of reads has its
  // second AR in the cycle after the first AR's handshake.
  bit enable = 1'b0;
  int unsigned delay = 0;
  logic [31:0] dtcm_addr;

  typedef struct {
    logic [31:0] addr;
    int beats;
    logic [2:0] size;
  } burst_t;

  int unsigned pairs_done = 0;
  int unsigned pairs_planned = 0;
  int unsigned back_to_back = 0;
  int unsigned hole_beats = 0;
  int unsigned mapped_beats = 0;
  int unsigned pairs_while_running = 0;

  initial begin
    string spec;
    string text;
    if ($value$plusargs("DMA_HOLE=%s", spec)) begin
      text = spec;
      delay = tb_pkg::next_field(text).atoi();
      dtcm_addr = tb_pkg::next_field(text).atohex();
      enable = 1'b1;
      if (dtcm_addr < DtcmBase || dtcm_addr[2:0] != '0)
        $fatal(1, "dma hole: +DMA_HOLE=%s needs a DTCM doubleword", spec);
    end
  end

  // EXPECTED BEATS
  // Only address bits 17:0 are decoded. Every beat returns the whole
  // doubleword, and a beat in the window answers DECERR with zero data.
  function automatic bit in_hole(logic [31:0] addr);
    return addr[17:16] == 2'b01;
  endfunction

  function automatic logic [31:0] model_addr(logic [31:0] addr);
    return addr[17] ? DtcmBase + {15'd0, addr[16:3], 3'd0} : ItcmBase + {16'd0, addr[15:3], 3'd0};
  endfunction

  function automatic logic [31:0] beat_addr(burst_t burst, int beat);
    logic [31:0] aligned;
    aligned = burst.addr & ~((32'd1 << burst.size) - 1);
    return beat == 0 ? burst.addr : aligned + 32'(beat) * (32'd1 << burst.size);
  endfunction

  function automatic void check_beats(string what, burst_t burst, tb_pkg::burst_data_t data,
                                      tb_pkg::burst_resp_t resp);
    for (int beat = 0; beat < burst.beats; beat++) begin
      logic [31:0] addr;
      logic [63:0] expected;
      logic [ 1:0] expected_resp;
      addr = beat_addr(burst, beat);
      if (in_hole(burst.addr)) begin
        expected = '0;
        expected_resp = RespDecerr;
        hole_beats++;
      end else begin
        expected = tb_pkg::nd_model_mem_read(model_addr(addr));
        expected_resp = RespOkay;
        mapped_beats++;
      end
      tb_pkg::check(resp[beat] === expected_resp && data[beat] === expected, $sformatf(
                    "dma hole: %s beat %0d at %h gave %h resp %0d, expected %h resp %0d",
                    what,
                    beat,
                    addr,
                    data[beat],
                    resp[beat],
                    expected,
                    expected_resp
                    ));
    end
  endfunction

  task automatic read_pair(string what, burst_t first, burst_t second);
    tb_pkg::burst_data_t first_data;
    tb_pkg::burst_resp_t first_resp;
    tb_pkg::burst_data_t second_data;
    tb_pkg::burst_resp_t second_resp;
    int unsigned gap;
    bit ok;
    bit running;
    running = !tb_top.core_halted_o;
    tb_top.u_dma.read_pair(first.addr, first.beats, first.size, second.addr, second.beats,
                           second.size, first_data, first_resp, second_data, second_resp, gap, ok);
    tb_pkg::check(ok, $sformatf("dma hole: %s broken", what));
    if (!ok) return;
    check_beats({what, ", first read"}, first, first_data, first_resp);
    check_beats({what, ", second read"}, second, second_data, second_resp);
    tb_pkg::check(gap == 1, $sformatf(
                  "dma hole: %s, second AR taken %0d cycles after the first", what, gap));
    if (gap == 1) back_to_back++;
    if (running && !tb_top.core_halted_o) pairs_while_running++;
    pairs_done++;
  endtask

  // SEQUENCE
  initial begin
    burst_t single_hole = '{32'h0001_8000, 1, 3'd3};
    burst_t long_hole = '{32'h0001_0f80, 16, 3'd3};
    burst_t narrow_hole = '{32'h0001_2342, 4, 3'd2};
    burst_t alias_hole = '{32'hfff1_0008, 2, 3'd3};
    burst_t last_hole = '{32'h0001_fff8, 1, 3'd3};
    burst_t dtcm_one;
    burst_t dtcm_eight;
    burst_t dtcm_alias;
    burst_t itcm_eight = '{ItcmBase, 8, 3'd3};
    burst_t itcm_narrow = '{ItcmBase + 32'h0000_0104, 3, 3'd2};
    pairs_planned = 6;
    wait (enable);
    dtcm_one   = '{dtcm_addr, 1, 3'd3};
    dtcm_eight = '{dtcm_addr + 32'h40, 8, 3'd3};
    dtcm_alias = '{32'h4000_0000 | dtcm_addr, 2, 3'd3};
    @(posedge tb_top.fetch_enable_i);
    repeat (delay) @(posedge clk_i);
    read_pair("one-beat hole, then one DTCM beat", single_hole, dtcm_one);
    read_pair("16-beat hole, then 8 ITCM beats", long_hole, itcm_eight);
    read_pair("8 DTCM beats, then a narrow unaligned hole burst", dtcm_eight, narrow_hole);
    read_pair("aliased hole, then aliased DTCM", alias_hole, dtcm_alias);
    read_pair("two hole bursts", last_hole, single_hole);
    read_pair("narrow ITCM beats, then one-beat hole", itcm_narrow, single_hole);
  end

  always @(posedge tb_top.traffic_stop) begin
    if (enable) begin
      $display("dma hole: %0d of %0d read pairs, %0d back to back, %0d while the core ran",
               pairs_done, pairs_planned, back_to_back, pairs_while_running);
      $display("dma hole: %0d DECERR beats, %0d mapped beats", hole_beats, mapped_beats);
      tb_pkg::check(pairs_done == pairs_planned, $sformatf(
                    "dma hole: %0d of %0d read pairs done before the end", pairs_done, pairs_planned
                    ));
      tb_pkg::check(
          pairs_while_running == pairs_planned, $sformatf(
          "dma hole: %0d of %0d read pairs while the core ran", pairs_while_running, pairs_planned
          ));
    end
  end

endmodule

bind tb_top tb_dma_hole u_dma_hole (.clk_i(clk_i));
