-- =============================================================================
-- lhs_link_reset.m
-- Reset resynchronization of one link FIFO across two clocks
-- =============================================================================
--
-- Writer and reader tick in any interleaving, so every clock ratio is covered.
-- Every crossing signal passes two flops of the receiving side. Either side
-- can be reset at any time. A reset clears a side's control state and its
-- synchronizers at once, but not its pointer, its request counter or its echo
-- of the peer's counter; those survive a reset of one side alone.
--
-- A side that was reset asks twice, on two counters. A stop request makes the
-- peer stop and clear its pointer. The side then clears its own pointer and
-- sends a go request, so the peer knows that the cleared pointer is on its
-- way. A stopped side stays down until it has served a go. A side trusts the
-- peer's pointer only two ticks after the last request it served or saw
-- answered, which covers a pointer that is resolved one tick later than the
-- counter that followed it.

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
    phase     : phase_t;
    count     : 0 .. 2;
    stopped   : boolean;
    stop      : req_t;
    go        : req_t;
    echo_stop : req_t;
    echo_go   : req_t;
    ptr       : ptr_t;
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

procedure reset_side(var s : side_t);
begin
  s.phase := SETTLE; s.count := 0; s.stopped := false;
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

-- One tick of a side, shared by writer and reader. Returns with the side's
-- synchronizers advanced. is_writer marks pointer clears for the ghost state.
procedure tick(var s : side_t; var peer : side_t; is_writer : boolean);
var cleared : boolean;
begin
  cleared := false;

  -- serve the peer's requests, once the synchronizers hold fresh values
  if s.phase != SETTLE then
    if s.stop_s2 != s.echo_stop then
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

  if cleared & is_writer then
    mark_stale(); wseq := 0;
  endif;
  if cleared & !is_writer then
    rseq := 0;
  endif;

  s.stop_s2 := s.stop_s1; s.stop_s1 := peer.stop;
  s.go_s2   := s.go_s1;   s.go_s1   := peer.go;
  s.es_s2   := s.es_s1;   s.es_s1   := peer.echo_stop;
  s.eg_s2   := s.eg_s1;   s.eg_s1   := peer.echo_go;
  s.ptr_s2  := s.ptr_s1;  s.ptr_s1  := peer.ptr;
end;

startstate
begin
  reset_side(w); reset_side(r);
  w.stop := 0; w.go := 0; w.echo_stop := 0; w.echo_go := 0; w.ptr := 0;
  r.stop := 0; r.go := 0; r.echo_stop := 0; r.echo_go := 0; r.ptr := 0;
  for i : 0 .. DEPTH - 1 do mem[i].seq := 0; mem[i].stale := true; end;
  wseq := 0; rseq := 0; resets := 0;
end;

-- -----------------------------------------------------------------------------
-- Resets
-- -----------------------------------------------------------------------------

rule "writer reset"
  resets < RESETS
==>
  reset_side(w); resets := resets + 1;
end;

rule "reader reset"
  resets < RESETS
==>
  reset_side(r); resets := resets + 1;
end;

-- -----------------------------------------------------------------------------
-- Ticks
-- -----------------------------------------------------------------------------

rule "writer tick, idle"
  true
==>
  tick(w, r, true);
end;

rule "writer tick, write"
  w.phase = UP & (w.ptr + PTRS - w.ptr_s2) % PTRS < DEPTH
==>
  mem[w.ptr % DEPTH].seq := wseq;
  mem[w.ptr % DEPTH].stale := false;
  wseq := (wseq + 1) % NSEQ;
  w.ptr := (w.ptr + 1) % PTRS;
  tick(w, r, true);
end;

rule "reader tick, idle"
  true
==>
  tick(r, w, false);
end;

rule "reader tick, read"
  r.phase = UP & r.ptr_s2 != r.ptr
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
