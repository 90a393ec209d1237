[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 -G RESET_TABLE=1 -G TIMEOUT_MAX=3 --top lm_vfseq_formal lm_pkg.sv lm_first_set.sv lm_vfseq_lookup.sv lm_vfseq_max.sv lm_vfseq_hs.sv lm_vfseq_vsched.sv lm_vfseq_vmodel.sv lm_vfseq_core.sv lm_vfseq_stagger.sv lm_vfseq_plan.sv lm_vfseq_rail.sv lm_vfseq.sv lm_vfseq_formal.sv
prep -top lm_vfseq_formal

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
../../rtl/vfseq/lm_vfseq_rail.sv
../../rtl/vfseq/lm_vfseq.sv
lm_vfseq_formal.sv
