// =============================================================================
// lhs_tb_session.svh
// Session transaction and its expected results
// =============================================================================

class lhs_session;

  // Command
  rand logic [PART_W-1:0]       part;
  rand toggle_mode_e            mode;
  rand logic [DIV_W-1:0]        target_div;

  // Launch kind as software writes it. LOC unless a test calls set_launch(),
  // so the random streams of the LOC tests stay as they were.
  launch_e                      launch;

  // Descriptor
  rand logic [CHAIN_LEN_W-1:0]  chain_len;
  rand logic [PATTERN_W-1:0]    pattern_count;
  rand logic [WINDOW_EXP_W-1:0] window_exp;
  rand bit                      flush;
  rand bit                      reseed;
  rand mask_mode_e              mask_mode;
  rand logic [MASK_COUNT_W-1:0] mask_count;
  rand capture_order_e          order;
  rand logic [2:0]              dead_before;
  rand logic [2:0]              dead_after;
  rand logic [PRPG_W-1:0]       prpg_seed;
  rand logic [WEIGHT_PRPG_W-1:0] weight_seed;
  rand logic [PRPG_W-1:0]       mask_seed;

  // Test knobs
  rand bit                      x_enable;
  int unsigned                  max_len;
  int unsigned                  max_patterns;
  int                           corrupt_window;
  int                           broken_chain;
  int                           want_status;
  bit                           abort_ok;
  bit                           reset_ok;
  bit                           reused;
  status_e                      seen_status;

  // Memory BIST session: descriptor, memories as the partition holds them
  // at the start, and the reference model run on copies of them
  sess_kind_e                   kind;
  lhs_mem_desc                  mdesc;
  lhs_mem_model                 mmodels[$];
  lhs_mbist_ref                 mref;
  int unsigned                  page_offset;
  logic [63:0]                  mdesc_words[$];
  int unsigned                  mem_seen;
  longint unsigned              mem_en_cycles;
  longint unsigned              mem_ops_seen;
  int unsigned                  rep_base;
  int                           rep_end;
  int unsigned                  base_mem_ops;

  // Memory images
  logic [AXI_ADDR_W-1:0]        desc_addr;
  logic [AXI_ADDR_W-1:0]        seed_addr;
  logic [AXI_ADDR_W-1:0]        mask_addr;
  logic [AXI_ADDR_W-1:0]        expect_addr;
  logic [63:0]                  seeds[];
  logic [255:0]                 masks[];
  logic [63:0]                  expected[];

  // Expected results, filled by the model
  logic [255:0]                 exp_loads[$][];
  bit                           started;
  int unsigned                  base_shifts;
  int unsigned                  base_windows;
  int unsigned                  base_seq;
  int unsigned                  base_incomplete;
  bit                           ended;
  int unsigned                  end_shifts;
  int unsigned                  end_windows;
  int unsigned                  end_incomplete;
  logic [255:0]                 seen_loads[$][];
  logic [63:0]                  exp_windows[$];
  logic [63:0]                  exp_signature;
  logic [PRPG_W-1:0]            exp_prpg;
  longint unsigned              exp_toggles;
  int unsigned                  exp_masked_unloads;
  bit                           exp_flush_pass;
  logic [7:0]                   exp_flush_chain;
  bit                           exp_x_leak;
  int unsigned                  id;
  status_e                      exp_status;
  bit                           exp_record;
  time                          t_push;
  time                          t_record;
  longint unsigned              c_push;
  bit                           reserve_seen;
  bit                           admitted;

  constraint c_ranges {
    part < NUM_PART;
    target_div inside {[DIV_MIN:DIV_MAX]};
    chain_len inside {[1:MAX_CHAIN_LEN]};
    chain_len <= max_len;
    pattern_count inside {[1:64]};
    pattern_count <= max_patterns;
    window_exp <= 6;
    mask_mode inside {MASK_NONE, MASK_MEMORY, MASK_PRPG};
    mask_count inside {[1:MASK_DEPTH]};
  }

  // Weights through selectors, because not every simulator solves dist
  rand bit [3:0]                sel_len;
  rand bit [2:0]                sel_mode;
  rand bit [1:0]                sel_flush;
  rand bit [1:0]                sel_reseed;
  rand bit [2:0]                sel_mask;
  rand bit [1:0]                sel_count;
  rand bit [1:0]                sel_x;

  constraint c_weights {
    (sel_len < 2)       -> chain_len <= 2;
    (sel_len inside {[2:11]}) -> chain_len <= 24;
    (sel_mode < 4)      -> mode == TOGGLE_PLAIN;
    (sel_flush != 0)    -> flush == 0;
    (sel_reseed != 0)   -> reseed == 0;
    (sel_mask < 3)      -> mask_mode == MASK_NONE;
    (sel_count != 0)    -> mask_count <= 4;
    (sel_x != 0)        -> x_enable == 0;
  }

  // X sources are only switched on where memory masks cover them
  constraint c_x {
    x_enable -> mask_mode == MASK_MEMORY;
  }

  function new();
    max_len        = MAX_CHAIN_LEN;
    max_patterns   = 64;
    corrupt_window = -1;
    broken_chain   = -1;
    t_push         = 0;
    t_record       = 0;
    c_push         = 0;
    reserve_seen   = 1'b0;
    want_status    = -1;
    kind           = KIND_LOGIC;
    launch         = LAUNCH_LOC;
    rep_end        = -1;
  endfunction

  // A LOS session takes no HALF_FULL window. One drawn with it is moved to
  // another order, and a test that wants the refusal sets the order after.
  function void set_launch(launch_e l);
    launch = l;
    if (l == LAUNCH_LOS && order == CAPTURE_HALF_FULL) begin
      order = capture_order_e'($urandom_range(2, 0));
    end
  endfunction

  // The command and template hold LAUNCH 0 for a memory session (REG-10)
  function launch_e stored_launch();
    return (kind == KIND_MEMORY) ? LAUNCH_LOC : launch;
  endfunction

  function bit is_los();
    return kind == KIND_LOGIC && launch == LAUNCH_LOS;
  endfunction

  // The descriptor check refuses LOS with ORDER HALF_FULL
  function bit los_refused();
    return is_los() && order == CAPTURE_HALF_FULL;
  endfunction

  function bit is_memory();
    return kind == KIND_MEMORY;
  endfunction

  // A memory session runs the descriptor given. Its memories are built
  // fault-free from the descriptor when it is prepared, unless a test has
  // put its own in mmodels.
  function void make_memory(lhs_mem_desc desc);
    kind      = KIND_MEMORY;
    mdesc     = desc;
    flush     = 1'b0;
    reseed    = 1'b0;
    mask_mode = MASK_NONE;
    x_enable  = 1'b0;
    seeds     = new[0];
    masks     = new[0];
    mmodels.delete();
  endfunction

  function void post_randomize();
    size_arrays();
  endfunction

  function int unsigned seed_words_per_pattern();
    return (mask_mode == MASK_PRPG) ? 2 : 1;
  endfunction

  function int unsigned num_windows();
    int unsigned w = int'(pattern_count) >> window_exp;
    if ((int'(pattern_count) & ((1 << window_exp) - 1)) != 0) begin
      w++;
    end
    return w;
  endfunction

  function void size_arrays();
    if (reseed) begin
      seeds = new[int'(pattern_count) * seed_words_per_pattern()];
      foreach (seeds[i]) begin
        seeds[i] = tb_rand64();
        if (seeds[i] == 64'h0) begin
          seeds[i] = 64'h1;
        end
      end
    end else begin
      seeds = new[0];
    end
    if (mask_mode == MASK_MEMORY) begin
      masks = new[mask_count];
      foreach (masks[i]) begin
        masks[i] = {tb_rand64(), tb_rand64(), tb_rand64(), tb_rand64()};
        masks[i] = masks[i] & {4{tb_rand64()}};
      end
    end else begin
      masks = new[0];
    end
    if (prpg_seed == '0) begin
      prpg_seed = 64'h1;
    end
    if (weight_seed == '0) begin
      weight_seed = 32'h1;
    end
    if (mask_seed == '0) begin
      mask_seed = 64'h1;
    end
  endfunction

  // Every mask entry masks the partition's X chains
  function void cover_x(logic [255:0] x_chains);
    if (x_enable) begin
      foreach (masks[i]) begin
        masks[i] |= x_chains;
      end
    end
  endfunction

  function lhs_desc_t descriptor();
    lhs_desc_t d;
    d                  = '0;
    d.w0.magic         = DESC_MAGIC;
    d.w0.chain_len     = chain_len;
    d.w0.pattern_count = pattern_count;
    d.w0.window_exp    = window_exp;
    d.w0.flush         = flush;
    d.w0.reseed        = reseed;
    d.w0.mask_mode     = mask_mode;
    d.w0.mask_count    = mask_count;
    d.w1.order         = order;
    d.w1.dead_before   = dead_before;
    d.w1.dead_after    = dead_after;
    d.prpg_seed        = prpg_seed;
    d.w3.weight_seed   = weight_seed;
    d.mask_seed        = mask_seed;
    d.w5.seed_addr     = seed_addr;
    d.w5.mask_addr     = mask_addr;
    d.w6.expect_addr   = expect_addr;
    return d;
  endfunction

  function string describe();
    if (kind == KIND_MEMORY) begin
      return $sformatf("part %0d memory div %0d: %0d memories, repair %0d, %0d elements, backgrounds %04b%s",
                       part, target_div, mdesc.count, mdesc.repair, mdesc.elements, mdesc.backgrounds,
                       (mdesc.violation != MDV_NONE) ? $sformatf(", %s at %0d", mdesc.violation.name(),
                                                                 mdesc.violation_at) : "");
    end
    return $sformatf("part %0d %s mode %0d div %0d len %0d patterns %0d wexp %0d flush %0d reseed %0d mask %0d/%0d order %0d dead %0d/%0d x %0d",
                     part, is_los() ? "LOS" : "LOC", mode, target_div, chain_len, pattern_count, window_exp, flush, reseed,
                     mask_mode, mask_count, order, dead_before, dead_after, x_enable);
  endfunction

endclass
