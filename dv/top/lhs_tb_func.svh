// =============================================================================
// lhs_tb_func.svh
// Partition capture function, X sources and delay faults
// =============================================================================

// Chains whose group number is odd belong to the half-rate domain. A capture
// pulse of one domain updates that domain's cells only, from the values of
// all cells before the pulse, so the order of the two pairs matters. An X
// spreads only along its own chain, so masking the X chains covers it.
//
// A few nodes (one cell of one chain) are slow to rise or slow to fall. A
// capture that comes one domain period after its launch (the first pulse of
// a LOC pair, or the launch edge of a LOS pattern) sees such a node with the
// value it had before the launch when the node has since made its slow
// transition. A later capture sees the new value.

class lhs_part_func;

  int unsigned  part;
  logic [63:0]  seed;
  logic [255:0] key[64];
  logic [255:0] half_mask;
  int unsigned  x_chain[$];
  int unsigned  x_cell[$];

  // Delay faults
  int unsigned  slow_chain[$];
  int unsigned  slow_cell[$];
  bit           slow_rise[$];
  int unsigned  slow_hits;

  // Open LOC pairs of capture(), per domain
  bit           pair_open[2];
  logic [255:0] pair_full_c[];
  logic [255:0] pair_full_x[];
  logic [255:0] pair_half_c[];
  logic [255:0] pair_half_x[];

  localparam int unsigned SLOW_NODES = 6;

  function new(int unsigned part, logic [63:0] seed);
    this.part = part;
    this.seed = seed;
    for (int i = 0; i < 64; i++) begin
      key[i] = tb_mix256(seed ^ (64'(part) << 32) ^ 64'(i));
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      half_mask[c] = c[4];
    end
    for (int k = 0; k < 3; k++) begin
      logic [63:0] r = tb_mix64(seed ^ 64'hA5A5 ^ (64'(part) << 8) ^ 64'(k));
      x_chain.push_back(int'(r[7:0]));
      x_cell.push_back(int'(r[41:32]));
    end
    for (int k = 0; k < SLOW_NODES; k++) begin
      logic [63:0] r = tb_mix64(seed ^ 64'h5E1D ^ (64'(part) << 8) ^ 64'(k));
      slow_chain.push_back(int'(r[7:0]));
      slow_cell.push_back(int'(r[41:32]));
      slow_rise.push_back(r[50]);
    end
  endfunction

  function bit chain_has_x(int unsigned c);
    foreach (x_chain[k]) begin
      if (x_chain[k] == c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // X chains as a 256-bit vector
  function logic [255:0] x_chains();
    logic [255:0] v = '0;
    foreach (x_chain[k]) begin
      v[x_chain[k]] = 1'b1;
    end
    return v;
  endfunction

  // Chain contents when a session's request rises, cell i of every chain
  function logic [255:0] initial_cell(int unsigned i);
    return tb_mix256(seed ^ 64'h1417_0000 ^ (64'(part) << 40) ^ 64'(i));
  endfunction

  // ---------------------------------------------------------------------------
  // Capture pulses
  // ---------------------------------------------------------------------------

  // One pulse of one domain. With at_speed set, pre_c and pre_x are the
  // cells before the launch and the slow nodes may show them.
  function void pulse(ref logic [255:0] cells[], ref logic [255:0] xs[], input int unsigned len,
                      input bit half, input bit x_enable, input logic [255:0] pre_c[],
                      input logic [255:0] pre_x[], input bit at_speed);
    logic [255:0] old_c[];
    logic [255:0] old_x[];
    logic [255:0] seen[];
    logic [255:0] dm;
    old_c = cells;
    old_x = xs;
    seen  = cells;
    dm    = half ? half_mask : ~half_mask;

    // Slow nodes seen late
    if (at_speed) begin
      foreach (slow_chain[k]) begin
        int unsigned i = slow_cell[k] % len;
        int unsigned c = slow_chain[k];
        if (old_x[i][c] === 1'b0 && pre_x[i][c] === 1'b0 && pre_c[i][c] !== old_c[i][c]
            && old_c[i][c] === slow_rise[k]) begin
          seen[i][c] = pre_c[i][c];
          slow_hits++;
        end
      end
    end

    for (int i = 0; i < len; i++) begin
      logic [255:0] a  = seen[i];
      logic [255:0] b  = seen[(i + 1) % len];
      logic [255:0] xa = old_x[i];
      logic [255:0] xb = old_x[(i + 1) % len];
      logic [255:0] nv;
      logic [255:0] nx;
      nv = a ^ (b & {a[2:0], a[255:3]}) ^ {a[254:0], a[255]} ^ key[i % 64];
      nx = xa | xb;
      if (x_enable) begin
        foreach (x_chain[k]) begin
          if (x_cell[k] % len == i) begin
            nx[x_chain[k]] = 1'b1;
          end
        end
      end
      cells[i] = (nv & dm) | (old_c[i] & ~dm);
      xs[i]    = (nx & dm) | (xa & ~dm);
    end
  endfunction

  // One pulse of a LOC window. The pulses of a domain alternate between the
  // launch and the capture of a pair, and the capture is at-speed, because a
  // pair is never split (PAR-14, PAR-20). Every pair must be completed before
  // another caller uses this function, since the open pairs are kept here.
  function void capture(ref logic [255:0] cells[], ref logic [255:0] xs[], input int unsigned len,
                        input bit half, input bit x_enable);
    if (!pair_open[half]) begin
      if (half) begin
        pair_half_c = cells;
        pair_half_x = xs;
      end else begin
        pair_full_c = cells;
        pair_full_x = xs;
      end
      pulse(cells, xs, len, half, x_enable, cells, xs, 1'b0);
      pair_open[half] = 1'b1;
    end else begin
      if (half) begin
        pulse(cells, xs, len, half, x_enable, pair_half_c, pair_half_x, 1'b1);
      end else begin
        pulse(cells, xs, len, half, x_enable, pair_full_c, pair_full_x, 1'b1);
      end
      pair_open[half] = 1'b0;
    end
  endfunction

endclass
