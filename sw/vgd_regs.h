#ifndef VGD_REGS_H
#define VGD_REGS_H

#include <stddef.h>
#include <stdint.h>

/* global registers */
#define VGD_ID                      0x0000u
#define VGD_CAPS                    0x0004u
#define VGD_CTRL                    0x0008u
#define VGD_VERSION                 0x000cu
#define VGD_APERTURE_LO             0x0010u
#define VGD_APERTURE_HI             0x0014u
#define VGD_HBM_BASE_LO             0x0018u
#define VGD_HBM_BASE_HI             0x001cu
#define VGD_HBM_LIMIT_LO            0x0020u
#define VGD_HBM_LIMIT_HI            0x0024u
#define VGD_REPLAY_LIMIT            0x0028u
#define VGD_PRG_CREDITS             0x002cu
#define VGD_POWER_POLICY            0x0030u
#define VGD_PRG_TIMEOUT             0x0034u
#define VGD_IRQ_STATUS_LO           0x0040u
#define VGD_IRQ_STATUS_HI           0x0044u
#define VGD_EVENT_STATUS            0x0050u
#define VGD_STALE_CQE_COUNT         0x0054u
#define VGD_DUP_CQE_COUNT           0x0058u
#define VGD_REJECT_COUNT            0x005cu
#define VGD_REPLAY_COUNT            0x0060u
#define VGD_CONTAINED               0x0064u
#define VGD_TIMEOUT_COUNT           0x0068u
#define VGD_PRG_TIMEOUT_COUNT       0x006cu

#define VGD_ID_VALUE                0x56474401u
#define VGD_VERSION_VALUE           0x00010001u

#define VGD_CAPS_RINGS_SHIFT        0
#define VGD_CAPS_RINGS_MASK         0x000000ffu
#define VGD_CAPS_DRIVES_SHIFT       8
#define VGD_CAPS_DRIVES_MASK        0x0000ff00u
#define VGD_CAPS_WRITE_PATH_SHIFT   16
#define VGD_CAPS_WRITE_PATH_MASK    0x00010000u
#define VGD_CAPS_SGL_SHIFT          17
#define VGD_CAPS_SGL_MASK           0x00020000u

#define VGD_VERSION_MAJOR_SHIFT     16
#define VGD_VERSION_MAJOR_MASK      0xffff0000u
#define VGD_VERSION_MINOR_SHIFT     0
#define VGD_VERSION_MINOR_MASK      0x0000ffffu

#define VGD_CTRL_ENABLE_SHIFT       0
#define VGD_CTRL_ENABLE_MASK        0x00000001u

#define VGD_APERTURE_LO_SHIFT       27
#define VGD_APERTURE_LO_MASK        0xf8000000u
#define VGD_HBM_LO_SHIFT            12
#define VGD_HBM_LO_MASK             0xfffff000u

#define VGD_REPLAY_LIMIT_SHIFT      0
#define VGD_REPLAY_LIMIT_MASK       0x0000000fu
#define VGD_REPLAY_LIMIT_RESET      4u
#define VGD_PRG_CREDITS_SHIFT       0
#define VGD_PRG_CREDITS_MASK        0x000003ffu
#define VGD_PRG_CREDITS_RESET       16u
#define VGD_PRG_TIMEOUT_RESET       0x00100000u

#define VGD_POWER_FLUSH_SHIFT       0
#define VGD_POWER_FLUSH_MASK        0x00000001u
#define VGD_POWER_HYSTERESIS_SHIFT  16
#define VGD_POWER_HYSTERESIS_MASK   0xffff0000u
#define VGD_POWER_POLICY_RESET      0x01000000u

