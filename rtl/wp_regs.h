/* Woodpecker-NoC register map */

#ifndef WP_REGS_H
#define WP_REGS_H

/* Global registers */
#define WP_ID                        0x0000u
#define WP_ID_VALUE                  0x57500100u

#define WP_BUILD                     0x0004u
#define WP_BUILD_MESH_X_SHIFT        0
#define WP_BUILD_MESH_X_MASK         0x00000007u
#define WP_BUILD_MESH_Y_SHIFT        3
#define WP_BUILD_MESH_Y_MASK         0x00000038u
#define WP_BUILD_HOP_LIMIT_SHIFT     6
#define WP_BUILD_HOP_LIMIT_MASK      0x000001C0u
#define WP_BUILD_HAS_REGULATORS      0x00000200u
#define WP_BUILD_HAS_CDC             0x00000400u

#define WP_FW_CTRL                   0x0008u
#define WP_FW_CTRL_ENABLE            0x00000001u

#define WP_AGING                     0x000Cu
#define WP_AGING_LATENCY_SHIFT       0
#define WP_AGING_LATENCY_MASK        0x000003FFu
#define WP_AGING_BULK_SHIFT          16
#define WP_AGING_BULK_MASK           0x03FF0000u

#define WP_STALL_LIMIT               0x0010u
#define WP_STALL_LIMIT_MASK          0x000FFFFFu

#define WP_IRQ_ENABLE                0x0014u
#define WP_IRQ_ENABLE_ERROR_LOG      0x00000001u
#define WP_IRQ_ENABLE_FENCE          0x00000002u

/* One bit per node, nodes 0 to 31 in LO and 32 to 35 in HI */
#define WP_DRAIN_LO                  0x0020u
#define WP_DRAIN_HI                  0x0024u
#define WP_ERR_PENDING_LO            0x0028u
#define WP_ERR_PENDING_HI            0x002Cu
#define WP_FENCED_LO                 0x0030u
#define WP_FENCED_HI                 0x0034u
#define WP_NODE_BIT(n)               (1u << ((n) % 32u))
#define WP_NODE_WORD_HI(n)           ((n) >= 32u)

/* Firewall regions */
#define WP_NUM_REGIONS               16u
#define WP_REGION(r)                 (0x0100u + (r) * 0x10u)
#define WP_REGION_BASE(r)            (WP_REGION(r) + 0x0u)
#define WP_REGION_LIMIT(r)           (WP_REGION(r) + 0x4u)
#define WP_REGION_CTRL(r)            (WP_REGION(r) + 0x8u)
#define WP_REGION_MASK(r)            (WP_REGION(r) + 0xCu)
#define WP_REGION_PAGE_MASK          0x0FFFFFFFu
#define WP_REGION_PAGE_SHIFT         12
#define WP_REGION_CTRL_ENABLE        0x00000001u
#define WP_REGION_MASK_READ_SHIFT    0
#define WP_REGION_MASK_READ_MASK     0x000000FFu
#define WP_REGION_MASK_WRITE_SHIFT   8
#define WP_REGION_MASK_WRITE_MASK    0x0000FF00u

/* Node registers */
#define WP_NODE(n)                   (0x1000u + (n) * 0x100u)
#define WP_TENANT(n)                 (WP_NODE(n) + 0x00u)
#define WP_TENANT_MASK               0x00000007u
#define WP_CLASS_THRESHOLD(n)        (WP_NODE(n) + 0x04u)
#define WP_CLASS_THRESHOLD_MASK      0x0000000Fu

#define WP_ERR_ADDR_LO(n)            (WP_NODE(n) + 0x10u)
#define WP_ERR_ADDR_HI(n)            (WP_NODE(n) + 0x14u)
#define WP_ERR_ADDR_HI_MASK          0x000000FFu
#define WP_ERR_INFO(n)               (WP_NODE(n) + 0x18u)
#define WP_ERR_INFO_ID_SHIFT         0
#define WP_ERR_INFO_ID_MASK          0x000000FFu
#define WP_ERR_INFO_TENANT_SHIFT     8
#define WP_ERR_INFO_TENANT_MASK      0x00000700u
#define WP_ERR_INFO_KIND_SHIFT       12
#define WP_ERR_INFO_KIND_MASK        0x00007000u
#define WP_ERR_INFO_OVERFLOW         0x40000000u
#define WP_ERR_INFO_VALID            0x80000000u
#define WP_ERR_COUNT(n)              (WP_NODE(n) + 0x1Cu)
#define WP_ERR_COUNT_MASK            0x0000FFFFu

#define WP_ERR_KIND_DECODE_READ      1u
#define WP_ERR_KIND_DECODE_WRITE     2u
#define WP_ERR_KIND_FIREWALL_READ    3u
#define WP_ERR_KIND_FIREWALL_WRITE   4u

/* Regulator of class c: 0 latency, 1 bulk */
#define WP_CLASS_LATENCY             0u
#define WP_CLASS_BULK                1u
#define WP_RATE(n, c)                (WP_NODE(n) + 0x20u + (c) * 0x10u)
#define WP_RATE_MASK                 0x0000FFFFu
#define WP_DEPTH(n, c)               (WP_NODE(n) + 0x24u + (c) * 0x10u)
#define WP_DEPTH_MASK                0x000FFFFFu
#define WP_CTRL(n, c)                (WP_NODE(n) + 0x28u + (c) * 0x10u)
#define WP_CTRL_ENABLE               0x00000001u
#define WP_CTRL_SOFT                 0x00000002u
#define WP_CTRL_ESCALATE_SHIFT       16
#define WP_CTRL_ESCALATE_MASK        0x0FFF0000u

/* Counters of class c */
#define WP_COMPLETED(n, c)           (WP_NODE(n) + 0x40u + (c) * 0x20u)
#define WP_LATENCY_SUM_LO(n, c)      (WP_NODE(n) + 0x44u + (c) * 0x20u)
#define WP_LATENCY_SUM_HI(n, c)      (WP_NODE(n) + 0x48u + (c) * 0x20u)
#define WP_LATENCY_SUM_HI_MASK       0x0000FFFFu
#define WP_LATENCY_MAX(n, c)         (WP_NODE(n) + 0x4Cu + (c) * 0x20u)
#define WP_LATENCY_MAX_MASK          0x0000FFFFu
#define WP_STALL(n, c)               (WP_NODE(n) + 0x50u + (c) * 0x20u)

#endif
