[tasks]
locks
bound

[options]
mode prove
locks: depth 4
bound: depth 2

[engines]
locks: smtbmc bitwuzla
bound: smtbmc bitwuzla

[script]
locks: read_slang -D OKR_NO_ASSERT -D FV_LOCKS okr_pkg.sv okr_reset_sync.sv okr_rr_arb.sv okr_sw_arb.sv okr_sw_alloc.sv sw_alloc_fv.sv --top okr_sw_alloc_fv
bound: read_slang -D OKR_NO_ASSERT -D FV_BOUND okr_pkg.sv okr_reset_sync.sv okr_rr_arb.sv okr_sw_arb.sv okr_sw_alloc.sv sw_alloc_fv.sv --top okr_sw_alloc_fv
prep -top okr_sw_alloc_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_reset_sync.sv
../rtl/common/okr_rr_arb.sv
../rtl/switch/okr_sw_arb.sv
../rtl/switch/okr_sw_alloc.sv
sw_alloc_fv.sv
