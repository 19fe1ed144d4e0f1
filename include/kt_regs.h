/* Keene-TLB register map, stream descriptor and fault record layouts */
#ifndef KT_REGS_H
#define KT_REGS_H

/*
 * Both APB banks share the map below 0x100. PPROT[1] selects the bank, and
 * registers from 0x100 up exist in the secure bank only. A normal-bank access
 * to them, or an access to an offset not listed here, reads zero, ignores the
 * write and returns PSLVERR.
 */
#define KT_PPROT_NORMAL_BANK 0x2u

/* Register offsets */
#define KT_ID_OFFSET             0x000u
#define KT_CTRL_OFFSET           0x004u
#define KT_STATUS_OFFSET         0x008u
#define KT_STRTAB_BASE_LO_OFFSET 0x010u
#define KT_STRTAB_BASE_HI_OFFSET 0x014u
#define KT_STRTAB_SIZE_OFFSET    0x018u
#define KT_CMD_ADDR_OFFSET       0x020u
#define KT_CMD_CTX_OFFSET        0x024u
#define KT_CMD_OP_OFFSET         0x028u
#define KT_CMD_STATUS_OFFSET     0x02Cu
#define KT_SYNC_COUNT_OFFSET     0x030u
#define KT_FQ_BASE_LO_OFFSET     0x040u
#define KT_FQ_BASE_HI_OFFSET     0x044u
#define KT_FQ_SIZE_OFFSET        0x048u
#define KT_FQ_PROD_OFFSET        0x04Cu
#define KT_FQ_CONS_OFFSET        0x050u
#define KT_FQ_STATUS_OFFSET      0x054u
#define KT_CLOCK_GATE_OFFSET     0x100u
#define KT_QCH_CTRL_OFFSET       0x104u

/* Every register resets to zero except ID, and CMD_STATUS reads 8 free entries */
#define KT_ID_VALUE 0x4B540100u

/* CTRL */
#define KT_CTRL_ENABLE_SHIFT    0u
#define KT_CTRL_ENABLE_MASK     0x00000001u
#define KT_CTRL_PF_ENABLE_SHIFT 1u
#define KT_CTRL_PF_ENABLE_MASK  0x00000002u
#define KT_CTRL_FQ_ENABLE_SHIFT 2u
#define KT_CTRL_FQ_ENABLE_MASK  0x00000004u

/* STATUS, write 1 to clear */
#define KT_STATUS_RING_RESET_SHIFT 0u
#define KT_STATUS_RING_RESET_MASK  0x00000001u

/* STRTAB_BASE_LO and STRTAB_BASE_HI: table base bits 31:5 and 39:32 */
#define KT_STRTAB_BASE_LO_BASE_SHIFT 5u
#define KT_STRTAB_BASE_LO_BASE_MASK  0xFFFFFFE0u
#define KT_STRTAB_BASE_HI_BASE_SHIFT 0u
#define KT_STRTAB_BASE_HI_BASE_MASK  0x000000FFu

/* STRTAB_SIZE: number of streams. Values above 256 read back as written and act as 256 */
#define KT_STRTAB_SIZE_STREAMS_SHIFT 0u
#define KT_STRTAB_SIZE_STREAMS_MASK  0x000001FFu
#define KT_STRTAB_SIZE_MAX           256u

/* CMD_ADDR: page number for address commands */
#define KT_CMD_ADDR_PAGE_SHIFT 0u
#define KT_CMD_ADDR_PAGE_MASK  0x1FFFFFFFu

/* CMD_CTX */
#define KT_CMD_CTX_ASID_SHIFT 0u
#define KT_CMD_CTX_ASID_MASK  0x0000FFFFu
#define KT_CMD_CTX_VMID_SHIFT 16u
#define KT_CMD_CTX_VMID_MASK  0x3FFF0000u

