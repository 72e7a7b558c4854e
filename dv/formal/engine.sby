# ============================================================================
# engine.sby : proofs and covers of the engine path
# ============================================================================

[tasks]
arb
release
cover_arb cover
cover_release cover

[options]
arb: mode prove
arb: depth 14
release: mode bmc
release: depth 38
cover: mode cover
cover_arb: depth 30
cover_release: depth 46

[engines]
smtbmc yices

[script]
arb: read_slang -D FORMAL -D SKIP_RELEASE --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
release: read_slang -D FORMAL -D LATENCY_SLACK=0 -D CYCLE_START=8180 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
cover: read_slang -D FORMAL -D SKIP_ARB -D SKIP_RELEASE -D LATENCY_SLACK=0 -D CYCLE_START=8160 --top cm_formal_engine cm_pkg.sv cm_fifo.sv cm_arb.sv cm_rel.sv cm_formal_tree.sv cm_formal_checker.sv cm_formal_engine.sv
prep -top cm_formal_engine
cover_arb: chformal -cover -remove */u_checker.g_cover[*].cp_release */u_checker.cp_same_edge */u_checker.cp_watch_* */u_checker.cp_queue_two */u_checker.cp_wrap
cover_release: chformal -cover -remove */u_checker.g_cover[*].cp_grant_at_bound */u_checker.cp_grant_at_bound_three */u_checker.cp_back_to_back
release: chformal -assert -assert2assume */u_checker.g_wait_proof* */u_checker.ap_no_bubble */u_checker.ap_one_grant */u_checker.ap_grant_issues */u_checker.ap_first_from_grant */u_checker.ap_last_at_count */u_checker.ap_turn_* */u_checker.ap_watch_held */u_checker.ap_watch_issue */u_checker.ap_watch_wait */u_checker.ap_watch_engine */u_checker.ah_* */u_checker.g_line*

[files]
rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
rtl/cm_arb.sv
rtl/cm_rel.sv
dv/formal/cm_formal_tree.sv
dv/formal/cm_formal_checker.sv
dv/formal/cm_formal_engine.sv