#define VGD_EVENT_STALE_CQE_SHIFT   0
#define VGD_EVENT_STALE_CQE_MASK    0x00000001u
#define VGD_EVENT_DUP_CQE_SHIFT     1
#define VGD_EVENT_DUP_CQE_MASK      0x00000002u
#define VGD_EVENT_REJECT_SHIFT      2
#define VGD_EVENT_REJECT_MASK       0x00000004u
#define VGD_EVENT_REPLAY_SHIFT      3
#define VGD_EVENT_REPLAY_MASK       0x00000008u
#define VGD_EVENT_PRG_TIMEOUT_SHIFT 4
#define VGD_EVENT_PRG_TIMEOUT_MASK  0x00000010u
#define VGD_EVENT_PRG_DROP_SHIFT    5
#define VGD_EVENT_PRG_DROP_MASK     0x00000020u
#define VGD_EVENT_TIMEOUT_SHIFT     6
#define VGD_EVENT_TIMEOUT_MASK      0x00000040u
#define VGD_EVENT_CONTAINED_SHIFT   7
#define VGD_EVENT_CONTAINED_MASK    0x00000080u

#define VGD_CONTAINED_SHIFT         0
#define VGD_CONTAINED_MASK          0x000000ffu

/* ring blocks */
#define VGD_NUM_RINGS               64u
#define VGD_RING_BLOCK_BASE         0x1000u
#define VGD_RING_BLOCK_STRIDE       0x40u
#define VGD_RING_REG(r, offset)     (VGD_RING_BLOCK_BASE + (r) * VGD_RING_BLOCK_STRIDE + (offset))

#define VGD_RING_BASE_LO            0x00u
#define VGD_RING_BASE_HI            0x04u
#define VGD_RING_SIZE               0x08u
#define VGD_RING_PASID              0x0cu
#define VGD_RING_WEIGHT             0x10u
#define VGD_RING_CREDIT             0x14u
#define VGD_RING_CTRL               0x18u
#define VGD_RING_HEAD               0x1cu
#define VGD_RING_TAIL               0x20u
#define VGD_RING_STATUS             0x24u

#define VGD_RING_BASE_LO_SHIFT      12
#define VGD_RING_BASE_LO_MASK       0xfffff000u
#define VGD_RING_SIZE_SHIFT         0
#define VGD_RING_SIZE_MASK          0x0000001fu
#define VGD_RING_SIZE_MIN           3u
#define VGD_RING_SIZE_MAX           15u
#define VGD_RING_PASID_SHIFT        0
#define VGD_RING_PASID_MASK         0x000fffffu
#define VGD_RING_WEIGHT_SHIFT       0
#define VGD_RING_WEIGHT_MASK        0x000000ffu
#define VGD_RING_WEIGHT_RESET       1u
#define VGD_RING_CREDIT_SHIFT       0
#define VGD_RING_CREDIT_MASK        0x000007ffu
#define VGD_RING_CTRL_ENABLE_SHIFT  0
#define VGD_RING_CTRL_ENABLE_MASK   0x00000001u
#define VGD_RING_CTRL_IRQ_SHIFT     1
#define VGD_RING_CTRL_IRQ_MASK      0x00000002u
#define VGD_RING_INDEX_SHIFT        0
#define VGD_RING_INDEX_MASK         0x0000ffffu
#define VGD_RING_STATUS_HALTED_SHIFT 0
#define VGD_RING_STATUS_HALTED_MASK 0x00000001u
#define VGD_RING_STATUS_CAUSE_SHIFT 8
#define VGD_RING_STATUS_CAUSE_MASK  0x0000ff00u
#define VGD_RING_STATUS_OUTSTANDING_SHIFT 16
#define VGD_RING_STATUS_OUTSTANDING_MASK  0x07ff0000u

/* doorbells */
#define VGD_DOORBELL_BASE           0x2000u
#define VGD_DOORBELL_STRIDE         0x4u
#define VGD_DOORBELL(r)             (VGD_DOORBELL_BASE + (r) * VGD_DOORBELL_STRIDE)
#define VGD_DOORBELL_TAIL_SHIFT     0
#define VGD_DOORBELL_TAIL_MASK      0x0000ffffu

/* drive blocks */
#define VGD_NUM_DRIVES              8u
#define VGD_DRIVE_BLOCK_BASE        0x3000u
#define VGD_DRIVE_BLOCK_STRIDE      0x80u
#define VGD_DRIVE_REG(d, offset)    (VGD_DRIVE_BLOCK_BASE + (d) * VGD_DRIVE_BLOCK_STRIDE + (offset))