/* CMD_OP, write only */
#define KT_CMD_OP_OPCODE_SHIFT 0u
#define KT_CMD_OP_OPCODE_MASK  0x0000000Fu
#define KT_CMD_OP_SID_SHIFT    8u
#define KT_CMD_OP_SID_MASK     0x0000FF00u

/* Opcodes */
#define KT_CMD_INV_S1_ADDR      1u
#define KT_CMD_INV_S1_ADDR_VMID 2u
#define KT_CMD_INV_S2_ADDR      3u
#define KT_CMD_INV_ASID         4u
#define KT_CMD_INV_VMID         5u
#define KT_CMD_INV_WORLD        6u
#define KT_CMD_INV_STREAM       7u
#define KT_CMD_INV_ALL          8u
#define KT_CMD_SYNC             9u

/* CMD_STATUS, ERROR is write 1 to clear */
#define KT_CMD_STATUS_FREE_SHIFT  0u
#define KT_CMD_STATUS_FREE_MASK   0x0000000Fu
#define KT_CMD_STATUS_ERROR_SHIFT 8u
#define KT_CMD_STATUS_ERROR_MASK  0x00000100u

/* SYNC_COUNT: syncs of this bank completed, modulo 2^32 */
#define KT_SYNC_COUNT_COUNT_SHIFT 0u
#define KT_SYNC_COUNT_COUNT_MASK  0xFFFFFFFFu

/* FQ_BASE_LO and FQ_BASE_HI: fault queue base bits 31:5 and 39:32 */
#define KT_FQ_BASE_LO_BASE_SHIFT 5u
#define KT_FQ_BASE_LO_BASE_MASK  0xFFFFFFE0u
#define KT_FQ_BASE_HI_BASE_SHIFT 0u
#define KT_FQ_BASE_HI_BASE_MASK  0x000000FFu

/* FQ_SIZE: log2 of the queue size in records */
#define KT_FQ_SIZE_LOG2_SHIFT 0u
#define KT_FQ_SIZE_LOG2_MASK  0x0000000Fu

/* FQ_PROD and FQ_CONS */
#define KT_FQ_PROD_INDEX_SHIFT 0u
#define KT_FQ_PROD_INDEX_MASK  0x0000FFFFu
#define KT_FQ_CONS_INDEX_SHIFT 0u
#define KT_FQ_CONS_INDEX_MASK  0x0000FFFFu

/* FQ_STATUS, both bits write 1 to clear */
#define KT_FQ_STATUS_OVERFLOW_SHIFT    0u
#define KT_FQ_STATUS_OVERFLOW_MASK     0x00000001u
#define KT_FQ_STATUS_WRITE_ERROR_SHIFT 1u
#define KT_FQ_STATUS_WRITE_ERROR_MASK  0x00000002u

/* CLOCK_GATE, secure only: one enable per unit */
#define KT_CLOCK_GATE_PORTS_SHIFT  0u
#define KT_CLOCK_GATE_PORTS_MASK   0x0000000Fu
#define KT_CLOCK_GATE_PORT(n)      (1u << (n))
#define KT_CLOCK_GATE_L2_SHIFT     4u
#define KT_CLOCK_GATE_L2_MASK      0x00000010u
#define KT_CLOCK_GATE_WALKER_SHIFT 5u
#define KT_CLOCK_GATE_WALKER_MASK  0x00000020u
#define KT_CLOCK_GATE_FAULT_SHIFT  6u
#define KT_CLOCK_GATE_FAULT_MASK   0x00000040u

/* QCH_CTRL, secure only */
#define KT_QCH_CTRL_ACCEPT_ENABLE_SHIFT 0u
#define KT_QCH_CTRL_ACCEPT_ENABLE_MASK  0x00000001u

/* Stream descriptor: 32 bytes at STRTAB_BASE + 32 * stream ID, four 64-bit words */
#define KT_DESC_BYTES 32u

