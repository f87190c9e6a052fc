`ifndef MPF_DEFS_VH
`define MPF_DEFS_VH

// storage
// MPF_SMALL selects the reduced table sizes of the proofs and the netlist tests.
// MPF_LAYOUT selects those of the unit layouts, which are the MPF_SMALL sizes
// except for a link table large enough to be built from macros.
`ifdef MPF_LAYOUT
`define MPF_SMALL
`endif
`define MPF_RAM_FLOP_MAX_BITS 4096

// retire group
`define MPF_LANES 4
`define MPF_REC_LANES 2
`define MPF_XLEN 64
`define MPF_INSN_W 32
`define MPF_PRIV_W 2
`define MPF_PRIV_U 2'b00
`define MPF_PRIV_S 2'b01
`define MPF_PRIV_M 2'b11
`define MPF_FUNCT3_W 3
`define MPF_REG_W 5

// addresses
`define MPF_VA_W 64
`define MPF_PA_W 56
`define MPF_LINE_OFF_W 6
`define MPF_PAGE_OFF_W 12
`define MPF_PA_LINE_W 50
`define MPF_VA_LINE_W 58
`define MPF_VPN_W 36
`define MPF_PPN_W 44
`define MPF_CANON_MSB 47
`define MPF_ASID_W 16
`define MPF_LINE_W 512
`define MPF_WORD_W 64

// identifiers
`define MPF_HASH_W 16
`define MPF_STAMP_W 10
`define MPF_GEN_W 6
`define MPF_TGEN_W 4
`define MPF_PF_ID_W 12
`define MPF_PF_ID_LINK_BIT 11
`define MPF_L2_TAG_W 4
`define MPF_TLB_ID_W 1

// link table
`define MPF_LINK_SLOTS 4
`define MPF_LINK_SLOT_W 2
`define MPF_ALPHAS 4
`define MPF_ALPHA_W 2
`define MPF_BETA_W 48
`define MPF_Q_W 2
`define MPF_K_W 5
`define MPF_K_MAX 16
`define MPF_OB_ENTRIES 16
`ifdef MPF_LAYOUT
`define MPF_LINK_ENTRIES 128
`define MPF_LINK_BANK_ENTRIES 64
`define MPF_LINK_IDX_W 7
`define MPF_LINK_BANK_IDX_W 6
`define MPF_LINK_TAG_W 9
`define MPF_LINK_QUEUE_DEPTH 8
`define MPF_LINK_QUEUE_PTR_W 3
`define MPF_CSEL_ENTRIES 32
`define MPF_CSEL_IDX_W 5
`elsif MPF_SMALL
`define MPF_LINK_ENTRIES 8
`define MPF_LINK_BANK_ENTRIES 4
`define MPF_LINK_IDX_W 3
`define MPF_LINK_BANK_IDX_W 2
`define MPF_LINK_TAG_W 13
`define MPF_LINK_QUEUE_DEPTH 8
`define MPF_LINK_QUEUE_PTR_W 3
`define MPF_CSEL_ENTRIES 32
`define MPF_CSEL_IDX_W 5
`else
`define MPF_LINK_ENTRIES 512
`define MPF_LINK_BANK_ENTRIES 256
`define MPF_LINK_IDX_W 9
`define MPF_LINK_BANK_IDX_W 8
`define MPF_LINK_TAG_W 7
`define MPF_LINK_QUEUE_DEPTH 32
`define MPF_LINK_QUEUE_PTR_W 5
`define MPF_CSEL_ENTRIES 256
`define MPF_CSEL_IDX_W 8
`endif

// stride table
`define MPF_STRIDE_WAYS 4
`define MPF_STRIDE_WAY_W 2
`define MPF_STRIDE_LAST_W 48
`define MPF_STRIDE_W 24
`define MPF_D_W 5
`define MPF_D_MAX 16
`ifdef MPF_SMALL
`define MPF_STRIDE_SETS 4
`define MPF_STRIDE_SET_W 2
`define MPF_STRIDE_TAG_W 14
`else
`define MPF_STRIDE_SETS 64
`define MPF_STRIDE_SET_W 6
`define MPF_STRIDE_TAG_W 10
`endif

// chain tracker
`define MPF_CHASE_GEN_W 3
`define MPF_HOP_W 4
`define MPF_HOP_MAX 8
`define MPF_CHASE_TIMEOUT 256
`define MPF_CHASE_TIMER_W 9
`define MPF_CHASE_HOP_LIFE 64
`define MPF_CHASE_READS_W 7
`define MPF_CHASE_RING 8
`define MPF_CHASE_HASH_W 16
`define MPF_CHASE_LIFE_TICKS 64
`define MPF_CHASE_LIFE_W 6
`ifdef MPF_SMALL
`define MPF_CHASE_ENTRIES 16
`define MPF_CHASE_IDX_W 4
`else
`define MPF_CHASE_ENTRIES 32
`define MPF_CHASE_IDX_W 5
`endif

// translation and request
`define MPF_WALKS 2
`define MPF_MISSQ_DEPTH 4
`define MPF_CAND_QUEUE_DEPTH 4
`define MPF_VBUF_ENTRIES 4
`define MPF_VBUF_IDX_W 2
`define MPF_OUTQ_DEPTH 2
`define MPF_ORT_ENTRIES 16
`ifdef MPF_SMALL
`define MPF_UTLB_ENTRIES 4
`define MPF_FILTER_ENTRIES 16
`define MPF_FILTER_IDX_W 4
`else
`define MPF_UTLB_ENTRIES 16
`define MPF_FILTER_ENTRIES 64
`define MPF_FILTER_IDX_W 6
`endif

// accuracy monitor
`define MPF_ACC_MIN_ISSUES 16
`define MPF_ACC_EPOCH 512
`define MPF_ACC_SETTLE 256
`define MPF_ACC_LINK_THRESH_W 5
`define MPF_ACC_THRESH_W 8
`define MPF_ACC_REENABLE_W 20
`ifdef MPF_SMALL
`define MPF_ACC_ENTRIES 16
`else
`define MPF_ACC_ENTRIES 64
`endif

