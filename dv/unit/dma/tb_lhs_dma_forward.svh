// =============================================================================
// tb_lhs_dma_forward.svh
// Read buffer forwarding rate, alone and shared
// =============================================================================

  // ===========================================================================
  // Forward test settings
  // ===========================================================================

  // Partition 0 streams alone first. The other members start once it has
  // finished and share the buffer.
  localparam int unsigned FORWARD_MEMBERS   = 4;
  localparam int unsigned FORWARD_LATE      = 2500;
  localparam int unsigned FORWARD_READY     = 3;
  localparam int unsigned FORWARD_MIN_CHECK = 200;

  int unsigned forward_member_list[FORWARD_MEMBERS] = '{0, 7, 15, 23};
  bit          forward_test = 1'b0;

  // One stream read as seen on AR and R
  class forward_read_c;
    int unsigned part;
    int unsigned beats;
    int unsigned taken;
    longint      arrived[$];
  endclass

  forward_read_c forward_by_id[1 << AXI_ID_W];
  forward_read_c forward_reads[NUM_PART][$];
  longint        forward_read_end[NUM_PART];
  bit            forward_waiting[NUM_PART];
  int unsigned   forward_others[NUM_PART][NUM_PART];
  logic [NUM_PART-1:0] forward_room_last = '0;
  int unsigned   forward_alone_checks;
  int unsigned   forward_shared_checks;
  int unsigned   forward_fair_checks;
  int unsigned   forward_words;

  function automatic bit forward_member(input int p);
    foreach (forward_member_list[i]) begin
      if (forward_member_list[i] == p) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void forward_setup();
    if (!forward_test) begin
      return;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      forward_read_end[p] = -1000;
      forward_waiting[p]  = 1'b0;
      if (!forward_member(p)) begin
        state[p] = P_DONE;
      end else begin
        wait_left[p] = (p == forward_member_list[0]) ? 0 : FORWARD_LATE;
      end
    end
  endfunction

  function automatic void forward_shape(input int p);
    if (!forward_test) begin
      return;
    end
    current[p].mask_beats = 256;
    current[p].seed_words = 400;
    current[p].exp_words  = 24;
    current[p].err_kind   = 0;
  endfunction

  // A partition can be offered its next word in cycle c when the word's R beat
  // was taken by cycle c - 3, the last word of its previous read by cycle
  // c - 3, and its link had room in cycles c - 1 and c (MEM-9a).
  function automatic bit forward_ready(input int p, input longint now);
    forward_read_c r;
    if (forward_reads[p].size() == 0) begin
      return 1'b0;
    end
    r = forward_reads[p][0];
    if (r.arrived.size() <= r.taken) begin
      return 1'b0;
    end
    if (r.arrived[r.taken] + FORWARD_READY > now) begin
      return 1'b0;
    end
    if ((r.taken == 0) && (forward_read_end[p] + FORWARD_READY > now)) begin
      return 1'b0;
    end
    return data_room[p] && forward_room_last[p];
  endfunction

  // ===========================================================================
  // Reads and words seen at the ports
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      forward_room_last <= '0;
    end else if (forward_test) begin
      int unsigned ready_count;
      bit          ready[NUM_PART];
      int          taker;

      // Every stream read of a member, in issue order per partition
      if (arvalid && arready) begin
        int p;
        p = int'((araddr - 32'h1000_0000) >> 19);
        forward_by_id[arid] = null;
        if ((p >= 0) && (p < NUM_PART) && forward_member(p) && (current[p] != null) &&
            (araddr[31:6] != current[p].desc_addr[31:6])) begin
          forward_read_c r;
          r       = new();
          r.part  = p;
          r.beats = int'(arlen) + 1;
          forward_by_id[arid] = r;
          forward_reads[p].push_back(r);
        end
      end
      if (rvalid && rready && (forward_by_id[rid] != null)) begin
        forward_by_id[rid].arrived.push_back(cycle);
      end

      // Partitions that could be offered a word in this cycle
      ready_count = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        ready[p] = forward_ready(p, cycle);
        ready_count += ready[p];
      end

      // No cycle is left idle while a word could go, except one given to a
      // descriptor word
      if ((ready_count != 0) && !desc_valid) begin
        if (ready_count == 1) begin
          forward_alone_checks++;
        end else begin
          forward_shared_checks++;
        end
        if (!data_valid) begin
          fail($sformatf("no stream word offered with %0d partitions ready", ready_count));
        end
      end

      // The word taken must have reached the buffer
      taker = -1;
      if (data_valid && data_room[data_part]) begin
        forward_read_c r;
        taker = int'(data_part);
        if (forward_reads[taker].size() == 0) begin
          fail($sformatf("partition %0d took a word of no stream read", taker));
        end else begin
          r = forward_reads[taker][0];
          if ((r.arrived.size() <= r.taken) || (r.arrived[r.taken] + FORWARD_READY > cycle)) begin
            fail($sformatf("partition %0d word offered before its beat reached the buffer", taker));
          end
          r.taken++;
          forward_words++;
          if (r.taken == r.beats) begin
            void'(forward_reads[taker].pop_front());
            forward_read_end[taker] = cycle;
          end
        end
      end

      // Round robin: while one partition waits, no other is served twice
      for (int p = 0; p < NUM_PART; p++) begin
        if (!ready[p] || (p == taker)) begin
          if (forward_waiting[p] && (p == taker)) begin
            forward_fair_checks++;
          end
          forward_waiting[p] = 1'b0;
          for (int q = 0; q < NUM_PART; q++) begin
            forward_others[p][q] = 0;
          end
        end else begin
          forward_waiting[p] = 1'b1;
          if (taker >= 0) begin
            forward_others[p][taker]++;
            if (forward_others[p][taker] > 1) begin
              fail($sformatf("partition %0d served twice while partition %0d waited", taker, p));
            end
          end
        end
      end

      forward_room_last <= data_room;
    end
  end

  function automatic void forward_finish();
    if (!forward_test) begin
      return;
    end
    $display("forward: %0d words, %0d cycles with one partition ready, %0d with several, %0d waits",
             forward_words, forward_alone_checks, forward_shared_checks, forward_fair_checks);
    if ((forward_alone_checks < FORWARD_MIN_CHECK) || (forward_shared_checks < FORWARD_MIN_CHECK)) begin
      fail($sformatf("forward test checked %0d cycles alone and %0d shared, fewer than %0d",
                     forward_alone_checks, forward_shared_checks, FORWARD_MIN_CHECK));
    end
  endfunction
