// =============================================================================
// tb_lhs_dma_mdesc.svh
// Memory descriptor reads, held words and burst split
// =============================================================================

  // ===========================================================================
  // Memory descriptor settings
  // ===========================================================================

  // Most sessions of the test read a memory descriptor, a third of them of
  // 16 memories, and half of those are placed so that the descriptor runs
  // over a 4 KB boundary.
  bit                  mdesc_test    = 1'b0;
  int unsigned         mdesc_pct     = 60;
  int unsigned         desc_room_pct = 50;
  logic [NUM_PART-1:0] desc_room_prev = '0;
  int                  more_driving  = -1;
  int unsigned         mdesc_words;
  int unsigned         mdesc_done;
  int unsigned         mdesc_full;
  int unsigned         mdesc_splits;
  int unsigned         mdesc_bursts;
  logic [31:0]         mdesc_next_ar[NUM_PART];

  function automatic void mdesc_shape(input int p);
    session_c s;
    if (!mdesc_test || !rng.chance(mdesc_pct)) begin
      return;
    end
    s            = current[p];
    s.memory     = 1'b1;
    s.mcount     = rng.chance(35) ? 16 : rng.range(1, 16);
    s.total      = (s.mcount <= 2) ? DESC_WORDS : MDESC_HEADER_WORDS + MDESC_ENTRY_WORDS * s.mcount;
    s.more_state = 0;
    s.mask_beats = 0;
    s.seed_words = 0;
    s.exp_words  = 0;
    if (rng.chance(50)) begin
      s.desc_addr = 32'h1000_0000 + ((p * 8 + s.index) << 16) + 32'h1000 - 32'(rng.range(1, 5) * 64);
    end
    if (s.err_kind != 0) begin
      s.err_kind  = 1;
      s.err_index = rng.range(0, s.total - 1);
    end
    mdesc_next_ar[p] = s.desc_addr;
  endfunction

  // ===========================================================================
  // Reads of memory descriptors
  // ===========================================================================

  // Every read of a memory descriptor is at most 16 beats, stays inside its
  // 4 KB page, and follows the previous one in address order. The first is
  // the eight words at the descriptor's address.
  always @(posedge clk) begin
    if (rst_n && mdesc_test && arvalid && arready) begin
      for (int p = 0; p < NUM_PART; p++) begin
        session_c    s;
        int unsigned beats;
        s = current[p];
        if ((s != null) && s.memory && (araddr >= s.desc_addr) &&
            (araddr < s.desc_addr + 32'(s.total * 8))) begin
          beats = int'(arlen) + 1;
          mdesc_bursts++;
          checks++;
          if (araddr != mdesc_next_ar[p]) begin
            fail($sformatf("part %0d memory descriptor read at %h, expected %h", p, araddr,
                           mdesc_next_ar[p]));
          end
          if (beats > AXI_MAX_BURST) begin
            fail($sformatf("part %0d memory descriptor read of %0d beats", p, beats));
          end
          if ((int'(araddr[11:0]) + beats * 8) > 4096) begin
            fail($sformatf("part %0d memory descriptor read at %h of %0d beats crosses 4 KB", p,
                           araddr, beats));
          end
          if ((araddr == s.desc_addr) && (beats != DESC_WORDS)) begin
            fail($sformatf("part %0d first memory descriptor read of %0d beats", p, beats));
          end
          if (araddr + 32'(beats * 8) > s.desc_addr + 32'(s.total * 8)) begin
            fail($sformatf("part %0d memory descriptor read past its end", p));
          end
          if ((int'(araddr[11:0]) + beats * 8 == 4096) &&
              (araddr + 32'(beats * 8) < s.desc_addr + 32'(s.total * 8))) begin
            mdesc_splits++;
          end
          if ((s.mcount == MEM_MAX) && (araddr + 32'(beats * 8) == s.desc_addr + 32'(s.total * 8))) begin
            mdesc_full++;
          end
          mdesc_next_ar[p] = araddr + 32'(beats * 8);
        end
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  function automatic void mdesc_finish();
    if (!mdesc_test) begin
      return;
    end
    if ((mdesc_done == 0) || (mdesc_full == 0) || (mdesc_splits == 0)) begin
      fail($sformatf("memory descriptors: %0d read whole, %0d of 16 memories, %0d split at 4 KB",
                     mdesc_done, mdesc_full, mdesc_splits));
    end
    $display("memory descriptors: %0d words, %0d read whole, %0d reads, %0d of 16 memories, %0d split at 4 KB",
             mdesc_words, mdesc_done, mdesc_bursts, mdesc_full, mdesc_splits);
  endfunction
