/* Antipolo-LPM registers and command formats */

#ifndef APL_REGS_H
#define APL_REGS_H

/* AXI4 command port windows */
#define APL_CMD_WINDOW             0x0000u
#define APL_CMD_WINDOW_SIZE        0x8000u
#define APL_CMD_PUSH_OFFSET        0x78u
#define APL_CPL_WINDOW             0x8000u
#define APL_CPL_WINDOW_SIZE        0x8000u
#define APL_CPL_POP_OFFSET         0x18u
#define APL_DESCRIPTOR_BYTES       128u
#define APL_COMPLETION_BYTES       32u
#define APL_CMD_QUEUE_DEPTH        32u
#define APL_CPL_QUEUE_DEPTH        64u
#define APL_DFREE_QUEUE_DEPTH      64u
#define APL_ERRLOG_DEPTH           16u
#define APL_LOOKUP_LATENCY         44u

/* AXI4-Lite register offsets */
#define APL_ID                     0x000u
#define APL_VERSION                0x004u
#define APL_BUILD_VRF_COUNT        0x010u
#define APL_BUILD_RESULT_DEPTH     0x014u
#define APL_BUILD_HOST_BUCKETS     0x018u
#define APL_BUILD_NEXT_HOP_DEPTH   0x01Cu
#define APL_BUILD_ECMP_GROUPS      0x020u
#define APL_BUILD_ECMP_MAX_BUCKETS 0x024u
#define APL_BUILD_ACL_GROUPS       0x028u
#define APL_BUILD_ACL_BUCKETS      0x02Cu
#define APL_BUILD_ACL_RULES        0x030u
#define APL_BUILD_ACL_OVERFLOW     0x034u
#define APL_BUILD_LATENCY          0x038u
#define APL_BUILD_QUEUES           0x03Cu
#define APL_BUILD_NODE_DEPTH(stage) (0x040u + 4u * ((stage) - 1u))
#define APL_STATUS                 0x080u
#define APL_INIT_PROGRESS          0x084u
#define APL_CMD_SPACE              0x090u
#define APL_CMD_NEXT_SEQ           0x094u
#define APL_CPL_COUNT              0x098u
#define APL_CPL_NEXT_SEQ           0x09Cu
#define APL_IRQ_STATUS             0x0A0u
#define APL_IRQ_ENABLE             0x0A4u
#define APL_ECC_SINGLE_COUNT       0x0B0u
#define APL_ECC_DOUBLE_COUNT       0x0B4u
#define APL_ERRLOG_STATUS          0x0B8u
#define APL_ERRLOG_HEAD            0x0BCu
#define APL_ERRLOG_POP             0x0C0u
#define APL_EPOCH                  0x0C4u
#define APL_ALLOC_LOST             0x0C8u
#define APL_MISS_ACTION            0x0D0u
#define APL_MISS_DATA              0x0D4u
#define APL_ACL_DEFAULT_ACTION     0x0D8u
#define APL_ACL_DEFAULT_INDEX      0x0DCu
#define APL_SCRUB_INTERVAL         0x0E0u
#define APL_ACL_RULES_USED         0x0E4u
#define APL_ACL_OVERFLOW_USED      0x0E8u
#define APL_ECC_INJECT             0x0F0u
#define APL_ECC_INJECT_ADDR        0x0F4u
#define APL_BUILD_EXT_DEPTH        0x0F8u
#define APL_BUILD_ANCHOR_BUCKETS   0x0FCu
#define APL_FREE_COUNT(allocator, size_class) \
  (0x400u + 0x20u * (allocator) + 4u * (size_class))

/* Register reset values */
#define APL_ID_VALUE               0x41504C4Du
#define APL_VERSION_VALUE          0x00010000u
#define APL_BUILD_QUEUES_VALUE     0x10404020u

/* Register fields */
#define APL_VERSION_MINOR_MASK     0x0000FFFFu
#define APL_VERSION_MAJOR_SHIFT    16u

