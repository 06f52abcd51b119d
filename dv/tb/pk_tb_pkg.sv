package pk_tb_pkg;

  // TIME BASE
  localparam int FRAME_WORDS = 100000;
  localparam int CLK_HALF_HI = 938;  // ps, 1.875 ns period
  localparam int CLK_HALF_LO = 937;
  localparam int ACLK_HALF = 2500;

  // REGISTERS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_CAPABILITY = 12'h008;
  localparam bit [11:0] REG_CTRL = 12'h010;
  localparam bit [11:0] REG_STATUS = 12'h014;
  localparam bit [11:0] REG_REFUSE = 12'h018;
  localparam bit [11:0] REG_FLAGS = 12'h020;
  localparam bit [11:0] REG_IRQ_EN = 12'h024;
  localparam bit [11:0] REG_TIME_FRAME = 12'h030;
  localparam bit [11:0] REG_TIME_WORD = 12'h034;
  localparam bit [11:0] REG_TIME_CYCLE = 12'h038;
  localparam bit [11:0] REG_CNT_BASE = 12'h040;
  localparam bit [11:0] REG_CUTOFF = 12'h080;
  localparam bit [11:0] REG_DEADLINE = 12'h084;
  localparam bit [11:0] REG_POLL = 12'h088;
  localparam bit [11:0] REG_STALE = 12'h08C;
  localparam bit [11:0] REG_QW_ALLOW = 12'h090;
  localparam bit [11:0] REG_T_EQ = 12'h094;
  localparam bit [11:0] REG_TX_LATENCY = 12'h098;
  localparam bit [11:0] REG_EQD_MAX = 12'h09C;
  localparam bit [11:0] REG_RESP_TIME = 12'h0A0;
  localparam bit [11:0] REG_PROF_BASE = 12'h100;
  localparam bit [11:0] REG_PIN_BASE = 12'h200;
  localparam bit [11:0] REG_TBL_CMD = 12'h300;
  localparam bit [11:0] REG_TBL_DATA0 = 12'h310;

  // RANGING AND MONITOR REGISTERS
  localparam bit [11:0] REG_DISC_PERIOD = 12'h0A4;
  localparam bit [11:0] REG_DISC_SPREAD = 12'h0A8;
  localparam bit [11:0] REG_RANGE_RETRY = 12'h0AC;
  localparam bit [11:0] REG_RANGE_CMD = 12'h0B0;
  localparam bit [11:0] REG_DRIFT_WINDOW = 12'h0B4;
  localparam bit [11:0] REG_DRIFT_THRESH = 12'h0B8;
  localparam bit [11:0] REG_MISS_LIMIT = 12'h0BC;
  localparam bit [11:0] REG_CNT_RANGE_FAIL = 12'h0E4;
  localparam bit [11:0] REG_CNT_DISC_OVF = 12'h0E8;
  localparam bit [11:0] REG_CNT_MON_UNMATCHED = 12'h0EC;
  localparam bit [11:0] REG_CNT_MON_MISSING = 12'h0F0;
  localparam bit [11:0] REG_CNT_MON_SUSPEND = 12'h0F4;
  localparam bit [11:0] REG_CNT_ROGUE_TOTAL = 12'h0F8;
  localparam bit [11:0] REG_CNT_ROGUE_FRAME = 12'h0FC;
  localparam bit [11:0] REG_DISC_LOG = 12'h340;
  localparam bit [11:0] REG_DISC_LOG_LEVEL = 12'h344;
  localparam bit [11:0] REG_MON_ONU = 12'h350;
  localparam bit [11:0] REG_RANGE_ONU = 12'h354;

  // COUNTER INDICES
  localparam int CNT_RPT_ACCEPTED = 0;
  localparam int CNT_RPT_DROP_RANGE = 1;
  localparam int CNT_RPT_DROP_DISABLED = 2;
  localparam int CNT_RPT_DROP_ONU = 3;
  localparam int CNT_RPT_DROP_INACTIVE = 4;
  localparam int CNT_RPT_DROP_RSVD = 5;
  localparam int CNT_RPT_DROP_TAG = 6;
  localparam int CNT_STALE = 7;
  localparam int CNT_MAP_SENT = 8;
  localparam int CNT_MAP_ABORT = 9;
  localparam int CNT_DEADLINE_MISS = 10;
  localparam int CNT_MISSING_STROBE = 11;
  localparam int CNT_SLIP = 12;
  localparam int CNT_DBA_CUT = 13;
  localparam int CNT_BRX_LATE = 14;
  localparam int CNT_NOTICE_MISS = 15;

  // FLAGS
  localparam int FL_MISSING = 0;
  localparam int FL_SLIP = 1;
  localparam int FL_DEADLINE = 2;
  localparam int FL_ABORT = 3;
  localparam int FL_REFUSED = 4;
  localparam int FL_SHADOW_WR = 5;
  localparam int FL_RPT_DROP = 6;
  localparam int FL_STALE = 7;
  localparam int FL_SWAPPED = 8;
  localparam int FL_LOCK = 9;
  localparam int FL_BRX_LATE = 14;
  localparam int FL_RANGE_FAIL = 10;
  localparam int FL_SUSPEND = 11;
  localparam int FL_ROGUE = 13;
  localparam int FL_DISC_OVF = 15;
  localparam int FL_RANGED = 16;
  localparam int FL_UNMATCHED = 17;
  localparam int FL_MISS_BURST = 18;

  // TABLES AND MODES
  localparam int TBL_SLA = 0;
  localparam int TBL_ONU = 1;
  localparam int TBL_SLA_ACT = 2;
  localparam int TBL_ONU_ACT = 3;
  localparam int TBL_ACTX = 4;
  localparam int TBL_OCTX = 5;
  localparam int MODE_OFF = 0;
  localparam int MODE_RANGE = 1;
  localparam int MODE_PRESET = 2;
  localparam int OST_UNRANGED = 1;
  localparam int OST_EQD_PEND = 2;
  localparam int OST_SERVICE = 3;
  localparam int OST_SUSPENDED = 4;
  localparam int OST_FAILED = 5;

  // REFUSAL REASONS
  localparam int RSN_ALLOC_RANGE = 1;
  localparam int RSN_ALLOC_ONU = 2;
  localparam int RSN_RATE = 3;
  localparam int RSN_PIN_OVERLAP = 4;
  localparam int RSN_PIN_FRAME = 5;
  localparam int RSN_PROFILE = 6;
  localparam int RSN_TIMELINE = 7;
  localparam int RSN_ADMISSION = 8;
  localparam int RSN_RECORDS = 9;
  localparam int RSN_MODE = 10;
  localparam int RSN_RANGE_FIT = 11;
  localparam int RSN_MONITOR = 12;

  // RECORD TYPES
  localparam bit [3:0] RT_HEADER = 4'h1;
  localparam bit [3:0] RT_GRANT = 4'h2;
  localparam bit [3:0] RT_BURST = 4'h3;
  localparam bit [3:0] RT_EQD = 4'h7;
  localparam bit [3:0] RT_RANGING = 4'h5;
  localparam bit [3:0] RT_DISCOVERY = 4'h6;
  localparam bit [3:0] RT_TRAILER = 4'hF;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // STROBE KINDS
  localparam int SK_RESET = 0;
  localparam int SK_OPEN = 1;
  localparam int SK_CLOSE = 2;

  typedef struct packed {
    bit [7:0] guard;
    bit [7:0] preamble;
    bit [7:0] delim;
    bit [7:0] reset_lead;
    bit [7:0] open_lead;
    bit [7:0] close_lag;
  } profile_t;

  typedef struct {
    int unsigned fixed;
    int unsigned assured;
    int unsigned maxr;
    int unsigned weight;
    int unsigned onu;
    bit en;
  } sla_t;

  typedef struct {
    int unsigned preset;
    int unsigned mode;
    int unsigned prof;
    int unsigned first;
    int unsigned count;
  } onu_t;

  // ENTRY PACKING
  function automatic bit [127:0] sla_pack(sla_t s);
    bit [127:0] e = '0;
    e[22:0] = s.fixed[22:0];
    e[54:32] = s.assured[22:0];
    e[80:64] = s.maxr[16:0];
    e[95:88] = s.weight[7:0];
    e[103:96] = s.onu[7:0];
    e[127] = s.en;
    return e;
  endfunction

  function automatic bit [63:0] onu_pack(onu_t o);
    bit [63:0] e = '0;
    e[21:0] = o.preset[21:0];
    e[33:32] = o.mode[1:0];
    e[37:36] = o.prof[1:0];
    e[49:40] = o.first[9:0];
    e[60:56] = o.count[4:0];
    return e;
  endfunction

  function automatic bit [31:0] prof_word_a(profile_t p);
    return {p.reset_lead, p.delim, p.preamble, p.guard};
  endfunction

  function automatic bit [31:0] prof_word_b(profile_t p);
    return {16'h0, p.close_lag, p.open_lead};
  endfunction

  function automatic int prof_overhead(profile_t p);
    return int'(p.guard) + int'(p.preamble) + int'(p.delim);
  endfunction

  function automatic profile_t prof_make(int guard, int preamble, int delim, int reset_lead,
                                         int open_lead, int close_lag);
    profile_t p;
    p.guard = guard[7:0];
    p.preamble = preamble[7:0];
    p.delim = delim[7:0];
    p.reset_lead = reset_lead[7:0];
    p.open_lead = open_lead[7:0];
    p.close_lag = close_lag[7:0];
    return p;
  endfunction

  // NOTICES
  localparam bit [11:0] REG_NTC_BASE = 12'h0C0;
  localparam int NTC_COUNTERS = 9;  // NTC_ACCEPTED, then the misses from NTC_LATE to NTC_QW_DROP
  localparam int FL_NOTICE_MISS = 12;
  localparam bit [3:0] RT_PINNED = 4'h4;
  localparam bit [63:0] NTC_RSVD_MASK = 64'hFFFE_0000_0000_F000;

  function automatic bit [63:0] notice_beat(int alloc, int target, int demand);
    bit [63:0] beat = '0;
    beat[11:0] = alloc[11:0];
    beat[31:16] = target[15:0];
    beat[48:32] = demand[16:0];
    return beat;
  endfunction

  // CRC-32 IEEE 802.3, REFLECTED
  function automatic bit [31:0] crc32_byte(bit [31:0] crc, bit [7:0] data);
    bit [31:0] c = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
    return c;
  endfunction

  // Running value before the final XOR, seeded with all ones.
  function automatic bit [31:0] crc32_beat(bit [31:0] crc, bit [63:0] beat);
    bit [31:0] c = crc;
    for (int i = 0; i < 8; i++) c = crc32_byte(c, beat[8*i+:8]);
    return c;
  endfunction

endpackage
