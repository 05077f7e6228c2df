/* Vector CSRs, vtype encoding and trap causes of Brugge-VPU, for software. */
#ifndef BV_VPU_H
#define BV_VPU_H

/* GEOMETRY */
#define BV_VLEN 1024u
#define BV_VLENB 128u
#define BV_ELEN 64u

/* VECTOR CSR NUMBERS */
#define BV_CSR_VSTART 0x008u
#define BV_CSR_VXSAT 0x009u
#define BV_CSR_VXRM 0x00Au
#define BV_CSR_VCSR 0x00Fu
#define BV_CSR_VL 0xC20u
#define BV_CSR_VTYPE 0xC21u
#define BV_CSR_VLENB 0xC22u

/* VTYPE FIELDS */
#define BV_VTYPE_VLMUL_SHIFT 0u
#define BV_VTYPE_VLMUL_MASK 0x7u
#define BV_VTYPE_VSEW_SHIFT 3u
#define BV_VTYPE_VSEW_MASK 0x7u
#define BV_VTYPE_VTA (1u << 6)
#define BV_VTYPE_VMA (1u << 7)
#define BV_VTYPE_VILL (1ull << 63)

#define BV_VSEW_E8 0u
#define BV_VSEW_E16 1u
#define BV_VSEW_E32 2u
#define BV_VSEW_E64 3u

#define BV_VLMUL_M1 0u
#define BV_VLMUL_M2 1u
#define BV_VLMUL_M4 2u
#define BV_VLMUL_M8 3u
#define BV_VLMUL_MF8 5u
#define BV_VLMUL_MF4 6u
#define BV_VLMUL_MF2 7u

#define BV_VTYPE(sew, lmul, ta, ma) \
  (((unsigned long long)(lmul) << BV_VTYPE_VLMUL_SHIFT) | \
   ((unsigned long long)(sew) << BV_VTYPE_VSEW_SHIFT) | ((ta) ? BV_VTYPE_VTA : 0u) | \
   ((ma) ? BV_VTYPE_VMA : 0u))

/* VCSR FIELDS */
#define BV_VCSR_VXSAT (1u << 0)
#define BV_VCSR_VXRM_SHIFT 1u
#define BV_VCSR_VXRM_MASK 0x3u

#define BV_VXRM_RNU 0u
#define BV_VXRM_RNE 1u
#define BV_VXRM_RDN 2u
#define BV_VXRM_ROD 3u

/* MSTATUS.VS */
#define BV_MSTATUS_VS_SHIFT 9u
#define BV_MSTATUS_VS_MASK 0x3u

/* TRAP CAUSES RAISED BY VECTOR INSTRUCTIONS */
#define BV_CAUSE_ILLEGAL_INSTRUCTION 2u
#define BV_CAUSE_LOAD_MISALIGNED 4u
#define BV_CAUSE_LOAD_ACCESS 5u
#define BV_CAUSE_STORE_MISALIGNED 6u
#define BV_CAUSE_STORE_ACCESS 7u
#define BV_CAUSE_LOAD_PAGE_FAULT 13u
#define BV_CAUSE_STORE_PAGE_FAULT 15u

/* BUS ERRORS
 * A SLVERR or DECERR response is reported imprecisely, with the physical address
 * of its transaction. The access completes with the data returned, and the unit
 * counts one error per failing transaction until the core clears the count. */
#define BV_ERROR_COUNT_MAX 255u

#endif