#define KT_DESC_W0_V_SHIFT      0u
#define KT_DESC_W0_V_MASK       0x0000000000000001ull
#define KT_DESC_W0_S1EN_SHIFT   1u
#define KT_DESC_W0_S1EN_MASK    0x0000000000000002ull
#define KT_DESC_W0_S2EN_SHIFT   2u
#define KT_DESC_W0_S2EN_MASK    0x0000000000000004ull
#define KT_DESC_W0_PFEN_SHIFT   3u
#define KT_DESC_W0_PFEN_MASK    0x0000000000000008ull
#define KT_DESC_W0_PFDIST_SHIFT 4u
#define KT_DESC_W0_PFDIST_MASK  0x0000000000000070ull
#define KT_DESC_W0_ASID_SHIFT   16u
#define KT_DESC_W0_ASID_MASK    0x00000000FFFF0000ull
#define KT_DESC_W0_VMID_SHIFT   32u
#define KT_DESC_W0_VMID_MASK    0x00003FFF00000000ull
#define KT_DESC_W1_S1ROOT_SHIFT 0u
#define KT_DESC_W1_S1ROOT_MASK  0x000000001FFFFFFFull
#define KT_DESC_W2_S2ROOT_SHIFT 0u
#define KT_DESC_W2_S2ROOT_MASK  0x000000000FFFFFFFull

/* Fault record: 32 bytes at FQ_BASE + 32 * FQ_PROD, four 64-bit words */
#define KT_FAULT_RECORD_BYTES 32u

#define KT_FAULT_W0_CAUSE_SHIFT       0u
#define KT_FAULT_W0_CAUSE_MASK        0x000000000000000Full
#define KT_FAULT_W0_STAGE_SHIFT       4u
#define KT_FAULT_W0_STAGE_MASK        0x0000000000000030ull
#define KT_FAULT_W0_IMPLICIT_SHIFT    6u
#define KT_FAULT_W0_IMPLICIT_MASK     0x0000000000000040ull
#define KT_FAULT_W0_WORLD_SHIFT       7u
#define KT_FAULT_W0_WORLD_MASK        0x0000000000000080ull
#define KT_FAULT_W0_WRITE_SHIFT       8u
#define KT_FAULT_W0_WRITE_MASK        0x0000000000000100ull
#define KT_FAULT_W0_INSTRUCTION_SHIFT 9u
#define KT_FAULT_W0_INSTRUCTION_MASK  0x0000000000000200ull
#define KT_FAULT_W0_PRIVILEGED_SHIFT  10u
#define KT_FAULT_W0_PRIVILEGED_MASK   0x0000000000000400ull
#define KT_FAULT_W0_PORT_SHIFT        12u
#define KT_FAULT_W0_PORT_MASK         0x0000000000003000ull
#define KT_FAULT_W0_STREAM_SHIFT      16u
#define KT_FAULT_W0_STREAM_MASK       0x0000000000FF0000ull
#define KT_FAULT_W1_ADDR_SHIFT        0u
#define KT_FAULT_W1_ADDR_MASK         0x000001FFFFFFFFFFull
#define KT_FAULT_W2_GPA_SHIFT         0u
#define KT_FAULT_W2_GPA_MASK          0x000001FFFFFFFFFFull
#define KT_FAULT_W3_ASID_SHIFT        0u
#define KT_FAULT_W3_ASID_MASK         0x000000000000FFFFull
#define KT_FAULT_W3_VMID_SHIFT        16u
#define KT_FAULT_W3_VMID_MASK         0x000000003FFF0000ull

/* Fault causes */
#define KT_FAULT_STREAM      1u
#define KT_FAULT_DESC_ACCESS 2u
#define KT_FAULT_ADDRESS     3u
#define KT_FAULT_INVALID     4u
#define KT_FAULT_RESERVED    5u
#define KT_FAULT_ACCESS_FLAG 6u
#define KT_FAULT_DIRTY       7u
#define KT_FAULT_PERMISSION  8u
#define KT_FAULT_BUS         9u

#endif /* KT_REGS_H */
