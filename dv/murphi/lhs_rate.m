-- =============================================================================
-- lhs_rate.m
-- Rate changes and token holdings across one link
-- =============================================================================
--
-- One session on one engine. Tokens are abstract: a rate r costs r tokens
-- (0 paused, 1 divider 16, 2 faster). A message a state does not expect is an
-- error. The budget may be cut or raised at any time.

const
  DEPTH   : 2;      -- link FIFO depth, the smallest at which messages collide
  NSEQ    : 8;      -- sequence numbers modulo NSEQ
  NEPOCH  : 4;
  NTAG    : 4;
  MAXRATE : 2;
  MAXBUD  : 2;

type
  rate_t  : 0 .. MAXRATE;
  seq_t   : 0 .. NSEQ - 1;
  epoch_t : 0 .. NEPOCH - 1;
  tag_t   : 0 .. NTAG - 1;
  kind_t  : enum { START, SET_RATE, ABORT,
                   READY, RATE_DONE, STALL, DONE, ABORTED };

  msg_t : record
    kind      : kind_t;
    tag       : tag_t;
    rate      : rate_t;
    seq       : seq_t;
    epoch     : epoch_t;
    start     : boolean;
    no_effect : boolean;
  end;

  fifo_t : record
    count : 0 .. DEPTH;
    slot  : array [0 .. DEPTH - 1] of msg_t;
  end;

  cstate_t : enum { C_IDLE, C_STARTED, C_READY, C_LIVE, C_ABORTING };
  estate_t : enum { E_IDLE, E_ISO, E_READY, E_RUN };

var
  down : fifo_t;
  up   : fifo_t;

  -- central side
  cs          : cstate_t;
  tag_c       : tag_t;
  held        : 0 .. MAXRATE;
  target      : rate_t;
  granted     : boolean;
  confirmed   : boolean;    -- start grant confirmed, raises allowed
  seq_sent    : seq_t;
  outstanding : 0 .. NSEQ;
  epoch_c     : epoch_t;
  budget      : 0 .. MAXBUD;
  pending_cut : boolean;

  -- engine side
  es          : estate_t;
  tag_e       : tag_t;
  rate        : rate_t;
  epoch_e     : epoch_t;
  has_pend    : boolean;
  pend        : msg_t;
  stalled     : boolean;
  stall_open  : boolean;    -- a stall not yet resumed, kept across sessions

-- -----------------------------------------------------------------------------
-- FIFO helpers
-- -----------------------------------------------------------------------------

procedure push(var f : fifo_t; m : msg_t);
begin
  assert f.count < DEPTH "push to a full link";
  f.slot[f.count] := m;
  f.count := f.count + 1;
end;

procedure pop(var f : fifo_t);
begin
  for i : 0 .. DEPTH - 2 do
    f.slot[i] := f.slot[i + 1];
  end;
  undefine f.slot[DEPTH - 1];
  f.count := f.count - 1;
end;

function make(k : kind_t; t : tag_t; r : rate_t; s : seq_t; e : epoch_t;
              st : boolean; ne : boolean) : msg_t;
var m : msg_t;
begin
  m.kind := k; m.tag := t; m.rate := r; m.seq := s; m.epoch := e;
  m.start := st; m.no_effect := ne;
  return m;
end;

function draw() : rate_t;
begin
  if es = E_RUN & !stalled then return rate; else return 0; endif;
end;

-- Central sends one SET_RATE
procedure send_rate(r : rate_t; st : boolean);
begin
  seq_sent := (seq_sent + 1) % NSEQ;
  outstanding := outstanding + 1;
  assert outstanding < NSEQ "sequence numbers wrapped";
  target := r;
  push(down, make(SET_RATE, tag_c, r, seq_sent, epoch_c, st, false));
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  down.count := 0; up.count := 0;
  undefine down.slot; undefine up.slot;
  cs := C_IDLE; tag_c := 0; held := 0; target := 0; granted := false; confirmed := false;
  seq_sent := 0; outstanding := 0; epoch_c := 0; budget := MAXBUD;
  pending_cut := false;
  es := E_IDLE; tag_e := 0; rate := 0; epoch_e := 0; has_pend := false; undefine pend;
  stalled := false; stall_open := false;
end;

-- -----------------------------------------------------------------------------
-- Budget
-- -----------------------------------------------------------------------------

ruleset b : 0 .. MAXBUD do
  rule "budget request"
    !pending_cut & b != budget
  ==>
    if b > budget | held <= b then
      budget := b;
    else
      budget := b;
      pending_cut := true;
    endif;
  end;
end;

rule "cut acknowledged"
  pending_cut & held <= budget
==>
  pending_cut := false;
end;

-- -----------------------------------------------------------------------------
-- Central controller
-- -----------------------------------------------------------------------------

rule "admit"
  cs = C_IDLE & !pending_cut & held + 1 <= budget & down.count < DEPTH
==>
  tag_c := (tag_c + 1) % NTAG;
  cs := C_STARTED; held := 1; granted := false; confirmed := false;
  target := 0; outstanding := 0;
  epoch_c := 0;
  push(down, make(START, tag_c, 0, 0, 0, false, false));
end;

-- A cut before the start grant releases the booking at once
rule "pause before start grant"
  cs = C_STARTED & held > budget
==>
  held := 0;
end;

rule "throttle"
  cs = C_LIVE & held > budget & target = 2 & down.count < DEPTH
==>
  send_rate(1, false);
end;

rule "pause"
  cs = C_LIVE & held > budget & target = 1 & down.count < DEPTH
==>
  send_rate(0, false);
end;

rule "raise"
  cs = C_LIVE & confirmed & !pending_cut & target = 1 & held < 2
  & 2 <= budget & down.count < DEPTH
