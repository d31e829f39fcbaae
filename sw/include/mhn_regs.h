#ifndef MHN_REGS_H
#define MHN_REGS_H

#include <stdint.h>

/* Status and interrupts */
#define MHN_STATUS                        0x0000u
#define MHN_STATUS_SLICE_ID_SHIFT         0u
#define MHN_STATUS_SLICE_ID_MASK          0x00000003u
#define MHN_STATUS_INIT_DONE_SHIFT        8u
#define MHN_STATUS_INIT_DONE_MASK         0x00000100u

#define MHN_BUILD                         0x0004u
#define MHN_BUILD_TRACKERS_SHIFT          0u
#define MHN_BUILD_TRACKERS_MASK           0x000000FFu
#define MHN_BUILD_SET_BITS_SHIFT          8u
#define MHN_BUILD_SET_BITS_MASK           0x00000F00u
#define MHN_BUILD_RESERVED_SHIFT          12u
#define MHN_BUILD_RESERVED_MASK           0x00003000u
#define MHN_BUILD_SLICE_ID_SHIFT          14u
#define MHN_BUILD_SLICE_ID_MASK           0x0000C000u
#define MHN_BUILD_TRACE_STATE_SHIFT       16u
#define MHN_BUILD_TRACE_STATE_MASK        0x00010000u
#define MHN_BUILD_TRACE_HASH_SHIFT        17u
#define MHN_BUILD_TRACE_HASH_MASK         0x00020000u
#define MHN_BUILD_SHARED_SHIFT            24u
#define MHN_BUILD_SHARED_MASK             0xFF000000u

#define MHN_IRQ_STATUS                    0x0008u
#define MHN_IRQ_ENABLE                    0x000Cu
#define MHN_IRQ_SF_CORRECTED              (1u << 0)
#define MHN_IRQ_SF_UNCORRECTED            (1u << 1)
#define MHN_IRQ_MEM_READ_ERROR            (1u << 2)
#define MHN_IRQ_MEM_WRITE_ERROR           (1u << 3)
#define MHN_IRQ_POISON_FULL               (1u << 4)
#define MHN_IRQ_PROTOCOL                  (1u << 5)
#define MHN_IRQ_CONFIG                    (1u << 6)
#define MHN_IRQ_TRACE_TRIGGERED           (1u << 8)
#define MHN_IRQ_TRACE_FROZEN              (1u << 9)
#define MHN_IRQ_TRACE_OVERFLOW            (1u << 10)
#define MHN_IRQ_ALL                       0x0000077Fu

/* Identification */
#define MHN_ID                            0x0014u
#define MHN_ID_MINOR_SHIFT                0u
#define MHN_ID_MINOR_MASK                 0x000000FFu
#define MHN_ID_MAJOR_SHIFT                8u
#define MHN_ID_MAJOR_MASK                 0x0000FF00u
#define MHN_ID_PART_NUMBER_SHIFT          16u
#define MHN_ID_PART_NUMBER_MASK           0xFFFF0000u
#define MHN_PART_NUMBER                   0x4D48u

#define MHN_BUFFERS                       0x0018u
#define MHN_BUFFERS_DATA_LINE_BITS_SHIFT  0u
#define MHN_BUFFERS_DATA_LINE_BITS_MASK   0x0000000Fu
#define MHN_BUFFERS_TRACE_RECORD_BITS_SHIFT 4u
#define MHN_BUFFERS_TRACE_RECORD_BITS_MASK  0x000000F0u

/* Admission */
#define MHN_REQUESTER_CFG_BASE            0x0100u
#define MHN_REQUESTER_CFG_STRIDE          4u
#define MHN_REQUESTER_CFG_COUNT           17u
#define MHN_REQUESTER_CFG(r)              (MHN_REQUESTER_CFG_BASE + MHN_REQUESTER_CFG_STRIDE * (uint32_t)(r))
#define MHN_REQUESTER_CFG_PARTITION_SHIFT 0u
#define MHN_REQUESTER_CFG_PARTITION_MASK  0x00000007u
#define MHN_REQUESTER_CFG_CLASS_SHIFT     4u
#define MHN_REQUESTER_CFG_CLASS_MASK      0x00000030u
#define MHN_REQUESTER_IO                  16u

