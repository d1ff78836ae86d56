#ifndef HN_REGS_H
#define HN_REGS_H

#include <stdint.h>

/* BUILD SIZES */

#define HN_BOOT_IO_QUEUES        32u
#define HN_ENTERPRISE_IO_QUEUES  512u
#define HN_BOOT_TAGS             512u
#define HN_ENTERPRISE_TAGS       2048u
#define HN_ADMIN_TAGS            16u
#define HN_ENTERPRISE_FUNCTIONS  32u
#define HN_ADMIN_TAGS_PER_FN     8u
#define HN_MAX_ABORT_CMDS        4u
#define HN_NVM_SETS_MAX          32u
#define HN_CMB_BYTES             0x8000u
#define HN_MAX_XFER_BYTES        0x40000u
#define HN_BUF_BYTES             0x10000u

/* BAR0 MAP */

#define HN_BAR0_CAP              0x00000u
#define HN_BAR0_VS               0x00008u
#define HN_BAR0_INTMS            0x0000Cu
#define HN_BAR0_INTMC            0x00010u
#define HN_BAR0_CC               0x00014u
#define HN_BAR0_CSTS             0x0001Cu
#define HN_BAR0_NSSR             0x00020u
#define HN_BAR0_AQA              0x00024u
#define HN_BAR0_ASQ              0x00028u
#define HN_BAR0_ACQ              0x00030u
#define HN_BAR0_CMBLOC           0x00038u
#define HN_BAR0_CMBSZ            0x0003Cu
#define HN_BAR0_CMBMSC           0x00050u
#define HN_BAR0_CMBSTS           0x00058u
#define HN_BAR0_CRTO             0x00068u
#define HN_BAR0_DOORBELL         0x01000u
#define HN_BAR0_MSIX_TABLE       0x08000u
#define HN_BAR0_MSIX_PBA         0x0C000u
#define HN_BAR0_CMB              0x10000u
#define HN_BAR0_SIZE             0x40000u

/* Doorbell stride is 4 << CAP.DSTRD bytes. */
#define HN_SQ_TAIL_DB(qid, dstrd) \
  (HN_BAR0_DOORBELL + ((2u * (uint32_t)(qid)) << (2u + (uint32_t)(dstrd))))
#define HN_CQ_HEAD_DB(qid, dstrd) \
  (HN_BAR0_DOORBELL + ((2u * (uint32_t)(qid) + 1u) << (2u + (uint32_t)(dstrd))))

#define HN_MSIX_ENTRY(vector)    (HN_BAR0_MSIX_TABLE + 16u * (uint32_t)(vector))
#define HN_MSIX_ADDR_LO          0x0u
#define HN_MSIX_ADDR_HI          0x4u
#define HN_MSIX_DATA             0x8u
#define HN_MSIX_CTRL             0xCu
#define HN_MSIX_CTRL_MASK        0x1u
#define HN_MSIX_PBA_QWORD(vector) (HN_BAR0_MSIX_PBA + 8u * ((uint32_t)(vector) / 64u))
#define HN_MSIX_PBA_BIT(vector)  ((uint32_t)(vector) % 64u)

/* CAP */

#define HN_CAP_MQES_SHIFT        0u
#define HN_CAP_MQES_MASK         0xFFFFull
#define HN_CAP_CQR_SHIFT         16u
#define HN_CAP_CQR_MASK          0x1ull
#define HN_CAP_AMS_SHIFT         17u
#define HN_CAP_AMS_MASK          0x3ull
#define HN_CAP_AMS_WRR_URGENT    0x1ull
#define HN_CAP_TO_SHIFT          24u
#define HN_CAP_TO_MASK           0xFFull
#define HN_CAP_DSTRD_SHIFT       32u
#define HN_CAP_DSTRD_MASK        0xFull
#define HN_CAP_NSSRS_SHIFT       36u
#define HN_CAP_NSSRS_MASK        0x1ull
#define HN_CAP_CSS_SHIFT         37u
#define HN_CAP_CSS_MASK          0xFFull
#define HN_CAP_CSS_NVM           0x01ull
#define HN_CAP_BPS_SHIFT         45u
#define HN_CAP_BPS_MASK          0x1ull
#define HN_CAP_CPS_SHIFT         46u
#define HN_CAP_CPS_MASK          0x3ull
#define HN_CAP_MPSMIN_SHIFT      48u
#define HN_CAP_MPSMIN_MASK       0xFull
#define HN_CAP_MPSMAX_SHIFT      52u
#define HN_CAP_MPSMAX_MASK       0xFull
#define HN_CAP_PMRS_SHIFT        56u
#define HN_CAP_PMRS_MASK         0x1ull
#define HN_CAP_CMBS_SHIFT        57u
#define HN_CAP_CMBS_MASK         0x1ull
#define HN_CAP_NSSS_SHIFT        58u
#define HN_CAP_NSSS_MASK         0x1ull
#define HN_CAP_CRWMS_SHIFT       59u
#define HN_CAP_CRWMS_MASK        0x1ull
#define HN_CAP_CRIMS_SHIFT       60u
#define HN_CAP_CRIMS_MASK        0x1ull

