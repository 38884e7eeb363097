// =============================================================================
// lhs_pkg.sv
// Shared parameters, types and message formats
// =============================================================================

package lhs_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NUM_PART = 24;
  localparam int unsigned PART_W = 5;
  localparam int unsigned NUM_CHAINS = 256;
  localparam int unsigned NUM_GROUPS = 16;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned CHAINS_PER_GRP = 16;
  localparam int unsigned MAX_CHAIN_LEN = 1024;
  localparam int unsigned CHAIN_LEN_W = 11;
  localparam int unsigned MAX_PATTERNS = 1 << 20;
  localparam int unsigned PATTERN_W = 21;
  localparam int unsigned DIV_MIN = 4;
  localparam int unsigned DIV_MAX = 16;
  localparam int unsigned DIV_W = 5;
  localparam int unsigned PRPG_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned WEIGHT_PRPG_W = 32;
  localparam int unsigned SEED_DEPTH = 512;
  localparam int unsigned SEED_ADDR_W = 9;
  localparam int unsigned SEED_W = 64;
  localparam int unsigned MASK_DEPTH = 64;
  localparam int unsigned MASK_ADDR_W = 6;
  localparam int unsigned MASK_COUNT_W = 7;
  localparam int unsigned SIG_DEPTH = 32;
  localparam int unsigned SIG_ADDR_W = 5;
  localparam int unsigned WINDOW_EXP_MAX = 20;
  localparam int unsigned WINDOW_EXP_W = 5;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_IDX_W = 4;
  localparam int unsigned NUM_CGROUPS = 8;
  localparam int unsigned NUM_LEVELS = 8;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned NUM_MODES = 4;
  localparam int unsigned NUM_LAUNCH = 2;

  // ===========================================================================
  // Tokens
  // ===========================================================================

  // base 0..1023, factor 0..15 eighths, rate 16..64: largest price is 7,673
  localparam int unsigned BUDGET_W = 10;
  localparam int unsigned BASE_W = 10;
  localparam int unsigned FACTOR_W = 4;
  localparam int unsigned RATE_W = 7;
  localparam int unsigned COST_W = 13;
  localparam int unsigned TOTAL_W = 18;
  localparam int unsigned RAMP_WINDOW = 256;
  localparam int unsigned WAIT_BOUND_W = 24;
  localparam int unsigned QUIESCE_TO_W = 16;

  // A memory session is priced as a plain logic session at factor 8 eighths
  localparam logic [FACTOR_W-1:0] MEM_FACTOR = 4'd8;

  // rate(d) = ceil(256 / d) for d = 4 .. 16
  localparam logic [RATE_W-1:0] RATE_TABLE[DIV_MIN:DIV_MAX] = '{
      7'd64,  // 4
      7'd52,  // 5
      7'd43,  // 6
      7'd37,  // 7
      7'd32,  // 8
      7'd29,  // 9
      7'd26,  // 10
      7'd24,  // 11
      7'd22,  // 12
      7'd20,  // 13
      7'd19,  // 14
      7'd18,  // 15
      7'd16  // 16
  };

  function automatic logic [RATE_W-1:0] rate_of(input logic [DIV_W-1:0] div);
    logic [RATE_W-1:0] rate;
    rate = RATE_TABLE[DIV_MAX];
    for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
      if (div == DIV_W'(d)) begin
        rate = RATE_TABLE[d];
      end
    end
    return rate;
  endfunction

  // ===========================================================================
  // Bus widths
  // ===========================================================================

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXI_MAX_OUTST = 4;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned RECORD_BEATS = 4;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned DESC_WORDS = 8;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CONFIG_WORDS = 5;
  localparam int unsigned MASK_BEATS = 4;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ===========================================================================
  // Modes
  // ===========================================================================

  typedef enum logic [1:0] {
    TOGGLE_PLAIN = 2'd0,
    TOGGLE_HALF  = 2'd1,
    TOGGLE_QUART = 2'd2,
    TOGGLE_EIGHT = 2'd3
  } toggle_mode_e;

  typedef enum logic [1:0] {
    MASK_NONE   = 2'd0,
    MASK_MEMORY = 2'd1,
    MASK_PRPG   = 2'd2
  } mask_mode_e;

  typedef enum logic [1:0] {
    CAPTURE_FULL      = 2'd0,
    CAPTURE_HALF      = 2'd1,
    CAPTURE_FULL_HALF = 2'd2,
    CAPTURE_HALF_FULL = 2'd3
  } capture_order_e;

  typedef enum logic {
    LAUNCH_LOC = 1'b0,
    LAUNCH_LOS = 1'b1
  } launch_e;

  typedef struct packed {
    logic             pause;
    logic [DIV_W-1:0] div;
  } rate_t;

  // ===========================================================================
  // Session command
  // ===========================================================================

  typedef enum logic {
    KIND_LOGIC  = 1'b0,
    KIND_MEMORY = 1'b1
  } sess_kind_e;

  typedef struct packed {
    sess_kind_e            kind;
    launch_e               launch;
    logic [AXI_ADDR_W-1:0] desc_addr;
    logic [DIV_W-1:0]      target_div;
    toggle_mode_e          mode;
    logic [PART_W-1:0]     part;
  } lhs_cmd_t;

  // ===========================================================================
  // Descriptor in memory, eight 64-bit words
  // ===========================================================================

  localparam logic [15:0] DESC_MAGIC = 16'h4C42;

  typedef struct packed {
    logic [MASK_COUNT_W-1:0] mask_count;
    mask_mode_e              mask_mode;
    logic                    reseed;
    logic                    flush;
    logic [WINDOW_EXP_W-1:0] window_exp;
    logic [PATTERN_W-1:0]    pattern_count;
    logic [CHAIN_LEN_W-1:0]  chain_len;
    logic [15:0]             magic;
  } desc_w0_t;

  typedef struct packed {
    logic [55:0]    reserved;
    capture_order_e order;
    logic [2:0]     dead_after;
    logic [2:0]     dead_before;
  } desc_w1_t;

  typedef struct packed {
    logic [31:0]              reserved;
    logic [WEIGHT_PRPG_W-1:0] weight_seed;
  } desc_w3_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] mask_addr;
    logic [AXI_ADDR_W-1:0] seed_addr;
  } desc_w5_t;

  typedef struct packed {
    logic [31:0]           reserved;
    logic [AXI_ADDR_W-1:0] expect_addr;
  } desc_w6_t;

  typedef struct packed {
    logic [63:0]       reserved7;
    desc_w6_t          w6;
    desc_w5_t          w5;
    logic [PRPG_W-1:0] mask_seed;
    desc_w3_t          w3;
    logic [PRPG_W-1:0] prpg_seed;
    desc_w1_t          w1;
    desc_w0_t          w0;
  } lhs_desc_t;

  // Session configuration as held by an engine (descriptor words 0 to 4)
  typedef struct packed {
    launch_e                  launch;
    logic [PRPG_W-1:0]        mask_seed;
    logic [WEIGHT_PRPG_W-1:0] weight_seed;
    logic [PRPG_W-1:0]        prpg_seed;
    logic [2:0]               dead_after;
    logic [2:0]               dead_before;
    capture_order_e           order;
    logic [MASK_COUNT_W-1:0]  mask_count;
    mask_mode_e               mask_mode;
    logic                     reseed;
    logic                     flush;
    logic [WINDOW_EXP_W-1:0]  window_exp;
    logic [PATTERN_W-1:0]     pattern_count;
    logic [CHAIN_LEN_W-1:0]   chain_len;
    toggle_mode_e             mode;
  } lhs_eng_cfg_t;

  // ===========================================================================
  // Result record in memory, four 64-bit beats
  // ===========================================================================

  typedef enum logic [3:0] {
    STATUS_PASS            = 4'd0,
    STATUS_FAIL            = 4'd1,
    STATUS_BAD_DESCRIPTOR  = 4'd2,
    STATUS_AXI_ERROR       = 4'd3,
    STATUS_QUIESCE_TIMEOUT = 4'd4,
    STATUS_SOFTWARE_ABORT  = 4'd5,
    STATUS_ENGINE_RESET    = 4'd6,
    STATUS_CENTRAL_RESET   = 4'd7,
    STATUS_INVALID_STATE   = 4'd8
  } status_e;

  localparam logic [PATTERN_W-1:0] NO_FAIL_WINDOW = '1;

  typedef struct packed {
    // beat 3
    logic [MISR_W-1:0]    signature;
    // beat 2
    logic [7:0]           reserved2;
    logic [7:0]           flush_chain;
    logic [5:0]           reserved2b;
    logic [PATTERN_W-1:0] windows;
    logic [PATTERN_W-1:0] fail_window;
    // beat 1
    logic [15:0]          stalls;
    logic [15:0]          throttles;
    logic [31:0]          cycles;
    // beat 0
    logic [10:0]          reserved0;
    logic [PATTERN_W-1:0] patterns;
    logic [11:0]          reserved0b;
    launch_e              launch;
    logic                 flush_run;
    logic                 flush_pass;
    logic                 pass;
    logic [3:0]           tag;
    status_e              status;
    logic [2:0]           reserved0c;
    logic [PART_W-1:0]    part;
  } lhs_record_t;


  // ===========================================================================
  // Memory BIST descriptor: four header words, then two words per memory
  // ===========================================================================

  localparam logic [15:0] MDESC_MAGIC = 16'h4D42;
  localparam int unsigned MDESC_HEADER_WORDS = 4;
  localparam int unsigned MDESC_ENTRY_WORDS = 2;
  localparam int unsigned MEM_MAX = 16;
  localparam int unsigned MEM_IDX_W = 4;
  localparam int unsigned MEM_COUNT_W = 5;
  localparam int unsigned MEM_ADDR_W = 16;
  localparam int unsigned MEM_ADDR_BITS_W = 5;
  localparam int unsigned MEM_DATA_W = 64;
  localparam int unsigned MEM_WIDTH_W = 7;
  localparam int unsigned MEM_BIT_W = 6;
  localparam int unsigned MEM_LAT_MAX = 4;
  localparam int unsigned MEM_LAT_W = 3;
  localparam int unsigned MEM_COL_LOG2_W = 2;
  localparam int unsigned MEM_SPARES_MAX = 2;
  localparam int unsigned MARCH_MAX = 8;
  localparam int unsigned MARCH_IDX_W = 3;
  localparam int unsigned MARCH_OPS_MAX = 6;
  localparam int unsigned MARCH_OP_IDX_W = 3;
  localparam int unsigned MARCH_COUNT_W = 4;
  localparam int unsigned NUM_BACKGROUNDS = 4;
  localparam int unsigned FAIL_COUNT_W = 16;
  localparam int unsigned MDESC_MAX_WORDS = MDESC_HEADER_WORDS + MDESC_ENTRY_WORDS * MEM_MAX;

  // Seed memory layout in a memory session
  localparam int unsigned MEM_ENTRY_BASE = 0;
  localparam int unsigned MEM_RESULT_BASE = 32;

  typedef enum logic [1:0] {
    BG_SOLID   = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW     = 2'd2,
    BG_COLUMN  = 2'd3
  } background_e;

  typedef enum logic {
    ORDER_COLUMN_FAST = 1'b0,
    ORDER_ROW_FAST    = 1'b1
  } addr_order_e;

  // One March operation: read or write, of the background or its inverse
  typedef struct packed {
    logic write;
    logic invert;
  } march_op_t;

  // One March element: direction (1 down), operation count 1 to 6, and the
  // operations, op[0] first
  typedef struct packed {
    march_op_t [MARCH_OPS_MAX-1:0] op;
    logic [MARCH_OP_IDX_W-1:0]     count;
    logic                          down;
  } march_elem_t;

  // Header word 0
  typedef struct packed {
    logic [27:0]                reserved;
    logic [3:0]                 elements;
    logic [NUM_BACKGROUNDS-1:0] backgrounds;
    logic                       reserved_b;
    addr_order_e                order;
    logic                       repair;
    logic [MEM_COUNT_W-1:0]     count;
    logic [3:0]                 reserved_c;
    logic [15:0]                magic;
  } mdesc_w0_t;

  // Header words 1 and 2 hold elements 0 to 3 and 4 to 7, element 4n in bits
  // 15:0. Header word 3 is reserved.
  typedef struct packed {march_elem_t [3:0] elem;} mdesc_march_t;

  // Memory entry, first word
  typedef struct packed {
    logic [24:0]                reserved;
    logic [MEM_LAT_W-1:0]       latency;
    logic [1:0]                 reserved_b;
    logic [1:0]                 spare_ios;
    logic [1:0]                 reserved_c;
    logic [1:0]                 spare_rows;
    logic [1:0]                 reserved_d;
    logic [1:0]                 col_mux_log2;
    logic                       reserved_e;
    logic [MEM_WIDTH_W-1:0]     width;
    logic [2:0]                 reserved_f;
    logic [MEM_ADDR_BITS_W-1:0] addr_bits;
    logic [3:0]                 reserved_g;
    logic [MEM_IDX_W-1:0]       id;
  } mdesc_entry_t;

  // ===========================================================================
  // Repair word: two spare rows, two spare IOs, entry n uses spare n
  // ===========================================================================

  typedef struct packed {
    logic                  valid;
    logic [MEM_ADDR_W-1:0] row;
  } repair_row_t;

  typedef struct packed {
    logic                 valid;
    logic [MEM_BIT_W-1:0] bit_index;
  } repair_io_t;

  typedef struct packed {
    repair_io_t [MEM_SPARES_MAX-1:0]  io;
    repair_row_t [MEM_SPARES_MAX-1:0] row;
  } lhs_repair_t;

  localparam int unsigned REPAIR_W = $bits(lhs_repair_t);

  // Spare mask order: row 0, row 1, IO 0, IO 1
  localparam int unsigned SPARE_MASK_W = 4;

  // ===========================================================================
  // Repair analysis
  // ===========================================================================

  // One analyzer per ordering of two rows and two IOs, four letters at most,
  // and four failing bits kept per fail
  localparam int unsigned SPARE_COUNT_W = 2;
  localparam int unsigned SPARE_IDX_W = 1;
  localparam int unsigned BIRA_ANALYZERS = 6;
  localparam int unsigned BIRA_LETTERS = 2 * MEM_SPARES_MAX;
  localparam int unsigned BIRA_USED_W = 3;
  localparam int unsigned BIRA_BITS = 4;

  typedef enum logic [1:0] {
    LETTER_NONE = 2'd0,
    LETTER_ROW  = 2'd1,
    LETTER_IO   = 2'd2
  } bira_letter_e;

  // A letter of an analyzer's sequence and the spare that it assigns
  typedef struct packed {
    bira_letter_e           letter;
    logic [SPARE_IDX_W-1:0] spare;
  } bira_step_t;

  // A fail as the analyzers see it: row, lowest failing bits in increasing
  // order, and whether more bits fail
  typedef struct packed {
    logic [MEM_ADDR_W-1:0]               row;
    logic [BIRA_BITS-1:0]                bit_valid;
    logic [BIRA_BITS-1:0][MEM_BIT_W-1:0] bit_index;
    logic                                more;
  } bira_fail_t;

  // Session header as held by an engine in a memory session
  typedef struct packed {
    march_elem_t [MARCH_MAX-1:0] elem;
    logic [MARCH_COUNT_W-1:0]    elements;
    logic [NUM_BACKGROUNDS-1:0]  backgrounds;
    addr_order_e                 order;
    logic                        repair;
    logic [MEM_COUNT_W-1:0]      count;
  } lhs_mbist_cfg_t;

  // Memory BIST sequencer, shared by the unit and its repair flow
  typedef enum logic [3:0] {
    MBIST_IDLE    = 4'd0,
    MBIST_ENTRY0  = 4'd1,
    MBIST_ENTRY1  = 4'd2,
    MBIST_ENTRY2  = 4'd3,
    MBIST_LOAD    = 4'd4,
    MBIST_START   = 4'd5,
    MBIST_PASS    = 4'd6,
    MBIST_ANALYZE = 4'd7,
    MBIST_MSG     = 4'd8,
    MBIST_RESULT  = 4'd9,
    MBIST_DONE    = 4'd10,
    MBIST_STOPPED = 4'd11,
    MBIST_SENT    = 4'd12,
    MBIST_WRITE   = 4'd13
  } mbist_state_e;

  // Memory BIST share of the debug segment, bits 223:176
  localparam int unsigned MBIST_DBG_W = 48;

  // ===========================================================================
  // Memory results
  // ===========================================================================

  typedef enum logic [1:0] {
    MEM_PASS         = 2'd0,
    MEM_REPAIRED     = 2'd1,
    MEM_UNREPAIRABLE = 2'd2,
    MEM_FAIL         = 2'd3
  } mem_outcome_e;

  // A memory record in the ring, four beats. The engine sends the same four
  // words as MEM_RESULT messages with PART, KIND and TAG zero.
  typedef struct packed {
    // beat 3
    logic [63:0]               reserved3;
    // beat 2
    logic [MEM_DATA_W-1:0]     fail_bits;
    // beat 1
    lhs_repair_t               repair;
    logic [SPARE_MASK_W-1:0]   bad_spares;
    logic [2:0]                reruns;
    logic                      reserved1;
    background_e               fail_background;
    logic [MARCH_OP_IDX_W-1:0] fail_op;
    logic [MARCH_IDX_W-1:0]    fail_element;
    // beat 0
    logic [MEM_ADDR_W-1:0]     fail_addr;
    logic [FAIL_COUNT_W-1:0]   fail_count;
    logic [3:0]                reserved0;
    logic [MEM_IDX_W-1:0]      index;
    logic [1:0]                reserved0b;
    mem_outcome_e              outcome;
    logic [MEM_IDX_W-1:0]      id;
    logic [3:0]                tag;
    logic [3:0]                reserved0c;
    logic [1:0]                reserved0d;
    sess_kind_e                kind;
    logic [PART_W-1:0]         part;
  } lhs_mem_record_t;

  // The session record of a memory session, four beats
  typedef struct packed {
    // beat 3
    logic [58:0]            reserved3;
    logic [MEM_COUNT_W-1:0] written;
    // beat 2
    logic [10:0]            reserved2;
    logic                   unverified_valid;
    logic [MEM_IDX_W-1:0]   unverified_index;
    lhs_repair_t            unverified;
    // beat 1
    logic [15:0]            stalls;
    logic [15:0]            throttles;
    logic [31:0]            cycles;
    // beat 0
    logic [2:0]             reserved0;
    logic [MEM_COUNT_W-1:0] failed;
    logic [2:0]             reserved0b;
    logic [MEM_COUNT_W-1:0] unrepairable;
    logic [2:0]             reserved0c;
    logic [MEM_COUNT_W-1:0] repaired;
    logic [2:0]             reserved0d;
    logic [MEM_COUNT_W-1:0] tested;
    logic [9:0]             reserved0e;
    logic                   not_pass_valid;
    logic [MEM_IDX_W-1:0]   first_not_pass;
    logic                   pass;
    logic [3:0]             tag;
    status_e                status;
    logic [1:0]             reserved0f;
    sess_kind_e             kind;
    logic [PART_W-1:0]      part;
  } lhs_mem_sess_record_t;

  // Payload of REPAIR, sent before a new repair word is loaded
  typedef struct packed {
    logic [11:0]          reserved;
    logic [MEM_IDX_W-1:0] index;
    lhs_repair_t          word;
  } repair_msg_t;

  // Payload of DONE and ABORTED in a memory session: bits 4:0 of ABORTED keep
  // their logic-session meaning
  localparam int unsigned MEM_RESULTS_LSB = 8;

  // Count field of MEM_CRED, payload bits 7:0
  localparam int unsigned MEM_CREDIT_W = 8;

  // ===========================================================================
  // Link messages
  // ===========================================================================

  localparam int unsigned TAG_W = 4;
  localparam int unsigned PAYLOAD_W = 64;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned LINK_DEPTH = 4;
  localparam int unsigned LINK_PTR_W = 3;

  typedef enum logic [3:0] {
    DN_CONFIG   = 4'd0,
    DN_MASK     = 4'd1,
    DN_SEED     = 4'd2,
    DN_EXPECTED = 4'd3,
    DN_START    = 4'd4,
    DN_SET_RATE = 4'd5,
    DN_ABORT    = 4'd6,
    DN_RELEASE  = 4'd7,
    DN_MEM_CRED = 4'd8
  } dn_kind_e;

  typedef enum logic [3:0] {
    UP_RATE_DONE  = 4'd0,
    UP_STALL      = 4'd1,
    UP_SEED_CRED  = 4'd2,
    UP_EXP_CRED   = 4'd3,
    UP_ISO_STATUS = 4'd4,
    UP_RESULT     = 4'd5,
    UP_DONE       = 4'd6,
    UP_ABORTED    = 4'd7,
    UP_LOADED     = 4'd8,
    UP_MEM_RESULT = 4'd9,
    UP_REPAIR     = 4'd10
  } up_kind_e;

  typedef struct packed {
    logic [63:0]      payload;
    logic [TAG_W-1:0] tag;
    logic [3:0]       kind;
  } lhs_msg_t;

  localparam int unsigned MSG_W = $bits(lhs_msg_t);

  // START payload
  typedef struct packed {
    logic [54:0]      reserved;
    launch_e          launch;
    sess_kind_e       kind;
    logic [DIV_W-1:0] target_div;
    toggle_mode_e     mode;
  } start_msg_t;

  // SET_RATE payload, echoed in RATE_DONE
  typedef struct packed {
    logic [39:0]      reserved;
    logic             no_effect;
    logic             start;
    logic [SEQ_W-1:0] epoch;
    logic [SEQ_W-1:0] seq;
    rate_t            rate;
  } rate_msg_t;

  // Partition sequencer states as reported in ISO_STATUS
  typedef enum logic [3:0] {
    ISO_IDLE      = 4'd0,
    ISO_QUIESCE   = 4'd1,
    ISO_CLAMP     = 4'd2,
    ISO_READY     = 4'd3,
    ISO_RESET     = 4'd4,
    ISO_UNCLAMP   = 4'd5,
    ISO_UNQUIESCE = 4'd6,
    ISO_HELD      = 4'd7,
    ISO_ACK_WAIT  = 4'd8
  } iso_state_e;

  typedef struct packed {
    logic [50:0] reserved;
    logic        unverified;
    logic        live;
    logic        held;
    logic        timeout;
    logic        engine_reset;
    iso_state_e  state;
    logic [3:0]  reserved_b;
  } iso_msg_t;

  // RESULT words follow DONE's order: beats 0 to 3 of the record, engine fields
  localparam int unsigned RESULT_WORDS = 4;
  localparam int unsigned RESULT_WORD_W = 2;

  // ===========================================================================
  // Link crossing bundles
  // ===========================================================================

  // Resynchronization requests and echoes, Gray coded, and the reset hold
  // flags of the sending half. Every field passes a synchronizer.
  typedef struct packed {
    logic [1:0] stop;
    logic [1:0] go;
    logic [1:0] echo_stop;
    logic [1:0] echo_go;
    logic       pending;
    logic       held;
  } link_ctrl_t;

  typedef struct packed {
    lhs_msg_t [LINK_DEPTH-1:0] mem;
    logic [LINK_PTR_W-1:0]     wptr_gray;
    link_ctrl_t                ctrl;
  } link_fwd_t;

  typedef struct packed {
    logic [LINK_PTR_W-1:0] rptr_gray;
    link_ctrl_t            ctrl;
  } link_bwd_t;

  // ===========================================================================
  // Debug segment access from the TAP, in the TCK domain
  // ===========================================================================

  typedef struct packed {
    logic select;
    logic capture;
    logic shift;
    logic update;
    logic tdi;
  } lhs_dbg_req_t;

  // ===========================================================================
  // RAS report
  // ===========================================================================

  typedef enum logic [1:0] {
    SEV_INFO  = 2'd0,
    SEV_WARN  = 2'd1,
    SEV_ERROR = 2'd2,
    SEV_FATAL = 2'd3
  } severity_e;

  typedef enum logic [3:0] {
    RAS_SESSION     = 4'd0,
    RAS_RECORD_LOST = 4'd1
  } ras_event_e;

  typedef struct packed {
    logic [11:0]       info;
    logic [3:0]        tag;
    status_e           status;
    ras_event_e        event_code;
    logic              reserved;
    logic [PART_W-1:0] part;
    severity_e         severity;
  } lhs_ras_t;

  // ===========================================================================
  // Registers seen by the central units
  // ===========================================================================

  typedef struct packed {
    logic [NUM_PART-1:0][BASE_W-1:0]                    mbase;
    logic [NUM_PART-1:0][BASE_W-1:0]                    base;
    logic [NUM_LAUNCH-1:0][NUM_MODES-1:0][FACTOR_W-1:0] factor;
    logic [NUM_LEVELS-1:0][BUDGET_W-1:0]                level_budget;
    logic [BUDGET_W-1:0]                                cap;
    logic [BUDGET_W-1:0]                                ramp_step;
  } lhs_tables_t;

  typedef struct packed {
    logic                                 enable;
    logic [WAIT_BOUND_W-1:0]              wait_bound;
    logic [NUM_CGROUPS-1:0][NUM_PART-1:0] cgroup;
    logic [AXI_ADDR_W-1:0]                ring_base;
    logic [15:0]                          ring_size;
    logic [15:0]                          ring_tail;
  } lhs_cfg_t;

  // Per-partition row of the session table
  typedef enum logic [2:0] {
    ROW_IDLE     = 3'd0,
    ROW_ADMITTED = 3'd1,
    ROW_STARTING = 3'd2,
    ROW_RUNNING  = 3'd3,
    ROW_ENDING   = 3'd4,
    ROW_RECORD   = 3'd5
  } row_state_e;

  // Readback of one session-table row
  typedef struct packed {
    sess_kind_e       kind;
    logic [DIV_W-1:0] div;
    logic             paused;
    logic             link_up;
    logic [TAG_W-1:0] tag;
    iso_state_e       iso;
    logic             held;
    row_state_e       row;
  } lhs_part_status_t;

  // Token manager state for readback
  typedef struct packed {
    logic [LEVEL_W-1:0]  level;
    logic                cut_active;
    logic                reserve_active;
    logic                grants_stopped;
    logic [BUDGET_W-1:0] budget_acked;
    logic [BUDGET_W-1:0] budget_in_force;
    logic [TOTAL_W-1:0]  held_total;
  } lhs_pwr_status_t;

  // Token manager prices of one session, at the next divider step, the
  // covered divider and divider 16
  typedef struct packed {
    logic [COST_W-1:0] next;
    logic [COST_W-1:0] now;
    logic [COST_W-1:0] slow;
  } lhs_pwr_prices_t;

  // What a session's prices depend on besides the tables
  typedef struct packed {
    sess_kind_e       kind;
    launch_e          launch;
    toggle_mode_e     mode;
    logic             loaded;
    logic [DIV_W-1:0] div;
  } lhs_pwr_price_key_t;

  // One-cycle hardware set pulses for the sticky status registers
  typedef struct packed {
    logic record_written;
    logic session_done;
    logic session_fail;
    logic bad_descriptor;
    logic quiesce_timeout;
    logic unfundable;
    logic record_lost;
    logic axi_error;
    logic engine_reset;
    logic link_down;
    logic invalid_state;
  } lhs_events_t;

endpackage
