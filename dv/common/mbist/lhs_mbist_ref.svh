// =============================================================================
// lhs_mbist_ref.svh
// Memory BIST reference model, repair analysis and search
// =============================================================================

// API
//   lhs_mem_fail_map      fails merged by row: add(), covered_by()
//   lhs_mem_repair_search can_repair(map, prior, spare_rows, spare_ios, bad)
//                         by exhaustive search over every allocation
//   lhs_mem_analysis      the analyzers of 11.7: new(prior, rows, ios, bad),
//                         add_fail(row, bits), found(), word()
//   lhs_mbist_ref         new(desc), add_memory(model) (a copy is taken),
//                         run(), result[i] per descriptor entry, messages[$],
//                         ring_record(), session_fields(), done_record(),
//                         unverified(); keep_trace for the port events

// ===========================================================================
// Fails
// ===========================================================================

typedef struct packed {
  logic [MEM_ADDR_W-1:0]     addr;
  logic [MEM_ADDR_W-1:0]     row;
  logic [63:0]               bits;
  logic [MARCH_IDX_W-1:0]    element;
  logic [MARCH_OP_IDX_W-1:0] op;
  background_e               background;
} lhs_mem_fail_t;

// A fail (row, bits) is covered by a row entry of its row or by IO entries
// for all its bits, so fails of one row merge into the OR of their bits.
class lhs_mem_fail_map;

  logic [63:0] bits[int unsigned];

  function void add(int unsigned row, logic [63:0] fail_bits);
    if (bits.exists(row)) bits[row] |= fail_bits;
    else bits[row] = fail_bits;
  endfunction

  function int unsigned size();
    return bits.num();
  endfunction

  // Every fail is covered by the rows and bits of the word
  function bit covered_by(lhs_repair_t word);
    logic [63:0] io_bits;
    bit          row_hit;
    io_bits = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (word.io[n].valid) io_bits[word.io[n].bit_index] = 1'b1;
    end
    foreach (bits[row]) begin
      row_hit = 1'b0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (word.row[n].valid && word.row[n].row == row) row_hit = 1'b1;
      end
      if (!row_hit && (bits[row] & ~io_bits) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

endclass

// ===========================================================================
// Exhaustive repair search
// ===========================================================================

class lhs_mem_repair_search;

  // Free spares as 11.7 gives them: below the spare count, not in PRIOR and
  // not bad (bad bits: row 0, row 1, IO 0, IO 1)
  static function void free_spares(lhs_repair_t prior, int unsigned spare_rows,
                                    int unsigned spare_ios, logic [3:0] bad,
                                    output int unsigned rows, output int unsigned ios);
    rows = 0;
    ios  = 0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < spare_rows && !prior.row[n].valid && !bad[n]) rows++;
      if (n < spare_ios && !prior.io[n].valid && !bad[2+n]) ios++;
    end
  endfunction

  // Does any allocation of the free spares, on top of PRIOR, cover every
  // fail of the map? Tries every set of at most ios data bits and then needs
  // a row for every fail that the bits leave uncovered.
  static function bit can_repair(lhs_mem_fail_map map, lhs_repair_t prior,
                                 int unsigned spare_rows, int unsigned spare_ios,
                                 logic [3:0] bad);
    int unsigned free_rows;
    int unsigned free_ios;
    logic [63:0] prior_bits;
    logic [63:0] residue[$];
    logic [63:0] candidates;
    int unsigned forced_rows;
    logic [63:0] rest[$];
    logic [63:0] chosen;
    bit          prior_row;

    free_spares(prior, spare_rows, spare_ios, bad, free_rows, free_ios);
    prior_bits = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (prior.io[n].valid) prior_bits[prior.io[n].bit_index] = 1'b1;
    end

    // Fails that PRIOR leaves uncovered, by their bits outside PRIOR's IOs
    foreach (map.bits[row]) begin
      prior_row = 1'b0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (prior.row[n].valid && prior.row[n].row == row) prior_row = 1'b1;
      end
      if (!prior_row && (map.bits[row] & ~prior_bits) != 0) residue.push_back(map.bits[row] & ~prior_bits);
    end

    // A row with more bits than free IOs needs a row
    forced_rows = 0;
    candidates  = '0;
    foreach (residue[i]) begin
      if ($countones(residue[i]) > free_ios) forced_rows++;
      else begin
        rest.push_back(residue[i]);
        candidates |= residue[i];
      end
    end
    if (forced_rows > free_rows) return 1'b0;

    // Every set of zero, one or two candidate bits
    if (rows_left(rest, '0) + forced_rows <= free_rows) return 1'b1;
    for (int first = 0; first < 64; first++) begin
      if (free_ios < 1 || !candidates[first]) continue;
      chosen        = '0;
      chosen[first] = 1'b1;
      if (rows_left(rest, chosen) + forced_rows <= free_rows) return 1'b1;
      for (int second = first + 1; second < 64; second++) begin
        if (free_ios < 2 || !candidates[second]) continue;
        chosen[second] = 1'b1;
        if (rows_left(rest, chosen) + forced_rows <= free_rows) return 1'b1;
        chosen[second] = 1'b0;
      end
    end
    return 1'b0;
  endfunction

  protected static function int unsigned rows_left(ref logic [63:0] rest[$], input logic [63:0] chosen);
    int unsigned count = 0;
    foreach (rest[i]) begin
      if ((rest[i] & ~chosen) != 0) count++;
    end
    return count;
  endfunction

endclass

// ===========================================================================
// Repair analysis (11.7)
// ===========================================================================

class lhs_mem_analysis;

  lhs_repair_t prior;
  int unsigned free_row[$];
  int unsigned free_io[$];
  string       order[$];

  // One analyzer per order
  lhs_repair_t word_of[$];
  int unsigned next_letter[$];
  int unsigned next_row[$];
  int unsigned next_io[$];
  int unsigned used[$];
  bit          dead[$];

  function new(lhs_repair_t prior, int unsigned spare_rows, int unsigned spare_ios,
               logic [3:0] bad);
    this.prior = prior;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < spare_rows && !prior.row[n].valid && !bad[n]) free_row.push_back(n);
    end
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < spare_ios && !prior.io[n].valid && !bad[2+n]) free_io.push_back(n);
    end
    orders("", free_row.size(), free_io.size());
    foreach (order[k]) begin
      word_of.push_back(prior);
      next_letter.push_back(0);
      next_row.push_back(0);
      next_io.push_back(0);
      used.push_back(0);
      dead.push_back(1'b0);
    end
  endfunction

  // Every distinct sequence, row letter first, in lexicographic order
  protected function void orders(string prefix, int unsigned rows, int unsigned ios);
    if (rows == 0 && ios == 0) begin
      order.push_back(prefix);
      return;
    end
    if (rows > 0) orders({prefix, "R"}, rows - 1, ios);
    if (ios > 0) orders({prefix, "I"}, rows, ios - 1);
  endfunction

  static function bit covers(lhs_repair_t word, int unsigned row, logic [63:0] bits);
    logic [63:0] io_bits = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (word.row[n].valid && word.row[n].row == row) return 1'b1;
      if (word.io[n].valid) io_bits[word.io[n].bit_index] = 1'b1;
    end
    return (bits & ~io_bits) == 0;
  endfunction

  function void add_fail(int unsigned row, logic [63:0] bits);
    logic [63:0] io_bits;
    int unsigned spare;
    int          lowest;
    foreach (order[k]) begin
      if (dead[k] || covers(word_of[k], row, bits)) continue;
      while (!covers(word_of[k], row, bits)) begin
        if (next_letter[k] >= order[k].len()) begin
          dead[k] = 1'b1;
          break;
        end
        if (order[k][next_letter[k]] == "R") begin
          spare = free_row[next_row[k]];
          next_row[k]++;
          word_of[k].row[spare].valid = 1'b1;
          word_of[k].row[spare].row   = MEM_ADDR_W'(row);
        end else begin
          io_bits = '0;
          for (int n = 0; n < MEM_SPARES_MAX; n++) begin
            if (word_of[k].io[n].valid) io_bits[word_of[k].io[n].bit_index] = 1'b1;
          end
          lowest = -1;
          for (int b = 63; b >= 0; b--) begin
            if (bits[b] && !io_bits[b]) lowest = b;
          end
          spare = free_io[next_io[k]];
          next_io[k]++;
          word_of[k].io[spare].valid     = 1'b1;
          word_of[k].io[spare].bit_index = MEM_BIT_W'(lowest);
        end
        next_letter[k]++;
        used[k]++;
      end
    end
  endfunction

  // The live analyzer with the fewest spares, lowest numbered first, or -1
  function int best();
    int choice = -1;
    foreach (order[k]) begin
      if (!dead[k] && (choice < 0 || used[k] < used[choice])) choice = k;
    end
    return choice;
  endfunction

  function bit found();
    return best() >= 0;
  endfunction

  function lhs_repair_t word();
    int choice = best();
    return (choice >= 0) ? word_of[choice] : prior;
  endfunction

endclass

// ===========================================================================
// Result of one memory
// ===========================================================================

class lhs_mbist_mem_result;

  int unsigned     index;
  int unsigned     id;
  lhs_mem_record_t record;
  lhs_repair_t     loads[$];
  repair_msg_t     messages[$];
  int unsigned     passes;
  int unsigned     ops;
  int unsigned     all_fails;
  int unsigned     first_pass_ops;

  // Fails of the first pass, merged by row, for the repair search
  lhs_mem_fail_map first_map;
  bit              search_repairable;

  // The first fails of the first pass, at most keep_fails of them
  lhs_mem_fail_t   fails[$];

  // Every operation and repair write, when the model keeps a trace
  lhs_mem_op_t     trace[$];

  function new();
    first_map = new();
  endfunction

  function mem_outcome_e outcome();
    return record.outcome;
  endfunction

  // Beat n of the MEM_RESULT words
  function logic [63:0] beat(int unsigned n);
    logic [255:0] all = record;
    return all[64*n+:64];
  endfunction

endclass

// ===========================================================================
// Reference model of a memory session
// ===========================================================================

class lhs_mbist_ref;

  lhs_mem_desc         desc;
  lhs_mem_model        mems[int unsigned];
  lhs_mbist_mem_result result[$];
  repair_msg_t         messages[$];

  // Options
  bit                  keep_trace = 1'b0;
  int unsigned         keep_fails = 64;

  // A memory whose analysis finds no word while the exhaustive search finds
  // an allocation breaks MBS-12 in the model itself
  int unsigned         model_errors;

  protected lhs_mbist_mem_result current;
  protected logic [63:0]         background_word[NUM_BACKGROUNDS][2][8];

  function new(lhs_mem_desc desc);
    this.desc = desc;
  endfunction

  // The model runs on its own copy of each memory
  function void add_memory(lhs_mem_model model);
    mems[model.id] = model.clone();
  endfunction

  // -------------------------------------------------------------------------
  // Addressing and data (11.2, 11.3)
  // -------------------------------------------------------------------------

  static function int unsigned address_at(int unsigned position, int unsigned addr_bits,
                                          int unsigned col_mux_log2, bit row_fast);
    int unsigned rows = (1 << addr_bits) >> col_mux_log2;
    if (!row_fast) return position;
    return ((position % rows) << col_mux_log2) | (position >> (addr_bits - col_mux_log2));
  endfunction

  static function bit background_bit(background_e background, int unsigned row,
                                     int unsigned pcol);
    case (background)
      BG_CHECKER: return (row ^ pcol) & 1;
      BG_ROW:     return row & 1;
      BG_COLUMN:  return pcol & 1;
      default:    return 1'b0;
    endcase
  endfunction

  protected function void build_backgrounds(lhs_mem_model mem);
    for (int g = 0; g < NUM_BACKGROUNDS; g++) begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int k = 0; k < 8; k++) begin
          background_word[g][parity][k] = '0;
          for (int b = 0; b < int'(mem.width); b++) begin
            background_word[g][parity][k][b] = background_bit(background_e'(g), parity,
                                                              b * mem.mux + k);
          end
        end
      end
    end
  endfunction

  function logic [63:0] expected(lhs_mem_model mem, background_e background, int unsigned addr,
                                 bit invert);
    logic [63:0] value = background_word[background][mem.row_of(addr)&1][mem.column_of(addr)];
    return (invert ? ~value : value) & mem.width_mask;
  endfunction

  // -------------------------------------------------------------------------
  // One pass (11.6 step 2)
  // -------------------------------------------------------------------------

  // kind 0: first pass, feeding analysis and, on the first run, the record
  // kind 1: verify pass, classifying fails against the new word
  protected function void run_pass(lhs_mem_model mem, bit first_run, lhs_mem_analysis analysis,
                                   lhs_repair_t prior, lhs_repair_t word, ref int unsigned fails,
                                   ref logic [3:0] bad, ref bit prior_fail);
    int unsigned   position;
    int unsigned   addr;
    march_elem_t   elem;
    logic [63:0]   want;
    logic [63:0]   seen;
    logic [63:0]   diff;
    lhs_mem_op_t   op;
    bit            first_of_pass;
    lhs_mem_fail_t fail;

    current.passes++;
    first_of_pass = 1'b1;
    for (int g = 0; g < NUM_BACKGROUNDS; g++) begin
      if (!desc.backgrounds[g]) continue;
      for (int e = 0; e < int'(desc.elements); e++) begin
        elem = desc.elem[e];
        for (int i = 0; i < int'(mem.words); i++) begin
          position = elem.down ? mem.words - 1 - i : i;
          addr     = address_at(position, mem.addr_bits, mem.col_mux_log2, desc.order);
          for (int j = 0; j < int'(elem.count); j++) begin
            want = expected(mem, background_e'(g), addr, elem.op[j].invert);
            if (elem.op[j].write) begin
              mem.write(addr, want);
            end else begin
              seen = mem.read(addr);
              diff = (seen ^ want) & mem.width_mask;
              if (diff != 0) begin
                fails++;
                current.all_fails++;
                fail.addr       = MEM_ADDR_W'(addr);
                fail.row        = MEM_ADDR_W'(mem.row_of(addr));
                fail.bits       = diff;
                fail.element    = MARCH_IDX_W'(e);
                fail.op         = MARCH_OP_IDX_W'(j);
                fail.background = background_e'(g);
                if (analysis != null) begin
                  analysis.add_fail(mem.row_of(addr), diff);
                  if (first_run) begin
                    current.first_map.add(mem.row_of(addr), diff);
                    if (current.fails.size() < keep_fails || current.fails.size() == 0) begin
                      current.fails.push_back(fail);
                    end
                  end
                end else begin
                  classify(mem.row_of(addr), diff, prior, word, bad, prior_fail);
                end
              end
            end
            current.ops++;
            if (first_run && analysis != null) current.first_pass_ops++;
            if (keep_trace) begin
              op            = '0;
              op.kind       = elem.op[j].write ? MOP_WRITE : MOP_READ;
              op.id         = MEM_IDX_W'(mem.id);
              op.addr       = MEM_ADDR_W'(addr);
              op.data       = want;
              op.index      = MEM_IDX_W'(current.index);
              op.element    = MARCH_IDX_W'(e);
              op.background = background_e'(g);
              op.verify     = analysis == null;
              op.step_first = j == 0;
              op.pass_first = first_of_pass;
              current.trace.push_back(op);
            end
            first_of_pass = 1'b0;
          end
        end
      end
    end
  endfunction

  // 11.6 step 5 for one fail of the verify pass
  protected function void classify(int unsigned row, logic [63:0] bits, lhs_repair_t prior,
                                   lhs_repair_t word, ref logic [3:0] bad, ref bit prior_fail);
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (word.row[n].valid && word.row[n].row == row) begin
        if (prior.row[n].valid) prior_fail = 1'b1;
        else bad[n] = 1'b1;
        return;
      end
    end
    for (int b = 0; b < 64; b++) begin
      if (!bits[b]) continue;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (word.io[n].valid && word.io[n].bit_index == b) begin
          if (prior.io[n].valid) prior_fail = 1'b1;
          else bad[2+n] = 1'b1;
          break;
        end
      end
    end
  endfunction

  protected function void load(lhs_mem_model mem, lhs_repair_t word);
    lhs_mem_op_t op;
    mem.load_repair(word);
    current.loads.push_back(word);
    if (keep_trace) begin
      op      = '0;
      op.kind  = MOP_REPAIR;
      op.id    = MEM_IDX_W'(mem.id);
      op.index = MEM_IDX_W'(current.index);
      op.data  = 64'(word);
      current.trace.push_back(op);
    end
  endfunction

  // -------------------------------------------------------------------------
  // One memory (11.6 steps 1 to 6)
  // -------------------------------------------------------------------------

  protected function void run_memory(int unsigned index);
    lhs_mem_entry    entry = desc.entry[index];
    lhs_mem_model    mem;
    lhs_repair_t     prior = entry.prior;
    lhs_repair_t     word;
    lhs_repair_t     loaded;
    lhs_mem_analysis analysis;
    int unsigned     fails;
    int unsigned     first_fails;
    logic [3:0]      bad;
    logic [3:0]      bad_before;
    bit              prior_fail;
    bit              first_run;
    int unsigned     reruns;
    mem_outcome_e    outcome;
    repair_msg_t     message;
    lhs_mem_record_t record;

    if (!mems.exists(entry.id)) begin
      $fatal(1, "lhs_mbist_ref: no memory model for id %0d", entry.id);
    end
    mem     = mems[entry.id];
    current = new();
    current.index = index;
    current.id    = entry.id;
    build_backgrounds(mem);

    load(mem, prior);
    loaded     = prior;
    bad        = '0;
    reruns     = 0;
    first_run  = 1'b1;
    prior_fail = 1'b0;
    outcome    = MEM_PASS;

    forever begin
      // First pass and analysis
      fails    = 0;
      analysis = new(prior, entry.spare_rows, entry.spare_ios, bad);
      run_pass(mem, first_run, analysis, prior, prior, fails, bad, prior_fail);
      if (first_run) begin
        first_fails = fails;
        current.search_repairable = lhs_mem_repair_search::can_repair(
            current.first_map, prior, entry.spare_rows, entry.spare_ios, bad);
        if (desc.repair && current.search_repairable && !analysis.found()) begin
          model_errors++;
          lhs_tb_log_pkg::tb_error($sformatf(
                                   "reference model: memory %0d analysis found no word for a repairable fail map",
                                   index));
        end
      end
      first_run = 1'b0;
      if (fails == 0) begin
        outcome = MEM_PASS;
        break;
      end
      if (!desc.repair) begin
        outcome = MEM_FAIL;
        break;
      end
      word = analysis.word();
      if (!analysis.found() || word == prior) begin
        outcome = MEM_UNREPAIRABLE;
        break;
      end

      // Verify pass
      message       = '0;
      message.index = MEM_IDX_W'(index);
      message.word  = word;
      current.messages.push_back(message);
      messages.push_back(message);
      load(mem, word);
      loaded     = word;
      fails      = 0;
      bad_before = bad;
      prior_fail = 1'b0;
      run_pass(mem, 1'b0, null, prior, word, fails, bad, prior_fail);
      if (fails == 0) begin
        outcome = MEM_REPAIRED;
        break;
      end
      if ((bad & ~bad_before) != 0 && !prior_fail) begin
        reruns++;
        load(mem, prior);
        loaded = prior;
        continue;
      end
      outcome = MEM_UNREPAIRABLE;
      break;
    end

    // Step 6
    if (outcome != MEM_REPAIRED && loaded != prior) begin
      load(mem, prior);
      loaded = prior;
    end

    record            = '0;
    record.id         = MEM_IDX_W'(entry.id);
    record.outcome    = outcome;
    record.index      = MEM_IDX_W'(index);
    record.fail_count = (first_fails > 65535) ? 16'hffff : FAIL_COUNT_W'(first_fails);
    if (first_fails != 0) begin
      record.fail_addr       = current.fails[0].addr;
      record.fail_element    = current.fails[0].element;
      record.fail_op         = current.fails[0].op;
      record.fail_background = current.fails[0].background;
      record.fail_bits       = current.fails[0].bits;
    end
    record.reruns     = 3'(reruns);
    record.bad_spares = bad;
    record.repair     = loaded;
    current.record    = record;
    result.push_back(current);
  endfunction

  // -------------------------------------------------------------------------
  // Session
  // -------------------------------------------------------------------------

  function void run();
    result.delete();
    messages.delete();
    for (int i = 0; i < int'(desc.count); i++) run_memory(i);
  endfunction

  // The memory record as the log writes it to the ring
  function lhs_mem_record_t ring_record(int unsigned index, int unsigned part, int unsigned tag);
    lhs_mem_record_t record = result[index].record;
    record.part = PART_W'(part);
    record.kind = KIND_MEMORY;
    record.tag  = 4'(tag);
    return record;
  endfunction

  // Memory fields of the session record over the first written records
  // (MBS-23), for a session that wrote them all when written is count
  function void session_fields(ref lhs_mem_sess_record_t record, input int unsigned written);
    record.kind           = KIND_MEMORY;
    record.tested         = '0;
    record.repaired       = '0;
    record.unrepairable   = '0;
    record.failed         = '0;
    record.not_pass_valid = 1'b0;
    record.first_not_pass = '0;
    record.written        = MEM_COUNT_W'(written);
    for (int i = 0; i < int'(written) && i < result.size(); i++) begin
      record.tested++;
      case (result[i].record.outcome)
        MEM_REPAIRED:     record.repaired++;
        MEM_UNREPAIRABLE: record.unrepairable++;
        MEM_FAIL:         record.failed++;
        default: ;
      endcase
      if (result[i].record.outcome != MEM_PASS && !record.not_pass_valid) begin
        record.not_pass_valid = 1'b1;
        record.first_not_pass = MEM_IDX_W'(i);
      end
    end
  endfunction

  // A session that ended with DONE and wrote every result (MBS-23): memory
  // fields, PASS or FAIL status and PASS bit. Beat 1 comes from the engine.
  function void done_record(ref lhs_mem_sess_record_t record);
    session_fields(record, result.size());
    record.status = session_pass() ? STATUS_PASS : STATUS_FAIL;
    record.pass   = session_pass();
  endfunction

  // UNVERIFIED of an aborted session (11.10): the row keeps the latest of
  // the first sent REPAIR messages until a result of its memory is written
  function bit unverified(int unsigned written, int unsigned sent, output int unsigned index,
                          output lhs_repair_t word);
    index = 0;
    word  = '0;
    if (sent == 0 || sent > messages.size() || messages[sent-1].index < written) return 1'b0;
    index = messages[sent-1].index;
    word  = messages[sent-1].word;
    return 1'b1;
  endfunction

  // PASS when every memory is PASS or REPAIRED
  function bit session_pass();
    foreach (result[i]) begin
      if (result[i].record.outcome inside {MEM_UNREPAIRABLE, MEM_FAIL}) return 1'b0;
    end
    return 1'b1;
  endfunction

  function int unsigned total_ops();
    int unsigned total = 0;
    foreach (result[i]) total += result[i].ops;
    return total;
  endfunction

  function string describe(int unsigned index);
    lhs_mem_record_t record = result[index].record;
    return $sformatf("memory %0d (id %0d): %s, %0d fails, first at %0h e%0d o%0d bg%0d bits %0h, reruns %0d, bad %04b, repair %012h, %0d loads, %0d passes",
                     index, record.id, record.outcome.name(), record.fail_count, record.fail_addr,
                     record.fail_element, record.fail_op, record.fail_background, record.fail_bits,
                     record.reruns, record.bad_spares, record.repair, result[index].loads.size(),
                     result[index].passes);
  endfunction

endclass
