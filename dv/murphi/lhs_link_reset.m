-- =============================================================================
-- lhs_link_reset.m
-- Reset resynchronization of one link FIFO across two clocks
-- =============================================================================
--
-- Writer and reader tick in any interleaving, so every clock ratio is covered.
-- Every crossing signal passes two flops of the receiving side. Either side
-- can enter or leave reset at any time, and a side in reset does not tick.
-- A reset clears a side's control state and its synchronizers at once. The
-- side's pointer, request counters and echoes are sampled by the peer and
-- take no reset. They start undefined at power-up, and the model stops on any
-- read of an undefined value, so nothing may depend on them before a clear.
--
-- A reset marks its side pending and held. A half that sees itself or its
-- peer pending holds: it is down, serves nothing and restarts in SETTLE. It
-- clears its pointer, counters and echoes, on its own clock, only while it
-- sees the peer held, and marks itself held from that clear on. A pending
-- half stops pending at its clear. A half leaves the hold once neither side
-- is pending.
--
-- After the hold a side asks twice, on two counters. A stop request makes the
-- peer stop and clear its pointer. The side then clears its own pointer and
-- sends a go request, so the peer knows that the cleared pointer is on its
-- way. A stopped side stays down until it has served a go. A side trusts the
-- peer's pointer only two ticks after the last request it served or saw
-- answered, which covers a pointer that is resolved one tick later than the
-- counter that followed it.
--
-- Left out: the message payload (a sequence number stands for it) and the
-- depth of the design's FIFO, 4, cut to 2 so that the model ends within a
-- minute. At most two resets are taken per path.

const
  DEPTH  : 2;
  PTRS   : 4;         -- pointer values, one wrap bit over DEPTH
  NREQ   : 4;         -- request counter, Gray coded in the design
  NSEQ   : 4;
  RESETS : 2;

type
  ptr_t   : 0 .. PTRS - 1;
  req_t   : 0 .. NREQ - 1;
  seq_t   : 0 .. NSEQ - 1;
  phase_t : enum { SETTLE, ASK_STOP, ASK_GO, HOLD, UP };

  slot_t : record
    seq   : seq_t;
    stale : boolean;    -- not written since the write pointer was cleared
  end;

  side_t : record
    rst       : boolean;
    pending   : boolean;
    held      : boolean;
    phase     : phase_t;
    count     : 0 .. 2;
    stopped   : boolean;
    stop      : req_t;
    go        : req_t;
    echo_stop : req_t;
    echo_go   : req_t;
    ptr       : ptr_t;
    pend_s1, pend_s2 : boolean;   -- the peer's flags
    held_s1, held_s2 : boolean;
    stop_s1, stop_s2 : req_t;     -- the peer's counters
    go_s1,   go_s2   : req_t;
    es_s1,   es_s2   : req_t;     -- the peer's echoes of this side's counters
    eg_s1,   eg_s2   : req_t;
    ptr_s1,  ptr_s2  : ptr_t;     -- the peer's pointer
  end;

var
  w      : side_t;
  r      : side_t;
  mem    : array [0 .. DEPTH - 1] of slot_t;
  wseq   : seq_t;
  rseq   : seq_t;
  resets : 0 .. RESETS;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

procedure reset_side(var s : side_t);
begin
  s.rst := true; s.pending := true; s.held := true;
  s.phase := SETTLE; s.count := 0; s.stopped := false;
  s.pend_s1 := false; s.pend_s2 := false; s.held_s1 := false; s.held_s2 := false;
  s.stop_s1 := 0; s.stop_s2 := 0; s.go_s1 := 0; s.go_s2 := 0;
  s.es_s1 := 0; s.es_s2 := 0; s.eg_s1 := 0; s.eg_s2 := 0;
  s.ptr_s1 := 0; s.ptr_s2 := 0;
end;

procedure mark_stale();
begin
  for i : 0 .. DEPTH - 1 do
    mem[i].stale := true;
  end;
end;

-- A synchronizer stage copies an undefined value as undefined
procedure copy_req(var d : req_t; var s : req_t);
begin
  if isundefined(s) then
    undefine d;
  else
    d := s;
  endif;
end;

procedure copy_ptr(var d : ptr_t; var s : ptr_t);
begin
  if isundefined(s) then
    undefine d;
  else
    d := s;
  endif;
end;

-- -----------------------------------------------------------------------------
-- One tick of a side, shared by writer and reader
-- -----------------------------------------------------------------------------

