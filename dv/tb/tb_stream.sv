// Rate-paced or back-to-back DMA streams into and out of the DTCM beside a running program.
module tb_stream (
    input logic clk_i
);

  // SETTINGS
  // +STREAM_IN=ADDR,BEATS,PERIOD writes random doublewords into BEATS
  // doublewords from ADDR (hex), one burst every PERIOD cycles from fetch
  // enable, and starts over at ADDR at the end of the buffer. PERIOD 0 starts
  // every burst as soon as the last one is done. +STREAM_OUT=ADDR,BEATS,PERIOD
  // reads the same way. Writes go to the model, and reads are compared with it.
  // +STREAM_BURST=N sets the beats of a burst (16). +STREAM_KEEP writes back
  // the model's own data, so that a stream can run through a kernel's input.
  // +STREAM_SPLIT runs the read stream beside the write stream on the slave's
  // two channels instead of taking turns for the port.
  typedef struct {
    bit          enable;
    logic [31:0] base;
    int unsigned beats;
    int unsigned period;
    int unsigned bursts;
    int unsigned late;     // bursts that started after their slot
    int unsigned longest;  // cycles from the start of a burst to its end
  } stream_t;

  stream_t streams[2];
  int unsigned burst_beats = 16;
  bit keep = 1'b0;
  int unsigned cycle = 0;
  bit running = 1'b0;

  function automatic stream_t parse(string spec);
    string   text = spec;
    stream_t entry;
    entry.enable = 1'b1;
    entry.base = tb_pkg::next_field(text).atohex();
    entry.beats = tb_pkg::next_field(text).atoi();
    entry.period = tb_pkg::next_field(text).atoi();
    entry.bursts = 0;
    entry.late = 0;
    entry.longest = 0;
    if (entry.beats < burst_beats || entry.beats % burst_beats != 0)
      $fatal(1, "stream: cannot read %s", spec);
    return entry;
  endfunction

  initial begin
    string spec;
    streams[0].enable = 1'b0;
    streams[1].enable = 1'b0;
    void'($value$plusargs("STREAM_BURST=%d", burst_beats));
    if (burst_beats == 0 || burst_beats > tb_pkg::MaxBeats)
      $fatal(1, "stream: no burst of %0d beats", burst_beats);
    keep = $test$plusargs("STREAM_KEEP");
    if ($test$plusargs("STREAM_SPLIT")) tb_top.u_dma.split_channels = 1'b1;
    if ($value$plusargs("STREAM_IN=%s", spec)) streams[0] = parse(spec);
    if ($value$plusargs("STREAM_OUT=%s", spec)) streams[1] = parse(spec);
  end

  always @(posedge clk_i) if (running) cycle++;

  // BURSTS
  task automatic run_stream(int index);
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    tb_pkg::burst_resp_t read_resp;
    logic [1:0] resp;
    bit ok;
    int unsigned due = 0;
    int unsigned offset = 0;
    while (!tb_top.traffic_stop) begin
      logic [31:0] addr = streams[index].base + 32'(offset * 8);
      int unsigned start;
      while (cycle < due && !tb_top.traffic_stop) @(posedge clk_i);
      if (tb_top.traffic_stop) break;
      if (streams[index].period != 0 && cycle > due + 1) streams[index].late++;
      if (addr[11:0] + 13'(burst_beats * 8) > 13'h1000)
        $fatal(1, "stream: a burst of %0d beats at %h crosses 4 KiB", burst_beats, addr);
      start = cycle;
      if (index == 0) begin
        for (int beat = 0; beat < burst_beats; beat++) begin
          data[beat] = keep ?
              tb_pkg::nd_model_mem_read(addr + 32'(beat * 8)) : {$urandom(), $urandom()};
          strb[beat] = 8'hff;
        end
        tb_top.u_dma.write_burst(addr, burst_beats, 3'd3, data, strb, resp, ok);
        tb_pkg::check(ok && resp == 2'b00, $sformatf("stream: write at %h answered %0d", addr, resp
                      ));
        for (int beat = 0; beat < burst_beats; beat++)
        tb_pkg::nd_model_mem_write(addr + 32'(beat * 8), data[beat], 'hff);
      end else begin
        tb_top.u_dma.read_burst(addr, burst_beats, 3'd3, data, read_resp, ok);
        tb_pkg::check(ok, $sformatf("stream: read at %h broken", addr));
        for (int beat = 0; beat < burst_beats; beat++) begin
          logic [63:0] expected = tb_pkg::nd_model_mem_read(addr + 32'(beat * 8));
          tb_pkg::check(read_resp[beat] == 2'b00 && data[beat] == expected, $sformatf(
                        "stream: %h reads %h resp %0d, expected %h",
                        addr + 32'(beat * 8),
                        data[beat],
                        read_resp[beat],
                        expected
                        ));
        end
      end
      streams[index].bursts++;
      if (cycle - start > streams[index].longest) streams[index].longest = cycle - start;
      offset = (offset + burst_beats) % streams[index].beats;
      due += streams[index].period;
    end
  endtask

  always @(posedge tb_top.fetch_enable_i) begin
    if (!running && (streams[0].enable || streams[1].enable)) begin
      running = 1'b1;
      fork
        if (streams[0].enable) run_stream(0);
        if (streams[1].enable) run_stream(1);
      join_none
    end
  end

  // END OF TEST
  // A stream that keeps falling behind its slots has not carried its rate.
  always @(posedge tb_top.traffic_stop) begin
    for (int index = 0; index < 2; index++) begin
      if (!streams[index].enable) continue;
      $display(
          "stream: %s %0d bursts of %0d beats, %s, %0d late, longest %0d cycles, %0d beats in %0d cycles",
          index == 0 ? "in" : "out", streams[index].bursts, burst_beats,
          streams[index].period == 0 ? "back to back" : $sformatf("every %0d cycles",
                                                                  streams[index].period),
          streams[index].late, streams[index].longest, streams[index].bursts * burst_beats, cycle);
      tb_pkg::check(
          streams[index].bursts > 0 && streams[index].late == 0, $sformatf(
          "stream: %0d of %0d bursts started late", streams[index].late, streams[index].bursts));
    end
  end

endmodule

bind tb_top tb_stream u_stream (.clk_i(clk_i));
