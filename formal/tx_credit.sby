[tasks]
pool_r2_s3
pool_r0_s5
pool_r4_s0
conservation_r2_s3
conservation_r0_s5
conservation_r4_s0
sums_parts            lemma
sums_terms            lemma
vc_steps
pool_r9_s184_shared
pool_r9_s184_low
pool_r9_s184_high
pool_r9_s184_even
pool_r255_s511_shared
pool_r255_s511_low
pool_r255_s511_high
pool_r255_s511_even

[options]
mode prove
depth 4
sums_parts: depth 1
sums_terms: depth 1
vc_steps: depth 2
pool_r9_s184_shared: depth 2
pool_r9_s184_low: depth 2
pool_r9_s184_high: depth 2
pool_r9_s184_even: depth 2
pool_r255_s511_shared: depth 2
pool_r255_s511_low: depth 2
pool_r255_s511_high: depth 2
pool_r255_s511_even: depth 2

[engines]
lemma: smtbmc yices
~lemma: smtbmc bitwuzla

[script]
pool_r2_s3: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=2 -G Shared=3
pool_r0_s5: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=0 -G Shared=5
pool_r4_s0: read_slang -D OKR_NO_ASSERT -D FV_POOL okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=4 -G Shared=0
conservation_r2_s3: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=2 -G Shared=3
conservation_r0_s5: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=0 -G Shared=5
conservation_r4_s0: read_slang -D OKR_NO_ASSERT okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=4 -G Shared=0
sums_parts: read_slang -D OKR_NO_ASSERT -D FV_TX_SUMS=11 okr_pkg.sv tx_pool_sums_fv.sv --top okr_tx_pool_sums_fv
sums_terms: read_slang -D OKR_NO_ASSERT -D FV_TX_SUMS=5 okr_pkg.sv tx_pool_sums_fv.sv --top okr_tx_pool_sums_fv
vc_steps: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_TX_VC -D FV_ANY_POOL okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv
pool_r9_s184_shared: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=1 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=9 -G Shared=184
pool_r9_s184_low: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=2 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=9 -G Shared=184
pool_r9_s184_high: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=3 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=9 -G Shared=184
pool_r9_s184_even: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=4 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=9 -G Shared=184
pool_r255_s511_shared: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=1 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=255 -G Shared=511
pool_r255_s511_low: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=2 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=255 -G Shared=511
pool_r255_s511_high: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=3 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=255 -G Shared=511
pool_r255_s511_even: read_slang -D OKR_NO_ASSERT -D FV_POOL -D FV_POOL_GROUP=4 okr_pkg.sv okr_tx_credit.sv tx_pool_sums_fv.sv tx_credit_fv.sv --top okr_tx_credit_fv -G Reserve=255 -G Shared=511
lemma: prep -top okr_tx_pool_sums_fv
~lemma: prep -top okr_tx_credit_fv
async2sync

[files]
../rtl/common/okr_assert.svh
../rtl/pkg/okr_pkg.sv
../rtl/output/okr_tx_credit.sv
tx_pool_sums_fv.sv
tx_credit_fv.sv