#define APL_BUILD_QUEUES_CMD_MASK      0x000000FFu
#define APL_BUILD_QUEUES_CPL_SHIFT     8u
#define APL_BUILD_QUEUES_DFREE_SHIFT   16u
#define APL_BUILD_QUEUES_ERRLOG_SHIFT  24u

#define APL_STATUS_INIT_DONE       (1u << 0)
#define APL_STATUS_IDLE            (1u << 1)

#define APL_SEQ_MASK               0x0000FFFFu

#define APL_IRQ_COMPLETION         (1u << 0)
#define APL_IRQ_INIT_DONE          (1u << 1)
#define APL_IRQ_ECC_SINGLE         (1u << 2)
#define APL_IRQ_ECC_DOUBLE         (1u << 3)
#define APL_IRQ_LOG_DROP           (1u << 4)
#define APL_IRQ_ALLOC_LOST         (1u << 5)

#define APL_ERRLOG_STATUS_COUNT_MASK    0x0000001Fu
#define APL_ERRLOG_STATUS_DROPPED_SHIFT 16u
#define APL_ERRLOG_STATUS_DROPPED_MASK  0xFFFF0000u

#define APL_ERRLOG_HEAD_ADDR_MASK       0x000FFFFFu
#define APL_ERRLOG_HEAD_TABLE_SHIFT     20u
#define APL_ERRLOG_HEAD_TABLE_MASK      0x03F00000u
#define APL_ERRLOG_HEAD_SOURCE_SHIFT    26u
#define APL_ERRLOG_HEAD_SOURCE_MASK     0x0C000000u
#define APL_ERRLOG_HEAD_VALID           (1u << 31)
#define APL_ERRLOG_POP_GO               (1u << 0)

/* Allocator word address */
#define APL_ALLOC_WORD_CLASS_SHIFT      17u
#define APL_ALLOC_WORD_INDEX_MASK       0x0001FFFFu

#define APL_EPOCH_CURRENT_MASK          0x00000003u
#define APL_EPOCH_BUSY_SHIFT            4u
#define APL_EPOCH_BUSY_MASK             0x000000F0u
#define APL_EPOCH_DFREE_LEVEL_SHIFT     16u
#define APL_EPOCH_DFREE_LEVEL_MASK      0x007F0000u
#define APL_EPOCH_HOLD                  (1u << 24)

#define APL_MISS_ACTION_MASK            0x00000003u

#define APL_ACL_DEFAULT_ACTION_MASK     0x00000003u
#define APL_ACL_DEFAULT_POLICER_VALID   (1u << 2)
#define APL_ACL_DEFAULT_COUNTER_VALID   (1u << 3)
#define APL_ACL_DEFAULT_REDIRECT_SHIFT  16u
#define APL_ACL_DEFAULT_REDIRECT_MASK   0xFFFF0000u
#define APL_ACL_DEFAULT_POLICER_MASK    0x00000FFFu
#define APL_ACL_DEFAULT_COUNTER_SHIFT   16u
#define APL_ACL_DEFAULT_COUNTER_MASK    0x3FFF0000u

#define APL_SCRUB_INTERVAL_MASK         0x0000FFFFu

#define APL_ECC_INJECT_GO               (1u << 0)
#define APL_ECC_INJECT_SKIPPED          (1u << 1)
#define APL_ECC_INJECT_BITS_SHIFT       2u
#define APL_ECC_INJECT_BITS_MASK        0x0000000Cu
#define APL_ECC_INJECT_LANE_SHIFT       8u
#define APL_ECC_INJECT_LANE_MASK        0x00001F00u
#define APL_ECC_INJECT_TARGET_SHIFT     16u
#define APL_ECC_INJECT_TARGET_MASK      0x003F0000u
#define APL_ECC_INJECT_ALLOCATOR        (1u << 24)
#define APL_ECC_INJECT_ADDR_MASK        0x000FFFFFu

#define APL_FREE_COUNT_MASK             0x000FFFFFu

/* Error log sources */
#define APL_SOURCE_LOOKUP          0u
#define APL_SOURCE_MAINT           1u
#define APL_SOURCE_SCRUB           2u
#define APL_SOURCE_ALLOCATOR       3u

