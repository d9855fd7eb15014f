#ifndef HAL_REGS_H
#define HAL_REGS_H

/* fields are named by a _SHIFT and a _WIDTH macro of the same prefix */
#define HAL_FIELD_MASK(field) \
  ((((1ull << field##_WIDTH) - 1ull)) << field##_SHIFT)
#define HAL_FIELD_GET(value, field) \
  (((unsigned long long)(value) & HAL_FIELD_MASK(field)) >> field##_SHIFT)
#define HAL_FIELD_PUT(field, value) \
  (((unsigned long long)(value) << field##_SHIFT) & HAL_FIELD_MASK(field))

/* resources */
#define HAL_NUM_FN            16u
#define HAL_NUM_POOL_QUEUES   256u
#define HAL_NUM_VECTORS       272u
#define HAL_NUM_TAGS          1024u
#define HAL_NUM_NS            16u
#define HAL_NUM_PS            32u

/* BAR0 window: address bits 17:14 select the function */
#define HAL_BAR_ADDR_BITS     18u
#define HAL_BAR_FN_SHIFT      14u
#define HAL_BAR_FN_SIZE       (1u << HAL_BAR_FN_SHIFT)
#define HAL_BAR_ADDR(fn, offset) \
  (((unsigned)(fn) << HAL_BAR_FN_SHIFT) | (unsigned)(offset))

/* controller registers */
#define HAL_REG_CAP_LO        0x0000u
#define HAL_REG_CAP_HI        0x0004u
#define HAL_REG_VS            0x0008u
#define HAL_REG_INTMS         0x000Cu
#define HAL_REG_INTMC         0x0010u
#define HAL_REG_CC            0x0014u
#define HAL_REG_CSTS          0x001Cu
#define HAL_REG_NSSR          0x0020u
#define HAL_REG_AQA           0x0024u
#define HAL_REG_ASQ_LO        0x0028u
#define HAL_REG_ASQ_HI        0x002Cu
#define HAL_REG_ACQ_LO        0x0030u
#define HAL_REG_ACQ_HI        0x0034u

/* CAP, as one 64-bit value */
#define HAL_CAP_MQES_SHIFT    0u
#define HAL_CAP_MQES_WIDTH    16u
#define HAL_CAP_CQR_SHIFT     16u
#define HAL_CAP_CQR_WIDTH     1u
#define HAL_CAP_AMS_SHIFT     17u
#define HAL_CAP_AMS_WIDTH     2u
#define HAL_CAP_TO_SHIFT      24u
#define HAL_CAP_TO_WIDTH      8u
#define HAL_CAP_DSTRD_SHIFT   32u
#define HAL_CAP_DSTRD_WIDTH   4u
#define HAL_CAP_NSSRS_SHIFT   36u
#define HAL_CAP_NSSRS_WIDTH   1u
#define HAL_CAP_CSS_SHIFT     37u
#define HAL_CAP_CSS_WIDTH     8u
#define HAL_CAP_BPS_SHIFT     45u
#define HAL_CAP_BPS_WIDTH     1u
#define HAL_CAP_MPSMIN_SHIFT  48u
#define HAL_CAP_MPSMIN_WIDTH  4u
#define HAL_CAP_MPSMAX_SHIFT  52u
#define HAL_CAP_MPSMAX_WIDTH  4u

#define HAL_CAP_MQES_VALUE    4095u
#define HAL_CAP_CQR_VALUE     1u
#define HAL_CAP_AMS_VALUE     0x1u
#define HAL_CAP_TO_VALUE      20u
#define HAL_CAP_DSTRD_VALUE   0u
#define HAL_CAP_NSSRS_VALUE   0u
#define HAL_CAP_CSS_VALUE     0x01u
#define HAL_CAP_BPS_VALUE     0u
#define HAL_CAP_MPSMIN_VALUE  0u
#define HAL_CAP_MPSMAX_VALUE  4u

#define HAL_VS_VALUE          0x00020000u

/* CC */
#define HAL_CC_EN_SHIFT       0u
#define HAL_CC_EN_WIDTH       1u
#define HAL_CC_CSS_SHIFT      4u
#define HAL_CC_CSS_WIDTH      3u
#define HAL_CC_MPS_SHIFT      7u
#define HAL_CC_MPS_WIDTH      4u
#define HAL_CC_AMS_SHIFT      11u
#define HAL_CC_AMS_WIDTH      3u
#define HAL_CC_SHN_SHIFT      14u
#define HAL_CC_SHN_WIDTH      2u
#define HAL_CC_IOSQES_SHIFT   16u
#define HAL_CC_IOSQES_WIDTH   4u
#define HAL_CC_IOCQES_SHIFT   20u
#define HAL_CC_IOCQES_WIDTH   4u

#define HAL_AMS_RR            0u
#define HAL_AMS_WRR_URGENT    1u

#define HAL_SHN_NONE          0u
#define HAL_SHN_NORMAL        1u
#define HAL_SHN_ABRUPT        2u

/* CSTS */
#define HAL_CSTS_RDY_SHIFT    0u
#define HAL_CSTS_RDY_WIDTH    1u
#define HAL_CSTS_CFS_SHIFT    1u
#define HAL_CSTS_CFS_WIDTH    1u
#define HAL_CSTS_SHST_SHIFT   2u
#define HAL_CSTS_SHST_WIDTH   2u
#define HAL_CSTS_NSSRO_SHIFT  4u
#define HAL_CSTS_NSSRO_WIDTH  1u
#define HAL_CSTS_PP_SHIFT     5u
#define HAL_CSTS_PP_WIDTH     1u

#define HAL_SHST_NORMAL       0u
#define HAL_SHST_OCCURRING    1u
#define HAL_SHST_COMPLETE     2u

/* AQA, zero-based sizes; ASQ and ACQ hold 4 KiB aligned bases */
#define HAL_AQA_ASQS_SHIFT    0u
#define HAL_AQA_ASQS_WIDTH    12u
#define HAL_AQA_ACQS_SHIFT    16u
#define HAL_AQA_ACQS_WIDTH    12u
#define HAL_AQ_BASE_SHIFT     12u

/* doorbells: SQ q tail at index 2q, CQ q head at index 2q + 1 */
#define HAL_DB_BASE           0x1000u
#define HAL_DB_END            0x1FFFu
#define HAL_DB_STRIDE         (4u << HAL_CAP_DSTRD_VALUE)
#define HAL_DB_SQ_TAIL(qid)   (HAL_DB_BASE + (2u * (unsigned)(qid)) * HAL_DB_STRIDE)
#define HAL_DB_CQ_HEAD(qid)   (HAL_DB_BASE + (2u * (unsigned)(qid) + 1u) * HAL_DB_STRIDE)
#define HAL_DB_VALUE_SHIFT    0u
#define HAL_DB_VALUE_WIDTH    16u

/* MSI-X table and PBA */
#define HAL_MSIX_TABLE_BASE   0x2000u
#define HAL_MSIX_TABLE_END    0x37FFu
#define HAL_MSIX_ENTRY_SIZE   16u
#define HAL_MSIX_ADDR_LO      0x0u
#define HAL_MSIX_ADDR_HI      0x4u
#define HAL_MSIX_DATA         0x8u
#define HAL_MSIX_VECTOR_CTRL  0xCu
#define HAL_MSIX_MASK_SHIFT   0u
#define HAL_MSIX_MASK_WIDTH   1u
#define HAL_MSIX_ENTRY(vector) \
  (HAL_MSIX_TABLE_BASE + (unsigned)(vector) * HAL_MSIX_ENTRY_SIZE)
#define HAL_MSIX_PBA_BASE     0x3800u
#define HAL_MSIX_PBA_END      0x3FFFu
#define HAL_MSIX_PBA_WORD(vector) \
  (HAL_MSIX_PBA_BASE + ((unsigned)(vector) / 32u) * 4u)

/* firmware port: global registers */
#define HAL_FW_ID             0x0000u
#define HAL_FW_IRQ_ENABLE     0x0004u
#define HAL_FW_IRQ_STATUS     0x0008u
#define HAL_FW_CFG_ERROR      0x000Cu
#define HAL_FW_US_PRESCALE    0x0010u
#define HAL_FW_VWC_PRESENT    0x0014u
#define HAL_FW_THROTTLE       0x0018u
#define HAL_FW_NPSS           0x001Cu
#define HAL_FW_TAGS_READY     0x0020u
#define HAL_FW_PS_BASE        0x0700u
#define HAL_FW_PS(ps)         (HAL_FW_PS_BASE + 4u * (unsigned)(ps))

#define HAL_FW_ID_VALUE       0x48414C01u

/* FW_IRQ_ENABLE and FW_IRQ_STATUS */
#define HAL_FW_IRQ_MBX_SHIFT  0u
#define HAL_FW_IRQ_MBX_WIDTH  1u
#define HAL_FW_IRQ_EVT_SHIFT  1u
#define HAL_FW_IRQ_EVT_WIDTH  1u

/* FW_CFG_ERROR, one bit per reason a write was rejected */
#define HAL_FW_CFG_ERROR_OVERLAP_SHIFT    0u
#define HAL_FW_CFG_ERROR_OVERLAP_WIDTH    1u
#define HAL_FW_CFG_ERROR_POOL_SHIFT       1u
#define HAL_FW_CFG_ERROR_POOL_WIDTH       1u
#define HAL_FW_CFG_ERROR_ENABLED_SHIFT    2u
#define HAL_FW_CFG_ERROR_ENABLED_WIDTH    1u
#define HAL_FW_CFG_ERROR_TAG_SUM_SHIFT    3u
#define HAL_FW_CFG_ERROR_TAG_SUM_WIDTH    1u
#define HAL_FW_CFG_ERROR_TAG_ORDER_SHIFT  4u
#define HAL_FW_CFG_ERROR_TAG_ORDER_WIDTH  1u
#define HAL_FW_CFG_ERROR_SEG_SUM_SHIFT    5u
#define HAL_FW_CFG_ERROR_SEG_SUM_WIDTH    1u
#define HAL_FW_CFG_ERROR_SEG_ORDER_SHIFT  6u
#define HAL_FW_CFG_ERROR_SEG_ORDER_WIDTH  1u
#define HAL_FW_CFG_ERROR_CPL_TAG_SHIFT    7u
#define HAL_FW_CFG_ERROR_CPL_TAG_WIDTH    1u
#define HAL_FW_CFG_ERROR_FDP_SHIFT        8u
#define HAL_FW_CFG_ERROR_FDP_WIDTH        1u
#define HAL_FW_CFG_ERROR_HMB_SHIFT        9u
#define HAL_FW_CFG_ERROR_HMB_WIDTH        1u
#define HAL_FW_CFG_ERROR_NS_FORMAT_SHIFT  10u
#define HAL_FW_CFG_ERROR_NS_FORMAT_WIDTH  1u

#define HAL_FW_US_PRESCALE_VALUE_SHIFT    0u
#define HAL_FW_US_PRESCALE_VALUE_WIDTH    16u
#define HAL_FW_US_PRESCALE_RESET          359u
#define HAL_FW_VWC_PRESENT_BIT_SHIFT      0u
#define HAL_FW_VWC_PRESENT_BIT_WIDTH      1u
#define HAL_FW_THROTTLE_STAGE1_SHIFT      0u
#define HAL_FW_THROTTLE_STAGE1_WIDTH      8u
#define HAL_FW_THROTTLE_STAGE2_SHIFT      8u
#define HAL_FW_THROTTLE_STAGE2_WIDTH      8u
#define HAL_FW_NPSS_VALUE_SHIFT           0u
#define HAL_FW_NPSS_VALUE_WIDTH           5u
#define HAL_FW_TAGS_READY_BIT_SHIFT       0u
#define HAL_FW_TAGS_READY_BIT_WIDTH       1u
#define HAL_FW_PS_NON_OPERATIONAL_SHIFT   0u
#define HAL_FW_PS_NON_OPERATIONAL_WIDTH   1u

/* firmware port: per-function registers */
#define HAL_FW_FN_BASE        0x0100u
#define HAL_FW_FN_STRIDE      0x40u
#define HAL_FW_FN(fn, reg) \
  (HAL_FW_FN_BASE + HAL_FW_FN_STRIDE * (unsigned)(fn) + (unsigned)(reg))
#define HAL_FW_FN_SQ_GRANT    0x00u
#define HAL_FW_FN_CQ_GRANT    0x04u
#define HAL_FW_FN_VEC_GRANT   0x08u
#define HAL_FW_FN_TAG_QUOTA   0x0Cu
#define HAL_FW_FN_SEG_QUOTA   0x10u
#define HAL_FW_FN_WEIGHT      0x14u
#define HAL_FW_FN_NS_ATTACH   0x18u
#define HAL_FW_FN_RD_LIMIT    0x1Cu
#define HAL_FW_FN_SHN_ACK     0x20u
#define HAL_FW_FN_STATUS      0x24u

#define HAL_FW_GRANT_QUEUE_BASE_SHIFT     0u
#define HAL_FW_GRANT_QUEUE_BASE_WIDTH     8u
#define HAL_FW_GRANT_VEC_BASE_SHIFT       0u
#define HAL_FW_GRANT_VEC_BASE_WIDTH       9u
#define HAL_FW_GRANT_COUNT_SHIFT          16u
#define HAL_FW_GRANT_COUNT_WIDTH          9u
#define HAL_FW_TAG_QUOTA_MIN_SHIFT        0u
#define HAL_FW_TAG_QUOTA_MIN_WIDTH        11u
#define HAL_FW_TAG_QUOTA_MAX_SHIFT        16u
#define HAL_FW_TAG_QUOTA_MAX_WIDTH        11u
#define HAL_FW_SEG_QUOTA_MIN_SHIFT        0u
#define HAL_FW_SEG_QUOTA_MIN_WIDTH        7u
#define HAL_FW_SEG_QUOTA_MAX_SHIFT        16u
#define HAL_FW_SEG_QUOTA_MAX_WIDTH        7u
#define HAL_FW_WEIGHT_VALUE_SHIFT         0u
#define HAL_FW_WEIGHT_VALUE_WIDTH         8u
#define HAL_FW_RD_LIMIT_VALUE_SHIFT       0u
#define HAL_FW_RD_LIMIT_VALUE_WIDTH       12u
#define HAL_FW_RD_LIMIT_UNIT              512u

#define HAL_FW_STATUS_EN_SHIFT            0u
#define HAL_FW_STATUS_EN_WIDTH            1u
#define HAL_FW_STATUS_RDY_SHIFT           1u
#define HAL_FW_STATUS_RDY_WIDTH           1u
#define HAL_FW_STATUS_CFS_SHIFT           2u
#define HAL_FW_STATUS_CFS_WIDTH           1u
#define HAL_FW_STATUS_SHST_SHIFT          3u
#define HAL_FW_STATUS_SHST_WIDTH          2u
#define HAL_FW_STATUS_QUIESCE_SHIFT       5u
#define HAL_FW_STATUS_QUIESCE_WIDTH       1u

/* firmware port: namespace n + 1 */
#define HAL_FW_NS_BASE        0x0600u
#define HAL_FW_NS_STRIDE      0x10u
#define HAL_FW_NS(index, reg) \
  (HAL_FW_NS_BASE + HAL_FW_NS_STRIDE * (unsigned)(index) + (unsigned)(reg))
#define HAL_FW_NS_NSZE_LO     0x00u
#define HAL_FW_NS_NSZE_HI     0x04u
#define HAL_FW_NS_FORMAT      0x08u
#define HAL_FW_NS_LBADS_SHIFT 0u
#define HAL_FW_NS_LBADS_WIDTH 4u
#define HAL_FW_NS_META_SHIFT  4u
#define HAL_FW_NS_META_WIDTH  1u
#define HAL_FW_NS_PI_SHIFT    8u
#define HAL_FW_NS_PI_WIDTH    2u
#define HAL_FW_NS_VALID_SHIFT 31u
#define HAL_FW_NS_VALID_WIDTH 1u

/* firmware port: features, values in CDW11 format */
#define HAL_FW_FEAT_BASE      0x0800u
#define HAL_FW_FEAT_END       0x0FFFu
#define HAL_FW_FEAT_FN_STRIDE 0x40u
#define HAL_FW_FEAT(fn, reg) \
  (HAL_FW_FEAT_BASE + HAL_FW_FEAT_FN_STRIDE * (unsigned)(fn) + (unsigned)(reg))
#define HAL_FW_FEAT_ARB_DEFAULT   0x00u
#define HAL_FW_FEAT_ARB_SAVED     0x04u
#define HAL_FW_FEAT_PM_DEFAULT    0x08u
#define HAL_FW_FEAT_PM_SAVED      0x0Cu
#define HAL_FW_FEAT_VWC_DEFAULT   0x10u
#define HAL_FW_FEAT_VWC_SAVED     0x14u
#define HAL_FW_FEAT_IC_DEFAULT    0x18u
#define HAL_FW_FEAT_IC_SAVED      0x1Cu
#define HAL_FW_FEAT_IVC_DEFAULT   0x20u
#define HAL_FW_FEAT_APST_DEFAULT  0x24u
#define HAL_FW_FEAT_APST_SAVED    0x28u
#define HAL_FW_FEAT_HCTM_DEFAULT  0x2Cu
#define HAL_FW_FEAT_HCTM_SAVED    0x30u
#define HAL_FW_FEAT_SAVED_VALID   0x34u
#define HAL_FW_FEAT_VWC_CURRENT   0x38u
#define HAL_FW_FEAT_IVC_CD_SHIFT  16u
#define HAL_FW_FEAT_IVC_CD_WIDTH  1u
#define HAL_FW_FEAT_SAVED_BIT(fid) (1u << (unsigned)(fid))

#define HAL_FW_FEAT_IVC_SAVED_BASE       0x0C00u
#define HAL_FW_FEAT_IVC_SAVED(vector) \
  (HAL_FW_FEAT_IVC_SAVED_BASE + ((unsigned)(vector) / 32u) * 4u)
#define HAL_FW_FEAT_IVC_SAVED_VALID_BASE 0x0C40u
#define HAL_FW_FEAT_IVC_SAVED_VALID(vector) \
  (HAL_FW_FEAT_IVC_SAVED_VALID_BASE + ((unsigned)(vector) / 32u) * 4u)
#define HAL_FW_FEAT_APST_TABLE_DEFAULT   0x0D00u
#define HAL_FW_FEAT_APST_TABLE_SAVED     0x0E00u
#define HAL_FW_FEAT_APST_TABLE_CURRENT   0x0F00u
#define HAL_APST_ENTRIES                 32u

#define HAL_FID_ARBITRATION       0x01u
#define HAL_FID_POWER_MGMT        0x02u
#define HAL_FID_VWC               0x06u
#define HAL_FID_NUM_QUEUES        0x07u
#define HAL_FID_INT_COALESCING    0x08u
#define HAL_FID_INT_VECTOR_CFG    0x09u
#define HAL_FID_APST              0x0Cu
#define HAL_FID_HMB               0x0Du
#define HAL_FID_HCTM              0x10u

/* firmware port: power and thermal */
#define HAL_FW_PWR_BASE           0x1000u
#define HAL_FW_PWR_END            0x10FFu
#define HAL_FW_PWR_STATE          0x1000u
#define HAL_FW_PWR_THERMAL_STAGE  0x1004u
#define HAL_FW_PWR_TMT1_COUNT     0x1010u
#define HAL_FW_PWR_TMT2_COUNT     0x1014u
#define HAL_FW_PWR_TMT1_TIME      0x1018u
#define HAL_FW_PWR_TMT2_TIME      0x101Cu
#define HAL_FW_PWR_LAST_TEMP      0x1020u

#define HAL_FW_PWR_STATE_DEVICE_SHIFT     0u
#define HAL_FW_PWR_STATE_DEVICE_WIDTH     5u
#define HAL_FW_PWR_STATE_REQUESTED_SHIFT  8u
#define HAL_FW_PWR_STATE_REQUESTED_WIDTH  5u
#define HAL_FW_PWR_STATE_PENDING_SHIFT    16u
#define HAL_FW_PWR_STATE_PENDING_WIDTH    1u
#define HAL_FW_PWR_STATE_IDLE_SHIFT       17u
#define HAL_FW_PWR_STATE_IDLE_WIDTH       1u
#define HAL_FW_PWR_STATE_PICKS_SHIFT      18u
#define HAL_FW_PWR_STATE_PICKS_WIDTH      1u
#define HAL_FW_PWR_STAGE_SHIFT            0u
#define HAL_FW_PWR_STAGE_WIDTH            2u
#define HAL_FW_PWR_TEMP_SHIFT             0u
#define HAL_FW_PWR_TEMP_WIDTH             16u
#define HAL_FW_PWR_TEMP_SEEN_SHIFT        31u
#define HAL_FW_PWR_TEMP_SEEN_WIDTH        1u

/* firmware port: flexible data placement, rows of namespace index + 1 */
#define HAL_FW_FDP_BASE           0x1100u
#define HAL_FW_FDP_END            0x11FFu
#define HAL_FW_FDP_CONFIG         0x1100u
#define HAL_FW_FDP_MAXPIDS        0x1104u
#define HAL_FW_FDP_STAGE_NPH      0x1108u
#define HAL_FW_FDP_STAGE_RUHID    0x110Cu
#define HAL_FW_FDP_COMMIT         0x1110u
#define HAL_FW_FDP_LOST_EVENTS    0x1114u
#define HAL_FW_FDP_ROW_BASE       0x1180u
#define HAL_FW_FDP_ROW_STRIDE     0x8u
#define HAL_FW_FDP_ROW(index, reg) \
  (HAL_FW_FDP_ROW_BASE + HAL_FW_FDP_ROW_STRIDE * (unsigned)(index) + (unsigned)(reg))
#define HAL_FW_FDP_ROW_NPH        0x0u
#define HAL_FW_FDP_ROW_RUHID      0x4u

#define HAL_FW_FDP_ENABLE_SHIFT           0u
#define HAL_FW_FDP_ENABLE_WIDTH           1u
#define HAL_FW_FDP_NRG_SHIFT              8u
#define HAL_FW_FDP_NRG_WIDTH              3u
#define HAL_FW_FDP_RGIF_SHIFT             16u
#define HAL_FW_FDP_RGIF_WIDTH             4u
#define HAL_FW_FDP_MAXPIDS_VALUE_SHIFT    0u
#define HAL_FW_FDP_MAXPIDS_VALUE_WIDTH    16u
#define HAL_FW_FDP_NPH_SHIFT              0u
#define HAL_FW_FDP_NPH_WIDTH              4u
#define HAL_FW_FDP_COMMIT_NS_SHIFT        0u
#define HAL_FW_FDP_COMMIT_NS_WIDTH        4u
#define HAL_FW_FDP_LOST_EVENTS_MAX        0xFFFFFFFFu

/* staged and row RUHIDs: the field of placement handle h sits h strides up */
#define HAL_FW_FDP_RUHID_SHIFT            0u
#define HAL_FW_FDP_RUHID_WIDTH            4u
#define HAL_FW_FDP_RUHID_STRIDE           4u
#define HAL_FW_FDP_RUHID_PUT(handle, ruhid) \
  (HAL_FIELD_PUT(HAL_FW_FDP_RUHID, ruhid) << (HAL_FW_FDP_RUHID_STRIDE * (unsigned)(handle)))

/* placement limits and identifiers: the reclaim group sits in the top RGIF bits */
#define HAL_FDP_GROUPS            4u
#define HAL_FDP_RUHS              16u
#define HAL_FDP_NS_HANDLES        8u
#define HAL_FDP_RGIF_MAX          13u
#define HAL_FDP_PID_BITS          16u
#define HAL_FDP_PID(group, handle, rgif) \
  (((unsigned)(group) << (HAL_FDP_PID_BITS - (unsigned)(rgif))) | (unsigned)(handle))

/* firmware port: host memory buffer */
#define HAL_FW_HMB_BASE           0x1200u
#define HAL_FW_HMB_END            0x12FFu
#define HAL_FW_HMB_MIN            0x1200u
#define HAL_FW_HMB_MINDS          0x1204u
#define HAL_FW_HMB_CONFIG         0x1208u
#define HAL_FW_HMB_RELEASE        0x120Cu
#define HAL_FW_HMB_STATE          0x1210u
#define HAL_FW_HMB_HSIZE          0x1214u
#define HAL_FW_HMB_LIST_LO        0x1218u
#define HAL_FW_HMB_LIST_HI        0x121Cu
#define HAL_FW_HMB_LIST_COUNT     0x1220u

#define HAL_FW_HMB_HMMAXD_SHIFT           0u
#define HAL_FW_HMB_HMMAXD_WIDTH           6u
#define HAL_FW_HMB_HMNAR_SHIFT            8u
#define HAL_FW_HMB_HMNAR_WIDTH            1u
#define HAL_FW_HMB_RELEASE_BIT_SHIFT      0u
#define HAL_FW_HMB_RELEASE_BIT_WIDTH      1u
#define HAL_FW_HMB_ENABLED_SHIFT          0u
#define HAL_FW_HMB_ENABLED_WIDTH          1u
#define HAL_FW_HMB_LOADING_SHIFT          1u
#define HAL_FW_HMB_LOADING_WIDTH          1u
#define HAL_FW_HMB_RELEASE_WAIT_SHIFT     2u
#define HAL_FW_HMB_RELEASE_WAIT_WIDTH     1u
#define HAL_FW_HMB_DRAINING_SHIFT         3u
#define HAL_FW_HMB_DRAINING_WIDTH         1u
#define HAL_FW_HMB_RECORD_SHIFT           4u
#define HAL_FW_HMB_RECORD_WIDTH           1u
#define HAL_FW_HMB_HMNARE_SHIFT           5u
#define HAL_FW_HMB_HMNARE_WIDTH           1u
#define HAL_FW_HMB_CLOSED_SHIFT           6u
#define HAL_FW_HMB_CLOSED_WIDTH           1u
#define HAL_FW_HMB_RETURNED_SHIFT         7u
#define HAL_FW_HMB_RETURNED_WIDTH         1u

/* buffer limits; HMMIN and HMMINDS count 4 KiB units */
#define HAL_HMB_DESCRIPTORS       32u
#define HAL_HMB_DESC_BYTES        16u
#define HAL_HMB_UNIT_BYTES        4096u

/* Set Features 0Dh CDW11 and Get Features 0Dh DW0 */
#define HAL_HMB_EHM_SHIFT                 0u
#define HAL_HMB_EHM_WIDTH                 1u
#define HAL_HMB_MR_SHIFT                  1u
#define HAL_HMB_MR_WIDTH                  1u
#define HAL_HMB_HMNARE_SHIFT              2u
#define HAL_HMB_HMNARE_WIDTH              1u

/* Host Memory Buffer Attributes data, byte offsets */
#define HAL_HMB_ATTR_BYTES        4096u
#define HAL_HMB_ATTR_HSIZE        0u
#define HAL_HMB_ATTR_HMDLAL       4u
#define HAL_HMB_ATTR_HMDLAU       8u
#define HAL_HMB_ATTR_HMDLEC       12u

/* status of a buffer access on the back-end port */
#define HAL_HMB_SUCCESS           0x0u
#define HAL_HMB_DISABLED          0x1u
#define HAL_HMB_OUT_OF_RANGE      0x2u
#define HAL_HMB_RESTRICTED        0x3u
#define HAL_HMB_HOST_ERROR        0x4u
#define HAL_HMB_ABORTED           0x5u

/* RUH Update identifiers as the back end receives them */
#define HAL_RUH_XLATE_RUHID_SHIFT         0u
#define HAL_RUH_XLATE_RUHID_WIDTH         4u
#define HAL_RUH_XLATE_GROUP_SHIFT         4u
#define HAL_RUH_XLATE_GROUP_WIDTH         2u
#define HAL_RUH_XLATE_VALID_SHIFT         15u
#define HAL_RUH_XLATE_VALID_WIDTH         1u

/* Reclaim Unit Handle Status data, byte offsets */
#define HAL_RUHS_NRUHSD           14u
#define HAL_RUHS_HEADER_BYTES     16u
#define HAL_RUHS_DESC_BYTES       32u
#define HAL_RUHS_DESC(k) \
  (HAL_RUHS_HEADER_BYTES + HAL_RUHS_DESC_BYTES * (unsigned)(k))
#define HAL_RUHS_DESC_PID         0u
#define HAL_RUHS_DESC_RUHID       2u
#define HAL_RUHS_DESC_EARUTR      4u
#define HAL_RUHS_DESC_RUAMW       8u

/* firmware port: mailbox and data moves */
#define HAL_FW_MBX_STATUS         0x2000u
#define HAL_FW_MBX_CMD_POP        0x2004u
#define HAL_FW_MBX_CMD_TAG        0x2008u
#define HAL_FW_MBX_CMD_ENTRY      0x2040u
#define HAL_FW_MBX_CPL_TAG        0x2080u
#define HAL_FW_MBX_CPL_DW0        0x2084u
#define HAL_FW_MBX_CPL_STATUS     0x2088u
#define HAL_FW_MOVE_TAG           0x20C0u
#define HAL_FW_MOVE_CMD_OFFSET    0x20C4u
#define HAL_FW_MOVE_CONTROL       0x20C8u
#define HAL_FW_MOVE_STATUS        0x20CCu
#define HAL_FW_MOVE_TOTAL         0x20D0u
#define HAL_FW_MBX_BUFFER         0x3000u
#define HAL_FW_MBX_BUFFER_SIZE    4096u
#define HAL_FW_MBX_ENTRY_DWORDS   16u

#define HAL_FW_MBX_COUNT_SHIFT            0u
#define HAL_FW_MBX_COUNT_WIDTH            5u
#define HAL_FW_MBX_TAG_SHIFT              0u
#define HAL_FW_MBX_TAG_WIDTH              10u
#define HAL_FW_MBX_FN_SHIFT               16u
#define HAL_FW_MBX_FN_WIDTH               4u

/* FW_MBX_CPL_STATUS holds the NVMe status field without the phase bit */
#define HAL_STATUS_SC_SHIFT               0u
#define HAL_STATUS_SC_WIDTH               8u
#define HAL_STATUS_SCT_SHIFT              8u
#define HAL_STATUS_SCT_WIDTH              3u
#define HAL_STATUS_CRD_SHIFT              11u
#define HAL_STATUS_CRD_WIDTH              2u
#define HAL_STATUS_MORE_SHIFT             13u
#define HAL_STATUS_MORE_WIDTH             1u
#define HAL_STATUS_DNR_SHIFT              14u
#define HAL_STATUS_DNR_WIDTH              1u

/* status code types, and the status codes of metadata and protection information */
#define HAL_SCT_GENERIC                   0x0u
#define HAL_SCT_CMD_SPECIFIC              0x1u
#define HAL_SCT_MEDIA                     0x2u
#define HAL_SC_METADATA_SGL_LENGTH_INVALID 0x10u
#define HAL_SC_INVALID_PI                 0x81u
#define HAL_SC_GUARD_CHECK                0x82u
#define HAL_SC_APP_TAG_CHECK              0x83u
#define HAL_SC_REF_TAG_CHECK              0x84u

#define HAL_FW_MOVE_LENGTH_SHIFT          0u
#define HAL_FW_MOVE_LENGTH_WIDTH          13u
#define HAL_FW_MOVE_ROW_SHIFT             16u
#define HAL_FW_MOVE_ROW_WIDTH             6u
#define HAL_FW_MOVE_FROM_HOST_SHIFT       31u
#define HAL_FW_MOVE_FROM_HOST_WIDTH       1u
#define HAL_FW_MOVE_ROW_BYTES             64u
#define HAL_FW_MOVE_BUSY_SHIFT            0u
#define HAL_FW_MOVE_BUSY_WIDTH            1u
#define HAL_FW_MOVE_DONE_SHIFT            1u
#define HAL_FW_MOVE_DONE_WIDTH            1u
#define HAL_FW_MOVE_ERROR_SHIFT           2u
#define HAL_FW_MOVE_ERROR_WIDTH           1u

/* firmware port: events */
#define HAL_FW_EVT_STATUS         0x2100u
#define HAL_FW_EVT_DW0            0x2104u
#define HAL_FW_EVT_DW1            0x2108u
#define HAL_FW_EVT_POP            0x210Cu
#define HAL_FW_EVT_ARG0           0x2110u

#define HAL_FW_EVT_COUNT_SHIFT            0u
#define HAL_FW_EVT_COUNT_WIDTH            6u
#define HAL_FW_EVT_OVERFLOW_SHIFT         31u
#define HAL_FW_EVT_OVERFLOW_WIDTH         1u
#define HAL_FW_EVT_KIND_SHIFT             0u
#define HAL_FW_EVT_KIND_WIDTH             8u
#define HAL_FW_EVT_REASON_SHIFT           8u
#define HAL_FW_EVT_REASON_WIDTH           8u
#define HAL_FW_EVT_FN_SHIFT               16u
#define HAL_FW_EVT_FN_WIDTH               4u
#define HAL_FW_EVT_ARG0_VALUE_SHIFT       0u
#define HAL_FW_EVT_ARG0_VALUE_WIDTH       16u

#define HAL_EVT_BAD_DOORBELL      0x01u
#define HAL_EVT_CTRL_ENABLE       0x02u
#define HAL_EVT_CTRL_RESET        0x03u
#define HAL_EVT_FLR               0x04u
#define HAL_EVT_SHUTDOWN          0x05u
#define HAL_EVT_FATAL_FETCH       0x06u
#define HAL_EVT_FATAL_CQ_WRITE    0x07u
#define HAL_EVT_MSIX_WRITE_ERROR  0x08u
#define HAL_EVT_FEATURE_SAVE      0x09u
#define HAL_EVT_THERMAL_STAGE     0x0Au
#define HAL_EVT_POWER_STATE       0x0Bu
#define HAL_EVT_FDP_INVALID_PID   0x0Cu
#define HAL_EVT_HMB_ENABLED       0x0Du
#define HAL_EVT_HMB_DISABLE_REQUEST 0x0Eu

/* reasons of HAL_EVT_BAD_DOORBELL */
#define HAL_DB_NO_QUEUE           0x01u
#define HAL_DB_TAIL_RANGE         0x02u
#define HAL_DB_TAIL_LAPS          0x03u
#define HAL_DB_HEAD_RANGE         0x04u
#define HAL_DB_HEAD_BEYOND_TAIL   0x05u

/* reason of HAL_EVT_HMB_ENABLED: the buffer was returned intact */
#define HAL_EVT_HMB_RETURNED_SHIFT        0u
#define HAL_EVT_HMB_RETURNED_WIDTH        1u

/* reasons of HAL_EVT_POWER_STATE */
#define HAL_PS_REASON_HOST        0x00u
#define HAL_PS_REASON_AUTONOMOUS  0x01u
#define HAL_PS_REASON_WAKE        0x02u

#endif