#define MHN_CLASS_WEIGHT                  0x0180u
#define MHN_CLASS_WEIGHT_WEIGHT0_SHIFT    0u
#define MHN_CLASS_WEIGHT_WEIGHT0_MASK     0x0000000Fu
#define MHN_CLASS_WEIGHT_WEIGHT1_SHIFT    4u
#define MHN_CLASS_WEIGHT_WEIGHT1_MASK     0x000000F0u
#define MHN_CLASS_WEIGHT_WEIGHT2_SHIFT    8u
#define MHN_CLASS_WEIGHT_WEIGHT2_MASK     0x00000F00u
#define MHN_CLASS_WEIGHT_WEIGHT3_SHIFT    12u
#define MHN_CLASS_WEIGHT_WEIGHT3_MASK     0x0000F000u
#define MHN_CLASS_WEIGHT_SHIFT(c)         (4u * (uint32_t)(c))

#define MHN_BURST_ALLOWANCE               0x0184u
#define MHN_BURST_ALLOWANCE_ALLOWANCE_SHIFT 0u
#define MHN_BURST_ALLOWANCE_ALLOWANCE_MASK  0x0000FFFFu

/* Partitions */
#define MHN_WAY_MASK_BASE                 0x0200u
#define MHN_WAY_MASK_STRIDE               4u
#define MHN_WAY_MASK_COUNT                8u
#define MHN_WAY_MASK(p)                   (MHN_WAY_MASK_BASE + MHN_WAY_MASK_STRIDE * (uint32_t)(p))
#define MHN_WAY_MASK_WAYS_SHIFT           0u
#define MHN_WAY_MASK_WAYS_MASK            0x0000FFFFu

#define MHN_SHARED_CAP_BASE               0x0220u
#define MHN_SHARED_CAP_STRIDE             4u
#define MHN_SHARED_CAP_COUNT              8u
#define MHN_SHARED_CAP(p)                 (MHN_SHARED_CAP_BASE + MHN_SHARED_CAP_STRIDE * (uint32_t)(p))
#define MHN_SHARED_CAP_CAP_SHIFT          0u
#define MHN_SHARED_CAP_CAP_MASK           0x000000FFu

/* RAS log: every part starts with a status register of this layout */
#define MHN_LOG_VALID_SHIFT               0u
#define MHN_LOG_VALID_MASK                0x00000001u
#define MHN_LOG_OVERFLOW_SHIFT            1u
#define MHN_LOG_OVERFLOW_MASK             0x00000002u
#define MHN_LOG_POISON_LOST_SHIFT         2u
#define MHN_LOG_POISON_LOST_MASK          0x00000004u
#define MHN_LOG_COUNT_SHIFT               16u
#define MHN_LOG_COUNT_MASK                0xFFFF0000u

#define MHN_SF_CE_STATUS                  0x0400u
#define MHN_SF_CE_LOCATION                0x0404u
#define MHN_SF_UE_STATUS                  0x0410u
#define MHN_SF_UE_LOCATION                0x0414u
#define MHN_SF_LOCATION_SET_SHIFT         0u
#define MHN_SF_LOCATION_SET_MASK          0x00000FFFu
#define MHN_SF_LOCATION_WAY_SHIFT         16u
#define MHN_SF_LOCATION_WAY_MASK          0x000F0000u
#define MHN_SF_LOCATION_SYNDROME_SHIFT    24u
#define MHN_SF_LOCATION_SYNDROME_MASK     0x7F000000u

#define MHN_MEM_STATUS                    0x0420u
#define MHN_MEM_ADDR_LO                   0x0424u
#define MHN_MEM_ADDR_HI                   0x0428u
#define MHN_MEM_INFO                      0x042Cu
#define MHN_MEM_INFO_RESP_SHIFT           0u
#define MHN_MEM_INFO_RESP_MASK            0x00000003u
#define MHN_MEM_INFO_CHANNEL_SHIFT        4u
#define MHN_MEM_INFO_CHANNEL_MASK         0x00000010u

#define MHN_PROTO_STATUS                  0x0430u
#define MHN_PROTO_INFO                    0x0434u
#define MHN_PROTO_INFO_KIND_SHIFT         0u
#define MHN_PROTO_INFO_KIND_MASK          0x00000007u
#define MHN_PROTO_INFO_CHANNEL_SHIFT      4u
#define MHN_PROTO_INFO_CHANNEL_MASK       0x00000030u
#define MHN_PROTO_INFO_SOURCE_SHIFT       8u
#define MHN_PROTO_INFO_SOURCE_MASK        0x00000F00u
#define MHN_PROTO_INFO_OPCODE_SHIFT       12u
#define MHN_PROTO_INFO_OPCODE_MASK        0x0000F000u
#define MHN_PROTO_INFO_TXN_ID_SHIFT       16u
#define MHN_PROTO_INFO_TXN_ID_MASK        0x00FF0000u
#define MHN_PROTO_ADDR_LO                 0x0438u
#define MHN_PROTO_ADDR_HI                 0x043Cu

