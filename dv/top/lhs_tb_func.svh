// =============================================================================
// lhs_tb_func.svh
// Partition capture function and X sources
// =============================================================================

// Chains whose group number is odd belong to the half-rate domain. A capture
// pulse of one domain updates that domain's cells only, from the values of
// all cells before the pulse, so the order of the two pairs matters. An X
// spreads only along its own chain, so masking the X chains covers it.

class lhs_part_func;

  int unsigned  part;
  logic [255:0] key[64];
  logic [255:0] half_mask;
  int unsigned  x_chain[$];
  int unsigned  x_cell[$];

  function new(int unsigned part, logic [63:0] seed);
    this.part = part;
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

  // One capture pulse of one domain
  function void capture(ref logic [255:0] cells[], ref logic [255:0] xs[], input int unsigned len,
                        input bit half, input bit x_enable);
    logic [255:0] old_c[];
    logic [255:0] old_x[];
    logic [255:0] dm;
    old_c = cells;
    old_x = xs;
    dm    = half ? half_mask : ~half_mask;
    for (int i = 0; i < len; i++) begin
      logic [255:0] a  = old_c[i];
      logic [255:0] b  = old_c[(i + 1) % len];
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
      cells[i] = (nv & dm) | (a & ~dm);
      xs[i]    = (nx & dm) | (xa & ~dm);
    end
  endfunction

endclass