==>
  held := 2;
  send_rate(2, false);
end;

rule "resume"
  cs = C_LIVE & !pending_cut & target = 0 & held = 0 & budget >= 1
  & down.count < DEPTH
==>
  held := 1;
  send_rate(1, false);
end;

rule "start grant"
  cs = C_READY & !pending_cut & down.count < DEPTH
  & (held = 1 | budget >= 1)
==>
  held := 1;
  granted := true;
  cs := C_LIVE;
  send_rate(1, true);
end;

rule "software abort"
  (cs = C_STARTED | cs = C_READY | cs = C_LIVE) & down.count < DEPTH
==>
  push(down, make(ABORT, tag_c, 0, 0, 0, false, false));
  cs := C_ABORTING;
end;

-- Central receive: the up FIFO is drained every cycle, stale tags dropped
rule "central receive"
  up.count > 0
==>
  alias m : up.slot[0] do
    if m.tag = tag_c & cs != C_IDLE then
      switch m.kind
      case READY:
        assert cs = C_STARTED | cs = C_ABORTING "READY not expected";
        if cs = C_STARTED then cs := C_READY; endif;
      case RATE_DONE:
        assert cs = C_LIVE | cs = C_ABORTING "RATE_DONE not expected";
        assert outstanding > 0 "confirmation without a request";
        outstanding := outstanding - 1;
        if m.start & !m.no_effect then confirmed := true; endif;
        if m.seq = seq_sent & m.epoch = epoch_c & cs = C_LIVE then
          held := m.rate;
        endif;
      case STALL:
        assert cs = C_LIVE | cs = C_ABORTING "STALL not expected";
        epoch_c := m.epoch;
        if cs = C_LIVE then
          held := 0;
          target := 0;
        endif;
      case DONE:
        assert cs = C_LIVE | cs = C_ABORTING "DONE not expected";
        cs := C_IDLE; held := 0; target := 0;
      case ABORTED:
        assert cs = C_ABORTING "ABORTED not expected";
        cs := C_IDLE; held := 0; target := 0;
      else
        error "engine sent a central-to-engine kind";
      endswitch;
    endif;
    pop(up);
  endalias;
end;

-- -----------------------------------------------------------------------------
-- Engine
-- -----------------------------------------------------------------------------

-- Room for two replies, so a superseded rate and its successor both fit
rule "engine receive"
  down.count > 0 & up.count + 1 < DEPTH
==>
  alias m : down.slot[0] do
    switch m.kind
    case START:
      assert es = E_IDLE "START to a live engine";
      es := E_ISO; tag_e := m.tag; rate := 0; stalled := false;
      epoch_e := 0;
    case SET_RATE:
      if m.tag != tag_e | es = E_IDLE | es = E_ISO then
        push(up, make(RATE_DONE, m.tag, draw(), m.seq, m.epoch, m.start, true));
      elsif es = E_READY then
        assert m.start "SET_RATE before the start grant";
        es := E_RUN; rate := m.rate;
        push(up, make(RATE_DONE, tag_e, rate, m.seq, m.epoch, true, false));
      elsif m.epoch != epoch_e then
        push(up, make(RATE_DONE, tag_e, draw(), m.seq, m.epoch, false, true));
      else
        if has_pend then
          push(up, make(RATE_DONE, tag_e, draw(), pend.seq, pend.epoch, false, true));
        endif;
        pend := m; has_pend := true;
      endif;
    case ABORT:
      if m.tag != tag_e | es = E_IDLE then
        push(up, make(ABORTED, m.tag, 0, 0, 0, false, true));
      else
        if has_pend then
          push(up, make(RATE_DONE, tag_e, 0, pend.seq, pend.epoch, false, true));
          has_pend := false;
          undefine pend;
        endif;
        es := E_IDLE; rate := 0; stalled := false;
        push(up, make(ABORTED, tag_e, 0, 0, 0, false, false));
      endif;
    else
      error "central sent an engine-to-central kind";
    endswitch;
    pop(down);
  endalias;
end;

rule "isolation done"
  es = E_ISO & up.count < DEPTH
==>
  es := E_READY;
  push(up, make(READY, tag_e, 0, 0, 0, false, false));
end;

rule "shift boundary applies a rate"
  es = E_RUN & has_pend & up.count < DEPTH
==>
  rate := pend.rate;
  if stalled & pend.rate > 0 then stall_open := false; endif;
  if pend.rate > 0 then stalled := false; endif;
  push(up, make(RATE_DONE, tag_e, pend.rate, pend.seq, pend.epoch, false, false));
  has_pend := false;
  undefine pend;
end;

rule "long stall"
  es = E_RUN & !stalled & rate > 0 & up.count + 1 < DEPTH
==>
  stalled := true;
  stall_open := true;
  rate := 0;
  epoch_e := (epoch_e + 1) % NEPOCH;
  push(up, make(STALL, tag_e, 0, 0, epoch_e, false, false));
  if has_pend then
    push(up, make(RATE_DONE, tag_e, 0, pend.seq, pend.epoch, false, true));
    has_pend := false;
    undefine pend;
  endif;
end;

rule "session done"
  es = E_RUN & !stalled & !has_pend & up.count < DEPTH
==>
  es := E_IDLE; rate := 0; stalled := false;
  push(up, make(DONE, tag_e, 0, 0, 0, false, false));
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "engine draws no more than it holds"
  draw() <= held;

invariant "held total within the acknowledged budget"
  pending_cut | held <= budget;

invariant "no raise before the start grant is confirmed"
  !(target = 2 & !confirmed);

-- A stalled session comes back without an abort
liveness "stalled engine resumes"
  !stall_open;