/* Allocators */
#define APL_ALLOC_NODE(stage)      ((stage) - 1u)
#define APL_ALLOC_RESULT           14u
#define APL_ALLOC_BUCKET           15u
#define APL_ALLOCATORS             16u

/* Opcodes */
#define APL_OP_NOP                 0x00u
#define APL_OP_FENCE               0x01u
#define APL_OP_ROUTE_INSERT        0x10u
#define APL_OP_ROUTE_REPLACE       0x11u
#define APL_OP_ROUTE_DELETE        0x12u
#define APL_OP_NEXT_HOP_WRITE      0x20u
#define APL_OP_GROUP_CREATE        0x21u
#define APL_OP_GROUP_DELETE        0x22u
#define APL_OP_MEMBER_ADD          0x23u
#define APL_OP_MEMBER_REMOVE       0x24u
#define APL_OP_MEMBER_SWAP         0x25u
#define APL_OP_RULE_INSERT         0x30u
#define APL_OP_RULE_DELETE         0x31u
#define APL_OP_GROUP_PATTERN       0x32u
#define APL_OP_RANGE_WRITE         0x33u
#define APL_OP_RANGE_SWAP          0x34u
#define APL_OP_AUDIT_READ          0x40u
#define APL_OP_AUDIT_WRITE         0x41u
#define APL_OP_AUDIT_REPAIR        0x42u

/* Completion statuses */
#define APL_STATUS_OK                  0u
#define APL_STATUS_EXISTS              1u
#define APL_STATUS_NOT_FOUND           2u
#define APL_STATUS_UNSUPPORTED_LENGTH  3u
#define APL_STATUS_TABLE_FULL          4u
#define APL_STATUS_GROUP_NOT_EMPTY     5u
#define APL_STATUS_ECC_ERROR           6u
#define APL_STATUS_BAD_COMMAND         7u
#define APL_STATUS_NOT_REPAIRED        8u

/* ECC status of an audit read */
#define APL_ECC_CLEAN              0u
#define APL_ECC_CORRECTED          1u
#define APL_ECC_UNCORRECTABLE      2u

/* Table ids */
#define APL_TABLE_ROOT             0u
#define APL_TABLE_SHORT_A          1u
#define APL_TABLE_SHORT_B          2u
#define APL_TABLE_NODE(stage)      (2u + (stage))
#define APL_TABLE_RESULT           17u
#define APL_TABLE_HOST_WAY0        18u
#define APL_TABLE_HOST_WAY1        19u
#define APL_TABLE_GROUP            20u
#define APL_TABLE_BUCKET           21u
#define APL_TABLE_NEXT_HOP         22u
#define APL_TABLE_RULE             23u
#define APL_TABLE_ACL_BUCKET(group, table) (24u + 2u * (group) + (table))
#define APL_TABLE_SRC_RANGE        40u
#define APL_TABLE_DST_RANGE        41u
#define APL_TABLE_OVERFLOW         42u
#define APL_TABLE_HOST_STASH       43u
#define APL_TABLE_ANCHOR_WAY0      44u
#define APL_TABLE_ANCHOR_WAY1      45u
#define APL_TABLE_ANCHOR_STASH     46u
#define APL_TABLE_EXT(stage)       (45u + (stage))
#define APL_TABLE_NONE             63u

/* Actions, reasons and families */
#define APL_ACTION_FORWARD         0u
#define APL_ACTION_DROP            1u
#define APL_ACTION_TRAP            2u

#define APL_REASON_NEXT_HOP         0u
#define APL_REASON_ECC              1u
#define APL_REASON_ACL_DENY         2u
#define APL_REASON_ACL_TRAP         3u
#define APL_REASON_BAD_VRF          4u
#define APL_REASON_ROUTE_MISS       5u
#define APL_REASON_GROUP_INVALID    6u
#define APL_REASON_NEXT_HOP_INVALID 7u

#define APL_ACL_PERMIT             0u
#define APL_ACL_DENY               1u
#define APL_ACL_REDIRECT           2u
#define APL_ACL_TRAP               3u

