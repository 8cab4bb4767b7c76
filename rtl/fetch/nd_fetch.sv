// Instruction fetch from the ITCM to the bundle queue of D.
module nd_fetch
  import nd_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 core_rst_ni,
           nd_fetch_if.fetch     fetch,
           nd_tcm_if.mem         dma,
           nd_tcm_if.mem         dbg_tcm,
    input  nd_mpu_pkg::mpu_cfg_t mpu_cfg_i,
    input  logic                 supervisor_i,
    output logic                 ecc_fix_o
);

  localparam int unsigned LineW = PcW - 5;  // line number of a PC
  localparam int unsigned Words = FetchW / EccDataW;
  localparam int unsigned QueueLines = 5;  // three-line window and two landing lines
  localparam int unsigned WindowLines = 3;
  localparam int unsigned CountW = 3;
  localparam int unsigned OffW = 4;

  // FETCH BUFFER
  logic [QueueLines-1:0][FetchW-1:0] queue_data_q;
  logic [QueueLines-1:0][Words-1:0] queue_double_q;
  logic [QueueLines-1:0] queue_fault_q;
  logic [CountW-1:0] count_q;
  logic [PcW-1:0] pc_q;  // bundle at the head of the window
  logic deliver_stop_q;  // a fault bundle went out, wait for a redirect

  // LINE FETCHER
  logic [LineW-1:0] fetch_line_q;
  logic fetch_stop_q;  // a line outside the ITCM was queued
  logic f2_valid_q;
  logic f2_fault_q;
  logic [LineW-1:0] f2_line_q;

  logic btb_taken;
  logic [PcW-1:0] btb_target;
  logic line_outside;
  logic fetch_want;
  logic target_read;
  logic target_issued;
  logic itcm_req;
  logic [RamAddrW-1:0] itcm_line;
  logic itcm_gnt;
  logic issued;

  // The read is issued from registered occupancy only. The two landing lines make room for
  // the read in flight and one more, so the fetcher never waits for a pop in the same cycle.
  assign line_outside = fetch_line_q[LineW-1:RamAddrW] != '0;
  assign fetch_want = fetch.run && !fetch_stop_q
      && ({1'b0, count_q} + {3'b000, f2_valid_q} < 4'(QueueLines));
  // The ITCM stays out of the core reset, so a fetch read is kept off its arbiter then.
  assign itcm_req = core_rst_ni && (target_read || (fetch_want && !line_outside));
  assign itcm_line = target_read ? btb_target[5+:RamAddrW] : fetch_line_q[RamAddrW-1:0];
  assign issued = !target_read && (itcm_gnt || (fetch_want && line_outside));
  assign target_issued = target_read && itcm_gnt;

  // ITCM
  logic [Words-1:0][EccDataW-1:0] itcm_line_data;
  logic [Words-1:0] itcm_line_double;
  logic dma_write;

  nd_itcm u_itcm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_req_i  (itcm_req),
      .fetch_line_i (itcm_line),
      .fetch_gnt_o  (itcm_gnt),
      .line_data_o  (itcm_line_data),
      .line_double_o(itcm_line_double),
      .dma          (dma),
      .dbg_tcm      (dbg_tcm),
      .dma_write_o  (dma_write),
      .ecc_fix_o    (ecc_fix_o)
  );

  // EXECUTE PERMISSION
  // Looked up on the registered line address in F2 and kept with the line, so
  // the MPU compare stays out of the BTB and arbitration paths of F1. Fetch
  // restarts on every mode or region change, so the result stays current.
  logic exec_ok;

  nd_mpu_check u_mpu_check (
      .cfg_i       (mpu_cfg_i),
      .granule_i   (f2_line_q),
      .supervisor_i(supervisor_i),
      .access_i    (nd_mpu_pkg::AccExec),
      .allowed_o   (exec_ok)
  );

  // ARRIVING LINE
  logic              arrive_fault;
  logic [FetchW-1:0] arrive_data;
  logic [ Words-1:0] arrive_double;

  // The aligner drops the syllables and ECC flags of a faulting line, so the
  // data of a line without execute permission need not be cleared, and the
  // permission stays off the path from the macros into the buffer.
  assign arrive_fault  = f2_fault_q || !exec_ok;
  assign arrive_data   = f2_fault_q ? '0 : itcm_line_data;
  assign arrive_double = f2_fault_q ? '0 : itcm_line_double;

  // ALIGNER
  logic al_valid;
  logic [NsylW-1:0] al_nsyl;
  logic [MaxSyl-1:0][SylW-1:0] al_syl;
  logic al_ecc_err;
  logic al_fault;
  logic [1:0] al_lines_used;
  logic [1:0] window_lines;

  assign window_lines = count_q >= CountW'(WindowLines) ? 2'd3 : count_q[1:0];

  nd_aligner u_aligner (
      .window_i    (queue_data_q[WindowLines-1:0]),
      .double_i    (queue_double_q[WindowLines-1:0]),
      .fault_i     (queue_fault_q[WindowLines-1:0]),
      .lines_i     (window_lines),
      .offset_i    (pc_q[1+:OffW]),
      .valid_o     (al_valid),
      .nsyl_o      (al_nsyl),
      .syl_o       (al_syl),
      .ecc_err_o   (al_ecc_err),
      .fault_o     (al_fault),
      .lines_used_o(al_lines_used)
  );

  // BRANCH TARGET BUFFER
  // A predicted bundle reads its target line in the first cycle it sits at the head of the
  // window, in place of the next sequential line. If the bundle does not leave in that
  // cycle the read is dropped and not tried again, so a bundle that still waits for its
  // own tail line cannot starve the fetcher.
  logic target_tried_q;

  assign target_read = btb_taken && btb_target[PcW-1:16] == '0 && !target_tried_q
      && fetch.run && !deliver_stop_q;

  nd_btb u_btb (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_ni),
      .lookup_pc_i   (pc_q[PcW-1:1]),
      .taken_o       (btb_taken),
      .target_o      (btb_target),
      .train_i       (fetch.btb_train),
      .train_pc_i    (fetch.btb_pc),
      .train_target_i(fetch.btb_target),
      .train_taken_i (fetch.btb_taken)
  );

  // HARDWARE LOOPS
  logic deliver;
  logic loop_back;
  logic [PcW-1:0] loop_start;
  loop_snap_t loop_count;
  logic saved_ok;
  logic [WindowLines-1:0][FetchW-1:0] saved_data;
  logic [WindowLines-1:0][Words-1:0] saved_double;
  logic [WindowLines-1:0] saved_fault;

  nd_hwloop u_hwloop (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_ni),
      .pc_i           (pc_q),
      .advance_i      (deliver),
      .usable_i       (!al_fault),
      .redirect_i     (fetch.redirect),
      .redirect_loop_i(fetch.redirect_loop),
      .fill_i         (f2_valid_q),
      .fill_line_i    (f2_line_q),
      .fill_data_i    (arrive_data),
      .fill_double_i  (arrive_double),
      .fill_fault_i   (arrive_fault),
      .forget_i       (dma_write),
      .back_o         (loop_back),
      .back_pc_o      (loop_start),
      .count_o        (loop_count),
      .lines_ok_o     (saved_ok),
      .lines_data_o   (saved_data),
      .lines_double_o (saved_double),
      .lines_fault_o  (saved_fault)
  );

  // NEXT BUNDLE
  localparam int unsigned OutDepth = 2;

  logic [1:0] out_count_q;  // bundles waiting for D
  logic predict;
  logic [PcW-1:0] seq_pc;
  logic [PcW-1:0] seq_npc;
  logic [PcW-1:0] next_pc;
  logic jump;
  logic refill;

  // A redirect empties both the buffer and the queue, so the data registers may load as if
  // the bundle left (take) and only the state waits for the late redirect (deliver).
  logic take;

  assign take = al_valid && fetch.run && !deliver_stop_q && out_count_q != 2'(OutDepth);
  assign deliver = take && !fetch.redirect;
  assign predict = btb_taken && !al_fault;
  assign seq_pc = pc_q + PcW'(SylW / 8) * PcW'(al_nsyl);
  assign seq_npc = loop_back ? loop_start : seq_pc;
  assign next_pc = predict ? btb_target : seq_npc;
  assign jump = deliver && (predict || loop_back);
  assign refill = jump && !predict && saved_ok;

  // FETCHER STATE
  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      fetch_line_q <= '0;
      fetch_stop_q <= 1'b0;
      f2_valid_q   <= 1'b0;
      f2_fault_q   <= 1'b0;
    end else begin
      if (fetch.redirect) begin
        f2_valid_q <= 1'b0;
      end else if (jump) begin
        f2_valid_q <= predict && target_issued;
      end else begin
        f2_valid_q <= issued;
      end
      f2_fault_q <= line_outside && !target_read;
      if (fetch.redirect) begin
        fetch_line_q <= fetch.redirect_pc[PcW-1:5];
        fetch_stop_q <= 1'b0;
      end else if (refill) begin
        fetch_line_q <= loop_start[PcW-1:5] + LineW'(WindowLines);
        fetch_stop_q <= 1'b0;
      end else if (jump) begin
        fetch_line_q <= next_pc[PcW-1:5] + LineW'(predict && target_issued);
        fetch_stop_q <= 1'b0;
      end else if (issued) begin
        fetch_line_q <= fetch_line_q + 1'b1;
        fetch_stop_q <= line_outside;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    f2_line_q <= target_read ? btb_target[PcW-1:5] : fetch_line_q;
  end

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      target_tried_q <= 1'b0;
    end else if (fetch.redirect || deliver) begin
      target_tried_q <= 1'b0;
    end else if (target_read) begin
      target_tried_q <= 1'b1;
    end
  end

  // BUFFER STATE
  logic [1:0] pops;
  logic [CountW-1:0] kept;

  assign pops = deliver && !jump && !al_fault ? al_lines_used : 2'd0;
  assign kept = count_q - CountW'(pops);

  // Three empty lines pad the buffer so that a shift by any value of pops stays inside it.
  logic [QueueLines+2:0][FetchW-1:0] padded_data;
  logic [QueueLines+2:0][Words-1:0] padded_double;
  logic [QueueLines+2:0] padded_fault;

  assign padded_data   = {{3 * FetchW{1'b0}}, queue_data_q};
  assign padded_double = {{3 * Words{1'b0}}, queue_double_q};
  assign padded_fault  = {3'b000, queue_fault_q};

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      count_q <= '0;
      pc_q <= '0;
      deliver_stop_q <= 1'b0;
    end else if (fetch.redirect) begin
      count_q <= '0;
      pc_q <= fetch.redirect_pc;
      deliver_stop_q <= 1'b0;
    end else if (refill) begin
      count_q <= CountW'(WindowLines);
      pc_q <= loop_start;
    end else if (jump) begin
      count_q <= '0;
      pc_q <= next_pc;
    end else begin
      count_q <= kept + CountW'(f2_valid_q);
      if (deliver) begin
        pc_q <= seq_pc;
        deliver_stop_q <= al_fault;
      end
    end
  end

  // The ready of the core settles late in the cycle, so the next buffer is built both for a
  // bundle that leaves and for one that stays, and deliver only picks one of the two.
  logic [1:0] pops_taken;
  logic refill_taken;
  logic [1:0][QueueLines-1:0][FetchW-1:0] next_data;  // index 1: a bundle leaves
  logic [1:0][QueueLines-1:0][Words-1:0] next_double;
  logic [1:0][QueueLines-1:0] next_fault;

  assign pops_taken   = !(predict || loop_back) && !al_fault ? al_lines_used : 2'd0;
  assign refill_taken = loop_back && !predict && saved_ok;

  always_comb begin
    for (int leave = 0; leave < 2; leave++) begin
      logic [1:0] shift;
      logic [CountW-1:0] left;
      shift = (leave == 1) ? pops_taken : 2'd0;
      left  = count_q - CountW'(shift);
      for (int i = 0; i < QueueLines; i++) begin
        next_data[leave][i]   = queue_data_q[i];
        next_double[leave][i] = queue_double_q[i];
        next_fault[leave][i]  = queue_fault_q[i];
        if (i + int'(shift) < int'(count_q)) begin
          next_data[leave][i]   = padded_data[i+int'(shift)];
          next_double[leave][i] = padded_double[i+int'(shift)];
          next_fault[leave][i]  = padded_fault[i+int'(shift)];
        end else if (i == int'(left)) begin
          next_data[leave][i]   = arrive_data;
          next_double[leave][i] = arrive_double;
          next_fault[leave][i]  = arrive_fault;
        end
      end
    end
    if (refill_taken) begin
      for (int i = 0; i < QueueLines; i++) begin
        next_data[1][i]   = (i < WindowLines) ? saved_data[i] : queue_data_q[i];
        next_double[1][i] = (i < WindowLines) ? saved_double[i] : queue_double_q[i];
        next_fault[1][i]  = (i < WindowLines) ? saved_fault[i] : queue_fault_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    queue_data_q   <= next_data[take];
    queue_double_q <= next_double[take];
    queue_fault_q  <= next_fault[take];
  end

  // BUNDLE QUEUE TO D
  // Two entries let fetch deliver on its own registered state. The ready of the core settles
  // late in the cycle, so it only moves the head and the count.
  typedef struct packed {
    logic [PcW-1:0]              pc;
    logic [MaxSyl-1:0][SylW-1:0] syl;
    logic [NsylW-1:0]            nsyl;
    logic [PcW-1:0]              seq_npc;
    logic [PcW-1:0]              pred_npc;
    logic                        pred_taken;
    loop_snap_t                  loop_cnt;
    logic                        ecc_err;
    logic                        fetch_fault;
  } out_t;

  out_t [OutDepth-1:0] out_q;
  logic out_head_q;
  logic out_tail;
  logic out_pop;

  assign out_tail = out_head_q ^ (out_count_q == 2'd1);
  assign out_pop  = fetch.ready && out_count_q != '0;

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else if (fetch.redirect) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      out_count_q <= out_count_q + 2'(deliver) - 2'(out_pop);
      out_head_q  <= out_head_q ^ out_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_q[out_tail] <= '{
          pc: pc_q,
          syl: al_syl,
          nsyl: al_nsyl,
          seq_npc: seq_npc,
          pred_npc: next_pc,
          pred_taken: predict,
          loop_cnt: loop_count,
          ecc_err: al_ecc_err,
          fetch_fault: al_fault
      };
    end
  end

  assign fetch.valid       = out_count_q != '0;
  assign fetch.pc          = out_q[out_head_q].pc;
  assign fetch.syl         = out_q[out_head_q].syl;
  assign fetch.nsyl        = out_q[out_head_q].nsyl;
  assign fetch.seq_npc     = out_q[out_head_q].seq_npc;
  assign fetch.pred_npc    = out_q[out_head_q].pred_npc;
  assign fetch.pred_taken  = out_q[out_head_q].pred_taken;
  assign fetch.loop_cnt    = out_q[out_head_q].loop_cnt;
  assign fetch.ecc_err     = out_q[out_head_q].ecc_err;
  assign fetch.fetch_fault = out_q[out_head_q].fetch_fault;

endmodule
