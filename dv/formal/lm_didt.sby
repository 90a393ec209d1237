[tasks]
order
wait_n2
wait_n2_bmc
wait_n8_bmc
wait_n8
wait_n2_full
wait_n8_ind
wait_n4
wait_n4_full
wait_n8_credit

[options]
order: mode prove
order: depth 4
wait_n2: mode prove
wait_n2_bmc: mode bmc
wait_n2_bmc: depth 18
wait_n8_bmc: mode bmc
wait_n8_bmc: depth 14
wait_n8: mode prove
wait_n2_full: mode prove
wait_n8_ind: mode prove
wait_n8_ind: depth 3
wait_n4: mode prove
wait_n4_full: mode prove
wait_n8_credit: mode prove
wait_n8_credit: depth 2

[engines]
order: smtbmc yices
wait_n2: abc pdr
wait_n2_bmc: smtbmc bitwuzla
wait_n8_bmc: smtbmc bitwuzla
wait_n8: abc pdr
wait_n2_full: abc pdr
wait_n8_ind: smtbmc bitwuzla
wait_n4: abc pdr
wait_n4_full: abc pdr
wait_n8_credit: smtbmc bitwuzla

[script]
order: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n2: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=4 -G CAPACITY_MAX=15 -G REFILL_MAX=7 -G COST_MAX=7 -G BOUND_MAX=31 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n2_bmc: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=4 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n2_full: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=4 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n8_bmc: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n8: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n8_ind: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n4: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=2 -G CAPACITY_MAX=15 -G REFILL_MAX=7 -G COST_MAX=7 -G BOUND_MAX=31 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n4_full: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=2 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
wait_n8_credit: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_didt_formal lm_pkg.sv lm_didt_age.sv lm_didt_bucket.sv lm_didt_rail.sv lm_didt.sv lm_didt_formal.sv
prep -top lm_didt_formal
order: chformal -assert -remove c:*a_wait_bound* c:*l_wait_* c:*credit*
wait_n2: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n2_bmc: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n2_full: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n8_bmc: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n8: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n4: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n4_full: chformal -assert -remove c:*a_one_grant* c:*a_tokens* c:*a_oldest* c:*a_grant_cost* c:*l_* c:*credit*
wait_n8_credit: chformal -assert -remove c:*a_wait_bound* c:*l_wait_*

[files]
../../rtl/common/lm_pkg.sv
../../rtl/didt/lm_didt_age.sv
../../rtl/didt/lm_didt_bucket.sv
../../rtl/didt/lm_didt_rail.sv
../../rtl/didt/lm_didt.sv
lm_didt_formal.sv
