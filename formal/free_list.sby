[tasks]
ownership

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT okr_free_list.sv free_list_fv.sv --top okr_free_list_fv
prep -top okr_free_list_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/inbuf/okr_free_list.sv
free_list_fv.sv
