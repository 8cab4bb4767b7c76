[tasks]
ci_alu ci ci_arith alu narrow
ci_shf ci ci_arith shf narrow
ci_mac ci ci_arith mac narrow
ci_fma ci ci_arith fma narrow
ci_gen ci ci_lsu gen
full_alu full alu narrow
full_shf full shf narrow
full_mac full mac narrow
full_fma full fma narrow
full_gen full gen
wide_alu wide alu
wide_shf wide shf
wide_mac wide mac
wide_fma wide fma
wide_gen wide gen
cover cover_arith alu narrow
cover_gen cover cover_lsu gen
reach alu narrow

[options]
ci: mode bmc
ci_arith: depth @CI_DEPTH@
ci_lsu: depth @GEN_CI_DEPTH@
ci: skip @CI_SKIP@
ci: timeout @TIMEOUT@
full: mode bmc
full: depth @FULL_DEPTH@
full: timeout @TIMEOUT@
wide: mode bmc
wide: depth @WIDE_DEPTH@
wide: timeout @TIMEOUT@
cover: mode cover
cover_arith: depth @COVER_DEPTH@
cover_lsu: depth @GEN_COVER_DEPTH@
cover: timeout @TIMEOUT@
reach: mode bmc
reach: depth @REACH_DEPTH@
reach: expect fail
reach: timeout @TIMEOUT@

[engines]
ci: @CI_ENGINE@
full: @ENGINE@
wide: @WIDE_ENGINE@
cover: smtbmc yices
reach: smtbmc yices

[script]
--pycode-begin--
classes = {"alu": 0, "shf": 1, "mac": 2, "fma": 3}
unit = next(name for name in [*classes, "gen"] if name in tags)
if unit == "gen":
    defines = "-DND_PROOF -DFORMAL -DMITER_GEN"
    if "wide" not in tags:
        defines += " -DMITER_LSU_ONLY"
else:
    defines = f"-DND_PROOF -DFORMAL -DMITER_CLASS={classes[unit]}"
if "narrow" in tags:
    defines += " -DMITER_ARITH_ONLY -DMITER_CLASS_OPS"
if "reach" in tags:
    defines += " -DMITER_REACH"
output(f"read_slang {defines} --top tb_miter -f sources.f")
output("hierarchy -top tb_miter")
output("flatten")
output("setundef -anyconst w:prog_* %ci1 w:irq_level %ci1 w:fault_slot %ci1 w:fault_class %ci1"
       " w:fault_on_gen %ci1 w:fault_gen %ci1 w:mark_start %ci1")
output("setundef -anyseq w:fault_alu %ci1 w:fault_shf %ci1 w:fault_lane0 %ci1 w:fault_lane1 %ci1 w:fault_fma %ci1"
       " w:fault_agu %ci1 w:fault_chk %ci1")
# result nets of the faulty copy on the chosen class, each with its width
aslot = "g_copy[1].u_core.g_aslot[{}].u_aslot."
lslot = "g_copy[1].u_mem.g_lslot[{}].u_lsu."
nets = {
    "alu": [("alu", aslot + "u_alu.result", 8)],
    "shf": [("shf", aslot + "u_shifter.result", 8)],
    "mac": [("lane0", aslot + "g_lane[0].u_mac_lane.result", 10),
            ("lane1", aslot + "g_lane[1].u_mac_lane.result", 10)],
    "fma": [("fma", aslot + "g_fma.u_fma.result", 8)],
    "gen": [("agu", lslot + "agu_result", 64), ("chk", lslot + "chk_result", 64)],
}[unit]
output("cd tb_miter")
for name, path, width in nets:
    for slot in range(3):
        output(f"rename {path.format(slot)} cut_{name}_{slot}")
