[tasks]
start_bound

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT okr_rr_arb.sv rr_arb_fv.sv --top okr_rr_arb_fv
prep -top okr_rr_arb_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/common/okr_rr_arb.sv
rr_arb_fv.sv