#define HN_VS_VALUE              0x00020200u
#define HN_CAP_TO_VALUE          0x1Eu
#define HN_CAP_MPSMAX_VALUE      4u

/* CC */

#define HN_CC_EN_SHIFT           0u
#define HN_CC_EN_MASK            0x1u
#define HN_CC_CSS_SHIFT          4u
#define HN_CC_CSS_MASK           0x7u
#define HN_CC_MPS_SHIFT          7u
#define HN_CC_MPS_MASK           0xFu
#define HN_CC_AMS_SHIFT          11u
#define HN_CC_AMS_MASK           0x7u
#define HN_CC_AMS_RR             0x0u
#define HN_CC_AMS_WRR_URGENT     0x1u
#define HN_CC_SHN_SHIFT          14u
#define HN_CC_SHN_MASK           0x3u
#define HN_CC_SHN_NONE           0x0u
#define HN_CC_SHN_NORMAL         0x1u
#define HN_CC_SHN_ABRUPT         0x2u
#define HN_CC_IOSQES_SHIFT       16u
#define HN_CC_IOSQES_MASK        0xFu
#define HN_CC_IOCQES_SHIFT       20u
#define HN_CC_IOCQES_MASK        0xFu
#define HN_CC_CRIME_SHIFT        24u
#define HN_CC_CRIME_MASK         0x1u

/* CSTS */

#define HN_CSTS_RDY_SHIFT        0u
#define HN_CSTS_RDY_MASK         0x1u
#define HN_CSTS_CFS_SHIFT        1u
#define HN_CSTS_CFS_MASK         0x1u
#define HN_CSTS_SHST_SHIFT       2u
#define HN_CSTS_SHST_MASK        0x3u
#define HN_CSTS_SHST_NORMAL      0x0u
#define HN_CSTS_SHST_OCCURRING   0x1u
#define HN_CSTS_SHST_COMPLETE    0x2u
#define HN_CSTS_NSSRO_SHIFT      4u
#define HN_CSTS_NSSRO_MASK       0x1u
#define HN_CSTS_PP_SHIFT         5u
#define HN_CSTS_PP_MASK          0x1u
#define HN_CSTS_ST_SHIFT         6u
#define HN_CSTS_ST_MASK          0x1u

/* AQA, ASQ, ACQ */

#define HN_AQA_ASQS_SHIFT        0u
#define HN_AQA_ASQS_MASK         0xFFFu
#define HN_AQA_ACQS_SHIFT        16u
#define HN_AQA_ACQS_MASK         0xFFFu
#define HN_ASQ_ASQB_MASK         0xFFFFFFFFFFFFF000ull
#define HN_ACQ_ACQB_MASK         0xFFFFFFFFFFFFF000ull

/* CMB */

#define HN_CMBLOC_BIR_SHIFT      0u
#define HN_CMBLOC_BIR_MASK       0x7u
#define HN_CMBLOC_CQMMS_SHIFT    3u
#define HN_CMBLOC_CQPDS_SHIFT    4u
#define HN_CMBLOC_CDPMLS_SHIFT   5u
#define HN_CMBLOC_CDPCILS_SHIFT  6u
#define HN_CMBLOC_CDMMMS_SHIFT   7u
#define HN_CMBLOC_CQDA_SHIFT     8u
#define HN_CMBLOC_OFST_SHIFT     12u
#define HN_CMBLOC_OFST_MASK      0xFFFFFu
#define HN_CMBLOC_VALUE          0x00010000u

