[tasks]
pool_r2_s3         pool_r2s3
pool_r0_s5         pool_r0s5
pool_r4_s0         pool_r4s0
conservation_r2_s3 cons_r2s3
conservation_r0_s5 cons_r0s5
conservation_r4_s0 cons_r4s0

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
pool_r2s3: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=2 -G Shared=3
pool_r0s5: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=0 -G Shared=5
pool_r4s0: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=4 -G Shared=0
cons_r2s3: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=2 -G Shared=3
cons_r0s5: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=0 -G Shared=5
cons_r4s0: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=4 -G Shared=0
prep -top okr_tx_credit_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/output/okr_tx_credit.sv
tx_credit_fv.sv
