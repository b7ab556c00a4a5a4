/* Minuet-IFU register map */
#ifndef MNU_REGS_H
#define MNU_REGS_H

#define MNU_REG_CTRL            0x00u
#define MNU_REG_THREAD_ENABLE   0x04u
#define MNU_REG_AGING_LIMIT     0x08u
#define MNU_REG_THREAD_STATUS   0x0Cu
#define MNU_REG_TRAIN_DROPS     0x10u

/* CTRL fields */
#define MNU_CTRL_PRED_POLICY_SHIFT   0u
#define MNU_CTRL_PRED_POLICY_MASK    0x3u
#define MNU_CTRL_FETCH_POLICY_SHIFT  2u
#define MNU_CTRL_FETCH_POLICY_MASK   0x1u

#define MNU_PRED_POLICY_ROUND_ROBIN  0u
#define MNU_PRED_POLICY_ICOUNT       1u
#define MNU_PRED_POLICY_FTQ_ENTRIES  2u
#define MNU_PRED_POLICY_FTQ_PARCELS  3u

#define MNU_FETCH_POLICY_ICOUNT      0u
#define MNU_FETCH_POLICY_ROUND_ROBIN 1u

/* THREAD_ENABLE: bit t enables thread t */
#define MNU_THREAD_ENABLE_MASK  0xFu

/* AGING_LIMIT: writes are clamped to MIN..MAX */
#define MNU_AGING_LIMIT_MASK    0xFu
#define MNU_AGING_LIMIT_RESET   8u
#define MNU_AGING_LIMIT_MIN     1u
#define MNU_AGING_LIMIT_MAX     11u

/* THREAD_STATUS: four bits per thread at 4t */
#define MNU_STATUS_SHIFT(t)     (4u * (t))
#define MNU_STATUS_RUNNING      0x1u
#define MNU_STATUS_FAULT_STOP   0x2u
#define MNU_STATUS_FILL_WAIT    0x4u
#define MNU_STATUS_WALK_WAIT    0x8u

/* TRAIN_DROPS: saturating count of dropped training updates */
#define MNU_TRAIN_DROPS_MASK    0xFFFFu

#endif
