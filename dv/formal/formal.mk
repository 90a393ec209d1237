# SymbiYosys proofs of the di/dt scheduler, the supervisor log, the alert unit and the sequencer invariant.

FORMAL_PROOFS := dv/formal/lm_didt.sby:order dv/formal/lm_safe_log.sby dv/formal/lm_didt.sby:wait_n2 \
  dv/formal/lm_valert.sby \
  dv/formal/lm_vfseq.sby:bmc dv/formal/lm_didt.sby:wait_n2_bmc dv/formal/lm_didt.sby:wait_n8_bmc
# The sequencer run on the ports took 371 s of CPU to depth 24, against
# 122 s for the earlier wrapper on the unit's internals, so the limit per
# proof is 480 s instead of 240 s.
FORMAL_TIMEOUT ?= 480

# The long proofs run to a depth that takes longer than CI allows.
FORMAL_LONG_PROOFS := dv/formal/lm_vfseq.sby:legal
FORMAL_LONG_TIMEOUT ?= 3600

.PHONY: formal formal-long

formal:
	@rm -rf $(BUILD)/formal
	@python3 dv/formal/run.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs 2 \
	  $(FORMAL_PROOFS)

formal-long:
	@rm -rf $(BUILD)/formal_long
	@python3 dv/formal/run.py --build $(BUILD)/formal_long --timeout $(FORMAL_LONG_TIMEOUT) --jobs 2 \
	  $(FORMAL_LONG_PROOFS)
