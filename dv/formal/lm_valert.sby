[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DLM_NUM_CORES=4 -DLM_NUM_RAILS=2 --top lm_valert_formal lm_pkg.sv lm_sync.sv lm_valert.sv lm_valert_formal.sv
prep -top lm_valert_formal

[files]
../../rtl/common/lm_pkg.sv
../../rtl/lib/lm_sync.sv
../../rtl/valert/lm_valert.sv
lm_valert_formal.sv
