// =============================================================================
// lhs_mem_model.svh
// Embedded memory with spares, repair and injected faults
// =============================================================================

// API
//   lhs_mem_fault   one fault; build with the static constructors or randomize()
//                   after set_geometry()
//   lhs_mem_model   new(), configure() or from_entry(), add_fault(),
//                   random_faults(), write(), read(), load_repair(),
//                   reset_repair() (power-on reset only), clone()
//   cells           (address, bit) in the array, or (row, physical column)
//                   through cell_at(); spare cells by spare index

// ===========================================================================
// Fault kinds and storage regions
// ===========================================================================

typedef enum int {
  MF_STUCK         = 0,
  MF_TRANSITION    = 1,
  MF_COUPLING_INV  = 2,
  MF_COUPLING_IDEM = 3,
  MF_DECODER       = 4,
  MF_ROW           = 5,
  MF_IO            = 6
} lhs_mem_fault_e;

// A spare row cell is (column, bit) of the spare row. A spare IO cell is the
// bit of one word address.
typedef enum int {
  MR_MAIN      = 0,
  MR_SPARE_ROW = 1,
  MR_SPARE_IO  = 2
} lhs_mem_region_e;

typedef enum int {
  DEC_OTHER = 0,
  DEC_ALSO  = 1,
  DEC_NONE  = 2
} lhs_mem_decoder_e;

// ===========================================================================
// One fault
// ===========================================================================

