// Shared widths, fields, record types and codes of the burst scheduler.
`ifndef PK_DEFS_VH
`define PK_DEFS_VH

// SIZES
`define PK_NUM_ONU          256
`define PK_ONU_W            8
`define PK_NUM_ALLOC        1024
`define PK_ALLOC_W          10
`define PK_ALLOC_ID_W       12           // report and notice field, 1024 and up invalid
`define PK_MAX_ALLOC_PER_ONU 16
`define PK_ACOUNT_W         5
`define PK_MAX_RECORDS      512
`define PK_REC_CNT_W        10
`define PK_NUM_PROFILE      4
`define PK_PROF_W           2
`define PK_NUM_PINNED       32
`define PK_PIN_W            5
`define PK_MAX_EQD_UPD      8

// REDUCED UNIT RUNS
// A unit laid out on its own may be built for fewer ONUs with -D PK_UNIT_ONUS=n.
// The ONU number keeps its PK_ONU_W bits, so the ports of the unit keep their
// widths and only the per-ONU state shrinks.
`ifdef PK_UNIT_ONUS
`undef PK_NUM_ONU
`define PK_NUM_ONU          `PK_UNIT_ONUS
`endif

// pk_csr may be built with fewer pinned slots with -D PK_UNIT_PINS=n, a power
// of two from 2 to 32. Slot numbers keep their PK_PIN_W bits and the register
// map keeps all 32 slots, of which the missing ones read 0 and ignore writes.
`ifdef PK_UNIT_PINS
`undef PK_NUM_PINNED
`define PK_NUM_PINNED       `PK_UNIT_PINS
`endif

// TIME
`define PK_FRAME_WORDS      100000
`define PK_WORD_W           17
`define PK_FCYC_W           17
`define PK_FRAME_CYC_MAX    66666
`define PK_FRAME_W          32
`define PK_TAG_W            3
`define PK_FR16_W           16
`define PK_SF_FRAMES        8
`define PK_SWAP_HOLD        2048         // earliest cutoff cycle of a swap frame

// RATES AND GRANTS
`define PK_RATE_FRAC        6
`define PK_RATE_W           23           // 17.6 words per frame
`define PK_MAXR_W           17
`define PK_WEIGHT_W         8
`define PK_GRANT_W          17
`define PK_EST_W            24
`define PK_OCC_W            24
`define PK_SHARE_FRAC       18
`define PK_SHARE_W          35           // 17.18
`define PK_DEF_FRAC         8
`define PK_DEF_W            25           // 17.8
`define PK_WSUM_W           18
`define PK_EQD_W            22           // bits

// STREAMS
`define PK_AXIL_AW          12
`define PK_AXIL_DW          32
`define PK_STREAM_W         64

// REPORT BEAT
`define PK_RPT_ALLOC        11:0
`define PK_RPT_ONU          23:16
`define PK_RPT_TAG          26:24
`define PK_RPT_OCC          55:32
`define PK_RPT_RSVD_MASK    64'hFF00_0000_F800_F000

// NOTICE BEAT
`define PK_NTC_ALLOC        11:0
`define PK_NTC_FRAME        31:16
`define PK_NTC_DEMAND       48:32
`define PK_NTC_RSVD_MASK    64'hFFFE_0000_0000_F000

// MAP RECORD FIELDS
`define PK_REC_TYPE         63:60
`define PK_REC_ONU          59:52
`define PK_REC_PROF         51:50
`define PK_REC_ALLOC        49:40
`define PK_REC_START        33:17
`define PK_REC_LEN          16:0
`define PK_REC_FRAME        31:0
`define PK_REC_EQD          21:0
`define PK_REC_ABORT        59
`define PK_REC_COUNT        47:32
`define PK_REC_CRC          31:0

// MAP RECORD TYPES
`define PK_RT_HEADER        4'h1
`define PK_RT_GRANT         4'h2
`define PK_RT_BURST         4'h3
`define PK_RT_PINNED        4'h4
`define PK_RT_RANGING       4'h5
`define PK_RT_DISCOVERY     4'h6
`define PK_RT_EQD           4'h7
`define PK_RT_TRAILER       4'hF

// SLA ENTRY (128 BITS)
`define PK_SLA_FIXED        22:0
`define PK_SLA_ASSURED      54:32
`define PK_SLA_MAXR         80:64
`define PK_SLA_WEIGHT       95:88
`define PK_SLA_ONU          103:96
`define PK_SLA_EN           127

// ONU TABLE ENTRY (64 BITS)
`define PK_ONU_PRESET       21:0
`define PK_ONU_MODE         33:32
`define PK_ONU_PROF         37:36
`define PK_ONU_FIRST        49:40
`define PK_ONU_COUNT        60:56

