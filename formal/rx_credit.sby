[tasks]
conservation_low
conservation_high
residue
pool
free_slot_sums
free_slot_split noincr
free_slot_counts
free_slot
free_slot_cover

[options]
mode prove
depth 2
residue: depth 2
free_slot_cover: mode cover
free_slot_cover: depth 20

[engines]
~noincr: smtbmc bitwuzla
noincr: smtbmc bitwuzla -- --noincr

[script]
conservation_low: read_slang -D OKR_NO_ASSERT -D FV_LOW_VCS okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
conservation_high: read_slang -D OKR_NO_ASSERT -D FV_HIGH_VCS okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
residue: read_slang -D OKR_NO_ASSERT -D FV_RESIDUE okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
pool: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
free_slot_sums: read_slang -D OKR_NO_ASSERT -D FV_FREE_SLOT -D FV_SLOT_SUMS -D FV_SLOT_PARTS=63 okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
free_slot_split: read_slang -D OKR_NO_ASSERT -D FV_FREE_SLOT -D FV_SLOT_SUMS -D FV_SLOT_PARTS=64 okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
free_slot_counts: read_slang -D OKR_NO_ASSERT -D FV_FREE_SLOT -D FV_SLOT_COUNTS okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
free_slot: read_slang -D OKR_NO_ASSERT -D FV_FREE_SLOT okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
free_slot_cover: read_slang -D OKR_NO_ASSERT -D FV_FREE_SLOT -D FV_SLOT_COVER okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
prep -top okr_rx_credit_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_rr_arb.sv
../rtl/ingress/okr_rx_acct.sv
../rtl/ingress/okr_rx_credit.sv
rx_credit_fv.sv
