// =============================================================================
// tb_lhs_link_fifo.sv
// Link FIFO pair under clock ratios, back-pressure and resets
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_link_fifo;
  import lhs_pkg::*;

  // ===========================================================================
  // Clocks, resets and the pair under test
  // ===========================================================================

  // Each clock can be held low for a while to model a stopped domain, or
  // stalled for a few cycles inside the resynchronization
  logic    wr_clk;
  logic    rd_clk;
  logic    wr_rst_n;
  logic    rd_rst_n;
  realtime wr_half   = 1.0;
  realtime rd_half   = 1.0;
  bit      wr_clk_on = 1'b1;
  bit      rd_clk_on = 1'b1;
  bit      wr_stall  = 1'b0;
  bit      rd_stall  = 1'b0;

  initial begin
    wr_clk = 1'b0;
    forever begin
      #(wr_half);
      if ((wr_clk_on && !wr_stall) || wr_clk) begin
        wr_clk = ~wr_clk;
      end
    end
  end

  initial begin
    rd_clk = 1'b0;
    forever begin
      #(rd_half);
      if ((rd_clk_on && !rd_stall) || rd_clk) begin
        rd_clk = ~rd_clk;
      end
    end
  end

  logic      wr_valid;
  lhs_msg_t  wr_data;
  logic      wr_ready;
  logic      wr_link_up;
  logic      rd_valid;
  lhs_msg_t  rd_data;
  logic      rd_ready;
  logic      rd_link_up;
  link_fwd_t fwd;
  link_fwd_t fwd_late;
  link_bwd_t bwd;
  link_bwd_t bwd_late;

  lhs_link_fifo_wr u_wr (
    .clk_i      (wr_clk),
    .rst_ni     (wr_rst_n),
    .wr_valid_i (wr_valid),
    .wr_data_i  (wr_data),
    .wr_ready_o (wr_ready),
    .link_up_o  (wr_link_up),
    .fwd_o      (fwd),
    .bwd_i      (bwd_late)
  );

  lhs_link_fifo_rd u_rd (
    .clk_i      (rd_clk),
    .rst_ni     (rd_rst_n),
    .rd_valid_o (rd_valid),
    .rd_data_o  (rd_data),
    .rd_ready_i (rd_ready),
    .link_up_o  (rd_link_up),
    .fwd_i      (fwd_late),
    .bwd_o      (bwd)
  );

  // ===========================================================================
  // Crossing skew
  // ===========================================================================

  // A synchronizer flop that goes metastable can resolve to the old value,
  // so a bit that changes just before a receiving edge may be seen one edge
  // later than the others. Half of the pointer and request bit changes that
  // fall within 0.3 source periods before the next receiving edge are held
  // until just after that edge. The window is shorter than a source period,
  // so a held change is never overtaken by the next one. The storage
  // passes unchanged.
  localparam int SKEW_W = LINK_PTR_W + 4 * $bits(fwd.ctrl.stop) + 2;

  logic [SKEW_W-1:0] fwd_skew_in;
  logic [SKEW_W-1:0] fwd_skew_out;
  logic [SKEW_W-1:0] bwd_skew_in;
  logic [SKEW_W-1:0] bwd_skew_out;
  realtime           wr_edge_time = 0.0;
  realtime           rd_edge_time = 0.0;
  int                late_bits    = 0;

  always @(posedge wr_clk) begin
    wr_edge_time = $realtime;
  end

  always @(posedge rd_clk) begin
    rd_edge_time = $realtime;
  end

  assign fwd_skew_in = {fwd.wptr_gray, fwd.ctrl.stop, fwd.ctrl.go, fwd.ctrl.echo_stop,
                        fwd.ctrl.echo_go, fwd.ctrl.pending, fwd.ctrl.held};
  assign bwd_skew_in = {bwd.rptr_gray, bwd.ctrl.stop, bwd.ctrl.go, bwd.ctrl.echo_stop,
                        bwd.ctrl.echo_go, bwd.ctrl.pending, bwd.ctrl.held};

  always_comb begin
    fwd_late = fwd;
    bwd_late = bwd;
    {fwd_late.wptr_gray, fwd_late.ctrl.stop, fwd_late.ctrl.go, fwd_late.ctrl.echo_stop,
     fwd_late.ctrl.echo_go, fwd_late.ctrl.pending, fwd_late.ctrl.held} = fwd_skew_out;
    {bwd_late.rptr_gray, bwd_late.ctrl.stop, bwd_late.ctrl.go, bwd_late.ctrl.echo_stop,
     bwd_late.ctrl.echo_go, bwd_late.ctrl.pending, bwd_late.ctrl.held} = bwd_skew_out;
  end

  // Time from now to the next edge of a running clock, or -1
  function automatic realtime to_next_edge(realtime last_edge, realtime half, bit running);
    realtime gap;
    gap = last_edge + 2.0 * half - $realtime;
    return (running && gap > 0.0) ? gap : -1.0;
  endfunction

  for (genvar i = 0; i < SKEW_W; i++) begin : g_skew
    logic    fwd_bit;
    logic    bwd_bit;
    realtime fwd_gap;
    realtime bwd_gap;

    assign fwd_skew_out[i] = fwd_bit;
    assign bwd_skew_out[i] = bwd_bit;

    initial begin
      fwd_bit = fwd_skew_in[i];
      forever begin
        @(fwd_skew_in[i]);
        fwd_gap = to_next_edge(rd_edge_time, rd_half, rd_clk_on && !rd_stall);
        if (fwd_gap > 0.0 && fwd_gap < 0.6 * wr_half && $urandom_range(1) == 0) begin
          #(fwd_gap + 0.01);
          late_bits++;
        end
        fwd_bit = fwd_skew_in[i];
      end
    end

    initial begin
      bwd_bit = bwd_skew_in[i];
      forever begin
        @(bwd_skew_in[i]);
        bwd_gap = to_next_edge(wr_edge_time, wr_half, wr_clk_on && !wr_stall);
        if (bwd_gap > 0.0 && bwd_gap < 0.6 * rd_half && $urandom_range(1) == 0) begin
          #(bwd_gap + 0.01);
          late_bits++;
        end
        bwd_bit = bwd_skew_in[i];
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Every accepted message carries its index in payload[31:0]. A disruption
  // is a reset of either side or a fall of the writer's link_up. A message
  // may be lost only if a disruption followed its acceptance. It is stale,
  // and must never be delivered, once both halves have come up again after
  // the first disruption that followed its acceptance.
  lhs_msg_t accepted_msg[$];
  int       accepted_disruptions[$];
  realtime  disruption_time[$];
  realtime  wr_rise_time    = 0.0;
  realtime  rd_rise_time    = 0.0;
  int       last_id         = -1;
  int       delivered       = 0;
  int       excused         = 0;
  int       errors          = 0;
  int       wr_resets       = 0;
  int       rd_resets       = 0;
  int       pulse_resets    = 0;
  int       joint_resets    = 0;
  int       second_resets   = 0;
  int       stopped_resets  = 0;
  int       first_checks    = 0;
  int       full_cycles     = 0;
  int       stall_cycles    = 0;
  real      wr_max_ratio    = 1.0;
  real      rd_max_ratio    = 1.0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  function automatic void check_delivery(lhs_msg_t msg);
    int      id;
    realtime first_disruption;
    id = int'(msg.payload[31:0]);
    if (id <= last_id || id >= accepted_msg.size()) begin
      fail($sformatf("message %0d out of order or never sent (last %0d, sent %0d)",
                     id, last_id, accepted_msg.size()));
      return;
    end
    if (msg !== accepted_msg[id]) begin
      fail($sformatf("message %0d corrupted: %h, expected %h", id, msg, accepted_msg[id]));
    end
    if (accepted_disruptions[id] < disruption_time.size()) begin
      first_disruption = disruption_time[accepted_disruptions[id]];
      if (wr_rise_time > first_disruption && rd_rise_time > first_disruption) begin
        fail($sformatf("message %0d from before a reset delivered after the link came back", id));
      end
    end
    for (int j = last_id + 1; j < id; j++) begin
      if (accepted_disruptions[j] == disruption_time.size()) begin
        fail($sformatf("message %0d lost without a disruption", j));
      end else begin
        excused++;
      end
    end
    last_id = id;
    delivered++;
  endfunction

  always @(negedge wr_link_up) begin
    disruption_time.push_back($realtime);
  end

  always @(posedge wr_link_up) begin
    wr_rise_time = $realtime;
  end

  always @(posedge rd_link_up) begin
    rd_rise_time = $realtime;
  end

  // ===========================================================================
  // Writer side driver
  // ===========================================================================

  int unsigned wr_percent = 50;
  bit          wr_enable  = 1'b1;
  bit          wr_force   = 1'b0;

  function automatic lhs_msg_t new_message(int id);
    lhs_msg_t msg;
    msg.kind    = 4'($urandom());
    msg.tag     = TAG_W'($urandom());
    msg.payload = {32'($urandom()), 32'(id)};
    return msg;
  endfunction

  // The first reset may fall in the same time step as the first clock edge,
  // so the checks of each side start once its first reset has acted
  bit wr_reset_seen = 1'b0;
  bit rd_reset_seen = 1'b0;

  always @(negedge wr_rst_n) wr_reset_seen <= 1'b1;
  always @(negedge rd_rst_n) rd_reset_seen <= 1'b1;

  // Sampled before the edge, so a reset asserted at an edge is no race
  writer_idle_in_reset: assert property (@(posedge wr_clk) wr_reset_seen && !wr_rst_n |-> !wr_ready)
    else fail("writer ready while in reset");

  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      accepted_msg.push_back(wr_data);
      accepted_disruptions.push_back(disruption_time.size());
      wr_valid <= 1'b0;
    end
    if (wr_link_up && !wr_ready) begin
      full_cycles++;
    end
    if (!(wr_valid && !wr_ready)) begin
      if (wr_force || (wr_enable && $urandom_range(99) < wr_percent)) begin
        wr_valid <= 1'b1;
        wr_data  <= new_message(accepted_msg.size());
      end else begin
        wr_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reader side driver and checker
  // ===========================================================================

  int unsigned rd_percent = 50;
  bit          rd_force   = 1'b0;

  reader_idle_in_reset: assert property (@(posedge rd_clk) rd_reset_seen && !rd_rst_n |-> !rd_valid)
    else fail("reader offering a message while in reset");

  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      check_delivery(rd_data);
    end
    if (rd_valid && !rd_ready) begin
      stall_cycles++;
    end
    rd_ready <= rd_force || ($urandom_range(99) < rd_percent);
  end

  // ===========================================================================
  // Slot ghost state
  // ===========================================================================

  // As in the protocol model, a slot is stale from a clear of the write
  // pointer, or from a reset of both sides, until it is written again, and
  // a stale slot must never be read. The writer's clear is taken from inside
  // the half because a clear of a pointer that is already zero shows at no
  // port. Writer updates land 1 ps after the edge, so a read at the same
  // edge sees the slot as it was before it.
  bit slot_stale[LINK_DEPTH] = '{default: 1'b1};

  function automatic logic [LINK_PTR_W-1:0] gray_to_bin(logic [LINK_PTR_W-1:0] gray);
    logic [LINK_PTR_W-1:0] bin;
    for (int i = LINK_PTR_W - 1; i >= 0; i--) begin
      bin[i] = gray[i] ^ ((i == LINK_PTR_W - 1) ? 1'b0 : bin[i+1]);
    end
    return bin;
  endfunction

  always @(posedge wr_clk) begin
    bit                    write;
    bit                    clear;
    logic [LINK_PTR_W-1:0] slot;
    write = wr_valid && wr_ready;
    clear = u_wr.ptr_clear;
    slot  = gray_to_bin(fwd.wptr_gray);
    #(0.001);
    if (write) begin
      slot_stale[slot[LINK_PTR_W-2:0]] = 1'b0;
    end
    if (clear) begin
      slot_stale = '{default: 1'b1};
    end
  end

  always @(wr_rst_n or rd_rst_n) begin
    if (wr_rst_n === 1'b0 && rd_rst_n === 1'b0) begin
      slot_stale = '{default: 1'b1};
    end
  end

  always @(posedge rd_clk) begin
    logic [LINK_PTR_W-1:0] slot;
    slot = gray_to_bin(bwd.rptr_gray);
    if (rd_valid && rd_ready && slot_stale[slot[LINK_PTR_W-2:0]]) begin
      fail($sformatf("slot %0d read although not written since the last clear",
                     slot[LINK_PTR_W-2:0]));
    end
  end

  // ===========================================================================
  // Resynchronization phases, for the reset scenarios only
  // ===========================================================================

  // The phase names are read from the halves to aim a second reset at a
  // given point of the resynchronization and to count what was hit. No
  // check of the traffic depends on them.
  int phase_hits[string];
  int own_phase_hits[string];

  function automatic string wr_phase();
    return u_wr.u_resync.phase_q.name();
  endfunction

  function automatic string rd_phase();
    return u_rd.u_resync.phase_q.name();
  endfunction

  function automatic void count_phase(bit writer);
    string key;
    if (wr_link_up === 1'b1 && rd_link_up === 1'b1) begin
      return;
    end
    key = writer ? {"writer reset in ", wr_phase(), ", reader in ", rd_phase()}
                 : {"reader reset in ", rd_phase(), ", writer in ", wr_phase()};
    phase_hits[key]++;
    own_phase_hits[writer ? {"writer reset in ", wr_phase()} : {"reader reset in ", rd_phase()}]++;
    own_phase_hits[writer ? {"writer reset, reader in ", rd_phase()}
                          : {"reader reset, writer in ", wr_phase()}]++;
  endfunction

  // Each side must have been reset in every phase after SETTLE, and while
  // the peer held after serving its stop.
  function automatic int missing_phase_hits();
    string needed[8] = '{"writer reset in PHASE_ASK_STOP", "writer reset in PHASE_ASK_GO",
                         "writer reset in PHASE_HOLD", "reader reset in PHASE_ASK_STOP",
                         "reader reset in PHASE_ASK_GO", "reader reset in PHASE_HOLD",
                         "writer reset, reader in PHASE_HOLD",
                         "reader reset, writer in PHASE_HOLD"};
    int missing;
    missing = 0;
    foreach (needed[i]) begin
      if (!own_phase_hits.exists(needed[i])) begin
        $display("no reset seen: %s", needed[i]);
        missing++;
      end
    end
    return missing;
  endfunction

  // ===========================================================================
  // Clock stalls inside the resynchronization
  // ===========================================================================

  // A half that sees its peer's go before the echo of its own stop serves
  // that go in ASK_STOP and raises its own go one cycle later. On half of
  // these occasions its clock is stopped in that cycle, so the peer ends its
  // HOLD still stopped. The order needs the peer's stop and echo of stop to
  // reach the half at one edge, which is likely once the faster side has been
  // stalled in SETTLE after a hold. As for the phase counts, the triggers read
  // the halves. The check reads only the link_up of the other half, which
  // must stay low because a stalled half can neither echo nor raise a request.
  int settle_stalls = 0;
  int go_chances    = 0;
  int go_stalls     = 0;
  int stopped_holds = 0;

  function automatic logic [1:0] echo_go_of(bit writer);
    return writer ? u_wr.u_resync.echo_go_q : u_rd.u_resync.echo_go_q;
  endfunction

  function automatic bit stopped_in_hold(bit writer);
    return (writer ? wr_phase() : rd_phase()) == "PHASE_HOLD"
        && (writer ? u_wr.u_resync.stopped_q : u_rd.u_resync.stopped_q);
  endfunction

  function automatic bit holding(bit writer);
    return writer ? u_wr.u_resync.hold : u_rd.u_resync.hold;
  endfunction

  function automatic bit may_stall();
    return !wr_stall && !rd_stall && wr_clk_on && rd_clk_on && wr_rst_n && rd_rst_n;
  endfunction

  task automatic stall_clock(bit writer);
    int held_edges;
    if (writer) wr_stall = 1'b1;
    else rd_stall = 1'b1;
    held_edges = 0;
    repeat ($urandom_range(10, 20)) begin
      if (writer) @(posedge rd_clk);
      else @(posedge wr_clk);
      #(0.001);
      if ((writer ? rd_link_up : wr_link_up) !== 1'b0) begin
        fail($sformatf("%s came up while the %s clock was stalled in the resynchronization",
                       writer ? "reader" : "writer", writer ? "writer" : "reader"));
        break;
      end
      held_edges = stopped_in_hold(!writer) ? held_edges + 1 : 0;
      if (held_edges == 4) begin
        stopped_holds++;
      end
    end
    if (writer) wr_stall = 1'b0;
    else rd_stall = 1'b0;
  endtask

  task automatic watch_for_stall(bit writer);
    logic [1:0] previous;
    string      phase;
    forever begin
      if (writer) @(posedge wr_clk);
      else @(posedge rd_clk);
      previous = echo_go_of(writer);
      #(0.001);
      phase = writer ? wr_phase() : rd_phase();

      // Go served before own go
      if (echo_go_of(writer) != previous && phase == "PHASE_ASK_STOP" && may_stall()) begin
        go_chances++;
        if ($urandom_range(1) == 0) begin
          go_stalls++;
          stall_clock(writer);
        end

      // Late out of SETTLE
      end else if (phase == "PHASE_SETTLE" && !holding(writer) && may_stall()
                   && (writer ? wr_half < rd_half : rd_half < wr_half)
                   && $urandom_range(3) == 0) begin
        settle_stalls++;
        stall_clock(writer);
      end
    end
  endtask

  initial watch_for_stall(1'b1);
  initial watch_for_stall(1'b0);

  // ===========================================================================
  // Resets
  // ===========================================================================

  function automatic realtime fraction_of(realtime half);
    return half * 2.0 * real'($urandom_range(50, 950)) / 1000.0;
  endfunction

  // A length of zero is a pulse that covers exactly one rising edge and is
  // released just after it, as a reset synchronizer would. With now set, the
  // reset is asserted at once instead of at a random point of the cycle.
  // The first cycle after the release must see a transfer attempt refused,
  // because the link is down.
  task automatic reset_writer(int cycles, bit now = 1'b0);
    wr_force = 1'b1;
    if (!now && cycles == 0) begin
      @(posedge wr_clk);
      #(wr_half * 0.5);
    end else if (!now) begin
      #(fraction_of(wr_half));
    end
    count_phase(1'b1);
    wr_rst_n = 1'b0;
    disruption_time.push_back($realtime);
    wr_resets++;
    if (cycles == 0) begin
      pulse_resets++;
      @(posedge wr_clk);
      #(wr_half * 0.1);
    end else begin
      repeat (cycles) @(posedge wr_clk);
      #(fraction_of(wr_half));
    end
    wr_rst_n = 1'b1;
    @(posedge wr_clk);
    if (wr_valid !== 1'b1 || wr_ready !== 1'b0 || wr_link_up !== 1'b0) begin
      fail("writer accepted a message in the first cycle after reset");
    end
    first_checks++;
    wr_force = 1'b0;
  endtask

  task automatic reset_reader(int cycles, bit now = 1'b0);
    rd_force = 1'b1;
    if (!now && cycles == 0) begin
      @(posedge rd_clk);
      #(rd_half * 0.5);
    end else if (!now) begin
      #(fraction_of(rd_half));
    end
    count_phase(1'b0);
    rd_rst_n = 1'b0;
    disruption_time.push_back($realtime);
    rd_resets++;
    if (cycles == 0) begin
      pulse_resets++;
      @(posedge rd_clk);
      #(rd_half * 0.1);
    end else begin
      repeat (cycles) @(posedge rd_clk);
      #(fraction_of(rd_half));
    end
    rd_rst_n = 1'b1;
    @(posedge rd_clk);
    if (rd_ready !== 1'b1 || rd_valid !== 1'b0 || rd_link_up !== 1'b0) begin
      fail("reader offered a message in the first cycle after reset");
    end
    first_checks++;
    rd_force = 1'b0;
  endtask

  // One in four resets is a sub-cycle pulse
  function automatic int reset_length();
    return ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 12);
  endfunction

  task automatic reset_side(bit writer, bit now = 1'b0);
    if (writer) begin
      reset_writer(reset_length(), now);
    end else begin
      reset_reader(reset_length(), now);
    end
  endtask

  // Both resets asserted and released at the same instant
  task automatic reset_both_at_once();
    realtime length;
    length   = real'($urandom_range(1, 12)) * 2.0 * ((wr_half > rd_half) ? wr_half : rd_half);
    wr_force = 1'b1;
    rd_force = 1'b1;
    #(fraction_of(wr_half));
    count_phase(1'b1);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    disruption_time.push_back($realtime);
    wr_resets++;
    rd_resets++;
    joint_resets++;
    #(length);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    fork
      begin
        @(posedge wr_clk);
        if (wr_valid !== 1'b1 || wr_ready !== 1'b0 || wr_link_up !== 1'b0) begin
          fail("writer accepted a message in the first cycle after a joint reset");
        end
        first_checks++;
      end
      begin
        @(posedge rd_clk);
        if (rd_ready !== 1'b1 || rd_valid !== 1'b0 || rd_link_up !== 1'b0) begin
          fail("reader offered a message in the first cycle after a joint reset");
        end
        first_checks++;
      end
    join
    wr_force = 1'b0;
    rd_force = 1'b0;
  endtask

  // One side leaves reset just after an edge of its clock, as its reset
  // synchronizer would release it, and the other side enters reset in the
  // same instant, one cycle of the leaving clock later, or one cycle earlier
  // so that both are in reset for that cycle. Every clear must still be
  // complete, so the link comes back up with nothing stale delivered.
  int edge_cases[string];

  task automatic set_reset(bit writer, logic value);
    if (writer) begin
      wr_rst_n = value;
    end else begin
      rd_rst_n = value;
    end
    if (value == 1'b0) begin
      if (writer) wr_resets++;
      else rd_resets++;
      disruption_time.push_back($realtime);
    end
  endtask

  task automatic reset_edges_meet(bit writer_leaves, int offset);
    realtime period;
    period   = 2.0 * (writer_leaves ? wr_half : rd_half);
    wr_force = 1'b1;
    rd_force = 1'b1;
    count_phase(writer_leaves);
    set_reset(writer_leaves, 1'b0);
    repeat ($urandom_range(2, 6)) @(posedge wr_clk or posedge rd_clk);
    if (writer_leaves) @(posedge wr_clk);
    else @(posedge rd_clk);
    #(0.01);
    if (offset < 0) begin
      set_reset(!writer_leaves, 1'b0);
      #(period);
      set_reset(writer_leaves, 1'b1);
    end else if (offset == 0) begin
      set_reset(writer_leaves, 1'b1);
      set_reset(!writer_leaves, 1'b0);
    end else begin
      set_reset(writer_leaves, 1'b1);
      #(period);
      set_reset(!writer_leaves, 1'b0);
    end
    if (writer_leaves) repeat ($urandom_range(1, 4)) @(posedge rd_clk);
    else repeat ($urandom_range(1, 4)) @(posedge wr_clk);
    #(0.01);
    set_reset(!writer_leaves, 1'b1);
    wr_force = 1'b0;
    rd_force = 1'b0;
    edge_cases[$sformatf("%s leaves, %s", writer_leaves ? "writer" : "reader",
                         (offset == 0) ? "same instant"
                                       : (offset > 0) ? "one cycle later" : "one cycle earlier")]++;
  endtask

  function automatic realtime slow_period();
    return 2.0 * ((wr_half > rd_half) ? wr_half : rd_half);
  endfunction

  // Both halves must be up within a bound of the slower clock
  realtime max_recovery = 0.0;

  task automatic wait_link_up();
    realtime start;
    realtime limit;
    start = $realtime;
    limit = start + 200.0 * slow_period();
    while (!(wr_link_up === 1'b1 && rd_link_up === 1'b1)) begin
      if ($realtime > limit) begin
        fail("link did not come back up");
        return;
      end
      #(wr_half);
    end
    if (($realtime - start) / slow_period() > max_recovery) begin
      max_recovery = ($realtime - start) / slow_period();
    end
  endtask

  // Waits until the named half reaches the named phase, or gives up
  task automatic wait_phase(bit writer, string phase, output bit reached);
    realtime limit;
    limit   = $realtime + 100.0 * slow_period();
    reached = 1'b0;
    while ($realtime < limit) begin
      if ((writer ? wr_phase() : rd_phase()) == phase) begin
        reached = 1'b1;
        return;
      end
      #(0.05);
    end
  endtask

  // ===========================================================================
  // Clock ratios
  // ===========================================================================

  // Ratios from 1:1 to 1:8 in either direction, a quarter of them exact
  // integers so that the two clocks stay in phase.
  task automatic pick_clocks();
    realtime base;
    real     ratio;
    base = real'($urandom_range(500, 1500)) / 1000.0;
    if ($urandom_range(3) == 0) begin
      ratio = real'($urandom_range(1, 8));
    end else begin
      ratio = real'($urandom_range(100, 800)) / 100.0;
    end
    if ($urandom_range(1) == 0) begin
      wr_half = base;
      rd_half = base * ratio;
      rd_max_ratio = (ratio > rd_max_ratio) ? ratio : rd_max_ratio;
    end else begin
      rd_half = base;
      wr_half = base * ratio;
      wr_max_ratio = (ratio > wr_max_ratio) ? ratio : wr_max_ratio;
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  localparam int NUM_PHASES = 5;
  string resync_phase[NUM_PHASES] = '{"PHASE_SETTLE", "PHASE_ASK_STOP", "PHASE_ASK_GO",
                                      "PHASE_HOLD", "PHASE_UP"};

  // A reset of one side or of both, then a second reset of either side
  // before the link is back up. Successive calls step through the aims: a
  // phase of the side that was reset (UP while the peer is not yet up), or
  // the peer's HOLD, the only phase that a side passes through when only its
  // peer was reset. Every other round resets the other side second, and
  // every fourth call starts with a reset of both.
  int second_round = 0;

  task automatic second_reset();
    bit    first_writer;
    bit    aim_writer;
    bit    second_writer;
    bit    reached;
    int    aim;
    string phase;
    first_writer = 1'(second_round % 2);
    aim          = (second_round / 2) % (NUM_PHASES + 1);
    if (aim == NUM_PHASES) begin
      aim_writer = !first_writer;
      phase      = "PHASE_HOLD";
    end else begin
      aim_writer = first_writer;
      phase      = resync_phase[aim];
    end
    second_writer = ((second_round / (2 * (NUM_PHASES + 1))) % 2 == 0) ? first_writer
                                                                       : !first_writer;
    if (second_round % 4 == 3 && aim != NUM_PHASES) begin
      reset_both_at_once();
    end else begin
      reset_side(first_writer);
    end
    second_round++;
    wait_phase(aim_writer, phase, reached);
    if (reached && !(wr_link_up === 1'b1 && rd_link_up === 1'b1)) begin
      second_resets++;
      reset_side(second_writer, 1'b1);
    end
  endtask

  // The peer's clock stops, one side is reset and must stay down while the
  // peer cannot answer, then the clock runs again.
  task automatic reset_while_peer_stopped();
    bit writer;
    writer = 1'($urandom_range(1));
    if (writer) begin
      rd_clk_on = 1'b0;
    end else begin
      wr_clk_on = 1'b0;
    end
    #(real'($urandom_range(0, 20)) * slow_period());
    reset_side(writer);
    stopped_resets++;
    repeat ($urandom_range(50, 200)) begin
      #(writer ? 2.0 * wr_half : 2.0 * rd_half);
      if ((writer ? wr_link_up : rd_link_up) !== 1'b0) begin
        fail("a half came up while its peer's clock was stopped");
        break;
      end
    end
    wr_clk_on = 1'b1;
    rd_clk_on = 1'b1;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int          seed;
  int          episodes;
  int unsigned cycle_limit;

  initial begin
    `LHS_TB_SEED(seed)
    if (!$value$plusargs("episodes=%d", episodes)) begin
      episodes = 160;
    end
    // Resets are low from time zero, because a simulator may give every clock
    // a rising edge at time zero
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    pick_clocks();
    #(20.1);
    fork
      begin
        #(fraction_of(wr_half));
        wr_rst_n = 1'b1;
      end
      begin
        #(fraction_of(rd_half));
        rd_rst_n = 1'b1;
      end
    join
    wait_link_up();

    // Directed: the reset edges of the two sides meet, at several ratios
    for (int round = 0; round < 4; round++) begin
      for (int leaves = 0; leaves < 2; leaves++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          pick_clocks();
          wait_link_up();
          repeat ($urandom_range(50, 200)) @(posedge wr_clk);
          reset_edges_meet(1'(leaves), offset);
        end
      end
    end
    wait_link_up();

    for (int episode = 0; episode < episodes; episode++) begin
      pick_clocks();
      wr_percent = $urandom_range(20, 100);
      rd_percent = $urandom_range(10, 100);
      wait_link_up();
      repeat ($urandom_range(100, 600)) @(posedge wr_clk);
      case ($urandom_range(9))
        0, 1: reset_side(1'b1);
        2, 3: reset_side(1'b0);
        4: begin
          fork
            reset_writer($urandom_range(1, 12));
            reset_reader($urandom_range(1, 12));
          join
        end
        5:       reset_both_at_once();
        6, 7, 8: second_reset();
        default: reset_while_peer_stopped();
      endcase
    end
    wait_link_up();

    // Drain without disruptions: every message sent since the last one must arrive
    repeat (300) @(posedge wr_clk);
    wr_enable  = 1'b0;
    rd_percent = 100;
    begin
      realtime limit;
      limit = $realtime + 2000.0 * slow_period();
      while (wr_valid === 1'b1 || last_id != accepted_msg.size() - 1) begin
        if ($realtime > limit) begin
          fail($sformatf("drain stalled at message %0d of %0d", last_id, accepted_msg.size()));
          break;
        end
        @(posedge rd_clk);
      end
    end
    for (int j = last_id + 1; j < accepted_msg.size(); j++) begin
      if (accepted_disruptions[j] == disruption_time.size()) begin
        fail($sformatf("message %0d never delivered", j));
      end
    end

    $display("sent %0d, delivered %0d, lost to resets %0d, writer resets %0d, reader resets %0d",
             accepted_msg.size(), delivered, excused, wr_resets, rd_resets);
    $display("pulses %0d, joint %0d, second during recovery %0d, with a stopped peer %0d",
             pulse_resets, joint_resets, second_resets, stopped_resets);
    $display("slowest writer 1:%0.2f, slowest reader 1:%0.2f, longest recovery %0.1f slow cycles",
             wr_max_ratio, rd_max_ratio, max_recovery);
    $display("simulated %0t, first-cycle checks %0d, writer full cycles %0d, reader stalls %0d",
             $realtime, first_checks, full_cycles, stall_cycles);
    $display("crossing bit changes seen one edge late %0d", late_bits);
    $display("stalls in SETTLE %0d, go served in ASK_STOP %0d, stalls there %0d",
             settle_stalls, go_chances, go_stalls);
    $display("peer held stopped past HOLD %0d", stopped_holds);
    foreach (phase_hits[key]) begin
      $display("  %s: %0d", key, phase_hits[key]);
    end
    foreach (edge_cases[key]) begin
      $display("  reset edges meet, %s: %0d", key, edge_cases[key]);
    end
    if (delivered < 5000 || wr_resets < 20 || rd_resets < 20 || pulse_resets == 0 ||
        joint_resets == 0 || second_resets < 4 || stopped_resets == 0 || full_cycles == 0 ||
        stall_cycles == 0 || late_bits < 1000 || wr_max_ratio < 7.0 || rd_max_ratio < 7.0 ||
        missing_phase_hits() != 0 || edge_cases.num() != 6 || stopped_holds == 0) begin
      fail("too little traffic or too few resets to judge the test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Watchdog on the edges of either clock, one of which always runs
  initial begin
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) begin
      cycle_limit = 4_000_000;
    end
    repeat (cycle_limit) @(posedge wr_clk or posedge rd_clk);
    $fatal(1, "watchdog: no end after %0d clock edges", cycle_limit);
  end

endmodule
