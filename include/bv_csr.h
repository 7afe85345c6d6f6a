/* Brayton-VPU vector CSRs as seen by software */
#ifndef BV_CSR_H
#define BV_CSR_H

#define BV_CSR_VSTART  0x008
#define BV_CSR_VXSAT   0x009
#define BV_CSR_VXRM    0x00A
#define BV_CSR_VCSR    0x00F
#define BV_CSR_VL      0xC20
#define BV_CSR_VTYPE   0xC21
#define BV_CSR_VLENB   0xC22
#define BV_CSR_VBUSERR 0x5C0

/* vxrm */
#define BV_VXRM_RNU 0u
#define BV_VXRM_RNE 1u
#define BV_VXRM_RDN 2u
#define BV_VXRM_ROD 3u

/* vcsr */
#define BV_VCSR_VXSAT      (1u << 0)
#define BV_VCSR_VXRM_SHIFT 1
#define BV_VCSR_VXRM_MASK  (3u << BV_VCSR_VXRM_SHIFT)

/* vtype */
#define BV_VTYPE_VLMUL_MASK 0x7ull
#define BV_VTYPE_VSEW_SHIFT 3
#define BV_VTYPE_VSEW_MASK  (0x7ull << BV_VTYPE_VSEW_SHIFT)
#define BV_VTYPE_VTA        (1ull << 6)
#define BV_VTYPE_VMA        (1ull << 7)
#define BV_VTYPE_VILL       (1ull << 63)

/* vbuserr: any write clears it */
#define BV_VBUSERR_VALID      (1ull << 63)
#define BV_VBUSERR_WRITE      (1ull << 62)
#define BV_VBUSERR_RESP_SHIFT 60
#define BV_VBUSERR_RESP_MASK  (0x3ull << BV_VBUSERR_RESP_SHIFT)
#define BV_VBUSERR_ADDR_MASK  ((1ull << 56) - 1)

/* Sizes of the default build */
#define BV_VLEN  512
#define BV_VLENB 64
#define BV_ELEN  64

#endif
