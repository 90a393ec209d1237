[tasks]
bmc
legal
prove

[options]
bmc: mode bmc
bmc: depth 24
legal: mode bmc
legal: depth 4
prove: mode prove
prove: depth 12

[engines]
bmc: smtbmc bitwuzla
legal: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
bmc: read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 -G RESET_TABLE=1 -G TIMEOUT_MAX=3 --top lm_vfseq_formal lm_pkg.sv lm_first_set.sv lm_vfseq_lookup.sv lm_vfseq_max.sv lm_vfseq_hs.sv lm_vfseq_vsched.sv lm_vfseq_vmodel.sv lm_vfseq_core.sv lm_vfseq_stagger.sv lm_vfseq_plan.sv lm_vfseq_step.sv lm_vfseq_rail.sv lm_vfseq.sv lm_vfseq_formal_lemmas.sv lm_vfseq_formal.sv
legal: read_slang -DLM_FORMAL_LEMMAS -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 -G FROM_RESET=0 --top lm_vfseq_formal lm_pkg.sv lm_first_set.sv lm_vfseq_lookup.sv lm_vfseq_max.sv lm_vfseq_hs.sv lm_vfseq_vsched.sv lm_vfseq_vmodel.sv lm_vfseq_core.sv lm_vfseq_stagger.sv lm_vfseq_plan.sv lm_vfseq_step.sv lm_vfseq_rail.sv lm_vfseq.sv lm_vfseq_formal_lemmas.sv lm_vfseq_formal.sv
prove: read_slang -DLM_FORMAL_LEMMAS -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_vfseq_formal lm_pkg.sv lm_first_set.sv lm_vfseq_lookup.sv lm_vfseq_max.sv lm_vfseq_hs.sv lm_vfseq_vsched.sv lm_vfseq_vmodel.sv lm_vfseq_core.sv lm_vfseq_stagger.sv lm_vfseq_plan.sv lm_vfseq_step.sv lm_vfseq_rail.sv lm_vfseq.sv lm_vfseq_formal_lemmas.sv lm_vfseq_formal.sv
prep -top lm_vfseq_formal
bmc: chformal -assert -remove c:*l_*

[files]
../../rtl/common/lm_pkg.sv
../../rtl/lib/lm_first_set.sv
../../rtl/vfseq/lm_vfseq_lookup.sv
../../rtl/vfseq/lm_vfseq_max.sv
../../rtl/vfseq/lm_vfseq_hs.sv
../../rtl/vfseq/lm_vfseq_vsched.sv
../../rtl/vfseq/lm_vfseq_vmodel.sv
../../rtl/vfseq/lm_vfseq_core.sv
../../rtl/vfseq/lm_vfseq_stagger.sv
../../rtl/vfseq/lm_vfseq_plan.sv
../../rtl/vfseq/lm_vfseq_step.sv
../../rtl/vfseq/lm_vfseq_rail.sv
../../rtl/vfseq/lm_vfseq.sv
lm_vfseq_formal_lemmas.sv
lm_vfseq_formal.sv
