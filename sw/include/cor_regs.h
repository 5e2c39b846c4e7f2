/* Coriander-DSP registers */

#ifndef COR_REGS_H
#define COR_REGS_H

#include <stdint.h>

/* Address map */
#define COR_ITCM_BASE 0x00000000u
#define COR_DTCM_BASE 0x00100000u
#define COR_LRW_BASE  0x00200000u

/* Configuration registers, as offsets on the APB configuration port */
#define COR_CFG_MODE 0x000u
#define COR_CFG_ID   0x004u

#define COR_PH_START(n) (0x400u + 16u * (n))
#define COR_PH_END(n)   (0x404u + 16u * (n))
#define COR_PH_CTRL(n)  (0x408u + 16u * (n))

#define COR_IRQ_ENABLE0  0x800u
#define COR_IRQ_ENABLE1  0x804u
#define COR_IRQ_PENDING0 0x808u
#define COR_IRQ_PENDING1 0x80cu
#define COR_IRQ_EDGE0    0x810u
#define COR_IRQ_EDGE1    0x814u
#define COR_IRQ_PRIO(k)  (0x820u + 4u * (k))

#define COR_SAFE_LIMITS   0xc00u
#define COR_SAFE_FAULTY   0xc04u
#define COR_SAFE_CLEAR    0xc08u
#define COR_SAFE_FIRST    0xc10u
#define COR_SAFE_FIRST_PC 0xc14u
#define COR_SAFE_LAST     0xc18u
#define COR_SAFE_LAST_PC  0xc1cu

#define COR_CNT_MISMATCH(p)       (0xc40u + 4u * (p))
#define COR_CNT_REPLAY            0xc50u
#define COR_CNT_GPR_CORR          0xc54u
#define COR_CNT_GPR_UNCORR        0xc58u
#define COR_CNT_ACC_CORR          0xc5cu
#define COR_CNT_ACC_UNCORR        0xc60u
#define COR_CNT_ITCM_CORR         0xc64u
#define COR_CNT_ITCM_UNCORR       0xc68u
#define COR_CNT_DTCM_CORR         0xc6cu
#define COR_CNT_DTCM_UNCORR       0xc70u
#define COR_CNT_ICACHE_PARITY     0xc74u
#define COR_CNT_FAULTY_PAIRS      0xc78u
#define COR_CNT_SELFTEST_FAIL     0xc7cu
#define COR_CNT_COPY_FIX          0xc80u
#define COR_CNT_PHASE_PARITY      0xc84u
#define COR_CNT_BUS_WRITE         0xc88u

#define COR_ST_CTRL    0xe00u
#define COR_ST_PERIOD  0xe04u
#define COR_ST_STATUS  0xe08u
#define COR_ST_CAPTURE 0xe0cu
#define COR_ST_SIGNATURE 0xe10u

/* Fields */
#define COR_MODE_OFF           0u
#define COR_MODE_OPPORTUNISTIC 1u
#define COR_MODE_MANDATORY     2u

#define COR_ID_SLOTS(id)         ((id) & 0xfu)
#define COR_ID_DEDICATED(id)     (((id) >> 4) & 0x1u)
#define COR_ID_REGS(id)          ((((id) >> 8) & 0xfu) * 32u)
#define COR_ID_ITCM_LOG2(id)     (((id) >> 16) & 0x1fu)
#define COR_ID_DTCM_LOG2(id)     (((id) >> 24) & 0x1fu)

#define COR_PH_CTRL_VALID        0x1u
#define COR_PH_CTRL_MODE(mode)   (((mode) & 0x3u) << 1)

#define COR_SAFE_CLEAR_SYNDROMES 0x1u
#define COR_SAFE_CLEAR_COUNTERS  0x2u

#define COR_SYN_VALID(syn) (((syn) >> 31) & 0x1u)
#define COR_SYN_MASK(syn)  (((syn) >> 16) & 0xfffu)
#define COR_SYN_PAIR(syn)  (((syn) >> 8) & 0x3u)
#define COR_SYN_CAUSE(syn) ((syn) & 0xfu)

#define COR_ST_CTRL_ENABLE 0x1u

#define COR_ST_STATUS_PASSED(status) ((status) & 0x1u)
#define COR_ST_STATUS_RERUN(status)  (((status) >> 1) & 0x1u)
#define COR_ST_STATUS_PAIR(status)   (((status) >> 4) & 0x3u)
#define COR_ST_STATUS_RERUNS(status) (((status) >> 8) & 0xffu)
#define COR_ST_STATUS_TESTS(status)  (((status) >> 16) & 0xffffu)

#define COR_ST_CAPTURE_GPR_WE(cap)   ((cap) & 0xffu)
#define COR_ST_CAPTURE_ACC_WE(cap)   (((cap) >> 8) & 0xfu)
#define COR_ST_CAPTURE_STORE(cap)    (((cap) >> 12) & 0x3u)
#define COR_ST_CAPTURE_CAUSE(cap)    (((cap) >> 15) & 0x7u)
#define COR_ST_CAPTURE_WITHHOLD(cap) (((cap) >> 18) & 0x1u)
#define COR_ST_CAPTURE_COMMIT(cap)   (((cap) >> 19) & 0x1u)

#define COR_SYN_CAUSE_SELFTEST 7u

/* The same registers as the core sees them through the local register window */
#define COR_LRW(offset) (*(volatile uint32_t *)(COR_LRW_BASE + (offset)))

/* Custom CSR numbers */
#define COR_CSR_MINTLEVEL   0x7c0
#define COR_CSR_LPSTART(l)  (0x7c4 + (l))
#define COR_CSR_LPEND(l)    (0x7c6 + (l))
#define COR_CSR_LPCOUNT(l)  (0x7c8 + (l))
#define COR_CSR_MPUBASE(r)  (0x7d0 + (r))
#define COR_CSR_MPULIMIT(r) (0x7d8 + (r))
#define COR_CSR_MPUCFG(i)   (0x7e0 + (i))

/* Debug registers, as offsets on the APB debug port */
#define COR_DBG_CTRL   0x000u
#define COR_DBG_STATUS 0x004u
#define COR_DBG_PC     0x008u
#define COR_DBG_BP(b)  (0x010u + 4u * (b))
#define COR_DBG_CMD    0x020u
#define COR_DBG_DATA0  0x024u
#define COR_DBG_DATA1  0x028u

#endif
