// Checks where a ground command or a halt request lands when it meets a vote or an interrupt.
module tb_meet_debug
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam logic [11:0] AddrDctrl = 12'h000;
  localparam logic [11:0] AddrGround = 12'h280;

  // A command takes effect at the edge that ends its setup cycle, so the
  // bundle at C in the next cycle is the first that must see it, and its
  // trace line is sampled one edge later again.
  localparam int unsigned CommandLag = 2;

  // SETTINGS
  // +MEET_GROUND=N   every GROUND write while the core runs must be applied
  //                  with the first bundle that commits outside a vote. At
  //                  least N of them must have their setup cycle in a vote,
  //                  at every cycle of the shortest vote seen.
  // +MEET_HALT=V,I   every DCTRL.HALT write while the core runs must halt at
  //                  the first boundary, past a voted bundle only. At least V
  //                  writes must come in a vote, at every cycle of the
  //                  shortest vote, and at least I halts must be taken at a
  //                  bundle with an interrupt request standing.
  bit ground_enable = 1'b0;
  int unsigned ground_in_vote_min = 0;
  bit halt_enable = 1'b0;
  int unsigned halt_in_vote_min = 0;
  int unsigned halt_irq_min = 0;

  initial begin
    string spec;
    if ($value$plusargs("MEET_GROUND=%d", ground_in_vote_min)) ground_enable = 1'b1;
    if ($value$plusargs("MEET_HALT=%s", spec)) begin
      halt_enable = 1'b1;
      halt_in_vote_min = tb_pkg::next_field(spec).atoi();
      halt_irq_min = tb_pkg::next_field(spec).atoi();
    end
  end

  // SAMPLES AT THE RISING EDGE
  // Everything is taken before the edge updates it. The commit monitor steps
  // the model at the same edge, so the events are judged at the falling
  // edge after it, when the model holds the result of the step.
  int unsigned edge_count = 0;
  trace_t trace_q;
  bit write_q = 1'b0;
  logic [11:0] write_addr_q;
  logic [31:0] write_data_q;
  bit halted_q = 1'b0;
  bit vote_q = 1'b0;
  int unsigned vote_start = 0;
  int unsigned vote_shortest = '1;

  // Votes are counted from the start of the program, not from the random
  // state before the first reset.
  wire vote_busy = tb_top.rst_ni && tb_top.running &&
      tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o != '0;

  always @(posedge clk_i) begin
    edge_count++;
    trace_q = tb_top.u_dut.u_core.trace;
    write_q = tb_top.rst_ni && tb_top.psel && !tb_top.penable && tb_top.pwrite;
    write_addr_q = {tb_top.paddr[11:2], 2'b00};
    write_data_q = tb_top.pwdata;
    halted_q = tb_top.core_halted_o;
    if (vote_busy && !vote_q) vote_start = edge_count;
    if (!vote_busy && vote_q && edge_count - vote_start < vote_shortest)
      vote_shortest = edge_count - vote_start;
    vote_q = vote_busy;
  end

  // COMMANDS WAITING
  bit ground_waiting = 1'b0;
  int unsigned ground_edge = 0;
  bit halt_waiting = 1'b0;
  int unsigned halt_edge = 0;
  bit halt_in_vote = 1'b0;
  int unsigned halt_vote_start = 0;
  int unsigned ground_writes = 0;
  int unsigned ground_in_vote = 0;
  int unsigned ground_lag_min = '1;
  int unsigned ground_lag_max = 0;
  int unsigned halt_writes = 0;
  int unsigned halt_in_vote_writes = 0;
  int unsigned halts_over_irq = 0;
  int unsigned halt_lag_min = '1;
  int unsigned halt_lag_max = 0;
  bit ground_offsets[int unsigned];  // cycles from the vote's start to the write
  bit halt_offsets[int unsigned];

  // EVENTS
  int unsigned records_before = 0;
  bit last_voted = 1'b0;  // the last commit or trap was a voted commit
  int unsigned last_voted_edge = 0;

  always @(negedge clk_i) begin
    int unsigned records;
    bit voted;
    bit event_seen;
    if (!tb_top.rst_ni || tb_top.reloading) begin
      ground_waiting = 1'b0;
      halt_waiting   = 1'b0;
    end else if (tb_top.running && (ground_enable || halt_enable)) begin
      records = tb_pkg::nd_model_vote_records();
      voted = trace_q.valid && records != records_before;
      records_before = records;
      event_seen = trace_q.valid || trace_q.trap || trace_q.debug;

      // Ground command
      if (ground_enable && trace_q.valid) begin
        if (trace_q.ground) begin
          tb_pkg::check(!voted, $sformatf(
                        "meet: ground command applied with the voted bundle at %h", trace_q.pc));
          if (ground_waiting) begin
            if (edge_count - ground_edge < ground_lag_min)
              ground_lag_min = edge_count - ground_edge;
            if (edge_count - ground_edge > ground_lag_max)
              ground_lag_max = edge_count - ground_edge;
          end
          ground_waiting = 1'b0;
        end else if (ground_waiting && !voted && edge_count >= ground_edge + CommandLag) begin
          tb_pkg::check(1'b0, $sformatf(
                        "meet: the bundle at %h committed outside a vote %0d cycles after %s",
                        trace_q.pc,
                        edge_count - ground_edge - 1,
                        "the GROUND write, without the waiting command"
                        ));
          ground_waiting = 1'b0;
        end
      end

      // Halt request
      if (halt_enable && event_seen) begin
        if (trace_q.debug && halt_waiting) begin
          int request;
          request = tb_pkg::nd_model_irq_pick(
              longint'(tb_top.u_irq_check.presented(tb_top.u_irq_check.cycle - 2)));
          if (request >= 0) halts_over_irq++;
          if ($test$plusargs("TRACE"))
            $display(
                "%t meet: halt at edge %0d, request at %0d, vote from %0d, voted bundle at %0d",
                $time,
                edge_count,
                halt_edge,
                halt_vote_start,
                last_voted_edge
            );
          if (halt_in_vote)
            tb_pkg::check(last_voted && last_voted_edge > halt_vote_start, $sformatf(
                          "meet: halt before %h, requested in the vote from edge %0d, %s",
                          trace_q.pc,
                          halt_vote_start,
                          "not right after the voted bundle"
                          ));

          // A request that the voted bundle found waiting at C halts at the
          // boundary right after it, listed in the next cycle.
          if (halt_in_vote && last_voted && last_voted_edge >= halt_edge + CommandLag)
            tb_pkg::check(edge_count == last_voted_edge + 1, $sformatf(
                          "meet: halt before %h listed %0d cycles after the voted bundle",
                          trace_q.pc,
                          edge_count - last_voted_edge
                          ));
          if (edge_count - halt_edge < halt_lag_min) halt_lag_min = edge_count - halt_edge;
          if (edge_count - halt_edge > halt_lag_max) halt_lag_max = edge_count - halt_edge;
          halt_waiting = 1'b0;
        end else if (halt_waiting && !voted && edge_count >= halt_edge + CommandLag) begin
          tb_pkg::check(1'b0, $sformatf(
                        "meet: %s at %h %0d cycles after the DCTRL.HALT write, %s",
                        trace_q.trap ? $sformatf(
                            "trap cause %0h", trace_q.cause
                        ) : "commit",
                        trace_q.trap ? trace_q.epc : trace_q.pc,
                        edge_count - halt_edge - 1,
                        "which should have halted before it"
                        ));
          halt_waiting = 1'b0;
        end
      end
      if (trace_q.valid || trace_q.trap) begin
        last_voted = voted;
        if (voted) last_voted_edge = edge_count;
      end

      // New commands, after the events of the same edge
      if (write_q && !halted_q) begin
        if (ground_enable && write_addr_q == AddrGround && !ground_waiting) begin
          ground_waiting = 1'b1;
          ground_edge = edge_count;
          ground_writes++;
          if (vote_q) begin
            ground_in_vote++;
            ground_offsets[edge_count-vote_start] = 1'b1;
          end
        end
        if (halt_enable && write_addr_q == AddrDctrl && write_data_q[0] && !halt_waiting) begin
          halt_waiting = 1'b1;
          halt_edge = edge_count;
          halt_in_vote = vote_q;
          halt_vote_start = vote_start;
          halt_writes++;
          if (vote_q) begin
            halt_in_vote_writes++;
            halt_offsets[edge_count-vote_start] = 1'b1;
          end
        end
      end
    end
  end

  // END OF TEST
  function automatic string missing_offsets(bit offsets[int unsigned]);
    string text = "";
    for (int unsigned offset = 0; offset < vote_shortest; offset++)
    if (!offsets.exists(offset)) text = {text, $sformatf(" %0d", offset)};
    return text;
  endfunction

  always @(posedge tb_top.traffic_stop) begin
    if (ground_enable) begin
      automatic string missing = missing_offsets(ground_offsets);
      $display("meet: %0d GROUND writes while running, %0d in a vote of %0d cycles or more, %s",
               ground_writes, ground_in_vote, vote_shortest,
               $sformatf("applied %0d to %0d edges after the setup cycle", ground_lag_min,
                         ground_lag_max));
      tb_pkg::check(!ground_waiting, "meet: a ground command still waits at the end");
      tb_pkg::check(
          ground_in_vote >= ground_in_vote_min, $sformatf(
          "meet: %0d GROUND writes in a vote, expected %0d", ground_in_vote, ground_in_vote_min));
      tb_pkg::check(missing == "", $sformatf(
                    "meet: no GROUND write in cycles%s of a %0d-cycle vote", missing, vote_shortest
                    ));
    end
    if (halt_enable) begin
      automatic string missing = halt_in_vote_min > 0 ? missing_offsets(halt_offsets) : "";
      $display("meet: %0d halt requests while running, %0d in a vote, %0d met an interrupt, %s",
               halt_writes, halt_in_vote_writes, halts_over_irq,
               $sformatf("halted %0d to %0d edges after the setup cycle", halt_lag_min,
                         halt_lag_max));
      tb_pkg::check(
          halt_in_vote_writes >= halt_in_vote_min, $sformatf(
          "meet: %0d halt requests in a vote, expected %0d", halt_in_vote_writes, halt_in_vote_min
          ));
      tb_pkg::check(
          halts_over_irq >= halt_irq_min, $sformatf(
          "meet: %0d halts met an interrupt request, expected %0d", halts_over_irq, halt_irq_min));
      tb_pkg::check(missing == "", $sformatf(
                    "meet: no halt request in cycles%s of a %0d-cycle vote", missing, vote_shortest
                    ));
    end
  end

endmodule

bind tb_top tb_meet_debug u_meet_debug (.clk_i(clk_i));
