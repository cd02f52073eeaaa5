/* Sparwood-VPU CSRs */

#ifndef SPW_CSR_H
#define SPW_CSR_H

/* CSR numbers */
#define SPW_CSR_FFLAGS      0x001
#define SPW_CSR_FRM         0x002
#define SPW_CSR_FCSR        0x003
#define SPW_CSR_VSTART      0x008
#define SPW_CSR_VXSAT       0x009
#define SPW_CSR_VXRM        0x00A
#define SPW_CSR_VCSR        0x00F
#define SPW_CSR_SPWERRADDR  0x7C0
#define SPW_CSR_SPWERRINFO  0x7C1
#define SPW_CSR_VL          0xC20
#define SPW_CSR_VTYPE       0xC21
#define SPW_CSR_VLENB       0xC22

/* Fixed configuration */
#define SPW_VLEN            512
#define SPW_VLENB           (SPW_VLEN / 8)
#define SPW_ELEN            64

/* vtype fields */
#define SPW_VTYPE_VLMUL_SHIFT   0
#define SPW_VTYPE_VLMUL_MASK    (0x7ULL << SPW_VTYPE_VLMUL_SHIFT)
#define SPW_VTYPE_VSEW_SHIFT    3
#define SPW_VTYPE_VSEW_MASK     (0x7ULL << SPW_VTYPE_VSEW_SHIFT)
#define SPW_VTYPE_VTA           (1ULL << 6)
#define SPW_VTYPE_VMA           (1ULL << 7)
#define SPW_VTYPE_VILL          (1ULL << 63)

/* vstart, vxrm and vxsat fields */
#define SPW_VSTART_MASK         0x1FFULL
#define SPW_VXRM_MASK           0x3ULL
#define SPW_VXSAT_MASK          0x1ULL

/* vcsr fields */
#define SPW_VCSR_VXSAT          (1ULL << 0)
#define SPW_VCSR_VXRM_SHIFT     1
#define SPW_VCSR_VXRM_MASK      (0x3ULL << SPW_VCSR_VXRM_SHIFT)

/* fcsr fields */
#define SPW_FCSR_FFLAGS_MASK    0x1FULL
#define SPW_FCSR_FRM_SHIFT      5
#define SPW_FCSR_FRM_MASK       (0x7ULL << SPW_FCSR_FRM_SHIFT)

/* fflags bits */
#define SPW_FFLAGS_NX           (1ULL << 0)
#define SPW_FFLAGS_UF           (1ULL << 1)
#define SPW_FFLAGS_OF           (1ULL << 2)
#define SPW_FFLAGS_DZ           (1ULL << 3)
#define SPW_FFLAGS_NV           (1ULL << 4)

/* spwerraddr holds the 56-bit physical address of the first AXI error, aligned to the
   32-byte read beat or to the first beat of the write burst */
#define SPW_ERRADDR_MASK        0x00FFFFFFFFFFFFFFULL

/* spwerrinfo fields; csrrw, csrrs or their immediate forms with bit 0 of the operand set
   clear the record and err_irq, and csrrc never does */
#define SPW_ERRINFO_VALID       (1ULL << 0)
#define SPW_ERRINFO_OVERFLOW    (1ULL << 1)
#define SPW_ERRINFO_IS_WRITE    (1ULL << 2)
#define SPW_ERRINFO_RESP_SHIFT  3
#define SPW_ERRINFO_RESP_MASK   (0x3ULL << SPW_ERRINFO_RESP_SHIFT)
#define SPW_ERRINFO_TAG_SHIFT   8
#define SPW_ERRINFO_TAG_MASK    (0xFFULL << SPW_ERRINFO_TAG_SHIFT)

/* AXI response codes in spwerrinfo.resp */
#define SPW_ERRINFO_RESP_SLVERR 0x2
#define SPW_ERRINFO_RESP_DECERR 0x3

#endif /* SPW_CSR_H */
