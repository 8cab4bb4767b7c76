// Upsets one copy of each triplicated voting register while the program runs.
module tb_tmr_upset
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned NumClasses = 4;
  localparam int unsigned PerOperator = 4;  // mark, permanence, bucket, clear run
  localparam int unsigned NumShared = 3;  // VOTECFG, LEAKPERIOD, leak counter
  localparam int unsigned NumTargets = NumAslots * NumClasses * PerOperator + NumShared;
  localparam int unsigned CfgW = 3 * BucketW;

  // SETTINGS
  // +TMR_UPSET=PERIOD inverts random bits of one copy of the next register,
  // in a fixed order, once every PERIOD cycles, and holds them for one cycle. Each register
  // always loses the same copy, so two copies are never wrong at once.
  int unsigned period = 0;
  int unsigned target = 0;
  int unsigned upsets = 0;
  int unsigned countdown = 0;
  bit [NumTargets-1:0] hit = '0;
  bit due = 1'b0;
  logic [31:0] flip_bits;

  initial void'($value$plusargs("TMR_UPSET=%d", period));

  always @(negedge clk_i) begin
    due = 1'b0;
    if (period != 0 && tb_top.running && !tb_top.traffic_stop) begin
      if (countdown == 0) begin
        countdown = period - 1;
        due = 1'b1;
        flip_bits = $urandom() | 32'h1;
      end else begin
        countdown--;
      end
    end
  end

  // Forces the copy for one cycle, then releases it, which leaves the
  // upset value in the flop until its next write.
  `define TB_UPSET(ID, PATH, WIDTH) \
    logic [WIDTH-1:0] upset_value; \
    bit holding = 1'b0; \
    always @(negedge clk_i) begin \
      if (holding) begin \
        release PATH; \
        holding = 1'b0; \
      end else if (due && target == (ID)) begin \
        upset_value = PATH ^ (WIDTH)'(flip_bits); \
        force PATH = upset_value; \
        holding = 1'b1; \
        hit[ID] = 1'b1; \
        upsets++; \
        due = 1'b0; \
        target = (target + 1) % NumTargets; \
      end \
    end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_slot
    for (genvar opclass = 0; opclass < NumClasses; opclass++) begin : g_class
      localparam int unsigned Base = PerOperator * (NumClasses * slot + opclass);
      localparam int unsigned Copy = (NumClasses * slot + opclass) % 3;
      if (1) begin : g_mark
        `TB_UPSET(Base,
                  tb_top.u_dut.u_core.u_commit.u_vote.g_slot[slot].g_class[opclass].u_bucket.u_mark.g_copy[Copy].copy_q,
                  1)
      end
      if (1) begin : g_perm
        `TB_UPSET(Base + 1,
                  tb_top.u_dut.u_core.u_commit.u_vote.g_slot[slot].g_class[opclass].u_bucket.u_perm.g_copy[(Copy + 1) % 3].copy_q,
                  1)
      end
      if (1) begin : g_level
        `TB_UPSET(Base + 2,
                  tb_top.u_dut.u_core.u_commit.u_vote.g_slot[slot].g_class[opclass].u_bucket.u_level.g_copy[(Copy + 2) % 3].copy_q,
                  BucketW)
      end
      if (1) begin : g_run
        `TB_UPSET(Base + 3,
                  tb_top.u_dut.u_core.u_commit.u_vote.g_slot[slot].g_class[opclass].u_bucket.u_run.g_copy[Copy].copy_q,
                  ClearRunW)
      end
    end
  end

  localparam int unsigned SharedBase = NumAslots * NumClasses * PerOperator;

  if (1) begin : g_cfg
    `TB_UPSET(SharedBase, tb_top.u_dut.u_core.u_commit.u_vote.u_cfg.g_copy[0].copy_q, CfgW)
  end
  if (1) begin : g_leak_period
    `TB_UPSET(SharedBase + 1, tb_top.u_dut.u_core.u_commit.u_vote.u_leak_period.g_copy[1].copy_q,
              LeakW)
  end
  if (1) begin : g_leak_count
    `TB_UPSET(SharedBase + 2, tb_top.u_dut.u_core.u_commit.u_vote.u_leak_count.g_copy[2].copy_q,
              LeakW)
  end

  `undef TB_UPSET

  // END OF TEST
  always @(posedge tb_top.traffic_stop) begin
    if (period != 0) begin
      $display("tmr: %0d upsets", upsets);
      tb_pkg::check(&hit, $sformatf(
                    "tmr: only %0d of %0d registers upset, run longer", $countones(hit), NumTargets
                    ));
    end
  end

endmodule

bind tb_top tb_tmr_upset u_tmr_upset (.clk_i(clk_i));