// ONU MODES
`define PK_MODE_OFF         2'd0
`define PK_MODE_RANGE       2'd1
`define PK_MODE_PRESET      2'd2

// ALLOCATION CONTEXT (128 BITS)
`define PK_ACX_EST          23:0
`define PK_ACX_LRF          39:24
`define PK_ACX_LGF          55:40
`define PK_ACX_H0           75:56
`define PK_ACX_H1           95:76
`define PK_ACX_H2           115:96
`define PK_HIST_W           20           // grant 16:0, tag 19:17

// ONU CONTEXT (64 BITS)
`define PK_OCX_EQD          21:0
`define PK_OCX_STATE        26:24
`define PK_OCX_DRIFT        47:32
`define PK_OCX_MISS         55:48

// ONU STATES
`define PK_OST_OFF          3'd0
`define PK_OST_UNRANGED     3'd1
`define PK_OST_EQD_PEND     3'd2
`define PK_OST_SERVICE      3'd3
`define PK_OST_SUSPENDED    3'd4
`define PK_OST_FAILED       3'd5

// DBA CREDIT ENTRY (64 BITS)
`define PK_CRD_FIXED        5:0
`define PK_CRD_ASSURED      28:6
`define PK_CRD_DEFICIT      53:29

// PROFILE REGISTERS (TWO WORDS EACH)
`define PK_PRF_GUARD        7:0
`define PK_PRF_PREAMBLE     15:8
`define PK_PRF_DELIM        23:16
`define PK_PRF_RESET_LEAD   31:24
`define PK_PRF_OPEN_LEAD    39:32
`define PK_PRF_CLOSE_LAG    47:40
`define PK_PRF_W            64

// PINNED SLOT REGISTERS (TWO WORDS EACH)
`define PK_PIN_OFFSET       16:0
`define PK_PIN_EN           31
`define PK_PIN_SIZE         48:32
`define PK_PIN_ALLOC        61:52

// CONTEXT CLIENT OPS
`define PK_OP_W             3
`define PK_OP_NONE          3'd0
`define PK_OP_REPORT        3'd1
`define PK_OP_WRITE         3'd2
`define PK_OP_READ          3'd3
`define PK_OP_SET_EQD       3'd4
`define PK_OP_SET_STATE     3'd5
`define PK_OP_ADD_DRIFT     3'd6

// FLAG BITS
`define PK_FL_MISSING       0
`define PK_FL_SLIP          1
`define PK_FL_DEADLINE      2
`define PK_FL_ABORT         3
`define PK_FL_REFUSED       4
`define PK_FL_SHADOW_WR     5
`define PK_FL_RPT_DROP      6
`define PK_FL_STALE         7
`define PK_FL_SWAPPED       8
`define PK_FL_LOCK          9
`define PK_FL_RANGE_FAIL    10
`define PK_FL_SUSPEND       11
`define PK_FL_NOTICE_MISS   12
`define PK_FL_ROGUE         13
`define PK_FL_BRX_LATE      14

// COMMIT REFUSAL REASONS
`define PK_RSN_NONE         4'd0
`define PK_RSN_ALLOC_RANGE  4'd1
`define PK_RSN_ALLOC_ONU    4'd2
`define PK_RSN_RATE         4'd3
`define PK_RSN_PIN_OVERLAP  4'd4
`define PK_RSN_PIN_FRAME    4'd5
`define PK_RSN_PROFILE      4'd6
`define PK_RSN_TIMELINE     4'd7
`define PK_RSN_ADMISSION    4'd8
`define PK_RSN_RECORDS      4'd9
`define PK_RSN_MODE         4'd10
`define PK_RSN_RANGE_FIT    4'd11
`define PK_RSN_MONITOR      4'd12