#define APL_FAMILY_IPV4            0u
#define APL_FAMILY_IPV6            1u

#define APL_ROUTE_NEXT_HOP         0u
#define APL_ROUTE_GROUP            1u

#define APL_RANGE_SRC              0u
#define APL_RANGE_DST              1u

/* Descriptor header, byte offsets */
#define APL_DESC_OPCODE            0u
#define APL_DESC_FLAGS             1u
#define APL_DESC_SEQ               2u
#define APL_DESC_FLAG_ZERO_LANES   (1u << 0)

/* Route commands */
#define APL_DESC_ROUTE_VRF         16u
#define APL_DESC_ROUTE_FAMILY      18u
#define APL_DESC_ROUTE_LENGTH      19u
#define APL_DESC_ROUTE_INDEX       20u
#define APL_DESC_ROUTE_KIND        22u
#define APL_DESC_ROUTE_PREFIX      32u
#define APL_PREFIX_BYTES           16u

/* Next-hop write */
#define APL_DESC_NH_INDEX          16u
#define APL_DESC_NH_VALID          18u
#define APL_DESC_NH_ACTION         19u
#define APL_DESC_NH_DATA           20u

/* ECMP group and member commands */
#define APL_DESC_GROUP_ID          16u
#define APL_DESC_GROUP_WIDE        18u
#define APL_DESC_GROUP_COUNT       19u
#define APL_DESC_GROUP_MEMBERS     32u
#define APL_GROUP_CREATE_MEMBERS   48u
#define APL_DESC_MEMBER            20u
#define APL_DESC_MEMBER_OLD        20u
#define APL_DESC_MEMBER_NEW        22u

/* ACL commands */
#define APL_DESC_RULE_ID           16u
#define APL_DESC_RULE_PRIORITY     18u
#define APL_DESC_RULE_ACTION       20u
#define APL_DESC_RULE_INDEX_FLAGS  21u
#define APL_RULE_POLICER_VALID     (1u << 0)
#define APL_RULE_COUNTER_VALID     (1u << 1)
#define APL_DESC_RULE_REDIRECT     22u
#define APL_DESC_RULE_POLICER      24u
#define APL_DESC_RULE_COUNTER      26u
#define APL_DESC_RULE_VALUE        32u
#define APL_DESC_RULE_MASK         72u
#define APL_ACL_KEY_BYTES          40u

#define APL_DESC_PATTERN_GROUP     16u
#define APL_DESC_PATTERN           32u

#define APL_DESC_RANGE_FIELD       16u
#define APL_DESC_RANGE_ENTRY       17u
#define APL_DESC_RANGE_VALID       18u
#define APL_DESC_RANGE_BOUNDARY    20u
#define APL_DESC_RANGE_LABELS      22u
#define APL_RANGE_ENTRIES          64u

/* Audit commands */
#define APL_DESC_AUDIT_TABLE       16u
#define APL_DESC_AUDIT_LANE        17u
#define APL_DESC_AUDIT_ADDR        20u
#define APL_DESC_AUDIT_DATA        32u
#define APL_AUDIT_LANE_BYTES       16u

/* ACL key bit positions */
#define APL_KEY_FAMILY             0u
#define APL_KEY_VRF                1u
#define APL_KEY_SRC_ADDR           11u
#define APL_KEY_DST_ADDR           139u
#define APL_KEY_PROTOCOL           267u
#define APL_KEY_DSCP               275u
#define APL_KEY_TCP_FLAGS          281u
#define APL_KEY_INGRESS_PORT       287u
#define APL_KEY_SRC_LABELS         288u
#define APL_KEY_DST_LABELS         304u

/* Completion record, byte offsets */
#define APL_CPL_SEQ                0u
#define APL_CPL_OPCODE             2u
#define APL_CPL_STATUS_ECC         3u
#define APL_CPL_STATUS_MASK        0x0Fu
#define APL_CPL_ECC_SHIFT          4u
#define APL_CPL_ECC_MASK           0x30u
#define APL_CPL_DATA               16u

#endif