#define VGD_DRIVE_CTRL              0x00u
#define VGD_DRIVE_REQUESTER         0x04u
#define VGD_DRIVE_SQ_DB_LO          0x08u
#define VGD_DRIVE_SQ_DB_HI          0x0cu
#define VGD_DRIVE_CQ_DB_LO          0x10u
#define VGD_DRIVE_CQ_DB_HI          0x14u
#define VGD_DRIVE_ASQ_DB_LO         0x18u
#define VGD_DRIVE_ASQ_DB_HI         0x1cu
#define VGD_DRIVE_ACQ_DB_LO         0x20u
#define VGD_DRIVE_ACQ_DB_HI         0x24u
#define VGD_DRIVE_QUEUE             0x28u
#define VGD_DRIVE_NS_COUNT          0x2cu
#define VGD_DRIVE_FORMAT            0x30u
#define VGD_DRIVE_TIMEOUT           0x34u

#define VGD_DRIVE_CTRL_ENABLE_SHIFT 0
#define VGD_DRIVE_CTRL_ENABLE_MASK  0x00000001u
#define VGD_DRIVE_CTRL_CONTAINED_SHIFT 1
#define VGD_DRIVE_CTRL_CONTAINED_MASK  0x00000002u
#define VGD_DRIVE_REQUESTER_SHIFT   0
#define VGD_DRIVE_REQUESTER_MASK    0x0000ffffu
#define VGD_DRIVE_DB_LO_SHIFT       2
#define VGD_DRIVE_DB_LO_MASK        0xfffffffcu
#define VGD_DRIVE_QUEUE_ID_SHIFT    0
#define VGD_DRIVE_QUEUE_ID_MASK     0x0000ffffu
#define VGD_DRIVE_QUEUE_DEPTH_M1_SHIFT 16
#define VGD_DRIVE_QUEUE_DEPTH_M1_MASK  0x007f0000u
#define VGD_DRIVE_FORMAT_LBA_SHIFT_SHIFT 0
#define VGD_DRIVE_FORMAT_LBA_SHIFT_MASK  0x0000000fu
#define VGD_DRIVE_FORMAT_MDTS_SHIFT 8
#define VGD_DRIVE_FORMAT_MDTS_MASK  0x00000f00u
#define VGD_DRIVE_FORMAT_ACL_SHIFT  16
#define VGD_DRIVE_FORMAT_ACL_MASK   0x000f0000u
#define VGD_DRIVE_FORMAT_SGL_SHIFT  24
#define VGD_DRIVE_FORMAT_SGL_MASK   0x01000000u

/* admin mailboxes */
#define VGD_MAILBOX_BASE            0x4000u
#define VGD_MAILBOX_STRIDE          0x80u
#define VGD_MAILBOX_REG(d, offset)  (VGD_MAILBOX_BASE + (d) * VGD_MAILBOX_STRIDE + (offset))

#define VGD_MAILBOX_SQE(w)          (0x00u + 4u * (w))
#define VGD_MAILBOX_SQE_WORDS       16u
#define VGD_MAILBOX_SUBMIT          0x40u
#define VGD_MAILBOX_STATUS          0x44u
#define VGD_MAILBOX_CQE(w)          (0x50u + 4u * (w))
#define VGD_MAILBOX_CQE_WORDS       4u
#define VGD_MAILBOX_CID             0x8000u

#define VGD_MAILBOX_STATUS_BUSY_SHIFT 0
#define VGD_MAILBOX_STATUS_BUSY_MASK  0x00000001u
#define VGD_MAILBOX_STATUS_DONE_SHIFT 1
#define VGD_MAILBOX_STATUS_DONE_MASK  0x00000002u

/* descriptor, 64 bytes, little-endian */
#define VGD_OPCODE_WRITE            0x01u
#define VGD_OPCODE_READ             0x02u
#define VGD_FLAG_IRQ                0x01u
#define VGD_FLAG_SGL                0x02u

