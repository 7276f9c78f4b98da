[tasks]
in_order
traffic
drain_bound

[options]
in_order: mode prove
in_order: depth 3
traffic: mode cover
traffic: depth 16
drain_bound: mode prove
drain_bound: depth 14

[engines]
smtbmc bitwuzla

[script]
in_order: read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD okr_pkg.sv okr_rr_arb.sv okr_ram_1r1w.sv okr_col_buf.sv col_buf_fv.sv --top okr_col_buf_fv
traffic: read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD okr_pkg.sv okr_rr_arb.sv okr_ram_1r1w.sv okr_col_buf.sv col_buf_fv.sv --top okr_col_buf_fv
drain_bound: read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD -D FV_DRAIN okr_pkg.sv okr_rr_arb.sv okr_ram_1r1w.sv okr_col_buf.sv col_buf_fv.sv --top okr_col_buf_fv
prep -top okr_col_buf_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/common/okr_ram_unknown.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_rr_arb.sv
../rtl/common/okr_ram_1r1w.sv
../rtl/output/okr_col_buf.sv
col_buf_fv.sv