#define HN_CMBSZ_SQS_SHIFT       0u
#define HN_CMBSZ_CQS_SHIFT       1u
#define HN_CMBSZ_LISTS_SHIFT     2u
#define HN_CMBSZ_RDS_SHIFT       3u
#define HN_CMBSZ_WDS_SHIFT       4u
#define HN_CMBSZ_SZU_SHIFT       8u
#define HN_CMBSZ_SZU_MASK        0xFu
#define HN_CMBSZ_SZ_SHIFT        12u
#define HN_CMBSZ_SZ_MASK         0xFFFFFu
#define HN_CMBSZ_VALUE           0x00008003u

#define HN_CMBMSC_CRE            0x1ull
#define HN_CMBMSC_CMSE           0x2ull
#define HN_CMBMSC_CBA_MASK       0xFFFFFFFFFFFFF000ull
#define HN_CMBSTS_CBAI           0x1u

#define HN_CRTO_CRWMT_SHIFT      0u
#define HN_CRTO_CRWMT_MASK       0xFFFFu
#define HN_CRTO_CRIMT_SHIFT      16u
#define HN_CRTO_CRIMT_MASK       0xFFFFu

/* FIRMWARE APB MAP */

#define HN_APB_ID                0x000u
#define HN_APB_IRQ_STATUS        0x004u
#define HN_APB_IRQ_ENABLE        0x008u
#define HN_APB_MBX_STATUS        0x010u
#define HN_APB_MBX_POP           0x014u
#define HN_APB_MBX_TAG           0x018u
#define HN_APB_MBX_SQE           0x040u
#define HN_APB_RSP_KIND          0x080u
#define HN_APB_RSP_TAG           0x084u
#define HN_APB_RSP_DW0           0x088u
#define HN_APB_RSP_DW1           0x08Cu
#define HN_APB_RSP_STATUS        0x090u
#define HN_APB_RSP_TOTAL         0x094u
#define HN_APB_RSP_OFFSET        0x098u
#define HN_APB_RSP_LENGTH        0x09Cu
#define HN_APB_RSP_BUF           0x0A0u
#define HN_APB_RSP_REQID         0x0A4u
#define HN_APB_DONE_STATUS       0x0C0u
#define HN_APB_DONE_POP          0x0C4u
#define HN_APB_ARB               0x100u
#define HN_APB_COALESCE          0x104u
#define HN_APB_TIMER_PRESCALE    0x108u
#define HN_APB_NVM_SETS          0x10Cu
#define HN_APB_VEC_CD            0x110u
#define HN_APB_EVT_STATUS        0x200u
#define HN_APB_EVT_CODE          0x204u
#define HN_APB_EVT_ARG           0x208u
#define HN_APB_EVT_POP           0x20Cu
#define HN_APB_RST_STATUS        0x300u
#define HN_APB_RST_ACK           0x304u
#define HN_APB_NS_FMT            0x400u
#define HN_APB_PART_QUEUES       0x4E0u
#define HN_APB_PART_VECTORS      0x4E4u
#define HN_APB_PART_LIMIT        0x4E8u
#define HN_APB_PART_COMMIT       0x4ECu
#define HN_APB_PART_ENTRY        0x500u
#define HN_APB_FN_ARB            0x800u
#define HN_APB_FN_COALESCE       0x880u

#define HN_APB_MBX_SQE_DW(i)     (HN_APB_MBX_SQE + 4u * (uint32_t)(i))

/* Namespace format of NSID 1 to 32, enterprise build only */
#define HN_NS_FMT_COUNT          32u
#define HN_APB_NS_FMT_NSID(nsid) (HN_APB_NS_FMT + 4u * ((uint32_t)(nsid) - 1u))

/* Per-function registers, enterprise build only */
#define HN_APB_PART_ENTRY_FN(fn) (HN_APB_PART_ENTRY + 0x10u * (uint32_t)(fn))
#define HN_PART_ENTRY_QUEUES     0x0u
#define HN_PART_ENTRY_VECTORS    0x4u
#define HN_PART_ENTRY_LIMIT      0x8u
#define HN_PART_ENTRY_STATUS     0xCu
#define HN_APB_FN_ARB_FN(fn)     (HN_APB_FN_ARB + 4u * (uint32_t)(fn))
#define HN_APB_FN_COALESCE_FN(fn) (HN_APB_FN_COALESCE + 4u * (uint32_t)(fn))

