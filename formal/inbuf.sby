[tasks]
ownership
chains
chains_16 manual
traffic

[options]
ownership: mode prove
ownership: depth 2
chains: mode prove
chains: depth 2
chains_16: mode prove
chains_16: depth 2
traffic: mode cover
traffic: depth 8

[engines]
smtbmc bitwuzla

[script]
ownership: read_slang -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD okr_pkg.sv okr_reset_sync.sv okr_fifo.sv okr_rr_arb.sv okr_ram_1rw.sv okr_ram_1r1w.sv okr_free_list.sv okr_inbuf_sched.sv okr_inbuf_walker.sv okr_inbuf.sv inbuf_fv.sv --top okr_inbuf_fv -G Slots=16
chains: read_slang --unroll-limit=20000 -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD -D FV_CHAINS okr_pkg.sv okr_reset_sync.sv okr_fifo.sv okr_rr_arb.sv okr_ram_1rw.sv okr_ram_1r1w.sv okr_free_list.sv okr_inbuf_sched.sv okr_inbuf_walker.sv okr_inbuf.sv inbuf_fv.sv --top okr_inbuf_fv -G Slots=8 -G IngressVcs=8 -G OutVcs=8
chains_16: read_slang --unroll-limit=20000 -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD -D FV_CHAINS okr_pkg.sv okr_reset_sync.sv okr_fifo.sv okr_rr_arb.sv okr_ram_1rw.sv okr_ram_1r1w.sv okr_free_list.sv okr_inbuf_sched.sv okr_inbuf_walker.sv okr_inbuf.sv inbuf_fv.sv --top okr_inbuf_fv -G Slots=16 -G IngressVcs=8 -G OutVcs=8
traffic: read_slang --unroll-limit=20000 -D OKR_NO_ASSERT -D OKR_RAM_X_UNREAD -D FV_CHAINS -D FV_TRAFFIC okr_pkg.sv okr_reset_sync.sv okr_fifo.sv okr_rr_arb.sv okr_ram_1rw.sv okr_ram_1r1w.sv okr_free_list.sv okr_inbuf_sched.sv okr_inbuf_walker.sv okr_inbuf.sv inbuf_fv.sv --top okr_inbuf_fv -G Slots=8 -G IngressVcs=1 -G OutVcs=1
prep -top okr_inbuf_fv
async2sync
chains: memory_map
chains_16: memory_map
traffic: memory_map

[files]
../rtl/common/okr_assert.svh
../rtl/common/okr_ram_unknown.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_reset_sync.sv
../rtl/common/okr_fifo.sv
../rtl/common/okr_rr_arb.sv
../rtl/common/okr_ram_1rw.sv
../rtl/common/okr_ram_1r1w.sv
../rtl/inbuf/okr_free_list.sv
../rtl/inbuf/okr_inbuf_sched.sv
../rtl/inbuf/okr_inbuf_walker.sv
../rtl/inbuf/okr_inbuf.sv
inbuf_fv.sv
