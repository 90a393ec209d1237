`verilator_config

// lm_pkg holds the sizes and records of every size point and unit, and a
// single build does not use all of them.
lint_off -rule UNUSEDPARAM -file "*lm_pkg.sv"

// Published records and shared configuration records go to several units,
// and each unit reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "Bits of signal are not used: '*_pub_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "Bits of signal are not used: 'regs_units_ctrl_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "Bits of signal are not used: 'regs_units_safe_cfg_q'*"

// lm_safe takes the sticky violation flag from the di/dt status, so the
// one-cycle violation pulse of lm_didt has no reader.
lint_off -rule UNUSEDSIGNAL -file "*lm_top.sv" -match "*'didt_safe_violation_q'*"

// The raise and drop pulses of the supervision record go to the interrupt
// logic in lm_regs_count, and the record read mux has no use for them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_safe.sv" -match "Bits of signal are not used: 'safe_regs_stat_q'*"

// The alert trip pulses go to the trip counters and the interrupt logic in
// lm_regs_count, and the status read mux has no use for them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_stat.sv" -match "Bits of signal are not used: 'valert_regs_stat_q'*"

// lm_agb is busy only in the cycle after a tick, so it cannot overrun and its
// done cycle is always 1. The done-cycle array also has no fifth slot, since
// 0x0040 is SNS_BAD_CLR(0), so its busy flag is not counted.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs.sv" -match "*'agb_regs_busy_q'*"

// The apply checks read only the constrained fields of the configuration set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_check.sv" -match "Bits of signal are not used: 'cfg'*"

// The bound lm_vfseq_chk disables its assertions on the block reset.
lint_off -rule SYNCASYNCNET -file "*rtl/vfseq/lm_vfseq.sv" -match "*'rst_n'*"

// The bound lm_limit_chk and lm_alloc_chk disable their assertions on the block reset.
lint_off -rule SYNCASYNCNET -file "*rtl/limit/lm_limit.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/alloc/lm_alloc.sv" -match "*'rst_n'*"

// The APB slave starts a transfer on psel alone and has no use for pprot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs.sv" -match "*'apb_penable'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs.sv" -match "*'apb_pprot'*"

// The bound lm_therm_chk and lm_pmeter_chk disable their assertions on the block reset.
lint_off -rule SYNCASYNCNET -file "*rtl/therm/lm_therm.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/pmeter/lm_pmeter.sv" -match "*'rst_n'*"

// The bound lm_regs_chk disables its assertions on the block reset.
lint_off -rule SYNCASYNCNET -file "*rtl/regs/lm_regs.sv" -match "*'rst_n'*"

// The bound lm_agb_chk disables its assertions on the block reset.
lint_off -rule SYNCASYNCNET -file "*rtl/agb/lm_agb.sv" -match "*'rst_n'*"

// lm_safe records regulator and clock timeouts from the sequencer's fault
// levels, so the timeout pulses of the event record are not used there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/safe/lm_safe.sv" -match "*'vfseq_safe_evt_q'*"

// Each register word of the shadow set is written on its own gated clock, so
// each shadow record has one driving block per word.
lint_off -rule MULTIDRIVEN -file "*rtl/regs/lm_regs_cfg_write*.sv" -match "*'*shadow_*q'*"

// The parts of the shadow set take the whole record of word clocks and use
// the clocks of their own registers only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_cfg_write_*.sv" -match "Bits of signal are not used: 'word_clk'*"

// The active V-F table has one gate per rail, since a rail copies its table
// at its own adoption, so the active table has a driving block per rail.
lint_off -rule MULTIDRIVEN -file "*rtl/regs/lm_regs_cfg.sv" -match "*'*.active_table_q'*"

// The reach and the targets of a rail never lie above the top ratio of the
// table in use, so the found flags of that table's lookups go to the checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vfseq/lm_vfseq_plan.sv" -match "Bits of signal are not used: 'use_found_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vfseq/lm_vfseq_plan.sv" -match "*'need_found_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vfseq/lm_vfseq_plan.sv" -match "*'need_target_found_q'*"

// Table writes and the refusal of a pending table act on a whole rail, so the
// point field of the table index is not read there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_cfg.sv" -match "Bits of signal are not used: '*table*index'*"

// The scalar read mux takes the set of one copy at a time and reads only its
// scalar fields, since the arrays are read through their words.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/lm_regs_cfg_read.sv" -match "Bits of signal are not used: 'cfg'*"

// The alert handoff reads the ratios, the clock handshake flags and boot_done
// of the sequencer status, and none of its voltage fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/valert/lm_valert.sv" -match "Bits of signal are not used: 'vfseq_valert_stat_q'*"
