[tasks]
ownership

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_fifo.sv okr_rr_arb.sv okr_ram_1rw.sv okr_ram_1r1w.sv okr_free_list.sv okr_inbuf_sched.sv okr_inbuf_walker.sv okr_inbuf.sv inbuf_fv.sv --top okr_inbuf_fv -G Slots=16
prep -top okr_inbuf_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_fifo.sv
../rtl/common/okr_rr_arb.sv
../rtl/common/okr_ram_1rw.sv
../rtl/common/okr_ram_1r1w.sv
../rtl/inbuf/okr_free_list.sv
../rtl/inbuf/okr_inbuf_sched.sv
../rtl/inbuf/okr_inbuf_walker.sv
../rtl/inbuf/okr_inbuf.sv
inbuf_fv.sv
