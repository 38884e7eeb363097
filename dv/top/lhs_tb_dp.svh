// =============================================================================
// lhs_tb_dp.svh
// Engine datapath primitives of the reference model
// =============================================================================

class lhs_dp_state;

  logic [PRPG_W-1:0]        prpg;
  logic [WEIGHT_PRPG_W-1:0] wprpg;
  logic [PRPG_W-1:0]        mprpg;
  logic [MISR_W-1:0]        misr;
  logic [255:0]             chain_in;
  toggle_mode_e             mode;
  bit                       x_leak;
  int unsigned              shifts;
  bit                       first_step;
  bit                       mask_started;

  function void load(lhs_session s);
    prpg     = s.prpg_seed;
    wprpg    = s.weight_seed;
    mprpg    = s.mask_seed;
    misr     = '0;
    chain_in = '0;
    mode     = s.mode;
    x_leak   = 1'b0;
    shifts   = 0;
    mask_started = 1'b0;
  endfunction

  function void reseed(logic [63:0] seed);
    prpg = seed;
  endfunction

  function void mask_reseed(logic [63:0] seed);
    mprpg = seed;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring generators
  // ---------------------------------------------------------------------------

  // DP-1: stage i takes stage i + 1, and an injection point also takes its
  // source stage
  static function logic [63:0] ring_step(logic [63:0] s, int unsigned n, logic [63:0] inj_mask,
                                         int unsigned src[]);
    logic [63:0] r = '0;
    for (int i = 0; i < n; i++) begin
      r[i] = s[(i + 1) % n];
      if (inj_mask[i]) begin
        r[i] ^= s[src[i]];
      end
    end
    return r;
  endfunction

  static function logic [PRPG_W-1:0] prpg_next(logic [PRPG_W-1:0] v);
    int unsigned src[] = new[64];
    foreach (src[i]) src[i] = lhs_tables_pkg::PRPG_INJ_SRC[i];
    return ring_step(v, 64, lhs_tables_pkg::PRPG_INJ_MASK, src);
  endfunction

  static function logic [WEIGHT_PRPG_W-1:0] weight_next(logic [WEIGHT_PRPG_W-1:0] v);
    int unsigned src[] = new[32];
    foreach (src[i]) src[i] = lhs_tables_pkg::WEIGHT_INJ_SRC[i];
    return 32'(ring_step(64'(v), 32, 64'(lhs_tables_pkg::WEIGHT_INJ_MASK), src));
  endfunction

  static function logic [PRPG_W-1:0] mask_next(logic [PRPG_W-1:0] v);
    int unsigned src[] = new[64];
    foreach (src[i]) src[i] = lhs_tables_pkg::MASK_PRPG_INJ_SRC[i];
    return ring_step(v, 64, lhs_tables_pkg::MASK_PRPG_INJ_MASK, src);
  endfunction

  static function logic [MISR_W-1:0] misr_next(logic [MISR_W-1:0] m, logic [63:0] d);
    int unsigned src[] = new[64];
    foreach (src[i]) src[i] = lhs_tables_pkg::MISR_INJ_SRC[i];
    return ring_step(m, 64, lhs_tables_pkg::MISR_INJ_MASK, src) ^ d;
  endfunction

  static function logic [128:0] poly_of(int unsigned which);
    case (which)
      0:       return 129'(lhs_tables_pkg::PRPG_POLY);
      1:       return 129'(lhs_tables_pkg::WEIGHT_POLY);
      2:       return 129'(lhs_tables_pkg::MASK_PRPG_POLY);
      default: return 129'(lhs_tables_pkg::MISR_POLY);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  static function logic [255:0] phase_shift(logic [PRPG_W-1:0] v);
    logic [255:0] o;
    for (int c = 0; c < 256; c++) begin
      o[c] = v[lhs_tables_pkg::PS_TAP_A[c]] ^ v[lhs_tables_pkg::PS_TAP_B[c]]
             ^ v[lhs_tables_pkg::PS_TAP_C[c]];
    end
    return o;
  endfunction

  // Group g takes fresh data when its weighting bits say so
  function bit group_fresh(int unsigned g);
    bit a = wprpg[lhs_tables_pkg::WEIGHT_TAP_A[g]];
    bit b = wprpg[lhs_tables_pkg::WEIGHT_TAP_B[g]];
    bit c = wprpg[lhs_tables_pkg::WEIGHT_TAP_C[g]];
    case (mode)
      TOGGLE_HALF:  return a;
      TOGGLE_QUART: return a & b;
      TOGGLE_EIGHT: return a & b & c;
      default:      return 1'b1;
    endcase
  endfunction

  // DP-5, DP-7: a step sets the chain inputs from the current states, then
  // advances both registers. The first step of a load is fresh everywhere.
  function void begin_load();
    first_step = 1'b1;
  endfunction

  function logic [255:0] shift_input();
    logic [255:0] fresh;
    fresh = phase_shift(prpg);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (first_step || group_fresh(g)) begin
        chain_in[g*16+:16] = fresh[g*16+:16];
      end
    end
    first_step = 1'b0;
    prpg       = prpg_next(prpg);
    wprpg      = weight_next(wprpg);
    shifts++;
    return chain_in;
  endfunction

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  static function logic [63:0] compact(logic [255:0] v);
    return v[63:0] ^ v[127:64] ^ v[191:128] ^ v[255:192];
  endfunction

  static function logic [255:0] mask_expand(logic [63:0] v);
    logic [255:0] o;
    for (int c = 0; c < 256; c++) begin
      o[c] = v[lhs_tables_pkg::MASK_TAP_A[c]] & v[lhs_tables_pkg::MASK_TAP_B[c]];
    end
    return o;
  endfunction

  // DP-12: mask of the unload of pattern n. Without reseeding, unload 0
  // uses MASK_SEED and every later unload one mask PRPG step more.
  function logic [255:0] pattern_mask(lhs_session s, int unsigned n);
    case (s.mask_mode)
      MASK_MEMORY: return s.masks[n % ((s.mask_count == 0) ? 1 : s.mask_count)];
      MASK_PRPG: begin
        if (!s.reseed) begin
          if (mask_started) begin
            mprpg = mask_next(mprpg);
          end
          mask_started = 1'b1;
        end
        return mask_expand(mprpg);
      end
      default: return '0;
    endcase
  endfunction

  function void unload(logic [255:0] v, logic [255:0] x, logic [255:0] mask, lhs_session s);
    logic [255:0] kept = v & ~mask;
    if (s.broken_chain >= 0) begin
      kept[s.broken_chain] = 1'b0;
    end
    if ((x & ~mask) != '0) begin
      x_leak = 1'b1;
    end
    misr = misr_next(misr, compact(kept));
  endfunction

endclass
