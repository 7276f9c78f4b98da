[tasks]
conservation_low
conservation_high
residue
pool

[options]
mode prove
depth 2
residue: depth 2

[engines]
smtbmc bitwuzla

[script]
conservation_low: read_slang -D OKR_NO_ASSERT -D FV_LOW_VCS okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
conservation_high: read_slang -D OKR_NO_ASSERT -D FV_HIGH_VCS okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
residue: read_slang -D OKR_NO_ASSERT -D FV_RESIDUE okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
pool: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_rr_arb.sv okr_rx_acct.sv okr_rx_credit.sv rx_credit_fv.sv --top okr_rx_credit_fv
prep -top okr_rx_credit_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/common/okr_rr_arb.sv
../rtl/ingress/okr_rx_acct.sv
../rtl/ingress/okr_rx_credit.sv
rx_credit_fv.sv
