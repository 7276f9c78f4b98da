[tasks]
glue

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD okr_pkg.sv okr_reset_sync.sv okr_rr_arb.sv okr_ram_1r1w.sv okr_col_buf.sv okr_tx_credit.sv okr_tx_wdog.sv okr_out_vc_alloc.sv okr_link_arb.sv okr_tx_queue.sv okr_output.sv output_fv.sv --top okr_output_fv
prep -top okr_output_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/common/okr_ram_unknown.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_reset_sync.sv
../rtl/common/okr_rr_arb.sv
../rtl/common/okr_ram_1r1w.sv
../rtl/output/okr_col_buf.sv
../rtl/output/okr_tx_credit.sv
../rtl/output/okr_tx_wdog.sv
../rtl/output/okr_out_vc_alloc.sv
../rtl/output/okr_link_arb.sv
../rtl/output/okr_tx_queue.sv
../rtl/output/okr_output.sv
output_fv.sv
