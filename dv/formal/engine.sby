# ============================================================================
# engine.sby : proofs and covers of the engine path
# ============================================================================

[tasks]
arb engine
swap engine
release_t1 release engine
release_t2 release engine
release_t3 release engine
cover_arb cover engine
cover_release cover engine
cover_queue cover engine
msr
msr_p0 msr_fixed
msr_mid msr_fixed
msr_far msr_fixed
msr_wide msr_fixed
rel_fine
rel_fine_cover
rel_fine_deep
gain
gain_cover

[options]
arb: mode prove
arb: depth 14
swap: mode prove
swap: depth 4
release: mode bmc
release_t1: depth 39
release_t2: depth 43
release_t3: depth 48
cover: mode cover
cover_arb: depth 26
cover_release: depth 38
cover_queue: depth 44
msr: mode prove
msr_fixed: mode prove
msr_fixed: depth 2
rel_fine: mode prove
rel_fine: depth 2
rel_fine_cover: mode cover
rel_fine_cover: depth 16
rel_fine_deep: mode cover
rel_fine_deep: depth 26
rel_fine_deep: skip 24
gain: mode prove
gain: depth 6
gain_cover: mode cover
gain_cover: depth 10

[engines]
arb: smtbmc yices
swap: smtbmc yices
release: abc bmc3
cover: smtbmc yices
msr: abc pdr
msr_fixed: smtbmc bitwuzla
rel_fine: smtbmc bitwuzla
rel_fine_cover: smtbmc yices
rel_fine_deep: smtbmc bitwuzla
gain: smtbmc yices
gain_cover: smtbmc yices

