[tasks]
in_order
traffic

[options]
in_order: mode prove
in_order: depth 3
traffic: mode cover
traffic: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD okr_pkg.sv okr_reset_sync.sv okr_ram_1r1w.sv okr_row_buf.sv row_buf_fv.sv --top okr_row_buf_fv
prep -top okr_row_buf_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/common/okr_ram_unknown.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_reset_sync.sv
../rtl/common/okr_ram_1r1w.sv
../rtl/switch/okr_row_buf.sv
row_buf_fv.sv