/* APB FIELDS */

#define HN_ID_MAGIC_SHIFT        16u
#define HN_ID_MAGIC_MASK         0xFFFFu
#define HN_ID_MAGIC              0x484Eu
#define HN_ID_ENTERPRISE         0x1u
#define HN_ID_FUNCTIONS_SHIFT    8u
#define HN_ID_FUNCTIONS_MASK     0x1Fu  /* number of functions minus one */

#define HN_IRQ_MBX               0x1u
#define HN_IRQ_DONE              0x2u
#define HN_IRQ_EVT               0x4u
#define HN_IRQ_RST               0x8u

#define HN_MBX_COUNT_MASK        0xFu

#define HN_TAG_SHIFT             0u
#define HN_TAG_MASK              0xFFFFu
#define HN_GEN_SHIFT             16u
#define HN_GEN_MASK              0xFu
#define HN_MBX_SQID_SHIFT        20u
#define HN_MBX_SQID_MASK         0x7Fu
#define HN_MBX_FN_SHIFT          27u
#define HN_MBX_FN_MASK           0x1Fu

#define HN_RSP_KIND_DATA         0x0u
#define HN_RSP_KIND_COMPLETE     0x1u

#define HN_STATUS_SC_SHIFT       0u
#define HN_STATUS_SC_MASK        0xFFu
#define HN_STATUS_SCT_SHIFT      8u
#define HN_STATUS_SCT_MASK       0x7u
#define HN_STATUS_CRD_SHIFT      11u
#define HN_STATUS_CRD_MASK       0x3u
#define HN_STATUS_MORE           (1u << 13)
#define HN_STATUS_DNR            (1u << 14)

#define HN_XFER_LEN_MASK         0x7FFFFu
#define HN_BUF_ADDR_MASK         0xFFFFu
#define HN_REQID_MASK            0xFFu

#define HN_DONE_REQID_SHIFT      0u
#define HN_DONE_REQID_MASK       0xFFu
#define HN_DONE_STATUS_SHIFT     8u
#define HN_DONE_STATUS_MASK      0x3u
#define HN_DONE_GEN_SHIFT        12u
#define HN_DONE_GEN_MASK         0xFu
#define HN_DONE_TAG_SHIFT        16u
#define HN_DONE_TAG_MASK         0x7FFu
#define HN_DONE_VALID            (1u << 31)

#define HN_DONE_OK               0x0u
#define HN_DONE_XFER_ERR         0x1u
#define HN_DONE_ABORTED          0x2u
#define HN_DONE_REJECT           0x3u

#define HN_ARB_AB_SHIFT          0u
#define HN_ARB_AB_MASK           0x7u
#define HN_ARB_LPW_SHIFT         8u
#define HN_ARB_MPW_SHIFT         16u
#define HN_ARB_HPW_SHIFT         24u
#define HN_ARB_WEIGHT_MASK       0xFFu

#define HN_COALESCE_THR_SHIFT    0u
#define HN_COALESCE_THR_MASK     0xFFu
#define HN_COALESCE_TIME_SHIFT   8u
#define HN_COALESCE_TIME_MASK    0xFFu

#define HN_TIMER_PRESCALE_MASK   0xFFFFu
#define HN_TIMER_PRESCALE_RESET  53300u

#define HN_NVM_SETS_MASK         0x3Fu

#define HN_VEC_CD_VECTOR_MASK    0xFFFFu
#define HN_VEC_CD_DISABLE        (1u << 16)

#define HN_EVT_COUNT_MASK        0x1Fu
#define HN_EVT_OVERFLOW          (1u << 31)
#define HN_EVT_POP_CLEAR_OVERFLOW (1u << 31)
#define HN_EVT_CODE_MASK         0xFFu
#define HN_EVT_FN_SHIFT          16u
#define HN_EVT_FN_MASK           0x1Fu

#define HN_RST_PENDING           0x1u
#define HN_RST_WHOLE_BLOCK       0x2u
#define HN_RST_FLR               0x4u
#define HN_RST_FN_SHIFT          16u
#define HN_RST_FN_MASK           0x1Fu