class lhs_mem_fault;

  // Cell, row, IO or decoder address, by kind
  //   MF_STUCK, MF_TRANSITION   region, spare, index, bit_index
  //   MF_COUPLING_*             victim in region/index/bit_index (main array),
  //                             aggressor in agg_index/agg_bit (main array)
  //   MF_DECODER                index accesses other_index as decoder gives
  //   MF_ROW                    main: row index; spare row: whole spare
  //   MF_IO                     main: data bit bit_index; spare IO: whole spare
  rand lhs_mem_fault_e   kind;
  rand lhs_mem_region_e  region;
  rand int unsigned      spare;
  rand int unsigned      index;
  rand int unsigned      bit_index;
  rand int unsigned      agg_index;
  rand int unsigned      agg_bit;
  rand int unsigned      other_index;
  rand lhs_mem_decoder_e decoder;
  rand bit               value;
  rand bit               rising;

  // Geometry for randomize(), from set_geometry()
  int unsigned           words      = 2;
  int unsigned           width      = 1;
  int unsigned           rows       = 2;
  int unsigned           mux        = 1;
  int unsigned           spare_rows = 0;
  int unsigned           spare_ios  = 0;

  // Set allow_spare to let randomize() place faults in spares
  bit                    allow_spare = 1'b0;
  bit                    allow_main  = 1'b1;

  constraint c_kind {
    kind inside {[MF_STUCK : MF_IO]};
    decoder inside {[DEC_OTHER : DEC_NONE]};
    region inside {[MR_MAIN : MR_SPARE_IO]};
  }

  constraint c_region {
    if (!allow_spare) region == MR_MAIN;
    if (!allow_main) region != MR_MAIN;
    if (region == MR_SPARE_ROW) spare < spare_rows;
    if (region == MR_SPARE_IO) spare < spare_ios;
    if (region == MR_MAIN) spare == 0;
    if (kind inside {MF_COUPLING_INV, MF_COUPLING_IDEM, MF_DECODER}) region == MR_MAIN;
    if (kind == MF_ROW) region != MR_SPARE_IO;
    if (kind == MF_IO) region != MR_SPARE_ROW;
  }

  constraint c_cell {
    bit_index < width;
    agg_bit < width;
    agg_index < words;
    other_index < words;
    if (region == MR_MAIN && kind == MF_ROW) index < rows;
    if (region == MR_MAIN && kind != MF_ROW) index < words;
    if (region == MR_SPARE_ROW) index < mux;
    if (region == MR_SPARE_IO) index < words;
    if (region == MR_SPARE_IO) bit_index == 0;
    if (kind == MF_DECODER) other_index != index;
    if (kind inside {MF_COUPLING_INV, MF_COUPLING_IDEM}) agg_index != index || agg_bit != bit_index;
  }

  function void set_geometry(lhs_mem_model model);
    words      = model.words;
    width      = model.width;
    rows       = model.rows;
    mux        = model.mux;
    spare_rows = model.spare_rows;
    spare_ios  = model.spare_ios;
    if (spare_rows == 0 && spare_ios == 0) begin
      allow_spare = 1'b0;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Constructors
  // -------------------------------------------------------------------------

  static function lhs_mem_fault make_cell(lhs_mem_fault_e kind, lhs_mem_region_e region,
                                     int unsigned spare, int unsigned index,
                                     int unsigned bit_index);
    lhs_mem_fault fault = new();
    fault.kind      = kind;
    fault.region    = region;
    fault.spare     = spare;
    fault.index     = index;
    fault.bit_index = bit_index;
    return fault;
  endfunction

  static function lhs_mem_fault stuck_at(int unsigned addr, int unsigned bit_index, bit value);
    lhs_mem_fault fault = make_cell(MF_STUCK, MR_MAIN, 0, addr, bit_index);
    fault.value = value;
    return fault;
  endfunction

  // rising set: the cell cannot go from 0 to 1; clear: from 1 to 0
  static function lhs_mem_fault transition(int unsigned addr, int unsigned bit_index, bit rising);
    lhs_mem_fault fault = make_cell(MF_TRANSITION, MR_MAIN, 0, addr, bit_index);
    fault.rising = rising;
    return fault;
  endfunction

  // A rising (or falling) write transition of the aggressor inverts the victim
  static function lhs_mem_fault coupling_inv(int unsigned agg_addr, int unsigned agg_bit,
                                             int unsigned victim_addr, int unsigned victim_bit,
                                             bit rising);
    lhs_mem_fault fault = make_cell(MF_COUPLING_INV, MR_MAIN, 0, victim_addr, victim_bit);
    fault.agg_index = agg_addr;
    fault.agg_bit   = agg_bit;
    fault.rising    = rising;
    return fault;
  endfunction

  // A rising (or falling) write transition of the aggressor forces the victim
  static function lhs_mem_fault coupling_idem(int unsigned agg_addr, int unsigned agg_bit,
                                              int unsigned victim_addr, int unsigned victim_bit,
                                              bit rising, bit value);
    lhs_mem_fault fault = coupling_inv(agg_addr, agg_bit, victim_addr, victim_bit, rising);
    fault.kind  = MF_COUPLING_IDEM;
    fault.value = value;
    return fault;
  endfunction

  // DEC_OTHER: addr reads and writes other_addr. DEC_ALSO: a write of addr
  // also writes other_addr. DEC_NONE: addr reaches no word, a write is lost
  // and a read returns value in every bit.
  static function lhs_mem_fault decoder_fault(int unsigned addr, lhs_mem_decoder_e decoder,
                                              int unsigned other_addr, bit value = 1'b0);
    lhs_mem_fault fault = make_cell(MF_DECODER, MR_MAIN, 0, addr, 0);
    fault.decoder     = decoder;
    fault.other_index = other_addr;
    fault.value       = value;
    return fault;
  endfunction

  // Every cell of an array row stuck at value
  static function lhs_mem_fault row_fault(int unsigned row, bit value);
    lhs_mem_fault fault = make_cell(MF_ROW, MR_MAIN, 0, row, 0);
    fault.value = value;
    return fault;
  endfunction

  // Data bit bit_index of every array word stuck at value
  static function lhs_mem_fault io_fault(int unsigned bit_index, bit value);
    lhs_mem_fault fault = make_cell(MF_IO, MR_MAIN, 0, 0, bit_index);
    fault.value = value;
    return fault;
  endfunction

  static function lhs_mem_fault spare_row_cell(int unsigned spare, int unsigned column,
                                               int unsigned bit_index, bit value);
    lhs_mem_fault fault = make_cell(MF_STUCK, MR_SPARE_ROW, spare, column, bit_index);
    fault.value = value;
    return fault;
  endfunction

  static function lhs_mem_fault spare_row_whole(int unsigned spare, bit value);
    lhs_mem_fault fault = make_cell(MF_ROW, MR_SPARE_ROW, spare, 0, 0);
    fault.value = value;
    return fault;
  endfunction

  static function lhs_mem_fault spare_io_cell(int unsigned spare, int unsigned addr, bit value);
    lhs_mem_fault fault = make_cell(MF_STUCK, MR_SPARE_IO, spare, addr, 0);
    fault.value = value;
    return fault;
  endfunction

  static function lhs_mem_fault spare_io_whole(int unsigned spare, bit value);
    lhs_mem_fault fault = make_cell(MF_IO, MR_SPARE_IO, spare, 0, 0);
    fault.value = value;
    return fault;
  endfunction

  function string describe();
    string where;
    case (region)
      MR_SPARE_ROW: where = $sformatf("spare row %0d", spare);
      MR_SPARE_IO:  where = $sformatf("spare IO %0d", spare);
      default:      where = "array";
    endcase
    case (kind)
      MF_STUCK:
      return $sformatf("%s stuck-at-%0d at %0d bit %0d", where, value, index, bit_index);
      MF_TRANSITION:
      return $sformatf("%s %s transition fault at %0d bit %0d", where, rising ? "up" : "down",
                       index, bit_index);
      MF_COUPLING_INV:
      return $sformatf("inversion coupling %0d.%0d %s -> %0d.%0d", agg_index, agg_bit,
                       rising ? "up" : "down", index, bit_index);
      MF_COUPLING_IDEM:
      return $sformatf("idempotent coupling %0d.%0d %s -> %0d.%0d = %0d", agg_index, agg_bit,
                       rising ? "up" : "down", index, bit_index, value);
      MF_DECODER:
      return $sformatf("decoder %s: %0d -> %0d", decoder.name(), index, other_index);
      MF_ROW:
      return region == MR_MAIN ? $sformatf("row %0d stuck-at-%0d", index, value)
                               : $sformatf("%s stuck-at-%0d", where, value);
      default:
      return region == MR_MAIN ? $sformatf("IO %0d stuck-at-%0d", bit_index, value)
                               : $sformatf("%s stuck-at-%0d", where, value);
    endcase
  endfunction

endclass

// Faults that touch one storage word
class lhs_mem_fault_list;
  lhs_mem_fault item[$];
endclass

// ===========================================================================
// Memory model
// ===========================================================================

class lhs_mem_model;

  // Geometry (11.2)
  int unsigned id;
  int unsigned addr_bits;
  int unsigned width;
  int unsigned col_mux_log2;
  int unsigned spare_rows;
  int unsigned spare_ios;
  int unsigned latency;
  int unsigned words;
  int unsigned rows;
  int unsigned mux;
  logic [63:0] width_mask;

  // Soft repair register
  lhs_repair_t repair;

  // Words never written read a fixed value drawn from the seed, or 0 when
  // init_random is clear
  logic [63:0] seed;
  bit          init_random = 1'b1;

  lhs_mem_fault faults[$];
  int unsigned  writes;
  int unsigned  reads;

  // Storage, keyed by key_of(region, spare, index). A spare IO keeps its
  // cell of one address in bit 0 of its word.
  protected logic [63:0]       store[int unsigned];
  protected lhs_mem_fault_list cell_faults[int unsigned];
  protected lhs_mem_fault_list agg_faults[int unsigned];
  protected lhs_mem_fault      dec_faults[int unsigned];
  protected lhs_mem_fault      row_faults[$];
  protected lhs_mem_fault      io_faults[$];
  protected lhs_mem_fault      spare_whole[$];

  function new(int unsigned id = 0, int unsigned addr_bits = 4, int unsigned width = 8,
               int unsigned col_mux_log2 = 0, int unsigned spare_rows = 0,
               int unsigned spare_ios = 0, int unsigned latency = 1,
               logic [63:0] seed = 64'h1);
    configure(id, addr_bits, width, col_mux_log2, spare_rows, spare_ios, latency, seed);
  endfunction

  function void configure(int unsigned id, int unsigned addr_bits, int unsigned width,
                          int unsigned col_mux_log2, int unsigned spare_rows,
                          int unsigned spare_ios, int unsigned latency, logic [63:0] seed);
    this.id           = id;
    this.addr_bits    = addr_bits;
    this.width        = width;
    this.col_mux_log2 = col_mux_log2;
    this.spare_rows   = spare_rows;
    this.spare_ios    = spare_ios;
    this.latency      = latency;
    this.seed         = seed;
    words             = 1 << addr_bits;
    mux               = 1 << col_mux_log2;
    rows              = words >> col_mux_log2;
    width_mask        = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    repair            = '0;
    store.delete();
    clear_faults();
  endfunction

  static function lhs_mem_model from_entry(mdesc_entry_t entry, logic [63:0] seed = 64'h1);
    lhs_mem_model model = new(entry.id, entry.addr_bits, entry.width, entry.col_mux_log2,
                              entry.spare_rows, entry.spare_ios, entry.latency, seed);
    return model;
  endfunction

  // -------------------------------------------------------------------------
  // Geometry helpers
  // -------------------------------------------------------------------------

  function int unsigned row_of(int unsigned addr);
    return addr >> col_mux_log2;
  endfunction

  function int unsigned column_of(int unsigned addr);
    return addr & (mux - 1);
  endfunction

  function int unsigned phys_column(int unsigned addr, int unsigned bit_index);
    return bit_index * mux + column_of(addr);
  endfunction

  // Address and bit of the array cell at (row, physical column)
  function void cell_at(int unsigned row, int unsigned pcol, output int unsigned addr,
                        output int unsigned bit_index);
    addr      = (row << col_mux_log2) | (pcol % mux);
    bit_index = pcol / mux;
  endfunction

  static function int unsigned key_of(lhs_mem_region_e region, int unsigned spare,
                                      int unsigned index);
    return (int'(region) << 20) | (spare << 16) | (index & 16'hffff);
  endfunction

  // -------------------------------------------------------------------------
  // Faults
  // -------------------------------------------------------------------------

  function void clear_faults();
    faults.delete();
    cell_faults.delete();
    agg_faults.delete();
    dec_faults.delete();
    row_faults.delete();
    io_faults.delete();
    spare_whole.delete();
  endfunction

  function void add_fault(lhs_mem_fault fault);
    int unsigned key;
    faults.push_back(fault);
    case (fault.kind)
      MF_DECODER: dec_faults[fault.index] = fault;
      MF_ROW: begin
        if (fault.region == MR_MAIN) row_faults.push_back(fault);
        else spare_whole.push_back(fault);
      end
      MF_IO: begin
        if (fault.region == MR_MAIN) io_faults.push_back(fault);
        else spare_whole.push_back(fault);
      end
      default: begin
        key = key_of(fault.region, fault.spare, fault.index);
        if (!cell_faults.exists(key)) cell_faults[key] = new();
        cell_faults[key].item.push_back(fault);
        if (fault.kind inside {MF_COUPLING_INV, MF_COUPLING_IDEM}) begin
          key = key_of(MR_MAIN, 0, fault.agg_index);
          if (!agg_faults.exists(key)) agg_faults[key] = new();
          agg_faults[key].item.push_back(fault);
        end
      end
    endcase
  endfunction

  // Adds count random faults of the array (and of the spares when
  // allow_spare is set)
  function void random_faults(int unsigned count, bit allow_spare = 1'b0);
    lhs_mem_fault fault;
    repeat (count) begin
      fault = new();
      fault.set_geometry(this);
      fault.allow_spare = fault.allow_spare && allow_spare;
      if (!fault.randomize()) begin
        $fatal(1, "lhs_mem_model: fault randomization failed");
      end
      add_fault(fault);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Cell storage
  // -------------------------------------------------------------------------

  protected function logic [63:0] raw_word(int unsigned key);
    if (store.exists(key)) return store[key];
    return init_random ? lhs_tb_log_pkg::tb_mix64(seed ^ {32'h0, key}) : '0;
  endfunction

  // The value that a read of the storage word sees
  protected function logic [63:0] cell_word(lhs_mem_region_e region, int unsigned spare,
                                            int unsigned index);
    int unsigned key = key_of(region, spare, index);
    logic [63:0] value = raw_word(key);
    if (cell_faults.exists(key)) begin
      foreach (cell_faults[key].item[i]) begin
        if (cell_faults[key].item[i].kind == MF_STUCK) begin
          value[cell_faults[key].item[i].bit_index] = cell_faults[key].item[i].value;
        end
      end
    end
    case (region)
      MR_MAIN: begin
        foreach (row_faults[i]) begin
          if (row_faults[i].index == row_of(index)) value = {64{row_faults[i].value}};
        end
        foreach (io_faults[i]) value[io_faults[i].bit_index] = io_faults[i].value;
      end
      default: begin
        foreach (spare_whole[i]) begin
          if (spare_whole[i].region == region && spare_whole[i].spare == spare) begin
            value = {64{spare_whole[i].value}};
          end
        end
      end
    endcase
    return value;
  endfunction

  protected function void set_raw(int unsigned key, logic [63:0] value);
    store[key] = value;
  endfunction

  // Writes the bits of mask, with transition faults, then lets the
  // aggressor transitions act on their victims. Victims do not cascade.
  protected function void write_cells(lhs_mem_region_e region, int unsigned spare,
                                      int unsigned index, logic [63:0] data,
                                      logic [63:0] mask);
    int unsigned  key = key_of(region, spare, index);
    logic [63:0]  old_value;
    logic [63:0]  new_value;
    logic [63:0]  rose;
    logic [63:0]  fell;
    lhs_mem_fault fault;
    int unsigned  victim_key;
    logic [63:0]  victim;

    if (mask == '0) return;
    old_value = cell_word(region, spare, index);
    new_value = (raw_word(key) & ~mask) | (data & mask);
    if (cell_faults.exists(key)) begin
      foreach (cell_faults[key].item[i]) begin
        fault = cell_faults[key].item[i];
        if (fault.kind == MF_TRANSITION && mask[fault.bit_index]) begin
          if (fault.rising && !old_value[fault.bit_index] && data[fault.bit_index]) begin
            new_value[fault.bit_index] = 1'b0;
          end
          if (!fault.rising && old_value[fault.bit_index] && !data[fault.bit_index]) begin
            new_value[fault.bit_index] = 1'b1;
          end
        end
      end
    end
    set_raw(key, new_value);
    if (region != MR_MAIN || !agg_faults.exists(key)) return;

    new_value = cell_word(region, spare, index);
    rose      = ~old_value & new_value & mask;
    fell      = old_value & ~new_value & mask;
    foreach (agg_faults[key].item[i]) begin
      fault = agg_faults[key].item[i];
      if (fault.rising ? rose[fault.agg_bit] : fell[fault.agg_bit]) begin
        victim_key = key_of(MR_MAIN, 0, fault.index);
        victim     = raw_word(victim_key);
        if (fault.kind == MF_COUPLING_INV) begin
          victim[fault.bit_index] = ~cell_word(MR_MAIN, 0, fault.index) >> fault.bit_index;
        end else begin
          victim[fault.bit_index] = fault.value;
        end
        set_raw(victim_key, victim);
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Repair
  // -------------------------------------------------------------------------

  function void load_repair(lhs_repair_t word);
    repair = word;
  endfunction

  function void reset_repair();
    repair = '0;
  endfunction

  // Spare row that covers the address, or -1. Entry 0 is taken first.
  function int row_spare_of(int unsigned addr);
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < spare_rows && repair.row[n].valid && repair.row[n].row == row_of(addr)) return n;
    end
    return -1;
  endfunction

  // A repair word is legal for this memory when every valid entry names a
  // spare that exists and a row or bit inside the memory
  function bit repair_legal(lhs_repair_t word, output string why);
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (word.row[n].valid && (n >= spare_rows || word.row[n].row >= rows)) begin
        why = $sformatf("row entry %0d (row %0d) with %0d spare rows and %0d rows", n,
                        word.row[n].row, spare_rows, rows);
        return 1'b0;
      end
      if (word.io[n].valid && (n >= spare_ios || word.io[n].bit_index >= width)) begin
        why = $sformatf("IO entry %0d (bit %0d) with %0d spare IOs and width %0d", n,
                        word.io[n].bit_index, spare_ios, width);
        return 1'b0;
      end
    end
    why = "";
    return 1'b1;
  endfunction

  // -------------------------------------------------------------------------
  // Port operations
  // -------------------------------------------------------------------------

  function void write(int unsigned addr, logic [63:0] data);
    int          spare_row;
    logic [63:0] io_mask;
    int unsigned target;

    writes++;
    data      = data & width_mask;
    spare_row = row_spare_of(addr);
    if (spare_row >= 0) begin
      write_cells(MR_SPARE_ROW, spare_row, column_of(addr), data, width_mask);
      return;
    end

    // Spare IOs take their bit, the array the rest
    io_mask = '0;
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      if (n < spare_ios && repair.io[n].valid && repair.io[n].bit_index < width) begin
        io_mask[repair.io[n].bit_index] = 1'b1;
        write_cells(MR_SPARE_IO, n, addr, 64'(data[repair.io[n].bit_index]), 64'h1);
      end
    end

    if (dec_faults.exists(addr)) begin
      target = dec_faults[addr].other_index;
      case (dec_faults[addr].decoder)
        DEC_OTHER: write_cells(MR_MAIN, 0, target, data, width_mask & ~io_mask);
        DEC_ALSO: begin
          write_cells(MR_MAIN, 0, addr, data, width_mask & ~io_mask);
          write_cells(MR_MAIN, 0, target, data, width_mask & ~io_mask);
        end
        default: ;
      endcase
    end else begin
      write_cells(MR_MAIN, 0, addr, data, width_mask & ~io_mask);
    end
  endfunction

  function logic [63:0] read(int unsigned addr);
    int          spare_row;
    logic [63:0] value;
    logic [63:0] spare_bit;

    reads++;
    spare_row = row_spare_of(addr);
    if (spare_row >= 0) begin
      return cell_word(MR_SPARE_ROW, spare_row, column_of(addr)) & width_mask;
    end

    if (dec_faults.exists(addr)) begin
      case (dec_faults[addr].decoder)
        DEC_OTHER: value = cell_word(MR_MAIN, 0, dec_faults[addr].other_index);
        DEC_NONE:  value = {64{dec_faults[addr].value}};
        default:   value = cell_word(MR_MAIN, 0, addr);
      endcase
    end else begin
      value = cell_word(MR_MAIN, 0, addr);
    end

    // Entry 1 first, so entry 0 wins where both name one bit
    for (int n = MEM_SPARES_MAX - 1; n >= 0; n--) begin
      if (n < spare_ios && repair.io[n].valid && repair.io[n].bit_index < width) begin
        spare_bit = cell_word(MR_SPARE_IO, n, addr);
        value[repair.io[n].bit_index] = spare_bit[0];
      end
    end
    return value & width_mask;
  endfunction

  // -------------------------------------------------------------------------
  // Copies
  // -------------------------------------------------------------------------

  function lhs_mem_model clone();
    lhs_mem_model copy = new(id, addr_bits, width, col_mux_log2, spare_rows, spare_ios,
                             latency, seed);
    copy.repair      = repair;
    copy.init_random = init_random;
    copy.store  = store;
    copy.writes = writes;
    copy.reads  = reads;
    foreach (faults[i]) copy.add_fault(faults[i]);
    return copy;
  endfunction

  function string describe();
    string text;
    text = $sformatf("memory %0d: %0d words x %0d, mux %0d, %0d spare rows, %0d spare IOs, latency %0d",
                     id, words, width, mux, spare_rows, spare_ios, latency);
    foreach (faults[i]) text = {text, "\n  ", faults[i].describe()};
    return text;
  endfunction

endclass
