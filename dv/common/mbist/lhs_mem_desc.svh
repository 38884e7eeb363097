// =============================================================================
// lhs_mem_desc.svh
// Memory BIST descriptor, legal by randomize()
// =============================================================================

// API
//   lhs_mem_entry   one memory: randomize() within min/max_addr_bits, or set
//                   the fields; word0(), word1(), rows()
//   lhs_mem_desc    randomize() (count, repair, order, backgrounds and a
//                   random algorithm), march_c_minus(), set_count(),
//                   words() (header and entries), cfg(), entry_words(),
//                   make_violation() for one MBS-6 violation, models()

// ===========================================================================
// Descriptor violations (MBS-6)
// ===========================================================================

typedef enum int {
  MDV_NONE             = 0,
  MDV_MAGIC            = 1,
  MDV_COUNT_ZERO       = 2,
  MDV_COUNT_HIGH       = 3,
  MDV_ELEMENTS_ZERO    = 4,
  MDV_ELEMENTS_HIGH    = 5,
  MDV_BACKGROUNDS_ZERO = 6,
  MDV_W0_RESERVED      = 7,
  MDV_ELEM_COUNT_ZERO  = 8,
  MDV_ELEM_COUNT_HIGH  = 9,
  MDV_ELEM_OP_ABOVE    = 10,
  MDV_ELEM_UNUSED      = 11,
  MDV_W3_NONZERO       = 12,
  MDV_ADDR_BITS_ZERO   = 13,
  MDV_ADDR_BITS_HIGH   = 14,
  MDV_WIDTH_ZERO       = 15,
  MDV_WIDTH_HIGH       = 16,
  MDV_COL_MUX_HIGH     = 17,
  MDV_SPARE_ROWS_HIGH  = 18,
  MDV_SPARE_IOS_HIGH   = 19,
  MDV_LATENCY_ZERO     = 20,
  MDV_LATENCY_HIGH     = 21,
  MDV_ENTRY_RESERVED   = 22,
  MDV_PRIOR_ROW_SPARE  = 23,
  MDV_PRIOR_ROW_RANGE  = 24,
  MDV_PRIOR_IO_SPARE   = 25,
  MDV_PRIOR_IO_RANGE   = 26,
  MDV_PRIOR_INVALID    = 27,
  MDV_PRIOR_HIGH       = 28,
  MDV_PRIOR_ROW_SAME   = 29,
  MDV_PRIOR_IO_SAME    = 30
} lhs_mdesc_violation_e;

// Last rule on a single field
localparam int unsigned MDV_LAST = 30;

// Two valid PRIOR entries on one row or on one data bit
localparam int unsigned MDV_PAIR_FIRST = 29;
localparam int unsigned MDV_PAIR_LAST  = 30;

// ===========================================================================
// One memory entry
// ===========================================================================