#define MHN_CFG_STATUS                    0x0440u
#define MHN_CFG_INFO                      0x0444u
#define MHN_CFG_INFO_KIND_SHIFT           0u
#define MHN_CFG_INFO_KIND_MASK            0x00000003u
#define MHN_CFG_INFO_INDEX_SHIFT          4u
#define MHN_CFG_INFO_INDEX_MASK           0x00000070u

/* bits 31:6 and 47:32 of a logged byte address */
#define MHN_ADDR_LO_SHIFT                 6u
#define MHN_ADDR_LO_MASK                  0xFFFFFFC0u
#define MHN_ADDR_HI_SHIFT                 0u
#define MHN_ADDR_HI_MASK                  0x0000FFFFu

/* Trace control and status */
#define MHN_TRACE_CTRL                    0x1000u
#define MHN_TRACE_CTRL_ENABLE_SHIFT       0u
#define MHN_TRACE_CTRL_ENABLE_MASK        0x00000001u
#define MHN_TRACE_CTRL_TRIGGER_SHIFT      1u
#define MHN_TRACE_CTRL_TRIGGER_MASK       0x00000002u

#define MHN_TRACE_STATUS                  0x1004u
#define MHN_TRACE_STATUS_RUNNING_SHIFT    0u
#define MHN_TRACE_STATUS_RUNNING_MASK     0x00000001u
#define MHN_TRACE_STATUS_TRIGGERED_SHIFT  1u
#define MHN_TRACE_STATUS_TRIGGERED_MASK   0x00000002u
#define MHN_TRACE_STATUS_FROZEN_SHIFT     2u
#define MHN_TRACE_STATUS_FROZEN_MASK      0x00000004u
#define MHN_TRACE_STATUS_OVERFLOW_SHIFT   3u
#define MHN_TRACE_STATUS_OVERFLOW_MASK    0x00000008u
#define MHN_TRACE_STATUS_SNAP_VALID_SHIFT 4u
#define MHN_TRACE_STATUS_SNAP_VALID_MASK  0x00000010u
#define MHN_TRACE_STATUS_RECORD_COUNT_SHIFT 16u
#define MHN_TRACE_STATUS_RECORD_COUNT_MASK  0x1FFF0000u

#define MHN_TRACE_POSITION                0x1008u
#define MHN_TRACE_POSITION_WRITE_INDEX_SHIFT   0u
#define MHN_TRACE_POSITION_WRITE_INDEX_MASK    0x00000FFFu
#define MHN_TRACE_POSITION_TRIGGER_INDEX_SHIFT 16u
#define MHN_TRACE_POSITION_TRIGGER_INDEX_MASK  0x0FFF0000u

#define MHN_TRACE_DROPS                   0x100Cu
#define MHN_TRACE_TIME                    0x1010u
#define MHN_TRACE_PRE                     0x1014u
#define MHN_TRACE_POST                    0x1018u
#define MHN_TRACE_COUNT_SHIFT             0u
#define MHN_TRACE_COUNT_MASK              0x00001FFFu

/* Trace filters and trigger */
#define MHN_FILTER_ADDR_LO                0x1020u
#define MHN_FILTER_ADDR_HI                0x1024u
#define MHN_FILTER_MASK_LO                0x1028u
#define MHN_FILTER_MASK_HI                0x102Cu
#define MHN_FILTER_AGENT                  0x1030u
#define MHN_FILTER_AGENT_AGENTS_MASK      0x0007FFFFu
#define MHN_FILTER_TYPE_LO                0x1034u
#define MHN_FILTER_TYPE_HI                0x1038u
#define MHN_FILTER_PARTITION              0x103Cu
#define MHN_FILTER_PARTITION_PARTITIONS_MASK 0x000000FFu

#define MHN_TRIGGER_CTRL                  0x1040u
#define MHN_TRIGGER_CTRL_MATCH_ENABLE_SHIFT 0u
#define MHN_TRIGGER_CTRL_MATCH_ENABLE_MASK  0x00000001u
#define MHN_TRIGGER_CTRL_TYPE_ENABLE_SHIFT  1u
#define MHN_TRIGGER_CTRL_TYPE_ENABLE_MASK   0x00000002u
#define MHN_TRIGGER_CTRL_ERROR_ONLY_SHIFT   2u
#define MHN_TRIGGER_CTRL_ERROR_ONLY_MASK    0x00000004u
#define MHN_TRIGGER_CTRL_TYPE_SHIFT         8u
#define MHN_TRIGGER_CTRL_TYPE_MASK          0x00003F00u
#define MHN_TRIGGER_ADDR_LO               0x1044u
#define MHN_TRIGGER_ADDR_HI               0x1048u
#define MHN_TRIGGER_MASK_LO               0x104Cu
#define MHN_TRIGGER_MASK_HI               0x1050u

