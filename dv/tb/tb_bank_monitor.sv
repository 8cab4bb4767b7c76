// Counts of DTCM bank conflicts and of DMA, scrubber and debug waits, bound into nd_dtcm.
module tb_bank_monitor
  import nd_pkg::*;
  import nd_lsu_pkg::*;
#(
    parameter int unsigned DmaBound = 9,    // longest DMA wait that make formal-tcm proves
    parameter bit          Report   = 1'b1  // print the counts and fail on a wait over the bound
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              count_i,       // counting window
    input logic   [NumLslots-1:0]            load_i,
    input logic   [NumLslots-1:0][BankW-1:0] load_bank_i,
    input logic   [NumLslots-1:0][ RowW-1:0] load_row_i,
    input logic                              dma_req_i,
    input logic                              dma_block_i,
    input logic                              dma_we_i,
    input dword_t                            dma_dword_i,
    input logic                              dma_gnt_i,
    input logic                              debug_i,
    input logic   [    BankW-1:0]            debug_bank_i,
    input logic                              debug_gnt_i,
    input logic                              store_i,
    input logic   [    BankW-1:0]            store_bank_i,
    input logic                              scrub_i,
    input logic   [    BankW-1:0]            scrub_bank_i,
    input logic                              scrub_gnt_i
);

  // COUNTS
  typedef struct {
    longint unsigned cycles;
    longint unsigned l0_l1;
    longint unsigned load_dma;
    longint unsigned store_dma;
    longint unsigned load_scrub;
    longint unsigned store_scrub;
    longint unsigned dma_scrub;
    longint unsigned debug;  // against a load, the store buffer or the DMA
    longint unsigned debug_scrub;
    longint unsigned dma_grants;
    longint unsigned dma_wait;
    longint unsigned dma_longest;
    longint unsigned dma_blocked;
    longint unsigned dma_changed;  // requests that changed before their grant
    longint unsigned scrub_grants;
    longint unsigned scrub_wait;
    longint unsigned scrub_longest;
    longint unsigned debug_grants;
    longint unsigned debug_wait;
    longint unsigned debug_longest;
  } counts_t;

  counts_t counts = '{default: 0};
  int unsigned over_bound = 0;  // DMA waits over DmaBound, counted whatever the window
  int unsigned dma_run = 0;
  int unsigned scrub_run = 0;
  int unsigned debug_run = 0;

  // REQUESTS OF THIS CYCLE
  logic dma_ready;
  logic [BankW-1:0] dma_bank;
  logic [DtcmBanks-1:0] load_on;
  logic l0_l1;

  assign dma_ready = dma_req_i && !dma_block_i;
  assign dma_bank  = dma_dword_i[BankW-1:0];

  always_comb begin
    load_on = '0;
    for (int s = 0; s < NumLslots; s++) if (load_i[s]) load_on[load_bank_i[s]] = 1'b1;
  end

  // Two loads of one row share one read, so only different rows conflict.
  assign l0_l1 = load_i[0] && load_i[1] && load_bank_i[0] == load_bank_i[1] &&
      load_row_i[0] != load_row_i[1];

  // PER CYCLE
  logic   dma_waiting_q = 1'b0;
  logic   dma_we_q;
  dword_t dma_dword_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_run   = 0;
      scrub_run = 0;
      debug_run = 0;
      dma_waiting_q <= 1'b0;
    end else begin
      // conflicts
      if (count_i) begin
        counts.cycles++;
        if (l0_l1) counts.l0_l1++;
        if (dma_ready && load_on[dma_bank]) counts.load_dma++;
        if (dma_ready && store_i && store_bank_i == dma_bank) counts.store_dma++;
        if (scrub_i && load_on[scrub_bank_i]) counts.load_scrub++;
        if (scrub_i && store_i && store_bank_i == scrub_bank_i) counts.store_scrub++;
        if (scrub_i && dma_ready && dma_bank == scrub_bank_i) counts.dma_scrub++;
        if (debug_i && (load_on[debug_bank_i] || (store_i && store_bank_i == debug_bank_i) ||
                        (dma_ready && dma_bank == debug_bank_i)))
          counts.debug++;
        if (debug_i && scrub_i && scrub_bank_i == debug_bank_i) counts.debug_scrub++;
      end

      // DMA
      // The run of lost cycles is counted as in the proof, so a cycle that
      // waits on a buffered store ends it.
      if (dma_ready && !dma_gnt_i) begin
        dma_run++;
        if (count_i) counts.dma_wait++;
        if (dma_run > DmaBound) begin
          over_bound++;
          if (Report)
            $error(
                "banks: DMA request for bank %0d has lost %0d cycles in a row, bound %0d",
                dma_bank,
                dma_run,
                DmaBound
            );
        end
      end else begin
        dma_run = 0;
      end
      if (count_i) begin
        if (dma_run > counts.dma_longest) counts.dma_longest = dma_run;
        if (dma_req_i && dma_block_i) counts.dma_blocked++;
        if (dma_gnt_i) counts.dma_grants++;
        if (dma_waiting_q && dma_req_i && {dma_we_i, dma_dword_i} != {dma_we_q, dma_dword_q})
          counts.dma_changed++;
      end
      dma_waiting_q <= dma_req_i && !dma_gnt_i;
      dma_we_q <= dma_we_i;
      dma_dword_q <= dma_dword_i;

      // scrubber
      scrub_run = (scrub_i && !scrub_gnt_i) ? scrub_run + 1 : 0;
      if (count_i) begin
        if (scrub_i && !scrub_gnt_i) counts.scrub_wait++;
        if (scrub_gnt_i) counts.scrub_grants++;
        if (scrub_run > counts.scrub_longest) counts.scrub_longest = scrub_run;
      end

      // debug
      debug_run = (debug_i && !debug_gnt_i) ? debug_run + 1 : 0;
      if (count_i) begin
        if (debug_i && !debug_gnt_i) counts.debug_wait++;
        if (debug_gnt_i) counts.debug_grants++;
        if (debug_run > counts.debug_longest) counts.debug_longest = debug_run;
      end
    end
  end

  // A unit testbench clears the counts between its cases.
  function automatic void clear();
    counts = '{default: 0};
    over_bound = 0;
  endfunction

  // REPORT
  // kernels.py reads these lines, so their wording is fixed.
  function automatic void report();
    $display(
        "banks: %0d cycles, conflicts L0/L1 %0d, load/DMA %0d, store/DMA %0d, load/scrubber %0d, store/scrubber %0d, DMA/scrubber %0d, debug %0d, debug/scrubber %0d",
        counts.cycles, counts.l0_l1, counts.load_dma, counts.store_dma, counts.load_scrub,
        counts.store_scrub, counts.dma_scrub, counts.debug, counts.debug_scrub);
    $display(
        "banks: DMA %0d grants, wait %0d cycles, longest %0d, %0d cycles on a buffered store, %0d changed while waiting, %0d over the bound of %0d",
        counts.dma_grants, counts.dma_wait, counts.dma_longest, counts.dma_blocked,
        counts.dma_changed, over_bound, DmaBound);
    $display("banks: scrubber %0d grants, wait %0d cycles, longest %0d", counts.scrub_grants,
             counts.scrub_wait, counts.scrub_longest);
    $display("banks: debug %0d grants, wait %0d cycles, longest %0d", counts.debug_grants,
             counts.debug_wait, counts.debug_longest);
  endfunction

  // The counts are printed at the very end, because a test can finish in the
  // time step in which its counting window closes.
  final if (Report) report();

endmodule