struct vgd_descriptor {
  uint8_t opcode;
  uint8_t flags;
  uint8_t ssd;
  uint8_t reserved_drive;
  uint32_t nsid;
  uint64_t slba;
  uint16_t nlb;
  /* with VGD_FLAG_SGL, descriptors in the first segment minus one */
  uint16_t sgl_count;
  uint32_t pasid;
  uint64_t dst_va;
  uint64_t cpl_va;
  uint16_t cpl_tag;
  uint16_t reserved_tag;
  uint8_t reserved_tail[20];
};

#define VGD_DESC_PASID_MASK         0x000fffffu

/* scatter-gather list descriptor, 16 bytes, little-endian */
#define VGD_SGL_TYPE_DATA_BLOCK     0x0u
#define VGD_SGL_TYPE_BIT_BUCKET     0x1u
#define VGD_SGL_TYPE_SEGMENT        0x2u
#define VGD_SGL_TYPE_LAST_SEGMENT   0x3u
#define VGD_SGL_ID(type)            ((uint8_t)((type) << 4))
#define VGD_SGL_SEGMENT_MAX_BYTES   4096u

struct vgd_sgl_descriptor {
  uint64_t address;
  uint32_t length;
  uint8_t reserved[3];
  uint8_t identifier;
};

/* completion record, 16 bytes, little-endian */
struct vgd_record {
  uint16_t cpl_tag;
  uint8_t status;
  uint8_t done;
  uint16_t nvme_status;
  uint8_t ring;
  uint8_t detail;
  uint64_t reserved;
};

#ifdef __cplusplus
#define VGD_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define VGD_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

VGD_STATIC_ASSERT(sizeof(struct vgd_descriptor) == 64, "descriptor is 64 bytes");
VGD_STATIC_ASSERT(offsetof(struct vgd_descriptor, pasid) == 20, "pasid at byte 20");
VGD_STATIC_ASSERT(offsetof(struct vgd_descriptor, cpl_tag) == 40, "cpl_tag at byte 40");
VGD_STATIC_ASSERT(sizeof(struct vgd_record) == 16, "completion record is 16 bytes");
VGD_STATIC_ASSERT(sizeof(struct vgd_sgl_descriptor) == 16, "SGL descriptor is 16 bytes");
VGD_STATIC_ASSERT(offsetof(struct vgd_record, ring) == 6, "ring at byte 6");

/* record status */
#define VGD_STATUS_SUCCESS           0x00u
#define VGD_STATUS_INVALID           0x01u
#define VGD_STATUS_DRIVE_ERROR       0x02u
#define VGD_STATUS_TRANSLATION_FAULT 0x03u
#define VGD_STATUS_TIMEOUT           0x04u
#define VGD_STATUS_DRIVE_CONTAINED   0x05u
#define VGD_STATUS_REPLAY_EXHAUSTED  0x06u
#define VGD_STATUS_SGL_ERROR         0x07u

/* record detail for VGD_STATUS_INVALID */
#define VGD_DETAIL_NONE              0x00u
#define VGD_DETAIL_RESERVED          0x01u
#define VGD_DETAIL_OPCODE            0x02u
#define VGD_DETAIL_DRIVE             0x03u
#define VGD_DETAIL_NSID              0x04u
#define VGD_DETAIL_PASID             0x05u
#define VGD_DETAIL_DST_ALIGN         0x06u
#define VGD_DETAIL_LENGTH            0x07u
#define VGD_DETAIL_SGL_SEGMENT       0x08u
#define VGD_DETAIL_SGL_FORMAT        0x09u
#define VGD_DETAIL_SGL_LENGTH        0x0au

/* ring halt causes */
#define VGD_HALT_NONE                0x00u
#define VGD_HALT_FETCH_ERROR         0x01u
#define VGD_HALT_CPL_ALIGN           0x02u
#define VGD_HALT_CPL_FAULT           0x03u
#define VGD_HALT_RECORD_FAULT        0x04u
#define VGD_HALT_RECORD_ERROR        0x05u

#endif
