# SymbiYosys proofs of the di/dt scheduler, the supervisor log and the sequencer invariant.

FORMAL_PROOFS := dv/formal/lm_didt.sby:order dv/formal/lm_safe_log.sby dv/formal/lm_didt.sby:wait_n2 \
  dv/formal/lm_vfseq.sby dv/formal/lm_didt.sby:wait_n2_bmc dv/formal/lm_didt.sby:wait_n8_bmc
FORMAL_TIMEOUT ?= 240

.PHONY: formal

formal:
	@rm -rf $(BUILD)/formal
	@python3 dv/formal/run.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs 2 \
	  $(FORMAL_PROOFS)