[script]
arb: read_slang -D FORMAL -D SKIP_RELEASE -D SKIP_SWAP --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
swap: read_slang -D FORMAL -D SKIP_ARB -D SKIP_RELEASE --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
release_t1: read_slang -D FORMAL -D SKIP_SWAP -D FIXED_TREES=1 -D FIXED_TREES_1=1 -D FIXED_LATENCY=39 -D CYCLE_START=8160 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
release_t2: read_slang -D FORMAL -D SKIP_SWAP -D FIXED_TREES=2 -D FIXED_TREES_1=1 -D FIXED_LATENCY=43 -D CYCLE_START=8156 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
release_t3: read_slang -D FORMAL -D SKIP_SWAP -D FIXED_TREES=3 -D FIXED_TREES_1=1 -D FIXED_LATENCY=48 -D CYCLE_START=8150 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
cover_arb: read_slang -D FORMAL -D SKIP_ARB -D SKIP_RELEASE -D SKIP_SWAP -D LATENCY_SLACK=0 -D CYCLE_START=8160 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
cover_release: read_slang -D FORMAL -D SKIP_ARB -D SKIP_RELEASE -D SKIP_SWAP -D FIXED_TREES=1 -D FIXED_TREES_1=1 -D FIXED_LATENCY=39 -D CYCLE_START=8160 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
cover_queue: read_slang -D FORMAL -D SKIP_ARB -D SKIP_RELEASE -D SKIP_SWAP -D COVER_FOCUS -D FIXED_TREES=2 -D FIXED_TREES_1=2 -D FIXED_LATENCY=43 -D CYCLE_START=8160 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
msr: read_slang -D FORMAL --top cm_formal_msr cm_pkg.sv cm_ram_1rw.sv cm_ram_1r1w.sv cm_msr.sv cm_msr_history.sv cm_bin_array.sv cm_msr_totals.sv cm_msr_checker.sv cm_formal_msr.sv
engine: prep -top cm_formal_engine
msr_p0: read_slang -D FORMAL -D MSR_FIXED_GATES -D MSR_PREDELAY=0 -D MSR_GATE=1 -D MSR_DELAY=1 --top cm_formal_msr cm_pkg.sv cm_ram_1rw.sv cm_ram_1r1w.sv cm_msr.sv cm_msr_history.sv cm_bin_array.sv cm_msr_totals.sv cm_msr_checker.sv cm_formal_msr.sv
msr_mid: read_slang -D FORMAL -D MSR_FIXED_GATES -D MSR_PREDELAY=2 -D MSR_GATE=3 -D MSR_DELAY=7 --top cm_formal_msr cm_pkg.sv cm_ram_1rw.sv cm_ram_1r1w.sv cm_msr.sv cm_msr_history.sv cm_bin_array.sv cm_msr_totals.sv cm_msr_checker.sv cm_formal_msr.sv
msr_far: read_slang -D FORMAL -D MSR_FIXED_GATES -D MSR_PREDELAY=0 -D MSR_GATE=1 -D MSR_DELAY=39 --top cm_formal_msr cm_pkg.sv cm_ram_1rw.sv cm_ram_1r1w.sv cm_msr.sv cm_msr_history.sv cm_bin_array.sv cm_msr_totals.sv cm_msr_checker.sv cm_formal_msr.sv
msr_wide: read_slang -D FORMAL -D MSR_FIXED_GATES -D MSR_PREDELAY=4 -D MSR_GATE=12 -D MSR_DELAY=28 --top cm_formal_msr cm_pkg.sv cm_ram_1rw.sv cm_ram_1r1w.sv cm_msr.sv cm_msr_history.sv cm_bin_array.sv cm_msr_totals.sv cm_msr_checker.sv cm_formal_msr.sv
rel_fine: read_slang -D FORMAL -D CYCLE_START=8176 --top tb_cm_formal_rel cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_rel.sv cm_formal_rel.sv tb_cm_formal_rel.sv
rel_fine_cover: read_slang -D FORMAL -D FIXED_LATENCY=20 -D CYCLE_START=8176 --top tb_cm_formal_rel cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_rel.sv cm_formal_rel.sv tb_cm_formal_rel.sv
rel_fine_deep: read_slang -D FORMAL -D COVER_FOCUS -D FIXED_LATENCY=20 -D CYCLE_START=8186 --top tb_cm_formal_rel cm_pkg.sv cm_fifo.sv cm_ram_1r1w.sv cm_rel.sv cm_formal_rel.sv tb_cm_formal_rel.sv
gain: read_slang -D FORMAL --top tb_cm_formal_gain cm_pkg.sv cm_gain.sv tb_cm_formal_gain.sv
gain_cover: read_slang -D FORMAL --top tb_cm_formal_gain cm_pkg.sv cm_gain.sv tb_cm_formal_gain.sv
msr: prep -top cm_formal_msr
msr_fixed: prep -top cm_formal_msr
rel_fine: prep -top tb_cm_formal_rel
rel_fine_cover: prep -top tb_cm_formal_rel
rel_fine_deep: prep -top tb_cm_formal_rel
gain: prep -top tb_cm_formal_gain
gain_cover: prep -top tb_cm_formal_gain
gain: chformal -cover -remove
gain_cover: chformal -assert -remove
rel_fine: chformal -cover -remove
rel_fine_cover: chformal -assert -remove */*u_checker.ah_* */*u_checker.g_ah_place*
rel_fine_deep: chformal -assert -remove */*u_checker.ah_* */*u_checker.g_ah_place*
rel_fine_cover: chformal -cover -remove */*u_checker.cp_watch_third */*u_checker.cp_watch_fourth */*u_checker.cp_wrap_release
rel_fine_deep: chformal -cover -remove */*u_checker.g_cover* */*u_checker.cp_watch_done */*u_checker.cp_watch_behind */*u_checker.cp_queue_full */*u_checker.cp_all_refill */*u_checker.cp_push_at_release
cover_arb: chformal -cover -remove */u_checker.g_cover[*].cp_release */u_checker.cp_same_edge */u_checker.cp_watch_* */u_checker.cp_queue_two */u_checker.cp_wrap
cover_release: chformal -cover -remove */u_checker.g_cover[*].cp_grant_at_* */u_checker.cp_grant_at_bound_three */u_checker.cp_back_to_back */u_checker.cp_watch_behind */u_checker.cp_queue_two */u_checker.cp_bank_*
cover_queue: chformal -cover -remove */u_checker.g_cover[*].cp_* */u_checker.cp_grant_at_bound_three */u_checker.cp_back_to_back */u_checker.cp_same_edge */u_checker.cp_wrap */u_checker.cp_watch_done */u_checker.cp_bank_*
release: chformal -assert -assert2assume */u_checker.g_wait_proof* */u_checker.ap_no_bubble */u_checker.ap_one_grant */u_checker.ap_grant_issues */u_checker.ap_first_from_grant */u_checker.ap_last_at_count */u_checker.ap_turn_* */u_checker.ap_watch_held */u_checker.ap_watch_issue */u_checker.ap_watch_wait */u_checker.ap_watch_engine */u_checker.ap_watch_decision */u_checker.ah_* */u_checker.g_line* */u_checker.g_gap_age*

[files]
rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
rtl/cm_arb.sv
rtl/cm_rel.sv
dv/formal/cm_formal_tree.sv
dv/formal/cm_formal_checker.sv
dv/formal/cm_formal_engine.sv
rtl/sim/cm_ram_1rw.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_msr.sv
rtl/cm_msr_history.sv
rtl/cm_bin_array.sv
rtl/cm_msr_totals.sv
dv/checkers/cm_msr_checker.sv
dv/formal/cm_formal_msr.sv
dv/formal/cm_formal_rel.sv
dv/formal/tb_cm_formal_rel.sv
rtl/cm_gain.sv
dv/formal/tb_cm_formal_gain.sv
