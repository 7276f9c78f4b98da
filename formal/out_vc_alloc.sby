[tasks]
interleave
handover

[options]
interleave: mode prove
interleave: depth 8
handover: mode cover
handover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_rr_arb.sv okr_out_vc_alloc.sv out_vc_alloc_fv.sv --top okr_out_vc_alloc_fv
prep -top okr_out_vc_alloc_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_rr_arb.sv
../rtl/output/okr_out_vc_alloc.sv
out_vc_alloc_fv.sv
