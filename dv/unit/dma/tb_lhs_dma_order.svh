// =============================================================================
// tb_lhs_dma_order.svh
// Round-robin order of stream reads among partitions
// =============================================================================

  // ===========================================================================
  // Order test settings
  // ===========================================================================

  // The members span the partition numbers, so a grant that favours low or
  // high numbers, or one that restarts from a fixed partition, shows up.
  localparam int unsigned ORDER_MEMBERS = 4;
  localparam int unsigned ORDER_BEATS   = 256;
  localparam int unsigned ORDER_SPREAD  = 2;

  int unsigned order_member_list[ORDER_MEMBERS] = '{0, 7, 15, 23};
  bit          order_test = 1'b0;
  bit          order_open = 1'b0;
  bit          order_closed = 1'b0;
  int unsigned order_reads[NUM_PART];
  int unsigned order_requested[NUM_PART];
  int unsigned order_window_reads;
  int unsigned order_widest;

  function automatic bit order_member(input int p);
    foreach (order_member_list[i]) begin
      if (order_member_list[i] == p) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Members run one session each that streams the whole mask memory and
  // nothing else; every other partition stays idle
  function automatic void order_setup();
    if (!order_test) begin
      return;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      order_reads[p]     = 0;
      order_requested[p] = 0;
      if (order_member(p)) begin
        wait_left[p] = 0;
      end else begin
        state[p] = P_DONE;
      end
    end
  endfunction

  function automatic void order_shape(input int p);
    if (!order_test) begin
      return;
    end
    current[p].mask_beats = ORDER_BEATS;
    current[p].seed_words = 0;
    current[p].exp_words  = 0;
    current[p].err_kind   = 0;
  endfunction

  // ===========================================================================
  // Stream reads while every member has mask words left
  // ===========================================================================

  // MEM-9 serves stream reads round robin among the partitions with words
  // left. While every member has words left, no member may get more than
  // ORDER_SPREAD reads ahead of another.
  always @(posedge clk) begin
    if (rst_n && order_test && arvalid && arready) begin
      int p;
      p = int'((araddr - 32'h1000_0000) >> 19);
      if ((p >= 0) && (p < NUM_PART) && order_member(p) && (current[p] != null) &&
          (araddr[31:6] != current[p].desc_addr[31:6])) begin
        if (order_open && !order_closed) begin
          int unsigned most;
          int unsigned least;
          order_reads[p]++;
          order_window_reads++;
          most  = 0;
          least = '1;
          foreach (order_member_list[i]) begin
            most  = (order_reads[order_member_list[i]] > most) ? order_reads[order_member_list[i]] : most;
            least = (order_reads[order_member_list[i]] < least) ? order_reads[order_member_list[i]] : least;
          end
          if (most - least > order_widest) begin
            order_widest = most - least;
          end
          if (most - least > ORDER_SPREAD) begin
            fail($sformatf("stream read of partition %0d makes %0d reads against %0d of another member",
                           p, most, least));
          end
        end
        order_requested[p] += int'(arlen) + 1;
      end
    end

    // The window opens once every member streams and closes when the first
    // one has asked for its last word
    if (rst_n && order_test) begin
      bit all_run;
      bit any_last;
      all_run  = 1'b1;
      any_last = 1'b0;
      foreach (order_member_list[i]) begin
        all_run  = all_run && (state[order_member_list[i]] == P_RUN);
        any_last = any_last || (order_requested[order_member_list[i]] >= ORDER_BEATS);
      end
      if (all_run && !any_last) begin
        order_open <= 1'b1;
      end
      if (order_open && any_last) begin
        order_closed <= 1'b1;
      end
    end
  end

  function automatic void order_finish();
    if (!order_test) begin
      return;
    end
    $display("order: %0d stream reads while all %0d members streamed, widest spread %0d",
             order_window_reads, ORDER_MEMBERS, order_widest);
    if (order_window_reads < 4 * ORDER_MEMBERS) begin
      fail($sformatf("order test saw only %0d stream reads with every member streaming",
                     order_window_reads));
    end
  endfunction
