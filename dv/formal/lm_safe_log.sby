[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 --top lm_safe_log_formal lm_pkg.sv lm_first_set.sv lm_safe_pick.sv lm_safe_log.sv lm_safe_log_formal.sv
prep -top lm_safe_log_formal

[files]
../../rtl/common/lm_pkg.sv
../../rtl/lib/lm_first_set.sv
../../rtl/safe/lm_safe_pick.sv
../../rtl/safe/lm_safe_log.sv
lm_safe_log_formal.sv