-- Returns with the side's synchronizers advanced. is_writer marks pointer
-- clears for the ghost state.
procedure tick(var s : side_t; var peer : side_t; is_writer : boolean);
var cleared : boolean;
var hold    : boolean;
begin
  cleared := false;
  hold    := s.pending | s.pend_s2;

  if hold then
    -- hold, and clear while the peer is seen held
    s.phase := SETTLE; s.count := 0; s.stopped := false;
    if s.held_s2 then
      s.stop := 0; s.go := 0; s.echo_stop := 0; s.echo_go := 0;
      s.ptr := 0; cleared := true;
      s.pending := false; s.held := true;
    endif;
  else
    s.held := false;

    -- serve the peer's requests, once the synchronizers hold fresh values
    if s.phase != SETTLE then
      if s.stop_s2 != s.echo_stop then
        assert s.phase != UP "stop served while up";
        assert s.ptr = 0 "stop served with the pointer not clear";
        s.echo_stop := s.stop_s2;
        s.stopped := true;
        s.ptr := 0; cleared := true;
        if s.phase = UP then s.phase := HOLD; endif;
        s.count := 0;
      elsif s.go_s2 != s.echo_go then
        s.echo_go := s.go_s2;
        s.stopped := false;
        s.count := 0;
      endif;
    endif;

    -- own resynchronization
    switch s.phase
    case SETTLE:
      if s.count = 2 then
        s.stop := (s.stop + 1) % NREQ; s.phase := ASK_STOP;
      else
        s.count := s.count + 1;
      endif;
    case ASK_STOP:
      if s.es_s2 = s.stop then
        s.ptr := 0; cleared := true;
        s.go := (s.go + 1) % NREQ; s.phase := ASK_GO;
      endif;
    case ASK_GO:
      if s.eg_s2 = s.go then
        s.phase := HOLD; s.count := 0;
      endif;
    case HOLD:
      if s.count < 2 then
        s.count := s.count + 1;
      elsif !s.stopped then
        s.phase := UP;
      endif;
    case UP:
    endswitch;
  endif;

  if cleared & is_writer then
    mark_stale(); wseq := 0;
  endif;
  if cleared & !is_writer then
    rseq := 0;
  endif;

  s.pend_s2 := s.pend_s1; s.pend_s1 := peer.pending;
  s.held_s2 := s.held_s1; s.held_s1 := peer.held;
  copy_req(s.stop_s2, s.stop_s1); copy_req(s.stop_s1, peer.stop);
  copy_req(s.go_s2,   s.go_s1);   copy_req(s.go_s1,   peer.go);
  copy_req(s.es_s2,   s.es_s1);   copy_req(s.es_s1,   peer.echo_stop);
  copy_req(s.eg_s2,   s.eg_s1);   copy_req(s.eg_s1,   peer.echo_go);
  copy_ptr(s.ptr_s2,  s.ptr_s1);  copy_ptr(s.ptr_s1,  peer.ptr);
end;

-- -----------------------------------------------------------------------------
-- Power-up: both sides in reset, with pointers, counters and echoes undefined
-- -----------------------------------------------------------------------------

startstate
begin
  reset_side(w); reset_side(r);
  undefine w.stop; undefine w.go; undefine w.echo_stop; undefine w.echo_go; undefine w.ptr;
  undefine r.stop; undefine r.go; undefine r.echo_stop; undefine r.echo_go; undefine r.ptr;
  for i : 0 .. DEPTH - 1 do mem[i].seq := 0; mem[i].stale := true; end;
  wseq := 0; rseq := 0; resets := 0;
end;

-- -----------------------------------------------------------------------------
-- Resets
-- -----------------------------------------------------------------------------

rule "writer reset asserted"
  !w.rst & resets < RESETS
==>
  reset_side(w); resets := resets + 1;
end;

rule "reader reset asserted"
  !r.rst & resets < RESETS
==>
  reset_side(r); resets := resets + 1;
end;

rule "writer reset released"
  w.rst
==>
  w.rst := false;
end;

rule "reader reset released"
  r.rst
==>
  r.rst := false;
end;

-- -----------------------------------------------------------------------------
-- Ticks
-- -----------------------------------------------------------------------------

rule "writer tick, idle"
  !w.rst
==>
  tick(w, r, true);
end;

rule "writer tick, write"
  !w.rst & w.phase = UP & (w.ptr + PTRS - w.ptr_s2) % PTRS < DEPTH
==>
  mem[w.ptr % DEPTH].seq := wseq;
  mem[w.ptr % DEPTH].stale := false;
  wseq := (wseq + 1) % NSEQ;
  w.ptr := (w.ptr + 1) % PTRS;
  tick(w, r, true);
end;

rule "reader tick, idle"
  !r.rst
==>
  tick(r, w, false);
end;

rule "reader tick, read"
  !r.rst & r.phase = UP & r.ptr_s2 != r.ptr
==>
  assert !mem[r.ptr % DEPTH].stale "a slot not written since the clear was read";
  assert mem[r.ptr % DEPTH].seq = rseq "message lost, duplicated or reordered";
  rseq := (rseq + 1) % NSEQ;
  r.ptr := (r.ptr + 1) % PTRS;
  tick(r, w, false);
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "writer never more than DEPTH ahead while both are up"
  !(w.phase = UP & r.phase = UP) | (w.ptr + PTRS - r.ptr) % PTRS <= DEPTH;

liveness "link comes back up"
  w.phase = UP & r.phase = UP;
