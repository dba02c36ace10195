[tasks]
invariants prove_mode keep_invariants
bounded bmc_mode keep_bounded
order bmc_mode keep_order
progress bmc_mode keep_progress
cover cover_mode

[options]
prove_mode: mode prove
bmc_mode: mode bmc
keep_bounded: depth 10
keep_order: depth 12
keep_progress: depth 10
cover_mode: mode cover
cover_mode: depth 12
timeout 420

[engines]
prove_mode: abc pdr
bmc_mode: abc bmc3
cover_mode: smtbmc yices

[script]
read_slang --single-unit +incdir+rtl/include +incdir+rtl/ctrl rtl/include/fi_defs.vh fi_ctrl_sizes.vh rtl/ctrl/fi_ctrl_list.v rtl/ctrl/fi_ctrl_pages.v rtl/ctrl/fi_ctrl_commit.v rtl/ctrl/fi_ctrl_events.v rtl/ctrl/fi_ctrl_release.v rtl/ctrl/fi_ctrl_record.v rtl/ctrl/fi_ctrl_dispatch.v rtl/ctrl/fi_ctrl_jobs.v fi_ctrl_jobs_formal.sv --top fi_ctrl_jobs_formal
prep -flatten -top fi_ctrl_jobs_formal
memory_map
techmap
opt -fast
setundef -undriven -zero
# each task keeps its own group of properties
keep_invariants: chformal -assert -remove t:$check c:*a_claim_zero c:*a_free_zero %u c:a_tags %u c:a_accept_free %u c:a_record_alive %u %d
keep_bounded: chformal -assert -remove c:*a_claim_zero c:*a_free_zero c:a_tags c:a_accept_free c:a_record_alive c:a_grant_oldest c:*_progress
keep_order: chformal -assert -remove t:$check c:a_grant_oldest %d
keep_progress: chformal -assert -remove t:$check c:*_progress %d
cover_mode: chformal -assert -remove

[files]
rtl/include/fi_defs.vh rtl/include/fi_defs.vh
rtl/ctrl rtl/ctrl
fi_ctrl_sizes.vh dv/formal/fi_ctrl_sizes.vh
fi_ctrl_jobs_formal.sv dv/formal/fi_ctrl_jobs_formal.sv
