// =============================================================================
// tb_lhs_bira.sv
// Unit testbench of the repair analyzer
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_bira;
  import lhs_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #0.833 clk = ~clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  logic                      init;
  lhs_repair_t               prior;
  logic [1:0]                spare_rows;
  logic [1:0]                spare_ios;
  logic [SPARE_MASK_W-1:0]   bad;
  logic                      fail_valid;
  logic [MEM_ADDR_W-1:0]     fail_row;
  logic [MEM_DATA_W-1:0]     fail_bits;
  logic                      idle;
  logic                      found;
  lhs_repair_t               word;

  lhs_bira dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .init_i         (init),
    .prior_i        (prior),
    .spare_rows_i   (spare_rows),
    .spare_ios_i    (spare_ios),
    .bad_i          (bad),
    .fail_valid_i   (fail_valid),
    .fail_row_i     (fail_row),
    .fail_bits_i    (fail_bits),
    .idle_o         (idle),
    .found_o        (found),
    .word_o         (word)
  );

  // ===========================================================================
  // Common types and helpers
  // ===========================================================================

  localparam int unsigned ANALYZERS_MAX = 6;
  localparam int unsigned LETTERS_MAX   = 4;
  localparam int unsigned RESULT_WAIT   = 4;
  localparam int unsigned MAX_FAILS     = 1500;
  localparam int unsigned ERRORS_MAX    = 30;

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] row;
    logic [MEM_DATA_W-1:0] bits;
  } fail_t;

  // Checks and errors are counted in a class, so that the class methods
  // below can report and the simulator need not inline them at every call
  class tb_log;
    static int unsigned errors = 0;
    static int unsigned checks = 0;

    static function void fault(string text);
      errors++;
      $error("%s", text);
      if (errors >= ERRORS_MAX) begin
        $display("FATAL: %0d errors, stopping", errors);
        $finish;
      end
    endfunction

    static function string word_text(lhs_repair_t w);
      string text;
      text = "";
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (w.row[n].valid) text = {text, $sformatf(" R%0d=%0d", n, w.row[n].row)};
        else text = {text, $sformatf(" R%0d=-", n)};
      end
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (w.io[n].valid) text = {text, $sformatf(" I%0d=%0d", n, w.io[n].bit_index)};
        else text = {text, $sformatf(" I%0d=-", n)};
      end
      return {text, $sformatf(" (%h)", w)};
    endfunction
  endclass

  function automatic int lowest_bit(logic [MEM_DATA_W-1:0] bits);
    for (int b = 0; b < MEM_DATA_W; b++) begin
      if (bits[b]) return b;
    end
    return -1;
  endfunction

  function automatic logic [MEM_DATA_W-1:0] bit_of(int b);
    return (b < 0) ? '0 : (64'd1 << b);
  endfunction

  // ===========================================================================
  // Analysis model
  // ===========================================================================

  // Letters are 0 for a row and 1 for an IO, so the sequences of one analysis
  // in increasing numeric order (first letter most significant) are the
  // lexicographic order with the row letter first.
  class bira_model;
    lhs_repair_t prior;
    int unsigned free_rows [$];
    int unsigned free_ios  [$];
    int unsigned count;
    int unsigned length;
    bit          letter_io  [ANALYZERS_MAX][LETTERS_MAX];
    lhs_repair_t word       [ANALYZERS_MAX];
    bit          live       [ANALYZERS_MAX];
    int unsigned taken      [ANALYZERS_MAX];
    int unsigned rows_taken [ANALYZERS_MAX];
    int unsigned ios_taken  [ANALYZERS_MAX];

    function void start(lhs_repair_t prior_in, int unsigned rows_in, int unsigned ios_in,
                        logic [SPARE_MASK_W-1:0] bad_in);
      prior = prior_in;
      free_rows.delete();
      free_ios.delete();
      for (int unsigned n = 0; n < MEM_SPARES_MAX; n++) begin
        if ((n < rows_in) && !prior.row[n].valid && !bad_in[n]) free_rows.push_back(n);
      end
      for (int unsigned n = 0; n < MEM_SPARES_MAX; n++) begin
        if ((n < ios_in) && !prior.io[n].valid && !bad_in[2+n]) free_ios.push_back(n);
      end
      length = free_rows.size() + free_ios.size();

      count = 0;
      for (int unsigned code = 0; code < (1 << length); code++) begin
        if ($countones(code) != free_ios.size()) continue;
        for (int unsigned j = 0; j < LETTERS_MAX; j++) begin
          letter_io[count][j] = (j < length) ? code[length-1-j] : 1'b0;
        end
        word[count]       = prior;
        live[count]       = 1'b1;
        taken[count]      = 0;
        rows_taken[count] = 0;
        ios_taken[count]  = 0;
        count++;
      end
    endfunction

    static function logic [MEM_DATA_W-1:0] io_mask(lhs_repair_t w);
      logic [MEM_DATA_W-1:0] mask;
      mask = '0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (w.io[n].valid) mask |= bit_of(w.io[n].bit_index);
      end
      return mask;
    endfunction

    static function bit covered(lhs_repair_t w, logic [MEM_ADDR_W-1:0] row,
                                logic [MEM_DATA_W-1:0] bits);
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if (w.row[n].valid && (w.row[n].row == row)) return 1'b1;
      end
      return (bits & ~io_mask(w)) == '0;
    endfunction

    function void fail(logic [MEM_ADDR_W-1:0] row, logic [MEM_DATA_W-1:0] bits);
      int unsigned spare;
      int          lowest;
      for (int unsigned a = 0; a < count; a++) begin
        if (!live[a]) continue;
        while (!covered(word[a], row, bits)) begin
          if (taken[a] == length) begin
            live[a] = 1'b0;
            break;
          end
          if (!letter_io[a][taken[a]]) begin
            spare = free_rows[rows_taken[a]];
            word[a].row[spare].valid = 1'b1;
            word[a].row[spare].row   = row;
            rows_taken[a]++;
          end else begin
            spare  = free_ios[ios_taken[a]];
            lowest = lowest_bit(bits & ~io_mask(word[a]));
            word[a].io[spare].valid     = 1'b1;
            word[a].io[spare].bit_index = MEM_BIT_W'(lowest);
            ios_taken[a]++;
          end
          taken[a]++;
        end
      end
    endfunction

    function void result(output bit found_out, output lhs_repair_t word_out, output int chosen);
      found_out = 1'b0;
      word_out  = prior;
      chosen    = -1;
      for (int unsigned a = 0; a < count; a++) begin
        if (live[a] && ((chosen < 0) || (taken[a] < taken[chosen]))) chosen = a;
      end
      if (chosen >= 0) begin
        found_out = 1'b1;
        word_out  = word[chosen];
      end
    endfunction

    function string sequence_text(int a);
      string text;
      text = "";
      if (a < 0) return "";
      for (int unsigned j = 0; j < length; j++) text = {text, letter_io[a][j] ? "I" : "R"};
      return (length == 0) ? "(empty)" : text;
    endfunction
  endclass

  // ===========================================================================
  // Fault maps
  // ===========================================================================

  typedef enum int {
    KIND_CELL,
    KIND_ROW,
    KIND_IO,
    KIND_CLUSTER,
    KIND_WIDE,
    KIND_SCATTER,
    KIND_PRIOR,
    KINDS
  } fault_kind_e;

  class fault_map;
    string                   name;
    int unsigned             addr_bits;
    int unsigned             col_log2;
    int unsigned             rows;
    int unsigned             columns;
    int unsigned             width;
    int unsigned             spare_rows;
    int unsigned             spare_ios;
    lhs_repair_t             prior;
    logic [SPARE_MASK_W-1:0] bad;
    fail_t                   fails [$];
    logic [MEM_DATA_W-1:0]   cells [int unsigned];
    int unsigned             kind_count [KINDS];
    int unsigned             gap_percent;
    bit                      expect_found;
    lhs_repair_t             expect_word;
    int                      expect_chosen;

    function new(string name_in = "map");
      name = name_in;
      clear();
    endfunction

    function void clear();
      addr_bits  = 16;
      col_log2   = 0;
      rows       = 1 << 16;
      columns    = 1;
      width      = MEM_DATA_W;
      spare_rows = 0;
      spare_ios  = 0;
      prior      = '0;
      bad        = '0;
      fails.delete();
      cells.delete();
      foreach (kind_count[k]) kind_count[k] = 0;
    endfunction

    // Hand-written maps
    function void add_fail(int unsigned row, logic [MEM_DATA_W-1:0] bits);
      fail_t f;
      f.row  = MEM_ADDR_W'(row);
      f.bits = bits;
      fails.push_back(f);
    endfunction

    function void set_prior_row(int unsigned n, int unsigned row);
      prior.row[n].valid = 1'b1;
      prior.row[n].row   = MEM_ADDR_W'(row);
    endfunction

    function void set_prior_io(int unsigned n, int unsigned bit_index);
      prior.io[n].valid     = 1'b1;
      prior.io[n].bit_index = MEM_BIT_W'(bit_index);
    endfunction

    // Random maps
    function void add_cell(int unsigned row, int unsigned column, int unsigned bit_index);
      int unsigned address;
      if ((row >= rows) || (column >= columns) || (bit_index >= width)) return;
      address = (row << col_log2) | column;
      if (!cells.exists(address)) cells[address] = '0;
      cells[address] |= bit_of(bit_index);
    endfunction

    function logic [MEM_DATA_W-1:0] all_bits();
      return (width == MEM_DATA_W) ? '1 : ((64'd1 << width) - 1);
    endfunction

    function logic [MEM_DATA_W-1:0] some_bits();
      logic [MEM_DATA_W-1:0] bits;
      bits = {$urandom, $urandom} & all_bits();
      if ($urandom_range(1)) bits &= {$urandom, $urandom};
      if (bits == '0) bits = bit_of($urandom_range(width - 1));
      return bits;
    endfunction

    function void add_word(int unsigned row, int unsigned column, logic [MEM_DATA_W-1:0] bits);
      for (int b = 0; b < MEM_DATA_W; b++) begin
        if (bits[b]) add_cell(row, column, b);
      end
    endfunction

    function void build(bit spare_faults);
      int unsigned roll;
      int unsigned objects;
      int unsigned free_count;
      int          delta;

      clear();

      // Geometry
      roll = $urandom_range(99);
      if (roll < 35) addr_bits = $urandom_range(6, 1);
      else if (roll < 80) addr_bits = $urandom_range(10, 7);
      else addr_bits = $urandom_range(16, 11);
      col_log2 = $urandom_range((addr_bits < 3) ? addr_bits : 3);
      rows     = 1 << (addr_bits - col_log2);
      columns  = 1 << col_log2;
      roll     = $urandom_range(99);
      if (roll < 20) width = $urandom_range(8, 1);
      else if (roll < 50) width = $urandom_range(32, 9);
      else if (roll < 85) width = $urandom_range(63, 33);
      else width = 64;

      // Spares, PRIOR and bad spares
      roll       = $urandom_range(99);
      spare_rows = (roll < 10) ? 0 : (roll < 30) ? 1 : 2;
      roll       = $urandom_range(99);
      spare_ios  = (roll < 10) ? 0 : (roll < 30) ? 1 : 2;
      for (int unsigned n = 0; n < spare_rows; n++) begin
        if ($urandom_range(99) < (spare_faults ? 35 : 15)) begin
          set_prior_row(n, $urandom_range(rows - 1));
        end
      end
      for (int unsigned n = 0; n < spare_ios; n++) begin
        if ($urandom_range(99) < (spare_faults ? 35 : 15)) begin
          set_prior_io(n, $urandom_range(width - 1));
        end
      end
      for (int unsigned n = 0; n < SPARE_MASK_W; n++) begin
        bit usable;
        usable = (n < 2) ? ((n < spare_rows) && !prior.row[n].valid)
                         : ((n - 2 < spare_ios) && !prior.io[n-2].valid);
        if (usable) bad[n] = ($urandom_range(99) < (spare_faults ? 35 : 12));
        else bad[n] = ($urandom_range(99) < (spare_faults ? 10 : 2));
      end

      // Fault objects near the edge of repairability
      free_count = 0;
      for (int unsigned n = 0; n < MEM_SPARES_MAX; n++) begin
        free_count += ((n < spare_rows) && !prior.row[n].valid && !bad[n]);
        free_count += ((n < spare_ios) && !prior.io[n].valid && !bad[2+n]);
      end
      roll = $urandom_range(99);
      if (roll < 20) delta = -1;
      else if (roll < 55) delta = 0;
      else if (roll < 85) delta = 1;
      else delta = 2;
      objects = (int'(free_count) + delta < 1) ? 1 : (free_count + delta);
      if ($urandom_range(99) < 3) objects = 0;
      repeat (objects) add_object();

      emit();
    endfunction

    function void add_object();
      int unsigned roll;
      fault_kind_e kind;
      int unsigned row;
      int unsigned column;
      int unsigned bit_index;
      int unsigned height;
      int unsigned span;
      int unsigned count;

      roll = $urandom_range(99);
      if (roll < 28) kind = KIND_CELL;
      else if (roll < 43) kind = KIND_ROW;
      else if (roll < 55) kind = KIND_IO;
      else if (roll < 70) kind = KIND_CLUSTER;
      else if (roll < 80) kind = KIND_WIDE;
      else if (roll < 92) kind = KIND_SCATTER;
      else kind = KIND_PRIOR;
      if ((kind == KIND_WIDE) && (width < 3)) kind = KIND_CELL;
      kind_count[kind]++;

      row       = $urandom_range(rows - 1);
      column    = $urandom_range(columns - 1);
      bit_index = $urandom_range(width - 1);
      case (kind)
        KIND_CELL: add_cell(row, column, bit_index);

        // Word line: every word of the row, all bits or a data-dependent part
        KIND_ROW: begin
          bit every;
          every = $urandom_range(1);
          for (int unsigned k = 0; k < columns; k++) begin
            add_word(row, k, every ? all_bits() : some_bits());
          end
        end

        // Bit line or sense amplifier: one data bit down many rows
        KIND_IO: begin
          if (rows * columns <= 256) begin
            for (int unsigned r = 0; r < rows; r++) begin
              for (int unsigned k = 0; k < columns; k++) add_cell(r, k, bit_index);
            end
          end else begin
            count = $urandom_range(40, 10);
            repeat (count) begin
              add_cell($urandom_range(rows - 1), $urandom_range(columns - 1), bit_index);
            end
          end
        end

        KIND_CLUSTER: begin
          height = $urandom_range(3, 1);
          span   = $urandom_range(3, 1);
          for (int unsigned r = row; r < row + height; r++) begin
            for (int unsigned b = bit_index; b < bit_index + span; b++) begin
              add_cell(r, column, b);
              if ($urandom_range(3) == 0) add_cell(r, (column + 1) % columns, b);
            end
          end
        end

        // Many bits of one word, a run or a spread
        KIND_WIDE: begin
          count = $urandom_range(width, 3);
          if ($urandom_range(1)) begin
            bit_index = $urandom_range(width - count);
            for (int unsigned b = bit_index; b < bit_index + count; b++) add_cell(row, column, b);
          end else begin
            repeat (count) add_cell(row, column, $urandom_range(width - 1));
          end
        end

        KIND_SCATTER: begin
          count = $urandom_range(6, 2);
          repeat (count) begin
            add_cell($urandom_range(rows - 1), $urandom_range(columns - 1),
                     $urandom_range(width - 1));
          end
        end

        // Inside a spare of PRIOR, so already covered
        KIND_PRIOR: begin
          int unsigned n;
          n = $urandom_range(MEM_SPARES_MAX - 1);
          if (prior.row[n].valid) add_word(prior.row[n].row, column, some_bits());
          else if (prior.io[n].valid) add_cell(row, column, prior.io[n].bit_index);
          else add_cell(row, column, bit_index);
        end

        default: ;
      endcase
    endfunction

    // The fails of a pass: several sweeps over the faulty words in address
    // order, reverse order, row-fast order or shuffled, each read showing all
    // or part of the word's failing bits
    function void emit();
      int unsigned addresses [$];
      int unsigned order     [$];
      int unsigned sweeps;
      int unsigned mode;
      int unsigned swap;
      int unsigned pick;
      fail_t       f;

      foreach (cells[a]) addresses.push_back(a);
      sweeps = $urandom_range(3, 1);
      for (int unsigned sweep = 0; sweep < sweeps; sweep++) begin
        order.delete();
        mode = $urandom_range(99);
        if (mode < 35) order = addresses;
        else if (mode < 60) begin
          for (int i = addresses.size() - 1; i >= 0; i--) order.push_back(addresses[i]);
        end else if (mode < 85) begin
          for (int unsigned k = 0; k < columns; k++) begin
            foreach (addresses[i]) begin
              if ((addresses[i] & (columns - 1)) == k) order.push_back(addresses[i]);
            end
          end
        end else begin
          order = addresses;
          for (int i = order.size() - 1; i > 0; i--) begin
            pick        = $urandom_range(i);
            swap        = order[i];
            order[i]    = order[pick];
            order[pick] = swap;
          end
        end

        foreach (order[i]) begin
          if ((sweep > 0) && ($urandom_range(9) == 0)) continue;
          repeat (($urandom_range(3) == 0) ? 2 : 1) begin
            f.row  = MEM_ADDR_W'(order[i] >> col_log2);
            f.bits = cells[order[i]];
            if ((sweep > 0) && $urandom_range(1)) begin
              f.bits &= {$urandom, $urandom};
              if (f.bits == '0) f.bits = bit_of(lowest_bit(cells[order[i]]));
            end
            if (fails.size() < MAX_FAILS) fails.push_back(f);
          end
        end
      end
    endfunction

    function void judge_expected(bit found_seen, lhs_repair_t word_seen, int chosen,
                                 string letters);
      tb_log::checks++;
      if ((found_seen !== expect_found) || (word_seen !== expect_word)) begin
        tb_log::fault($sformatf("%s: found %0d word%s, expected found %0d word%s", name, found_seen,
                                tb_log::word_text(word_seen), expect_found,
                                tb_log::word_text(expect_word)));
        show();
      end
      if ((expect_chosen != -2) && (chosen != expect_chosen)) begin
        tb_log::fault($sformatf("%s: model chose analyzer %0d, expected %0d", name, chosen,
                                expect_chosen));
      end
      $display("%s: found %0d word%s analyzer %0d %s", name, found_seen,
               tb_log::word_text(word_seen), chosen, letters);
    endfunction

    function void show();
      $display("  map %s: rows %0d columns %0d width %0d spares %0d row %0d IO, bad %b, prior%s",
               name, rows, columns, width, spare_rows, spare_ios, bad, tb_log::word_text(prior));
      foreach (fails[i]) begin
        if (i == 40) begin
          $display("  ... %0d fails in all", fails.size());
          break;
        end
        $display("  fail %0d: row %0d bits %h", i, fails[i].row, fails[i].bits);
      end
    endfunction
  endclass

  // ===========================================================================
  // Exhaustive search
  // ===========================================================================

  // Every allocation of the usable spare IOs to failing bits or to nothing is
  // tried. For each, the rows still holding an uncovered cell must all get a
  // spare row, so the allocation covers the map exactly when there are at
  // most as many such rows as usable spare rows. Small maps also run the plain
  // form, which tries every allocation of rows and IOs together against the
  // raw fail list, and the two must agree.

  typedef struct {
    bit          repairable;
    int unsigned fewest;
    bit          plain_run;
  } search_t;

  class repair_search;
    static int unsigned plain_searches = 0;

    static function search_t run(fault_map m);
      search_t               answer;
      int unsigned           usable_rows;
      int unsigned           usable_ios;
      logic [MEM_DATA_W-1:0] prior_ios;
      int unsigned           row_index [int unsigned];
      int unsigned           row_list  [$];
      logic [MEM_DATA_W-1:0] row_bits  [$];
      logic [MEM_DATA_W-1:0] all_bits;
      int                    io_choice [$];
      int                    row_choice [$];
      bit                    prior_row;
      int unsigned           need;
      int unsigned           used;
      longint unsigned       plain_cost;
      bit                    plain_repairable;
      int unsigned           plain_fewest;

      // Usable spares
      usable_rows = 0;
      usable_ios  = 0;
      prior_ios   = '0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        if ((n < m.spare_rows) && !m.prior.row[n].valid && !m.bad[n]) usable_rows++;
        if ((n < m.spare_ios) && !m.prior.io[n].valid && !m.bad[2+n]) usable_ios++;
        if (m.prior.io[n].valid) prior_ios[m.prior.io[n].bit_index] = 1'b1;
      end

      // Cells left open by PRIOR, gathered per row
      foreach (m.fails[i]) begin
        logic [MEM_DATA_W-1:0] open_bits;
        prior_row = 1'b0;
        for (int n = 0; n < MEM_SPARES_MAX; n++) begin
          if (m.prior.row[n].valid && (m.prior.row[n].row == m.fails[i].row)) prior_row = 1'b1;
        end
        open_bits = m.fails[i].bits & ~prior_ios;
        if (prior_row || (open_bits == '0)) continue;
        if (!row_index.exists(m.fails[i].row)) begin
          row_index[m.fails[i].row] = row_list.size();
          row_list.push_back(m.fails[i].row);
          row_bits.push_back('0);
        end
        row_bits[row_index[m.fails[i].row]] |= open_bits;
      end
      all_bits = '0;
      foreach (row_bits[i]) all_bits |= row_bits[i];

      // Candidates of each spare IO: none (-1) or a failing bit
      io_choice.push_back(-1);
      for (int b = 0; b < MEM_DATA_W; b++) if (all_bits[b]) io_choice.push_back(b);

      answer.repairable = 1'b0;
      answer.fewest     = 0;
      answer.plain_run  = 1'b0;
      foreach (io_choice[i0]) begin
        if ((usable_ios < 1) && (i0 > 0)) break;
        foreach (io_choice[i1]) begin
          logic [MEM_DATA_W-1:0] chosen;
          if ((usable_ios < 2) && (i1 > 0)) break;
          chosen = bit_of(io_choice[i0]) | bit_of(io_choice[i1]);
          used   = (io_choice[i0] >= 0) + (io_choice[i1] >= 0);
          need   = 0;
          foreach (row_bits[r]) need += ((row_bits[r] & ~chosen) != '0);
          if ((need <= usable_rows) && (!answer.repairable || (used + need < answer.fewest))) begin
            answer.repairable = 1'b1;
            answer.fewest     = used + need;
          end
        end
      end

      // Plain form: rows and IOs together, raw fails, when small enough
      plain_cost = m.fails.size();
      repeat (usable_rows) plain_cost *= row_list.size() + 1;
      repeat (usable_ios) plain_cost *= io_choice.size();
      if (plain_cost > 200000) return answer;

      row_choice.push_back(-1);
      foreach (row_list[i]) row_choice.push_back(row_list[i]);
      plain_repairable = 1'b0;
      plain_fewest     = 0;
      foreach (row_choice[r0]) begin
        if ((usable_rows < 1) && (r0 > 0)) break;
        foreach (row_choice[r1]) begin
          if ((usable_rows < 2) && (r1 > 0)) break;
          foreach (io_choice[i0]) begin
            if ((usable_ios < 1) && (i0 > 0)) break;
            foreach (io_choice[i1]) begin
              logic [MEM_DATA_W-1:0] io_cover;
              bit                    all_covered;
              if ((usable_ios < 2) && (i1 > 0)) break;
              io_cover    = prior_ios | bit_of(io_choice[i0]) | bit_of(io_choice[i1]);
              all_covered = 1'b1;
              foreach (m.fails[i]) begin
                bit row_cover;
                row_cover = (row_choice[r0] == int'(m.fails[i].row))
                         || (row_choice[r1] == int'(m.fails[i].row));
                for (int n = 0; n < MEM_SPARES_MAX; n++) begin
                  row_cover |= m.prior.row[n].valid && (m.prior.row[n].row == m.fails[i].row);
                end
                if (!row_cover && ((m.fails[i].bits & ~io_cover) != '0)) begin
                  all_covered = 1'b0;
                  break;
                end
              end
              used = (row_choice[r0] >= 0) + (row_choice[r1] >= 0) + (io_choice[i0] >= 0)
                   + (io_choice[i1] >= 0);
              if (all_covered && (!plain_repairable || (used < plain_fewest))) begin
                plain_repairable = 1'b1;
                plain_fewest     = used;
              end
            end
          end
        end
      end
      answer.plain_run = 1'b1;
      plain_searches++;
      if ((plain_repairable != answer.repairable)
          || (plain_repairable && (plain_fewest != answer.fewest))) begin
        tb_log::fault($sformatf("testbench search forms disagree: %0d/%0d against %0d/%0d",
                        plain_repairable, plain_fewest, answer.repairable, answer.fewest));
        m.show();
      end
      return answer;
    endfunction
  endclass

  // A found word against the map alone: PRIOR's entries kept, new entries
  // only in usable spares and on failing rows and bits, every fail covered
  class word_check;
    static function int run(fault_map m, lhs_repair_t w);
      int                    added;
      logic [MEM_DATA_W-1:0] failing_bits;
      bit                    failing_row;
      bit                    usable;

      failing_bits = '0;
      foreach (m.fails[i]) failing_bits |= m.fails[i].bits;
      added = 0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        usable = (n < m.spare_rows) && !m.prior.row[n].valid && !m.bad[n];
        if (m.prior.row[n].valid || !w.row[n].valid) begin
          if (w.row[n] != m.prior.row[n]) begin
            tb_log::fault($sformatf("row entry %0d is not PRIOR's", n));
          end
        end else begin
          added++;
          failing_row = 1'b0;
          foreach (m.fails[i]) if (m.fails[i].row == w.row[n].row) failing_row = 1'b1;
          if (!usable) tb_log::fault($sformatf("row entry %0d uses a spare that is not free", n));
          if (!failing_row) begin
            tb_log::fault($sformatf("row entry %0d holds row %0d, which has no fail", n,
                                    w.row[n].row));
          end
        end

        usable = (n < m.spare_ios) && !m.prior.io[n].valid && !m.bad[2+n];
        if (m.prior.io[n].valid || !w.io[n].valid) begin
          if (w.io[n] != m.prior.io[n]) tb_log::fault($sformatf("IO entry %0d is not PRIOR's", n));
        end else begin
          added++;
          if (!usable) tb_log::fault($sformatf("IO entry %0d uses a spare that is not free", n));
          if (!failing_bits[w.io[n].bit_index]) begin
            tb_log::fault($sformatf("IO entry %0d holds bit %0d, which never fails", n,
                                    w.io[n].bit_index));
          end
        end
      end

      // Every failing cell in a spare row or on a spare IO
      foreach (m.fails[i]) begin
        for (int b = 0; b < MEM_DATA_W; b++) begin
          bit cell_covered;
          if (!m.fails[i].bits[b]) continue;
          cell_covered = 1'b0;
          for (int n = 0; n < MEM_SPARES_MAX; n++) begin
            cell_covered |= w.row[n].valid && (w.row[n].row == m.fails[i].row);
            cell_covered |= w.io[n].valid && (w.io[n].bit_index == b);
          end
          if (!cell_covered) begin
            tb_log::fault($sformatf("cell row %0d bit %0d of fail %0d is not covered",
                                    m.fails[i].row, b, i));
            return added;
          end
        end
      end
      return added;
    endfunction
  endclass

  // ===========================================================================
  // Map judge
  // ===========================================================================

  class map_judge;
    int unsigned maps;
    int unsigned repairable_maps;
    int unsigned found_maps;
    int unsigned faulty_spare_maps;
    int unsigned prior_maps;
    int unsigned fail_total;
    int unsigned kind_total   [KINDS];
    int unsigned chosen_total [ANALYZERS_MAX];

    function void run(fault_map m, bit found_out, lhs_repair_t word_out, int chosen);
      search_t     answer;
      int unsigned added;
      bit          faulty;

      answer = repair_search::run(m);
      maps++;
      fail_total += m.fails.size();
      foreach (m.kind_count[k]) kind_total[k] += m.kind_count[k];
      faulty = 1'b0;
      for (int n = 0; n < MEM_SPARES_MAX; n++) begin
        faulty |= (n < m.spare_rows) && m.bad[n];
        faulty |= (n < m.spare_ios) && m.bad[2+n];
      end
      faulty_spare_maps += faulty;
      prior_maps        += (m.prior != '0);
      repairable_maps   += answer.repairable;
      found_maps        += found_out;
      if (chosen >= 0) chosen_total[chosen]++;

      tb_log::checks++;
      if (answer.repairable && !found_out) begin
        tb_log::fault($sformatf("map %s can be repaired with %0d spares, found_o is low", m.name,
                                answer.fewest));
        m.show();
      end
      if (found_out) begin
        added = word_check::run(m, word_out);
        if (!answer.repairable) begin
          tb_log::fault($sformatf("map %s has no repair by search, found_o is high", m.name));
          m.show();
        end else if (added != answer.fewest) begin
          tb_log::fault($sformatf("map %s repaired with %0d spares, the search needs %0d", m.name,
                                  added, answer.fewest));
          m.show();
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Cycle checks
  // ===========================================================================

  bira_model   model = new();
  bit          started       = 1'b0;
  int unsigned cycle         = 0;
  int unsigned init_cycle    = 0;
  int          last_fail     = -1;
  bit          fail_before   = 1'b0;
  bit          event_before  = 1'b1;
  bit          idle_before   = 1'b0;
  bit          found_before  = 1'b0;
  lhs_repair_t word_before   = '0;
  int unsigned latency_max   = 0;
  int unsigned latency_count [RESULT_WAIT+2] = '{default: 0};
  int unsigned idle_checks   = 0;

  always @(posedge clk or negedge rst_n) begin
    bit          model_found;
    lhs_repair_t model_word;
    int          chosen;
    bit          must_idle;

    if (!rst_n) begin
      started      = 1'b0;
      fail_before  = 1'b0;
      event_before = 1'b1;
      idle_before  = 1'b0;
      last_fail    = -1;
    end else begin
      cycle = cycle + 1;

      // No fail given since reset
      if (!started) begin
        tb_log::checks++;
        if (idle !== 1'b1) tb_log::fault("idle_o low with no fail given since reset");
      end

      if (started) begin
        tb_log::checks++;
        if ($isunknown({idle, found, word})) tb_log::fault("idle_o, found_o or word_o unknown");

        // Idle timing
        if (fail_before && idle) tb_log::fault("idle_o high in the cycle after a fail");
        if (last_fail < 0) must_idle = (cycle > init_cycle + 1) || !fail_valid;
        else must_idle = (cycle - last_fail) >= RESULT_WAIT;
        if (must_idle && !idle) begin
          if (last_fail < 0) tb_log::fault("idle_o low after init_i with no fail given");
          else tb_log::fault($sformatf("idle_o still low %0d cycles after the last fail",
                                       cycle - last_fail));
        end
        if (idle && !idle_before && (last_fail >= 0)) begin
          int unsigned latency;
          latency = cycle - last_fail;
          if (latency > latency_max) latency_max = latency;
          latency_count[(latency > RESULT_WAIT) ? RESULT_WAIT + 1 : latency]++;
        end

        // Results while idle
        if (idle) begin
          idle_checks++;
          model.result(model_found, model_word, chosen);
          if ((found !== model_found) || (word !== model_word)) begin
            tb_log::fault($sformatf("found %0d word%s, model found %0d word%s (analyzer %0d)",
                                    found, tb_log::word_text(word), model_found,
                                    tb_log::word_text(model_word), chosen));
          end
          if (!found && (word !== model.prior)) begin
            tb_log::fault("word_o is not PRIOR with found_o low");
          end
          if (idle_before && !event_before
              && ((found !== found_before) || (word !== word_before))) begin
            tb_log::fault("found_o or word_o changed while idle with no fail or init_i");
          end
        end
      end

      // Inputs of this cycle
      if (init) begin
        if (fail_valid) tb_log::fault("testbench gave a fail with init_i");
        model.start(prior, spare_rows, spare_ios, bad);
        started    = 1'b1;
        init_cycle = cycle;
        last_fail  = -1;
      end else if (fail_valid && started) begin
        model.fail(fail_row, fail_bits);
        last_fail = cycle;
      end
      fail_before  = fail_valid && started && !init;
      event_before = fail_valid || init;
      idle_before  = idle;
      found_before = found;
      word_before  = word;
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================

  map_judge    judge      = new();
  int unsigned rerun_maps = 0;

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Sets up a memory and gives its fails. Gap percent is the chance of idle
  // cycles between two fails, 0 for back-to-back fails.
  task automatic give_map(fault_map m, int unsigned gap_percent);
    init       <= 1'b1;
    prior      <= m.prior;
    spare_rows <= 2'(m.spare_rows);
    spare_ios  <= 2'(m.spare_ios);
    bad        <= m.bad;
    fail_valid <= 1'b0;
    fail_row   <= '0;
    fail_bits  <= '0;
    @(posedge clk);
    init <= 1'b0;
    foreach (m.fails[i]) begin
      fail_valid <= 1'b1;
      fail_row   <= m.fails[i].row;
      fail_bits  <= m.fails[i].bits;
      @(posedge clk);
      if ((gap_percent != 0) && ($urandom_range(99) < gap_percent)) begin
        fail_valid <= 1'b0;
        fail_row   <= '0;
        fail_bits  <= '0;
        idle_cycles($urandom_range(6, 1));
      end
    end
    fail_valid <= 1'b0;
    fail_row   <= '0;
    fail_bits  <= '0;
  endtask

  // Waits for idle_o and returns the result seen in that cycle
  task automatic wait_result(output bit found_out, output lhs_repair_t word_out);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!idle && (waited < 4 * RESULT_WAIT));
    if (!idle) tb_log::fault("idle_o never rose");
    found_out = found;
    word_out  = word;
  endtask

  // Runs one map and judges the result against the search and the map
  task automatic run_map(fault_map m, int unsigned gap_percent, output bit found_out,
                         output lhs_repair_t word_out);
    bit          model_found;
    lhs_repair_t model_word;
    int          chosen;

    give_map(m, gap_percent);
    wait_result(found_out, word_out);
    model.result(model_found, model_word, chosen);
    judge.run(m, found_out, word_out, chosen);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  function automatic fault_map new_map(string name, int unsigned rows_in, int unsigned ios_in,
                                       logic [SPARE_MASK_W-1:0] bad_in = '0);
    fault_map m;
    m            = new(name);
    m.spare_rows = rows_in;
    m.spare_ios  = ios_in;
    m.bad        = bad_in;
    return m;
  endfunction

  function automatic lhs_repair_t repair_of(int row0, int row1, int io0, int io1);
    lhs_repair_t w;
    w = '0;
    if (row0 >= 0) w.row[0] = '{valid: 1'b1, row: MEM_ADDR_W'(row0)};
    if (row1 >= 0) w.row[1] = '{valid: 1'b1, row: MEM_ADDR_W'(row1)};
    if (io0 >= 0) w.io[0] = '{valid: 1'b1, bit_index: MEM_BIT_W'(io0)};
    if (io1 >= 0) w.io[1] = '{valid: 1'b1, bit_index: MEM_BIT_W'(io1)};
    return w;
  endfunction

  // Hand-written maps are queued with their hand-worked results and then run
  // in one loop, which also compares the analyzer that the model chose where
  // one is given
  fault_map cases [$];

  function automatic void expect_map(fault_map m, bit found_expected, lhs_repair_t word_expected,
                                     int chosen_expected = -2, int unsigned gap_percent = 0);
    m.expect_found  = found_expected;
    m.expect_word   = word_expected;
    m.expect_chosen = chosen_expected;
    m.gap_percent   = gap_percent;
    cases.push_back(m);
  endfunction

  task automatic run_cases();
    bit          found_seen;
    lhs_repair_t word_seen;
    bit          model_found;
    lhs_repair_t model_word;
    int          chosen;

    foreach (cases[i]) begin
      run_map(cases[i], cases[i].gap_percent, found_seen, word_seen);
      model.result(model_found, model_word, chosen);
      cases[i].judge_expected(found_seen, word_seen, chosen, model.sequence_text(chosen));
      idle_cycles($urandom_range(5));
    end
  endtask

  function automatic void test_no_spares();
    fault_map m;
    m = new_map("no_spares_clean", 0, 0);
    expect_map(m, 1'b1, '0, 0);
    m = new_map("no_spares_fail", 0, 0);
    m.add_fail(3, 64'h2);
    expect_map(m, 1'b0, '0, -1);
    m = new_map("all_spares_bad", 2, 2, 4'b1111);
    m.add_fail(3, 64'h2);
    expect_map(m, 1'b0, '0, -1);
    m = new_map("all_spares_bad_clean", 2, 2, 4'b1111);
    expect_map(m, 1'b1, '0, 0);
  endfunction

  function automatic void test_prior_full();
    fault_map m;
    lhs_repair_t full;
    full = repair_of(4, 9, 2, 33);
    m = new_map("prior_full_covered", 2, 2);
    m.prior = full;
    m.add_fail(4, 64'h8000_0000_0000_0001);
    m.add_fail(9, 64'h20);
    m.add_fail(20, 64'h4);
    m.add_fail(21, 64'h2_0000_0004);
    expect_map(m, 1'b1, full, 0);
    m = new_map("prior_full_open", 2, 2);
    m.prior = full;
    m.add_fail(4, 64'h1);
    m.add_fail(22, 64'h8);
    m.add_fail(9, 64'h1);
    expect_map(m, 1'b0, full, -1);
  endfunction

  // Analyzers of two rows and two IOs: 0 RRII, 1 RIRI, 2 RIIR, 3 IRRI,
  // 4 IRIR, 5 IIRR
  function automatic void test_orderings();
    fault_map m;
    m = new_map("order_rrii", 2, 2);
    m.add_fail(1, 64'h1);
    expect_map(m, 1'b1, repair_of(1, -1, -1, -1), 0);

    m = new_map("order_riri", 2, 2);
    m.add_fail(1, 64'h1);
    for (int r = 2; r <= 4; r++) m.add_fail(r, 64'h20);
    expect_map(m, 1'b1, repair_of(1, -1, 5, -1), 1);

    m = new_map("order_riir", 2, 2);
    m.add_fail(1, 64'h1);
    for (int r = 2; r <= 3; r++) m.add_fail(r, 64'h20);
    for (int r = 4; r <= 6; r++) m.add_fail(r, 64'h80);
    expect_map(m, 1'b1, repair_of(1, -1, 5, 7), 2);

    m = new_map("order_irri", 2, 2);
    for (int r = 1; r <= 3; r++) m.add_fail(r, 64'h20);
    expect_map(m, 1'b1, repair_of(-1, -1, 5, -1), 3);

    m = new_map("order_irir", 2, 2);
    for (int r = 1; r <= 3; r++) m.add_fail(r, 64'h20);
    m.add_fail(10, 64'h7);
    for (int r = 11; r <= 13; r++) m.add_fail(r, 64'h80);
    expect_map(m, 1'b1, repair_of(10, -1, 5, 7), 4);

    m = new_map("order_iirr", 2, 2);
    for (int r = 1; r <= 3; r++) m.add_fail(r, 64'h20);
    for (int r = 4; r <= 6; r++) m.add_fail(r, 64'h80);
    expect_map(m, 1'b1, repair_of(-1, -1, 5, 7), 5);
  endfunction

  function automatic void test_two_bits();
    fault_map m;
    m = new_map("two_bits_ios_only", 0, 2);
    m.add_fail(1, 64'h208);
    expect_map(m, 1'b1, repair_of(-1, -1, 3, 9), 0);

    // Analyzers RII, IRI, IIR: two rows with the same two bits take both IOs
    m = new_map("two_bits_two_rows", 1, 2);
    m.add_fail(1, 64'h208);
    m.add_fail(2, 64'h208);
    expect_map(m, 1'b1, repair_of(-1, -1, 3, 9), 2);

    m = new_map("two_bits_prior_io", 0, 2);
    m.prior = repair_of(-1, -1, 3, -1);
    m.add_fail(1, 64'h208);
    expect_map(m, 1'b1, repair_of(-1, -1, 3, 9), 0);

    m = new_map("two_bits_one_io", 0, 1);
    m.add_fail(1, 64'h208);
    expect_map(m, 1'b0, '0, -1);

    m = new_map("two_bits_io1_free", 0, 2);
    m.prior = repair_of(-1, -1, -1, 3);
    m.add_fail(1, 64'h208);
    expect_map(m, 1'b1, repair_of(-1, -1, 9, 3), 0);
  endfunction

  function automatic void test_wide_fail();
    fault_map m;
    m = new_map("wide_row", 1, 2);
    m.add_fail(4, 64'h3f);
    expect_map(m, 1'b1, repair_of(4, -1, -1, -1), 0);

    m = new_map("wide_ios_only", 0, 2);
    m.add_fail(4, 64'h3f);
    expect_map(m, 1'b0, '0, -1);

    m = new_map("wide_then_io", 1, 2);
    m.add_fail(4, 64'h3f);
    m.add_fail(5, 64'h100);
    m.add_fail(6, 64'h100);
    expect_map(m, 1'b1, repair_of(4, -1, 8, -1), 0);

    // Bits 60 to 63 and 8: the fifth bit lies above the lowest four
    m = new_map("wide_high_bits", 1, 2);
    m.prior = repair_of(-1, -1, 60, 61);
    m.add_fail(7, 64'hf000_0000_0000_0100);
    expect_map(m, 1'b1, repair_of(7, -1, 60, 61), 0);

    m = new_map("wide_prior_ios_covered", 0, 2);
    m.prior = repair_of(-1, -1, 60, 61);
    m.add_fail(7, 64'h3000_0000_0000_0000);
    m.add_fail(8, 64'h1000_0000_0000_0000);
    expect_map(m, 1'b1, repair_of(-1, -1, 60, 61), 0);

    m = new_map("wide_prior_ios_open", 0, 2);
    m.prior = repair_of(-1, -1, 60, 61);
    m.add_fail(7, 64'h3000_0000_0000_0000);
    m.add_fail(8, 64'hf000_0000_0000_0001);
    expect_map(m, 1'b0, repair_of(-1, -1, 60, 61), -1);

    // Five bits where one free IO takes the lowest one and a row is still needed
    m = new_map("wide_io_then_row", 1, 1);
    m.add_fail(9, 64'h8000_0000_0001_0f00);
    m.add_fail(3, 64'h100);
    m.add_fail(12, 64'h100);
    expect_map(m, 1'b1, repair_of(9, -1, 8, -1), 0);
  endfunction

  function automatic void test_bad_row();
    fault_map m;
    m = new_map("bad_row0", 2, 0, 4'b0001);
    m.add_fail(7, 64'h8);
    expect_map(m, 1'b1, repair_of(-1, 7, -1, -1), 0);

    m = new_map("bad_row0_first", 2, 0);
    m.add_fail(7, 64'h8);
    expect_map(m, 1'b1, repair_of(7, -1, -1, -1), 0);

    m = new_map("bad_row0_rerun", 2, 0, 4'b0001);
    m.add_fail(7, 64'h8);
    m.add_fail(7, 64'h10);
    expect_map(m, 1'b1, repair_of(-1, 7, -1, -1), 0);

    m = new_map("bad_rows_both", 2, 0, 4'b0011);
    m.add_fail(7, 64'h8);
    expect_map(m, 1'b0, '0, -1);

    m = new_map("bad_io0", 0, 2, 4'b0100);
    m.add_fail(7, 64'h8);
    expect_map(m, 1'b1, repair_of(-1, -1, -1, 3), 0);

    m = new_map("bad_row0_two_rows", 2, 1, 4'b0001);
    m.add_fail(7, 64'h8);
    m.add_fail(9, 64'h8);
    expect_map(m, 1'b1, repair_of(-1, -1, 3, -1), 1);

    // A bad mark on a spare of PRIOR leaves PRIOR's entry in force
    m = new_map("bad_prior_row", 2, 0, 4'b0001);
    m.prior = repair_of(5, -1, -1, -1);
    m.add_fail(5, 64'h2);
    m.add_fail(6, 64'h2);
    expect_map(m, 1'b1, repair_of(5, 6, -1, -1), 0);
  endfunction

  function automatic void test_same_row();
    fault_map m;
    m = new_map("same_row", 1, 1);
    repeat (20) begin
      m.add_fail(3, 64'h2);
      m.add_fail(3, 64'h80);
      m.add_fail(3, 64'h82);
    end
    expect_map(m, 1'b1, repair_of(3, -1, -1, -1), 0);

    m = new_map("same_row_ios", 0, 2);
    repeat (10) begin
      m.add_fail(3, 64'h2);
      m.add_fail(3, 64'h80);
    end
    expect_map(m, 1'b1, repair_of(-1, -1, 1, 7), 0);

    m = new_map("same_row_ios_out", 0, 2);
    repeat (10) begin
      m.add_fail(3, 64'h2);
      m.add_fail(3, 64'h80);
    end
    m.add_fail(3, 64'h200);
    repeat (5) m.add_fail(3, 64'h82);
    expect_map(m, 1'b0, '0, -1);

    m = new_map("same_row_gaps", 2, 2);
    repeat (30) m.add_fail(11, 64'h8000_0000_0000_0000);
    expect_map(m, 1'b1, repair_of(11, -1, -1, -1), 0, 40);
  endfunction

  function automatic void test_prior_cover();
    fault_map m;
    m = new_map("prior_row_cover", 1, 1);
    m.prior = repair_of(5, -1, -1, -1);
    m.add_fail(5, '1);
    m.add_fail(5, 64'h4);
    expect_map(m, 1'b1, repair_of(5, -1, -1, -1), 0);

    m = new_map("prior_row_then_io", 1, 1);
    m.prior = repair_of(5, -1, -1, -1);
    m.add_fail(5, 64'h4);
    m.add_fail(6, 64'h4);
    m.add_fail(5, 64'h10);
    m.add_fail(8, 64'h4);
    expect_map(m, 1'b1, repair_of(5, -1, 2, -1), 0);

    m = new_map("prior_io_cover", 1, 1);
    m.prior = repair_of(-1, -1, 9, -1);
    m.add_fail(8, 64'h200);
    m.add_fail(30, 64'h200);
    expect_map(m, 1'b1, repair_of(-1, -1, 9, -1), 0);

    m = new_map("prior_io_partial", 1, 1);
    m.prior = repair_of(-1, -1, 9, -1);
    m.add_fail(8, 64'h200);
    m.add_fail(8, 64'h600);
    m.add_fail(30, 64'h200);
    expect_map(m, 1'b1, repair_of(8, -1, 9, -1), 0);
  endfunction

  // ===========================================================================
  // Timing
  // ===========================================================================

  task automatic test_timing();
    fault_map    m;
    bit          found_seen;
    lhs_repair_t word_seen;

    // No fail: idle in the cycle after init_i, results hold
    m = new_map("timing_clean", 2, 2);
    m.prior = repair_of(12, -1, -1, 40);
    give_map(m, 0);
    idle_cycles(30);

    // One fail at a time, apart
    m = new_map("timing_single", 2, 2);
    give_map(m, 0);
    for (int i = 0; i < 4; i++) begin
      fail_valid <= 1'b1;
      fail_row   <= MEM_ADDR_W'(100 + i);
      fail_bits  <= 64'h1 << (3 * i);
      @(posedge clk);
      fail_valid <= 1'b0;
      idle_cycles(i + 5);
    end

    // Gaps of 1 to 6 cycles between fails
    for (int gap = 1; gap <= 6; gap++) begin
      m = new_map($sformatf("timing_gap_%0d", gap), 2, 2);
      give_map(m, 0);
      for (int i = 0; i < 12; i++) begin
        fail_valid <= 1'b1;
        fail_row   <= MEM_ADDR_W'(i % 3);
        fail_bits  <= 64'h1 << (i % 5);
        @(posedge clk);
        fail_valid <= 1'b0;
        idle_cycles(gap);
      end
      idle_cycles(8);
    end

    // A long back-to-back burst, idle_o low throughout
    m = new_map("timing_burst", 2, 2);
    for (int i = 0; i < 800; i++) begin
      m.add_fail(i % 2 ? 77 : 78, 64'h1 << (i % 64));
    end
    for (int i = 0; i < 200; i++) m.add_fail(300, 64'h10);
    run_map(m, 0, found_seen, word_seen);

    // A state that kills every analyzer, then init_i with no fail
    m = new_map("timing_dead", 1, 1);
    for (int r = 0; r < 4; r++) m.add_fail(r, 64'h3);
    run_map(m, 0, found_seen, word_seen);
    tb_log::checks++;
    if (found_seen) tb_log::fault("timing_dead: found_o high");
    m = new_map("timing_after_dead", 1, 1);
    m.prior = repair_of(-1, -1, -1, -1);
    run_map(m, 0, found_seen, word_seen);
    tb_log::checks++;
    if (!found_seen || (word_seen !== '0)) tb_log::fault("init_i did not clear the dead analysis");

    // The same fails again, which only leftover state could kill
    m = new_map("timing_after_dead_fails", 1, 1);
    m.add_fail(0, 64'h3);
    run_map(m, 0, found_seen, word_seen);
    tb_log::checks++;
    if (!found_seen || (word_seen !== repair_of(0, -1, -1, -1))) begin
      tb_log::fault("leftover state after init_i");
    end

    // Maps back to back, init_i in the cycle after idle_o rises
    for (int i = 0; i < 40; i++) begin
      m = new($sformatf("timing_chain_%0d", i));
      m.build(1'b0);
      run_map(m, 0, found_seen, word_seen);
    end

    // Long idle hold after a found word
    m = new_map("timing_hold", 2, 2);
    m.add_fail(5, 64'h1);
    m.add_fail(6, 64'h2);
    run_map(m, 0, found_seen, word_seen);
    idle_cycles(100);
    tb_log::checks++;
    if (!idle || (found !== found_seen) || (word !== word_seen)) begin
      tb_log::fault("result not held while idle");
    end
  endtask

  // ===========================================================================
  // Random comparison
  // ===========================================================================

  task automatic test_random(int unsigned count, bit spare_faults, bit resets);
    fault_map    m;
    fault_map    rerun;
    bit          found_seen;
    lhs_repair_t word_seen;
    int unsigned gap_percent;
    int unsigned resets_done;
    int unsigned cut_at;

    resets_done = 0;
    for (int unsigned i = 0; i < count; i++) begin
      m = new($sformatf("random_%0d", i));
      m.build(spare_faults);
      gap_percent = ($urandom_range(4) == 0) ? $urandom_range(50, 5) : 0;

      // Engine reset in the middle of a map, then a new map in the first
      // cycle after it
      if (resets && (m.fails.size() > 2) && ($urandom_range(9) == 0)) begin
        fault_map cut;
        cut = new($sformatf("random_%0d_cut", i));
        cut.prior      = m.prior;
        cut.spare_rows = m.spare_rows;
        cut.spare_ios  = m.spare_ios;
        cut.bad        = m.bad;
        cut_at         = $urandom_range(m.fails.size() - 1, 1);
        for (int unsigned f = 0; f < cut_at; f++) cut.fails.push_back(m.fails[f]);
        give_map(cut, 0);
        idle_cycles($urandom_range(2));
        rst_n <= 1'b0;
        idle_cycles($urandom_range(3, 1));
        rst_n <= 1'b1;
        resets_done++;
      end

      run_map(m, gap_percent, found_seen, word_seen);

      // Rerun as the engine does after a verify fail in a new spare: one
      // spare that the word assigned is marked bad and the same fails come
      // again
      if (found_seen && ($urandom_range(3) == 0)) begin
        int unsigned picks [$];
        for (int n = 0; n < MEM_SPARES_MAX; n++) begin
          if (word_seen.row[n].valid && !m.prior.row[n].valid) picks.push_back(n);
          if (word_seen.io[n].valid && !m.prior.io[n].valid) picks.push_back(2 + n);
        end
        if (picks.size() != 0) begin
          rerun = new($sformatf("random_%0d_rerun", i));
          rerun.prior      = m.prior;
          rerun.spare_rows = m.spare_rows;
          rerun.spare_ios  = m.spare_ios;
          rerun.bad        = m.bad;
          rerun.bad[picks[$urandom_range(picks.size() - 1)]] = 1'b1;
          rerun.fails      = m.fails;
          run_map(rerun, 0, found_seen, word_seen);
          rerun_maps++;
        end
      end
      if ($urandom_range(3) == 0) idle_cycles($urandom_range(6));
    end
    if (resets) $display("engine resets in mid-map: %0d", resets_done);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    string       test;
    int unsigned map_count;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("maps=%d", map_count)) map_count = 5000;

    init           = 1'b0;
    prior          = '0;
    spare_rows     = '0;
    spare_ios      = '0;
    bad            = '0;
    fail_valid     = 1'b0;
    fail_row       = '0;
    fail_bits      = '0;

    idle_cycles(3);
    rst_n <= 1'b1;
    idle_cycles(2);

    case (test)
      "no_spares":   test_no_spares();
      "prior_full":  test_prior_full();
      "orderings":   test_orderings();
      "two_bits":    test_two_bits();
      "wide_fail":   test_wide_fail();
      "bad_row":     test_bad_row();
      "same_row":    test_same_row();
      "prior_cover": test_prior_cover();
      "timing":      test_timing();
      "random":      test_random(map_count, 1'b0, 1'b0);
      "spares":      test_random(map_count, 1'b1, 1'b0);
      "reset":       test_random(map_count, 1'b0, 1'b1);
      default:       tb_log::fault($sformatf("unknown test '%s'", test));
    endcase
    run_cases();
    idle_cycles(10);

    // Summary
    $display("seed %0d test %s: maps %0d, repairable %0d, found %0d, fails %0d", seed, test,
             judge.maps, judge.repairable_maps, judge.found_maps, judge.fail_total);
    $display("  faulty spares %0d, with PRIOR %0d, reruns %0d, plain searches %0d",
             judge.faulty_spare_maps, judge.prior_maps, rerun_maps, repair_search::plain_searches);
    $display("  fault objects: cell %0d row %0d io %0d cluster %0d wide %0d scatter %0d prior %0d",
             judge.kind_total[KIND_CELL], judge.kind_total[KIND_ROW], judge.kind_total[KIND_IO],
             judge.kind_total[KIND_CLUSTER], judge.kind_total[KIND_WIDE],
             judge.kind_total[KIND_SCATTER], judge.kind_total[KIND_PRIOR]);
    $display("  analyzer chosen: %0d %0d %0d %0d %0d %0d", judge.chosen_total[0],
             judge.chosen_total[1], judge.chosen_total[2], judge.chosen_total[3],
             judge.chosen_total[4], judge.chosen_total[5]);
    $display("  result latency: max %0d, counts 1:%0d 2:%0d 3:%0d 4:%0d over:%0d, idle checks %0d",
             latency_max, latency_count[1], latency_count[2], latency_count[3], latency_count[4],
             latency_count[RESULT_WAIT+1], idle_checks);
    $display("checks %0d, errors %0d", tb_log::checks, tb_log::errors);

    if ((tb_log::errors == 0) && (tb_log::checks != 0)) $display("TEST PASSED");
    else $display("ERROR: test failed");
    $finish;
  end

endmodule