output("expose -cut w:cut_*")
output("delete -port w:cut_* w:tap_*")
for name, path, width in nets:
    for slot in range(3):
        bits = f"[{width * slot + width - 1}:{width * slot}]"
        output(f"connect -set tap_{name}{bits} cut_{name}_{slot}")
        output(f"connect -set cut_{name}_{slot}.i inject_{name}{bits}")
output("cd ..")
--pycode-end--
memory -nomap
memory_map
opt_clean
setundef -zero -init
opt -fast

[file sources.f]
nd_pkg.sv
nd_secded_pkg.sv
nd_fetch_if.sv
nd_aslot_if.sv
nd_lsu_if.sv
nd_commit_if.sv
nd_vote_if.sv
nd_debug_if.sv
nd_tcm_if.sv
nd_ext_if.sv
nd_secded_enc.sv
nd_secded_dec.sv
nd_sync.sv
nd_clock_gate.sv
nd_tmr_reg.sv
nd_irq_pkg.sv
nd_irq.sv
nd_mpu_pkg.sv
nd_mpu_check.sv
nd_mpu.sv
nd_aslot_pkg.sv
nd_alu.sv
nd_shifter.sv
nd_mac_lane.sv
nd_add_block.sv
nd_add_select.sv
nd_sat.sv
nd_round_shift.sv
nd_satround.sv
nd_fma_class.sv
nd_fma_mul.sv
nd_fma_align.sv
nd_fma_lzc.sv
nd_fma_adder.sv
nd_fma_add.sv
nd_fma_round.sv
nd_fma.sv
nd_aslot.sv
nd_vote_pkg.sv
nd_bucket.sv
nd_fault_log.sv
nd_vote_seq.sv
nd_gen_vote.sv
nd_fault_read.sv
nd_vote.sv
nd_ophold.sv
nd_commit_pkg.sv
nd_fdc.sv
nd_trf.sv
nd_unchecked.sv
nd_csr.sv
nd_except.sv
nd_commit.sv
nd_core_pkg.sv
nd_decode.sv
nd_issue.sv
nd_scoreboard.sv
nd_replay.sv
nd_regfile.sv
nd_accfile.sv
nd_bypass.sv
nd_dup_fwd.sv
nd_operands.sv
nd_bslot.sv
nd_dbg_state.sv
nd_core.sv
nd_lsu_pkg.sv
nd_agu.sv
nd_lsu_gen_decode.sv
nd_lsu_gen_ops.sv
nd_ptrfile.sv
nd_lsu.sv
nd_dtcm_bank.sv
nd_scrub.sv
nd_dtcm_rsp.sv
nd_dtcm.sv
nd_mem.sv
nd_stbuf.sv
nd_ram_sp_sparse.sv
tb_miter.sv