// REPORT DROP CAUSES
`define PK_DROP_RANGE       0
`define PK_DROP_DISABLED    1
`define PK_DROP_ONU         2
`define PK_DROP_INACTIVE    3
`define PK_DROP_RSVD        4
`define PK_DROP_TAG         5
`define PK_DROP_N           6

// NOTICE QUEUE
`define PK_NTC_ROWS         16           // target frames kept, horizon 15
`define PK_NTC_ROW_W        4
`define PK_NTC_CELLS        512
`define PK_NTC_CELL_AW      9
`define PK_NTC_CELL_W       32
`define PK_CELL_DEMAND      16:0
`define PK_CELL_ALLOC       26:17
`define PK_CELL_TAG         31:27
`define PK_NTC_TAG_W        5
`define PK_NTC_DEMAND_W     17
`define PK_PIN_BEAT_W       55           // last, offset, words, allocation, ONU, profile

// NOTICE MISS CAUSES
`define PK_NTC_LATE         0
`define PK_NTC_HORIZON      1
`define PK_NTC_NO_SLOT      2
`define PK_NTC_REASSIGNED   3
`define PK_NTC_DISABLED     4
`define PK_NTC_EXPIRED      5
`define PK_NTC_TRUNCATED    6
`define PK_NTC_MISS_N       7
// BURST DESCRIPTOR
`define PK_BURST_W          117
`define PK_BD_OFS_W         18           // two's complement words from word 0
`define PK_BD_RESET         17:0
`define PK_BD_OPEN          35:18
`define PK_BD_CLOSE         53:36
`define PK_BD_PROF          55:54
`define PK_BD_ONU           63:56
`define PK_BD_DELIM         81:64
`define PK_BD_FIRST         91:82
`define PK_BD_COUNT         96:92
`define PK_BD_KIND          98:97
`define PK_BD_LAST          116:99       // last word of the burst or window
`define PK_KIND_BURST       2'd0
`define PK_KIND_PINNED      2'd1
`define PK_KIND_RANGING     2'd2
`define PK_KIND_DISCOVERY   2'd3

// MONITOR
`define PK_OP_MON           3'd7         // ONU context op of the arrival monitor
`define PK_OCX_BLOCK        30           // the last monitor op closed a drift block
`define PK_OCX_HELD         31
`define PK_OCX_COUNT        63:56        // drift samples in the open block
`define PK_MON_ERR          15:0         // monitor op argument fields
`define PK_MON_SHIFT        18:16
`define PK_MON_SAMPLE       24
`define PK_MON_MISS_INC     25
`define PK_MON_MISS_CLR     26
`define PK_MON_RESET        27
`define PK_SUSP_WINDOW      2'd1
`define PK_SUSP_MISSING     2'd2
// CSR
`define PK_FL_DISC_OVF      15
`define PK_FL_RANGED        16
`define PK_FL_UNMATCHED     17
`define PK_FL_MISS_BURST    18
`define PK_FL_N             19
`define PK_INIT_N           8            // rpt, ctx, dba, map, range, notice, mon, stat
`define PK_STAT_W           48           // granted and received words per allocation
// RANGE
`define PK_BD_NONE          18'h20000    // strobe field of a window part without that strobe
`define PK_QWI_W            40
`define PK_QWI_KIND         39:38
`define PK_QWI_ONU          37:30
`define PK_QWI_HEAD         29           // part holds the window start
`define PK_QWI_TAIL         28           // part holds the window end
`define PK_QWI_GRANT        27           // part holds the grant
`define PK_QWI_GWORD        26:10
`define PK_QWI_BLEN         9:0

`endif