#define HN_PART_FIRST_SHIFT      0u
#define HN_PART_FIRST_MASK       0x3FFu
#define HN_PART_COUNT_SHIFT      16u
#define HN_PART_COUNT_MASK       0x3FFu
#define HN_PART_LIMIT_MASK       0xFFFu
#define HN_PART_COMMIT_FN_MASK   0x1Fu
#define HN_PART_STATUS_ENABLED   0x1u
#define HN_PART_STATUS_IN_RESET  0x2u
#define HN_PART_STATUS_INIT_BUSY 0x4u

#define HN_NS_FMT_VALID          0x1u
#define HN_NS_FMT_LBADS_SHIFT    1u
#define HN_NS_FMT_LBADS_MASK     0x3u
#define HN_NS_FMT_LBADS_512      0x0u
#define HN_NS_FMT_LBADS_1K       0x1u
#define HN_NS_FMT_LBADS_2K       0x2u
#define HN_NS_FMT_LBADS_4K       0x3u
#define HN_NS_FMT_MS_SHIFT       4u
#define HN_NS_FMT_MS_MASK        0x1Fu
#define HN_NS_FMT_MS_MAX         16u
#define HN_NS_FMT_PIT_SHIFT      12u
#define HN_NS_FMT_PIT_MASK       0x3u
#define HN_NS_FMT_PIT_NONE       0x0u
#define HN_NS_FMT_PIT_TYPE1      0x1u
#define HN_NS_FMT_PIT_TYPE2      0x2u
#define HN_NS_FMT_PIT_TYPE3      0x3u
#define HN_NS_FMT_PIF_FIRST      (1u << 16)
#define HN_NS_FMT_EXT            (1u << 17)

/* EVENTS */

#define HN_EVT_BAD_DOORBELL      0x01u
#define HN_EVT_STALE_GEN         0x02u
#define HN_EVT_PROTOCOL          0x03u
#define HN_EVT_FATAL_AXI         0x04u
#define HN_EVT_BAD_ENABLE        0x05u
#define HN_EVT_CMB_ERROR         0x06u

#define HN_EVT_DB_VALUE_MASK     0xFFFFu
#define HN_EVT_DB_QID_SHIFT      16u
#define HN_EVT_DB_QID_MASK       0xFFFu
#define HN_EVT_DB_CAUSE_SHIFT    28u
#define HN_EVT_DB_CAUSE_MASK     0x3u
#define HN_EVT_DB_MISSING        0x0u
#define HN_EVT_DB_TOO_LARGE      0x1u
#define HN_EVT_DB_BEYOND_TAIL    0x2u
#define HN_EVT_DB_IS_CQ          (1u << 31)

#define HN_EVT_REQ_TAG_MASK      0xFFFFu
#define HN_EVT_REQ_GEN_SHIFT     16u
#define HN_EVT_REQ_GEN_MASK      0xFu
#define HN_EVT_REQ_COMPLETE      (1u << 20)
#define HN_EVT_REQ_FW            (1u << 22)
#define HN_EVT_PROTO_CAUSE_SHIFT 24u
#define HN_EVT_PROTO_CAUSE_MASK  0xFu
#define HN_EVT_PROTO_NOT_HELD    0x1u
#define HN_EVT_PROTO_AFTER_CPL   0x2u
#define HN_EVT_PROTO_SECOND_CPL  0x3u
#define HN_EVT_PROTO_RANGE       0x4u
#define HN_EVT_PROTO_TOTAL       0x5u
#define HN_EVT_PROTO_NO_DATA     0x6u
#define HN_EVT_PROTO_BAD_KIND    0x7u

#define HN_EVT_AXI_UNIT_MASK     0x3u
#define HN_EVT_AXI_FETCH         0x0u
#define HN_EVT_AXI_CPL           0x1u
#define HN_EVT_AXI_PAGE_WALK     0x2u
#define HN_EVT_AXI_RESP_SHIFT    8u
#define HN_EVT_AXI_RESP_MASK     0x3u
#define HN_EVT_AXI_SLVERR        0x2u
#define HN_EVT_AXI_DECERR        0x3u

#define HN_EVT_ENABLE_MPS        0x01u
#define HN_EVT_ENABLE_CSS        0x02u
#define HN_EVT_ENABLE_AMS        0x04u
#define HN_EVT_ENABLE_ASQS       0x08u
#define HN_EVT_ENABLE_ACQS       0x10u
#define HN_EVT_ENABLE_PARTITION  0x20u

#define HN_EVT_CMB_OFFSET_MASK   0x7FFFu

#endif