/* Trace readout and snapshot */
#define MHN_READ_INDEX                    0x1060u
#define MHN_READ_INDEX_INDEX_MASK         0x00000FFFu
#define MHN_READ_DATA_BASE                0x1070u
#define MHN_READ_DATA_STRIDE              4u
#define MHN_READ_DATA_COUNT               5u
#define MHN_READ_DATA(k)                  (MHN_READ_DATA_BASE + MHN_READ_DATA_STRIDE * (uint32_t)(k))

#define MHN_SNAP_STATUS                   0x1100u
#define MHN_SNAP_STATUS_VALID_SHIFT       0u
#define MHN_SNAP_STATUS_VALID_MASK        0x00000001u
#define MHN_SNAP_STATUS_DIR_HIT_SHIFT     1u
#define MHN_SNAP_STATUS_DIR_HIT_MASK      0x00000002u
#define MHN_SNAP_STATUS_ENTRIES_SHIFT     8u
#define MHN_SNAP_STATUS_ENTRIES_MASK      0x0000FF00u
#define MHN_SNAP_STATUS_MATCHES_SHIFT     16u
#define MHN_SNAP_STATUS_MATCHES_MASK      0x00FF0000u
#define MHN_SNAP_ADDR_LO                  0x1104u
#define MHN_SNAP_ADDR_HI                  0x1108u
#define MHN_SNAP_DIR                      0x110Cu
#define MHN_SNAP_DIR_WAY_SHIFT            0u
#define MHN_SNAP_DIR_WAY_MASK             0x0000000Fu
#define MHN_SNAP_DIR_STATE_SHIFT          4u
#define MHN_SNAP_DIR_STATE_MASK           0x00000030u
#define MHN_SNAP_DIR_PRESENCE_SHIFT       16u
#define MHN_SNAP_DIR_PRESENCE_MASK        0xFFFF0000u
#define MHN_SNAP_MATCH_BASE               0x1110u
#define MHN_SNAP_MATCH_STRIDE             4u
#define MHN_SNAP_MATCH_COUNT              5u
#define MHN_SNAP_MATCH(k)                 (MHN_SNAP_MATCH_BASE + MHN_SNAP_MATCH_STRIDE * (uint32_t)(k))
#define MHN_SNAP_ENTRY_BASE               0x1140u
#define MHN_SNAP_ENTRY_STRIDE             4u
#define MHN_SNAP_ENTRY_COUNT              136u
#define MHN_SNAP_ENTRY(i)                 (MHN_SNAP_ENTRY_BASE + MHN_SNAP_ENTRY_STRIDE * (uint32_t)(i))
#define MHN_SNAP_ENTRY_HOME_ID_SHIFT      0u
#define MHN_SNAP_ENTRY_HOME_ID_MASK       0x000000FFu
#define MHN_SNAP_ENTRY_REQUESTER_SHIFT    8u
#define MHN_SNAP_ENTRY_REQUESTER_MASK     0x00001F00u
#define MHN_SNAP_ENTRY_OPCODE_SHIFT       16u
#define MHN_SNAP_ENTRY_OPCODE_MASK        0x000F0000u
#define MHN_SNAP_ENTRY_TXN_ID_SHIFT       20u
#define MHN_SNAP_ENTRY_TXN_ID_MASK        0x0FF00000u
#define MHN_SNAP_ENTRY_ACTIVE_SHIFT       28u
#define MHN_SNAP_ENTRY_ACTIVE_MASK        0x10000000u
#define MHN_SNAP_ENTRY_LOOKED_UP_SHIFT    29u
#define MHN_SNAP_ENTRY_LOOKED_UP_MASK     0x20000000u
#define MHN_SNAP_ENTRY_GRANTED_SHIFT      30u
#define MHN_SNAP_ENTRY_GRANTED_MASK       0x40000000u
#define MHN_SNAP_ENTRY_COMPACK_PENDING_SHIFT 31u
#define MHN_SNAP_ENTRY_COMPACK_PENDING_MASK  0x80000000u

#endif
