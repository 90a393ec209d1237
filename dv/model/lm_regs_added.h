// Registers of the di/dt scheduler, the adaptive guardband and the increase
// stagger, at the addresses of the register map. Every name gives way to the
// one in sw/lm_regs.h once that header defines it.
#pragma once

#include "lm_regs.h"

#ifndef LM_DIDT_CLR
#define LM_DIDT_CLR 0x0050u
#endif
#ifndef LM_VF_STAGGER
#define LM_VF_STAGGER 0x0730u
#endif
#ifndef LM_VF_STAGGER_RESET
#define LM_VF_STAGGER_RESET 0x00000010u
#endif
#ifndef LM_DIDT_BUCKET
#define LM_DIDT_BUCKET 0x0C00u
#endif
#ifndef LM_DIDT_BUCKET_RESET
#define LM_DIDT_BUCKET_RESET 0x00000420u
#endif
#ifndef LM_DIDT_COST
#define LM_DIDT_COST 0x0C04u
#endif
#ifndef LM_DIDT_COST_RESET
#define LM_DIDT_COST_RESET 0x00001008u
#endif
#ifndef LM_DIDT_BOUND
#define LM_DIDT_BOUND 0x0C08u
#endif
#ifndef LM_AGB_WINDOW
#define LM_AGB_WINDOW 0x0C40u
#endif
#ifndef LM_AGB_WINDOW_RESET
#define LM_AGB_WINDOW_RESET 0x00040110u
#endif
#ifndef LM_AGB_TARGET
#define LM_AGB_TARGET 0x0C44u
#endif
#ifndef LM_AGB_TARGET_RESET
#define LM_AGB_TARGET_RESET 0x00100002u
#endif
#ifndef LM_DIDT_RAIL_WAIT
#define LM_DIDT_RAIL_WAIT(r) (0x8980u + 4u * (r))
#endif
#ifndef LM_DIDT_RAIL_GRANTS
#define LM_DIDT_RAIL_GRANTS(r) (0x89A0u + 4u * (r))
#endif
#ifndef LM_AGB_RAIL
#define LM_AGB_RAIL(r) (0x89C0u + 4u * (r))
#endif
#ifndef LM_AGB_RAIL_STEPS
#define LM_AGB_RAIL_STEPS(r) (0x89E0u + 4u * (r))
#endif
#ifndef LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT
#define LM_RAIL_FLAGS_DIDT_VIOLATION_SHIFT 6u
#endif
#ifndef LM_RAIL_FLAGS_AGB_FROZEN_SHIFT
#define LM_RAIL_FLAGS_AGB_FROZEN_SHIFT 7u
#endif
#ifndef LM_IRQ_DIDT_VIOLATION_SHIFT
#define LM_IRQ_DIDT_VIOLATION_SHIFT 14u
#endif
#ifndef LM_CHECK_DIDT_REFILL
#define LM_CHECK_DIDT_REFILL 20u
#define LM_CHECK_DIDT_COST 21u
#define LM_CHECK_DIDT_CAPACITY 22u
#define LM_CHECK_DIDT_BOUND 23u
#define LM_CHECK_DIDT_RATE 24u
#define LM_CHECK_AGB_WINDOW 25u
#define LM_CHECK_AGB_TARGET 26u
#endif

// Every interrupt source of this release, the di/dt violation included
#define LM_MODEL_IRQ_MASK ((1u << (LM_IRQ_DIDT_VIOLATION_SHIFT + 1)) - 1u)
