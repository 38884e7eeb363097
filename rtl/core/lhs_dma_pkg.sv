// =============================================================================
// lhs_dma_pkg.sv
// Types of the AXI manager and the result log
// =============================================================================

package lhs_dma_pkg;

  import lhs_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NUM_SLOTS = AXI_MAX_OUTST;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned WORDS_W = 22;
  localparam int unsigned MASK_BEATS_W = 9;
  localparam int unsigned SEED_CREDIT_W = 10;
  localparam int unsigned EXP_CREDIT_W = 6;
  localparam int unsigned SEED_CREDIT_INIT = SEED_DEPTH;
  localparam int unsigned EXP_CREDIT_INIT = SIG_DEPTH;
  localparam int unsigned DESC_IDX_W = $clog2(MDESC_MAX_WORDS);

  // Fixed AXI attributes: normal non-cacheable non-bufferable, unprivileged,
  // non-secure data access
  localparam logic [3:0] AXI_CACHE_VALUE = 4'b0010;
  localparam logic [2:0] AXI_PROT_VALUE = 3'b010;
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;

  // ===========================================================================
  // Read kinds and slot contents
  // ===========================================================================

  typedef enum logic [1:0] {
    RD_DESC = 2'd0,
    RD_MASK = 2'd1,
    RD_SEED = 2'd2,
    RD_EXP  = 2'd3
  } rd_kind_e;

  // Next burst of one partition's streams
  typedef struct packed {
    rd_kind_e              kind;
    logic [LEN_W-1:0]      len;
    logic [AXI_ADDR_W-1:0] addr;
  } dma_burst_t;

  // Owner of one read slot. A descriptor read gives the index of its first
  // word, and holds its words until the session table has room when set.
  typedef struct packed {
    logic [PART_W-1:0]     part;
    logic [TAG_W-1:0]      tag;
    rd_kind_e              kind;
    logic [LEN_W-1:0]      len;
    logic                  hold;
    logic [DESC_IDX_W-1:0] first;
  } dma_slot_t;

  // ===========================================================================
  // Result log
  // ===========================================================================

  // A record whose write response is outstanding
  typedef struct packed {
    logic              memory;
    logic [PART_W-1:0] part;
    logic [TAG_W-1:0]  tag;
    status_e           status;
    logic [11:0]       slot;
  } log_flight_t;

  // ===========================================================================
  // Record contents held by a session-table row
  // ===========================================================================

  // The row keeps the raw words and counts, and the record is laid out after
  // the row selection. Words 0 to 2 hold a memory result's beats 0 to 2, and
  // word 3 the RESULT word of a memory session.
  typedef struct packed {
    sess_kind_e                    kind;
    logic                          session;
    status_e                       status;
    logic [TAG_W-1:0]              tag;
    logic [MEM_COUNT_W-1:0]        tested;
    logic [MEM_COUNT_W-1:0]        repaired;
    logic [MEM_COUNT_W-1:0]        unrepairable;
    logic [MEM_COUNT_W-1:0]        failed;
    logic                          not_pass_valid;
    logic [MEM_IDX_W-1:0]          first_not_pass;
    logic                          unverified_valid;
    logic [MEM_IDX_W-1:0]          unverified_index;
    lhs_repair_t                   unverified;
    logic [RECORD_BEATS-1:0][63:0] words;
  } sess_rec_t;

endpackage