class lhs_mem_entry;

  rand int unsigned id;
  rand int unsigned addr_bits;
  rand int unsigned width;
  rand int unsigned col_mux_log2;
  rand int unsigned spare_rows;
  rand int unsigned spare_ios;
  rand int unsigned latency;
  lhs_repair_t      prior;

  // Limits for randomize(), and the share of entries given a random PRIOR
  int unsigned      min_addr_bits = 1;
  int unsigned      max_addr_bits = 8;
  int unsigned      prior_percent = 30;

  constraint c_range {
    id < MEM_MAX;
    addr_bits inside {[min_addr_bits : max_addr_bits]};
    addr_bits inside {[1 : 16]};
    width inside {[1 : 64]};
    col_mux_log2 <= 3;
    col_mux_log2 <= addr_bits;
    spare_rows <= 2;
    spare_ios <= 2;
    latency inside {[1 : 4]};
  }

  constraint c_shape {
    width dist {[1 : 8] :/ 30, [9 : 63] :/ 40, 64 :/ 30};
    spare_rows dist {0 :/ 20, 1 :/ 30, 2 :/ 50};
    spare_ios dist {0 :/ 20, 1 :/ 30, 2 :/ 50};
  }

  function new();
    set(0, 4, 8);
  endfunction

  function void post_randomize();
    prior = '0;
    if (lhs_tb_log_pkg::tb_chance(prior_percent)) begin
      prior = random_prior();
    end
  endfunction

  function int unsigned rows();
    return (1 << addr_bits) >> col_mux_log2;
  endfunction

  function int unsigned words();
    return 1 << addr_bits;
  endfunction

  // A legal PRIOR with distinct rows and bits
  function lhs_repair_t random_prior();
    lhs_repair_t word = '0;
    for (int n = 0; n < int'(spare_rows); n++) begin
      if (lhs_tb_log_pkg::tb_chance(50)) begin
        word.row[n].valid = 1'b1;
        word.row[n].row   = MEM_ADDR_W'($urandom % rows());
      end
    end
    if (word.row[0].valid && word.row[1].valid && word.row[0].row == word.row[1].row) begin
      word.row[1] = '0;
    end
    for (int n = 0; n < int'(spare_ios); n++) begin
      if (lhs_tb_log_pkg::tb_chance(50)) begin
        word.io[n].valid     = 1'b1;
        word.io[n].bit_index = MEM_BIT_W'($urandom % width);
      end
    end
    if (word.io[0].valid && word.io[1].valid && word.io[0].bit_index == word.io[1].bit_index) begin
      word.io[1] = '0;
    end
    return word;
  endfunction

  function void set(int unsigned id, int unsigned addr_bits, int unsigned width,
                    int unsigned col_mux_log2 = 0, int unsigned spare_rows = 0,
                    int unsigned spare_ios = 0, int unsigned latency = 1,
                    lhs_repair_t prior = '0);
    this.id           = id;
    this.addr_bits    = addr_bits;
    this.width        = width;
    this.col_mux_log2 = col_mux_log2;
    this.spare_rows   = spare_rows;
    this.spare_ios    = spare_ios;
    this.latency      = latency;
    this.prior        = prior;
  endfunction

  function mdesc_entry_t entry();
    mdesc_entry_t value = '0;
    value.id           = MEM_IDX_W'(id);
    value.addr_bits    = MEM_ADDR_BITS_W'(addr_bits);
    value.width        = MEM_WIDTH_W'(width);
    value.col_mux_log2 = 2'(col_mux_log2);
    value.spare_rows   = 2'(spare_rows);
    value.spare_ios    = 2'(spare_ios);
    value.latency      = MEM_LAT_W'(latency);
    return value;
  endfunction

  function logic [63:0] word0();
    return entry();
  endfunction

  function logic [63:0] word1();
    return 64'(prior);
  endfunction

  function string describe();
    return $sformatf("id %0d, %0d address bits, width %0d, mux %0d, spares %0d+%0d, latency %0d, prior %012h",
                     id, addr_bits, width, 1 << col_mux_log2, spare_rows, spare_ios, latency,
                     prior);
  endfunction

endclass

// ===========================================================================
// Descriptor
// ===========================================================================

class lhs_mem_desc;

  rand int unsigned     count;
  rand bit              repair;
  rand bit              order;
  rand bit [3:0]        backgrounds;
  rand int unsigned     elements;
  march_elem_t          elem[MARCH_MAX];
  lhs_mem_entry         entry[MEM_MAX];

  // Limits for randomize()
  int unsigned          min_count     = 1;
  int unsigned          max_count     = 16;
  int unsigned          min_addr_bits = 1;
  int unsigned          max_addr_bits = 6;
  int unsigned          prior_percent = 30;
  bit                   use_march_c   = 1'b0;
  int unsigned          consistent_percent = 90;

  // One MBS-6 violation, applied by words()
  lhs_mdesc_violation_e violation     = MDV_NONE;
  int unsigned          violation_at  = 0;

  constraint c_header {
    count inside {[min_count : max_count]};
    count inside {[1 : MEM_MAX]};
    backgrounds != 0;
    elements inside {[1 : MARCH_MAX]};
    repair dist {1 :/ 80, 0 :/ 20};
  }

  function new();
    foreach (entry[i]) entry[i] = new();
    march_c_minus();
    count       = 1;
    repair      = 1'b1;
    order       = 1'b0;
    backgrounds = 4'b0001;
  endfunction

  // Random algorithm and entries with distinct ids
  function void post_randomize();
    int unsigned ids[$];
    if (use_march_c) begin
      march_c_minus();
    end else begin
      random_algorithm(elements, lhs_tb_log_pkg::tb_chance(consistent_percent));
    end
    for (int i = 0; i < MEM_MAX; i++) ids.push_back(i);
    ids.shuffle();
    foreach (entry[i]) begin
      entry[i].min_addr_bits = min_addr_bits;
      entry[i].max_addr_bits = max_addr_bits;
      entry[i].prior_percent = prior_percent;
      if (i < count && !entry[i].randomize()) begin
        $fatal(1, "lhs_mem_desc: entry randomization failed");
      end
      entry[i].id = ids[i];
    end
    violation = MDV_NONE;
  endfunction

  // -------------------------------------------------------------------------
  // Algorithms
  // -------------------------------------------------------------------------

  static function march_elem_t make_elem(bit down, string ops);
    march_elem_t value = '0;
    value.down  = down;
    value.count = MARCH_OP_IDX_W'(ops.len() / 2);
    for (int j = 0; j < ops.len() / 2; j++) begin
      value.op[j].write  = ops[2*j] == "w";
      value.op[j].invert = ops[2*j+1] == "1";
    end
    return value;
  endfunction

  // (w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) (r0)
  function void march_c_minus();
    foreach (elem[e]) elem[e] = '0;
    elements = 6;
    elem[0]  = make_elem(1'b0, "w0");
    elem[1]  = make_elem(1'b0, "r0w1");
    elem[2]  = make_elem(1'b0, "r1w0");
    elem[3]  = make_elem(1'b1, "r0w1");
    elem[4]  = make_elem(1'b1, "r1w0");
    elem[5]  = make_elem(1'b0, "r0");
  endfunction

  // Any legal algorithm of the given element count. A consistent one starts
  // with a write and reads back what it last wrote, so a fault-free memory
  // passes it, and otherwise the operations are free.
  function void random_algorithm(int unsigned count_of_elements, bit consistent = 1'b1);
    int unsigned ops;
    bit          value;
    foreach (elem[e]) elem[e] = '0;
    elements = count_of_elements;
    value    = $urandom_range(0, 1);
    for (int e = 0; e < int'(elements); e++) begin
      ops           = lhs_tb_log_pkg::tb_range(1, MARCH_OPS_MAX);
      elem[e].down  = $urandom_range(0, 1);
      elem[e].count = MARCH_OP_IDX_W'(ops);
      for (int j = 0; j < int'(ops); j++) begin
        elem[e].op[j].write = (consistent && e == 0 && j == 0) ? 1'b1 : $urandom_range(0, 1);
        if (consistent && elem[e].op[j].write) value = $urandom_range(0, 1);
        elem[e].op[j].invert = consistent ? value : $urandom_range(0, 1);
      end
    end
  endfunction

  function int unsigned ops_per_address();
    int unsigned total = 0;
    for (int e = 0; e < int'(elements); e++) total += elem[e].count;
    return total;
  endfunction

  function int unsigned background_count();
    return $countones(backgrounds);
  endfunction

  function void set_count(int unsigned value);
    count = value;
  endfunction

  // -------------------------------------------------------------------------
  // Words
  // -------------------------------------------------------------------------

  function lhs_mbist_cfg_t cfg();
    lhs_mbist_cfg_t value = '0;
    for (int e = 0; e < MARCH_MAX; e++) value.elem[e] = elem[e];
    value.elements    = 4'(elements);
    value.backgrounds = backgrounds;
    value.order       = addr_order_e'(order);
    value.repair      = repair;
    value.count       = MEM_COUNT_W'(count);
    return value;
  endfunction

  function logic [63:0] header_word(int unsigned n);
    mdesc_w0_t    w0;
    mdesc_march_t march;
    case (n)
      0: begin
        w0             = '0;
        w0.magic       = MDESC_MAGIC;
        w0.count       = MEM_COUNT_W'(count);
        w0.repair      = repair;
        w0.order       = addr_order_e'(order);
        w0.backgrounds = backgrounds;
        w0.elements    = 4'(elements);
        return w0;
      end
      1, 2: begin
        for (int e = 0; e < 4; e++) march.elem[e] = elem[4*(n-1)+e];
        return march;
      end
      default: return '0;
    endcase
  endfunction

  // Header and entries, with the violation applied
  function void words(output logic [63:0] value[$]);
    value.delete();
    for (int n = 0; n < MDESC_HEADER_WORDS; n++) value.push_back(header_word(n));
    for (int i = 0; i < int'(count) && i < MEM_MAX; i++) begin
      value.push_back(entry[i].word0());
      value.push_back(entry[i].word1());
    end
    apply_violation(value);
  endfunction

  // Entry words only (descriptor word 4 on), as lhs_mbist takes them
  function void entry_words(output logic [63:0] value[$]);
    logic [63:0] all[$];
    words(all);
    value.delete();
    for (int n = MDESC_HEADER_WORDS; n < all.size(); n++) value.push_back(all[n]);
  endfunction

  // Fault-free memory models of the entries, seeded from seed
  function void models(output lhs_mem_model value[$], input logic [63:0] seed = 64'h1);
    value.delete();
    for (int i = 0; i < int'(count); i++) begin
      value.push_back(lhs_mem_model::from_entry(entry[i].entry(),
                                                lhs_tb_log_pkg::tb_mix64(seed + i)));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Violations
  // -------------------------------------------------------------------------

  // Makes the descriptor break exactly one rule of MBS-6. Entry violations go
  // to entry "at" (count - 1 when at is past the last). A violation that the
  // entry cannot show (a PRIOR row entry for an entry with two spare rows and
  // so on) is built by changing that entry's fields first.
  function void make_violation(lhs_mdesc_violation_e kind, int unsigned at = 0);
    lhs_mem_entry target;
    violation    = kind;
    violation_at = (at < count) ? at : count - 1;
    target       = entry[violation_at];

    // An entry violation starts from a PRIOR of zero, so that no second rule
    // breaks when a field changes
    if (kind >= MDV_ADDR_BITS_ZERO) target.prior = '0;
    case (kind)
      MDV_ELEM_OP_ABOVE: begin
        if (elem[0].count == MARCH_OPS_MAX) begin
          elem[0].count = MARCH_OPS_MAX - 1;
          elem[0].op[MARCH_OPS_MAX-1] = '0;
        end
      end
      MDV_ELEM_UNUSED: begin
        if (elements == MARCH_MAX) begin
          elements = MARCH_MAX - 1;
          elem[MARCH_MAX-1] = '0;
        end
      end
      MDV_ADDR_BITS_ZERO, MDV_ADDR_BITS_HIGH: target.col_mux_log2 = 0;
      MDV_COL_MUX_HIGH: begin
        if (target.addr_bits > 2) target.addr_bits = 2;
        target.col_mux_log2 = 0;
      end
      MDV_PRIOR_ROW_SPARE: target.spare_rows = 1;
      MDV_PRIOR_IO_SPARE:  target.spare_ios = 1;
      MDV_PRIOR_ROW_SAME:  target.spare_rows = 2;
      MDV_PRIOR_IO_SAME:   target.spare_ios = 2;
      MDV_PRIOR_ROW_RANGE: begin
        if (target.spare_rows == 0) target.spare_rows = 1;
        if (target.addr_bits == 16 && target.col_mux_log2 == 0) target.col_mux_log2 = 1;
      end
      MDV_PRIOR_IO_RANGE: begin
        if (target.spare_ios == 0) target.spare_ios = 1;
        if (target.width == 64) target.width = 63;
      end
      default: ;
    endcase
  endfunction

  protected function void apply_violation(ref logic [63:0] value[$]);
    int unsigned  w0 = MDESC_HEADER_WORDS + 2 * violation_at;
    int unsigned  w1 = w0 + 1;
    mdesc_w0_t    header;
    mdesc_entry_t fields;
    lhs_repair_t  prior;

    header = value[0];
    if (w1 < value.size()) begin
      fields = value[w0];
      prior  = value[w1][REPAIR_W-1:0];
    end
    case (violation)
      MDV_NONE: return;
      MDV_MAGIC:            header.magic = 16'h4C42;
      MDV_COUNT_ZERO:       header.count = '0;
      MDV_COUNT_HIGH:       header.count = MEM_COUNT_W'(17 + $urandom % 15);
      MDV_ELEMENTS_ZERO:    header.elements = '0;
      MDV_ELEMENTS_HIGH:    header.elements = 4'(9 + $urandom % 7);
      MDV_BACKGROUNDS_ZERO: header.backgrounds = '0;
      MDV_W0_RESERVED: begin
        case ($urandom % 4)
          0:       header.reserved_c = 4'h1 << ($urandom % 4);
          1:       header.reserved_b = 1'b1;
          default: header.reserved = 28'h1 << ($urandom % 28);
        endcase
      end
      MDV_ELEM_COUNT_ZERO: value[1][15:1] = '0;
      MDV_ELEM_COUNT_HIGH: value[1][3:1] = 3'd7;
      MDV_ELEM_OP_ABOVE:   value[1][2*MARCH_OPS_MAX+3] = 1'b1;
      MDV_ELEM_UNUSED:     value[2][16*(MARCH_MAX-5)] = 1'b1;
      MDV_W3_NONZERO:      value[3] = 64'h1 << ($urandom % 64);
      MDV_ADDR_BITS_ZERO:  fields.addr_bits = '0;
      MDV_ADDR_BITS_HIGH:  fields.addr_bits = MEM_ADDR_BITS_W'(17 + $urandom % 15);
      MDV_WIDTH_ZERO:      fields.width = '0;
      MDV_WIDTH_HIGH:      fields.width = MEM_WIDTH_W'(65 + $urandom % 63);
      MDV_COL_MUX_HIGH:    fields.col_mux_log2 = 2'(fields.addr_bits + 1);
      MDV_SPARE_ROWS_HIGH: fields.spare_rows = 2'd3;
      MDV_SPARE_IOS_HIGH:  fields.spare_ios = 2'd3;
      MDV_LATENCY_ZERO:    fields.latency = '0;
      MDV_LATENCY_HIGH:    fields.latency = MEM_LAT_W'(5 + $urandom % 3);
      MDV_ENTRY_RESERVED: begin
        case ($urandom % 4)
          0:       fields.reserved_g = 4'h8;
          1:       fields.reserved_e = 1'b1;
          2:       fields.reserved_b = 2'b10;
          default: fields.reserved = 25'h1 << ($urandom % 25);
        endcase
      end
      MDV_PRIOR_ROW_SPARE: begin
        prior.row[1].valid = 1'b1;
        prior.row[1].row   = '0;
      end
      MDV_PRIOR_ROW_RANGE: begin
        prior.row[0].valid = 1'b1;
        prior.row[0].row   = MEM_ADDR_W'(entry[violation_at].rows());
      end
      MDV_PRIOR_IO_SPARE: begin
        prior.io[1].valid     = 1'b1;
        prior.io[1].bit_index = '0;
      end
      MDV_PRIOR_IO_RANGE: begin
        prior.io[0].valid     = 1'b1;
        prior.io[0].bit_index = MEM_BIT_W'(entry[violation_at].width);
      end
      MDV_PRIOR_ROW_SAME: begin
        prior.row[0].valid = 1'b1;
        prior.row[0].row   = MEM_ADDR_W'($urandom % entry[violation_at].rows());
        prior.row[1]       = prior.row[0];
      end
      MDV_PRIOR_IO_SAME: begin
        prior.io[0].valid     = 1'b1;
        prior.io[0].bit_index = MEM_BIT_W'($urandom % entry[violation_at].width);
        prior.io[1]           = prior.io[0];
      end
      MDV_PRIOR_INVALID: begin
        prior.io[1].valid     = 1'b0;
        prior.io[1].bit_index = MEM_BIT_W'(1 + $urandom % 63);
      end
      default: ;
    endcase
    value[0] = header;
    if (w1 < value.size()) begin
      value[w0] = fields;
      value[w1] = {16'h0, prior};
      if (violation == MDV_PRIOR_HIGH) value[w1][48+($urandom%16)] = 1'b1;
    end
  endfunction

  function string describe();
    string text;
    text = $sformatf("%0d memories, repair %0d, order %0d, backgrounds %04b, %0d elements:",
                     count, repair, order, backgrounds, elements);
    for (int e = 0; e < int'(elements); e++) begin
      text = {text, " ", elem[e].down ? "v(" : "^("};
      for (int j = 0; j < int'(elem[e].count); j++) begin
        text = {text, j ? "," : "", elem[e].op[j].write ? "w" : "r",
                elem[e].op[j].invert ? "1" : "0"};
      end
      text = {text, ")"};
    end
    for (int i = 0; i < int'(count); i++) text = {text, "\n  ", entry[i].describe()};
    if (violation != MDV_NONE) text = {text, $sformatf("\n  violation %s at %0d", violation.name(), violation_at)};
    return text;
  endfunction

endclass