[files]
@ROOT@/rtl/pkg/nd_pkg.sv
@ROOT@/rtl/lib/nd_secded_pkg.sv
@ROOT@/rtl/pkg/nd_fetch_if.sv
@ROOT@/rtl/pkg/nd_aslot_if.sv
@ROOT@/rtl/pkg/nd_lsu_if.sv
@ROOT@/rtl/pkg/nd_commit_if.sv
@ROOT@/rtl/pkg/nd_vote_if.sv
@ROOT@/rtl/pkg/nd_debug_if.sv
@ROOT@/rtl/pkg/nd_tcm_if.sv
@ROOT@/rtl/pkg/nd_ext_if.sv
@ROOT@/rtl/lib/nd_secded_enc.sv
@ROOT@/rtl/lib/nd_secded_dec.sv
@ROOT@/rtl/lib/nd_sync.sv
@ROOT@/rtl/lib/nd_clock_gate.sv
@ROOT@/rtl/lib/nd_tmr_reg.sv
@ROOT@/rtl/irq/nd_irq_pkg.sv
@ROOT@/rtl/irq/nd_irq.sv
@ROOT@/rtl/mpu/nd_mpu_pkg.sv
@ROOT@/rtl/mpu/nd_mpu_check.sv
@ROOT@/rtl/mpu/nd_mpu.sv
@ROOT@/rtl/aslot/nd_aslot_pkg.sv
@ROOT@/rtl/aslot/nd_alu.sv
@ROOT@/rtl/aslot/nd_shifter.sv
@ROOT@/rtl/aslot/nd_mac_lane.sv
@ROOT@/rtl/aslot/nd_add_block.sv
@ROOT@/rtl/aslot/nd_add_select.sv
@ROOT@/rtl/aslot/nd_sat.sv
@ROOT@/rtl/aslot/nd_round_shift.sv
@ROOT@/rtl/aslot/nd_satround.sv
@ROOT@/rtl/aslot/nd_fma_class.sv
@ROOT@/rtl/aslot/nd_fma_mul.sv
@ROOT@/rtl/aslot/nd_fma_align.sv
@ROOT@/rtl/aslot/nd_fma_lzc.sv
@ROOT@/rtl/aslot/nd_fma_adder.sv
@ROOT@/rtl/aslot/nd_fma_add.sv
@ROOT@/rtl/aslot/nd_fma_round.sv
@ROOT@/rtl/aslot/nd_fma.sv
@ROOT@/rtl/aslot/nd_aslot.sv
@ROOT@/rtl/vote/nd_vote_pkg.sv
@ROOT@/rtl/vote/nd_bucket.sv
@ROOT@/rtl/vote/nd_fault_log.sv
@ROOT@/rtl/vote/nd_vote_seq.sv
@ROOT@/rtl/vote/nd_gen_vote.sv
@ROOT@/rtl/vote/nd_fault_read.sv
@ROOT@/rtl/vote/nd_vote.sv
@ROOT@/rtl/vote/nd_ophold.sv
@ROOT@/rtl/commit/nd_commit_pkg.sv
@ROOT@/rtl/commit/nd_fdc.sv
@ROOT@/rtl/commit/nd_trf.sv
@ROOT@/rtl/commit/nd_unchecked.sv
@ROOT@/rtl/commit/nd_csr.sv
@ROOT@/rtl/commit/nd_except.sv
@ROOT@/rtl/commit/nd_commit.sv
@ROOT@/rtl/issue/nd_core_pkg.sv
@ROOT@/rtl/issue/nd_decode.sv
@ROOT@/rtl/issue/nd_issue.sv
@ROOT@/rtl/issue/nd_scoreboard.sv
@ROOT@/rtl/issue/nd_replay.sv
@ROOT@/rtl/issue/nd_regfile.sv
@ROOT@/rtl/issue/nd_accfile.sv
@ROOT@/rtl/issue/nd_bypass.sv
@ROOT@/rtl/issue/nd_dup_fwd.sv
@ROOT@/rtl/issue/nd_operands.sv
@ROOT@/rtl/issue/nd_bslot.sv
@ROOT@/rtl/issue/nd_dbg_state.sv
@ROOT@/rtl/issue/nd_core.sv
@ROOT@/rtl/lsu/nd_lsu_pkg.sv
@ROOT@/rtl/lsu/nd_agu.sv
@ROOT@/rtl/lsu/nd_lsu_gen_decode.sv
@ROOT@/rtl/lsu/nd_lsu_gen_ops.sv
@ROOT@/rtl/lsu/nd_ptrfile.sv
@ROOT@/rtl/lsu/nd_lsu.sv
@ROOT@/rtl/lsu/nd_dtcm_bank.sv
@ROOT@/rtl/lsu/nd_scrub.sv
@ROOT@/rtl/lsu/nd_dtcm_rsp.sv
@ROOT@/rtl/lsu/nd_dtcm.sv
@BUILD@/formal/miter/nd_mem.sv
@BUILD@/formal/miter/nd_stbuf.sv
@ROOT@/dv/formal/miter/nd_ram_sp_sparse.sv
@ROOT@/dv/formal/miter/tb_miter.sv
