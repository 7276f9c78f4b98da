[tasks]
df_bound
clos_bound

[options]
mode prove

[engines]
abc pdr

[script]
df_bound: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_rr_arb.sv okr_link_arb.sv link_arb_fv.sv --top okr_link_arb_fv
clos_bound: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_rr_arb.sv okr_link_arb.sv link_arb_fv.sv --top okr_link_arb_fv -G Build=okr_pkg::BuildClos
prep -top okr_link_arb_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_rr_arb.sv
../rtl/output/okr_link_arb.sv
link_arb_fv.sv