// request types
`define MPF_REQ_TYPE_W 2
`define MPF_REQ_PF_L2 2'd0
`define MPF_REQ_PF_L1 2'd1
`define MPF_REQ_VREAD 2'd2

// candidate sources, in arbitration order
`define MPF_SRC_W 2
`define MPF_SRC_VREAD 2'd0
`define MPF_SRC_CHASE 2'd1
`define MPF_SRC_DIRECT 2'd2
`define MPF_SRC_STRIDE 2'd3

// notice reasons toward the chain tracker
`define MPF_NOTE_W 3
`define MPF_NOTE_NONCANON 3'd0
`define MPF_NOTE_NULL 3'd1
`define MPF_NOTE_CROSS 3'd2
`define MPF_NOTE_FAULT 3'd3
`define MPF_NOTE_PERM 3'd4
`define MPF_NOTE_DUP 3'd5
`define MPF_NOTE_L2_ERR 3'd6
`define MPF_NOTE_OTHER 3'd7

// chain tracker events toward the link table
`define MPF_CEVT_W 2
`define MPF_CEVT_LATE 2'd0
`define MPF_CEVT_DUP 2'd1
`define MPF_CEVT_WORD 2'd2

// chase allocation kinds
`define MPF_ALLOC_KIND_W 2
`define MPF_ALLOC_RUNAHEAD 2'd0
`define MPF_ALLOC_HOP 2'd1
`define MPF_ALLOC_GRANT 2'd2

// event counters, one increment field each
`define MPF_CNT_INC_W 3
`define MPF_CNT_DROP_RECORD 0
`define MPF_CNT_DROP_OB_EXPIRE 1
`define MPF_CNT_DROP_OB_PURGE 2
`define MPF_CNT_DROP_LINK_QUEUE 3
`define MPF_CNT_OB_SUPERSEDED 4
`define MPF_CNT_DROP_CHASE_FULL 5
`define MPF_CNT_DROP_QUEUE_VREAD 6
`define MPF_CNT_DROP_QUEUE_CHASE 7
`define MPF_CNT_DROP_QUEUE_DIRECT 8
`define MPF_CNT_DROP_QUEUE_STRIDE 9
`define MPF_CNT_DROP_STALE 10
`define MPF_CNT_DROP_DISABLED 11
`define MPF_CNT_DROP_NONCANON 12
`define MPF_CNT_DROP_NULL 13
`define MPF_CNT_DROP_CROSS 14
`define MPF_CNT_DROP_FAULT 15
`define MPF_CNT_DROP_PERM 16
`define MPF_CNT_DROP_MISSQ 17
`define MPF_CNT_DROP_XLAT_OFF 18
`define MPF_CNT_DROP_FILTER 19
`define MPF_CNT_DROP_L2_ERR 20
`define MPF_CNT_DROP_TIMEOUT 21
`define MPF_CNT_DROP_RSP_UNMATCHED 22
`define MPF_CNT_DROP_TLB_UNMATCHED 23
`define MPF_CNT_DROP_TLB_STALE 24
`define MPF_CNT_DROP_WITHDRAW 25
`define MPF_CNT_DROP_ORT_FULL 26
`define MPF_CNT_DROP_CHASE_EVT 27
`define MPF_CNT_ISSUE_PF_L2 28
`define MPF_CNT_ISSUE_PF_L1 29
`define MPF_CNT_ISSUE_VREAD 30
`define MPF_CNT_USEFUL_L1 31
`define MPF_CNT_USEFUL_L2 32
`define MPF_CNT_LOADS 33
`define MPF_CNT_RECORDS 34
`define MPF_CNT_OBS_RECOGNIZED 35
`define MPF_CNT_LINKS_ALLOCATED 36
`define MPF_CNT_RUNAHEAD 37
`define MPF_CNT_HOPS 38
`define MPF_CNT_WALKS 39
`define MPF_CNT_DROP_FLIP 40
`define MPF_CNT_DROP_VBUF_FULL 41
`define MPF_CNT_CHASE_OFFWALK 42
`define MPF_CNT_CHASE_CYCLE 43
`define MPF_CNT_CHASE_LIFETIME 44
`define MPF_NUM_CNT 45

// register map, byte offsets
`define MPF_APB_ADDR_W 12
`define MPF_REG_CTRL 12'h000
`define MPF_REG_LIMITS 12'h004
`define MPF_REG_THRESH 12'h008
`define MPF_REG_REENABLE 12'h00c
`define MPF_REG_STATUS 12'h010
`define MPF_REG_ID 12'h014
`define MPF_REG_CNT_BASE 12'h100

// ctrl fields
`define MPF_CTRL_EN 0
`define MPF_CTRL_STRIDE_EN 1
`define MPF_CTRL_DIRECT_EN 2
`define MPF_CTRL_RUNAHEAD_EN 3
`define MPF_CTRL_HOP_EN 4
`define MPF_CTRL_L1_EN 5
`define MPF_CTRL_CNT_CLEAR 8

`endif
