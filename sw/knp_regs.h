#ifndef KNP_REGS_H
#define KNP_REGS_H

#define KNP_ID 0x000u
#define KNP_CTRL 0x004u
#define KNP_FLUSH 0x008u
#define KNP_THETA 0x00Cu
#define KNP_EVCTL 0x010u

#define KNP_ID_VALUE 0x4B4E5001u

#define KNP_CTRL_L0_EN (1u << 0)
#define KNP_CTRL_L1_EN (1u << 1)
#define KNP_CTRL_PERC_EN (1u << 2)
#define KNP_CTRL_IND_EN (1u << 3)
#define KNP_CTRL_RAS_EN (1u << 4)
#define KNP_CTRL_UC_EN (1u << 5)
#define KNP_CTRL_PF_EN (1u << 6)
#define KNP_CTRL_RESET 0x7Fu

#define KNP_FLUSH_UC (1u << 0)
#define KNP_FLUSH_IC (1u << 1)
#define KNP_FLUSH_PRED (1u << 2)

#define KNP_THETA_MASK 0xFFu
#define KNP_THETA_RESET 0x0Cu

#define KNP_EVCTL_CLEAR (1u << 0)
#define KNP_EVCTL_FREEZE (1u << 1)

/* 64-bit counters: read the low word first */
#define KNP_EV_CYCLES 0x100u
#define KNP_EV_UOPS_UC 0x108u
#define KNP_EV_UOPS_DEC 0x110u
#define KNP_EV_MISP_COND 0x118u
#define KNP_EV_MISP_IND 0x120u
#define KNP_EV_MISP_RET 0x128u
#define KNP_EV_MISP_OTHER 0x130u
#define KNP_EV_IC_MISS 0x138u
#define KNP_EV_UC_MISS 0x140u
#define KNP_EV_ITLB_MISS 0x148u
#define KNP_EV_PF_ISSUED 0x150u
#define KNP_EV_PF_USED 0x158u
#define KNP_EV_MISP_COND_L0 0x160u
#define KNP_EV_MISP_COND_BIM 0x168u
#define KNP_EV_MISP_COND_PERC 0x170u
#define KNP_EV_MISP_COND_NONE 0x178u
#define KNP_EV_DROP_BTB 0x180u
#define KNP_EV_DROP_PERC 0x188u
#define KNP_EV_DROP_IND 0x190u
#define KNP_EV_HI 0x004u

#endif
