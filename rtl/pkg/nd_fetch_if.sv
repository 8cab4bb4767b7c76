// Bundle stream from fetch to decode, with redirects and BTB training back.
interface nd_fetch_if;
  import nd_pkg::*;

  // BUNDLE TO D
  logic valid;
  logic ready;
  logic [PcW-1:0] pc;
  logic [MaxSyl-1:0][SylW-1:0] syl;  // syl[0] is the first in memory
  logic [NsylW-1:0] nsyl;  // 1 to 7
  logic [PcW-1:0] seq_npc;  // next PC without a BTB prediction, loop-back included
  logic [PcW-1:0] pred_npc;  // next PC that fetch followed
  logic pred_taken;  // the BTB redirected fetch after this bundle
  loop_snap_t loop_cnt;  // loop counters after this bundle
  logic ecc_err;  // uncorrectable ITCM word in this bundle
  logic fetch_fault;  // bundle runs outside the ITCM

  // REDIRECT FROM THE CORE
  logic redirect;
  logic [PcW-1:0] redirect_pc;
  loop_redirect_t redirect_loop;

  // BTB TRAINING AT W
  logic btb_train;
  logic [PcW-1:0] btb_pc;
  logic [PcW-1:0] btb_target;
  logic btb_taken;

  // RUN CONTROL
  logic run;  // fetch may start new lines

  modport fetch(
      output valid,
      output pc,
      output syl,
      output nsyl,
      output seq_npc,
      output pred_npc,
      output pred_taken,
      output loop_cnt,
      output ecc_err,
      output fetch_fault,
      input ready,
      input redirect,
      input redirect_pc,
      input redirect_loop,
      input btb_train,
      input btb_pc,
      input btb_target,
      input btb_taken,
      input run
  );

  modport core(
      input valid,
      input pc,
      input syl,
      input nsyl,
      input seq_npc,
      input pred_npc,
      input pred_taken,
      input loop_cnt,
      input ecc_err,
      input fetch_fault,
      output ready,
      output redirect,
      output redirect_pc,
      output redirect_loop,
      output btb_train,
      output btb_pc,
      output btb_target,
      output btb_taken,
      output run
  );

endinterface
