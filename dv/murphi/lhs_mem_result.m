-- =============================================================================
-- lhs_mem_result.m
-- Memory results, credits and session end across one link
-- =============================================================================
--
-- One partition runs memory sessions one after another. A memory result is
-- WORDS link words. The engine queues results while it tests and sends them
-- under credit, before and after DONE. The central row has one result slot
-- and returns a credit each time the log takes the slot. Software may abort a
-- session once, and the link may go down once per run (an engine reset). A
-- message a state does not expect is an error.

const
  DEPTH : 2;      -- link FIFO depth, the smallest at which messages collide
  NMEM  : 3;      -- memories per session
  WORDS : 2;      -- words per memory result
  NTAG  : 4;

type
  tag_t   : 0 .. NTAG - 1;
  index_t : 0 .. NMEM - 1;
  count_t : 0 .. NMEM;
  word_t  : 0 .. WORDS - 1;
  kind_t  : enum { START, MEM_CRED, ABORT,
                   READY, REPAIR, MEM_RESULT, RESULT, DONE, ABORTED };

  msg_t : record
    kind      : kind_t;
    tag       : tag_t;
    index     : index_t;
    word      : word_t;
    count     : count_t;
    no_effect : boolean;
  end;

  fifo_t : record
    count : 0 .. DEPTH;
    slot  : array [0 .. DEPTH - 1] of msg_t;
  end;

  cstate_t : enum { C_IDLE, C_START, C_LIVE, C_ENDING, C_RECORD };
  estate_t : enum { E_IDLE, E_ISO, E_TEST, E_DRAIN };

var
  down : fifo_t;
  up   : fifo_t;
  resets_left : 0 .. 1;

  -- central row
  cs          : cstate_t;
  tag_c       : tag_t;
  expected    : count_t;       -- results counted in DONE or ABORTED
  counted     : boolean;
  slot_words  : 0 .. WORDS;
  slot_index  : index_t;
  written     : count_t;       -- memory records taken by the log
  cred_owed   : 0 .. 1;        -- MEM_CRED not yet written into the link
  kept_valid  : boolean;
  kept_index  : index_t;
  link_lost   : boolean;
  aborted     : boolean;

  -- engine
  es          : estate_t;
  tag_e       : tag_t;
  produced    : count_t;
  sent        : count_t;
  word_e      : 0 .. WORDS;
  credit      : 0 .. 1;
  repaired    : array [index_t] of boolean;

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

function make(k : kind_t; t : tag_t; i : index_t; w : word_t; c : count_t;
              ne : boolean) : msg_t;
var m : msg_t;
begin
  m.kind := k; m.tag := t; m.index := i; m.word := w; m.count := c;
  m.no_effect := ne;
  return m;
end;

procedure clear_engine();
begin
  es := E_IDLE; produced := 0; sent := 0; word_e := 0; credit := 0;
  for i : index_t do repaired[i] := false; end;
end;

procedure clear_row();
begin
  cs := C_IDLE; expected := 0; counted := false; slot_words := 0;
  slot_index := 0; written := 0; cred_owed := 0; kept_valid := false;
  kept_index := 0; link_lost := false; aborted := false;
end;

-- -----------------------------------------------------------------------------
-- Start state: with or without one link loss in the run
-- -----------------------------------------------------------------------------

ruleset r : 0 .. 1 do
  startstate
  begin
    down.count := 0; up.count := 0;
    undefine down.slot; undefine up.slot;
    resets_left := r;
    tag_c := 0; tag_e := 0;
    clear_row();
    clear_engine();
  end;
end;

-- -----------------------------------------------------------------------------
-- Central row and log
-- -----------------------------------------------------------------------------

rule "admit and start"
  cs = C_IDLE & down.count < DEPTH
==>
  clear_row();
  tag_c := (tag_c + 1) % NTAG;
  cs := C_START;
  push(down, make(START, tag_c, 0, 0, 0, false));
end;

rule "software abort"
  (cs = C_START | cs = C_LIVE) & !aborted & down.count < DEPTH
==>
  aborted := true;
  cs := C_ENDING;
  push(down, make(ABORT, tag_c, 0, 0, 0, false));
end;

rule "credit written"
  cred_owed = 1 & !link_lost & down.count < DEPTH
==>
  cred_owed := 0;
  push(down, make(MEM_CRED, tag_c, 0, 0, 0, false));
end;

-- The log takes a full slot whenever the ring has room
rule "log takes memory record"
  cs != C_IDLE & slot_words = WORDS
==>
  assert slot_index = written "memory records out of order";
  written := written + 1;
  slot_words := 0;
  if kept_valid & kept_index = slot_index then kept_valid := false; endif;
  if !link_lost then cred_owed := 1; endif;
end;

rule "log takes session record"
  cs = C_RECORD & slot_words != WORDS
  & ((counted & written = expected) | link_lost)
==>
  if !link_lost then
    assert slot_words = 0 "session record behind a partial result";
    assert cred_owed = 0 | written = expected "credit owed at the end";
  endif;
  assert !kept_valid | aborted | link_lost "unverified word after a clean end";
  clear_row();
end;

-- The up FIFO is drained in every cycle, stale tags dropped
rule "central receive"
  up.count > 0
==>
  alias m : up.slot[0] do
    if m.tag = tag_c & cs != C_IDLE & !link_lost then
      switch m.kind
      case READY:
        assert cs = C_START | cs = C_ENDING "READY not expected";
        if cs = C_START then cs := C_LIVE; endif;
      case REPAIR:
        assert cs != C_START "REPAIR before START was taken";
        kept_valid := true; kept_index := m.index;
      case MEM_RESULT:
        assert cs != C_START "MEM_RESULT before START was taken";
        assert slot_words < WORDS "result word into a full slot";
        if slot_words = 0 then
          assert m.word = 0 "result starts in mid-word";
          slot_index := m.index;
        else
          assert m.word = slot_words & m.index = slot_index "torn result";
        endif;
        slot_words := slot_words + 1;
      case RESULT:
        assert cs = C_LIVE | cs = C_ENDING "RESULT not expected";
      case DONE:
        assert cs = C_LIVE | cs = C_ENDING "DONE not expected";
        cs := C_RECORD; expected := m.count; counted := true;
      case ABORTED:
        if !m.no_effect then
          assert cs = C_ENDING "ABORTED not expected";
          cs := C_RECORD; expected := m.count; counted := true;
        else
          assert cs = C_RECORD | cs = C_ENDING | cs = C_START "no-effect ABORTED not expected";
        endif;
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

rule "engine receive"
  down.count > 0 & up.count < DEPTH
==>
  alias m : down.slot[0] do
    switch m.kind
    case START:
      assert es = E_IDLE | (es = E_DRAIN & sent = produced)
        "START with results still queued";
      clear_engine();
      es := E_ISO; tag_e := m.tag; credit := 1;
    case MEM_CRED:
      if m.tag = tag_e & es != E_IDLE then
        assert credit = 0 "second credit for one slot";
        credit := 1;
      endif;
    case ABORT:
      if m.tag = tag_e & (es = E_ISO | es = E_TEST) then
        es := E_DRAIN;
        push(up, make(ABORTED, tag_e, 0, 0, produced, false));
      else
        push(up, make(ABORTED, m.tag, 0, 0, 0, true));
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
  es := E_TEST;
  push(up, make(READY, tag_e, 0, 0, 0, false));
end;

rule "repair loaded"
  es = E_TEST & produced < NMEM & up.count < DEPTH
  & !repaired[produced]
==>
  repaired[produced] := true;
  push(up, make(REPAIR, tag_e, produced, 0, 0, false));
end;

rule "memory done"
  es = E_TEST & produced < NMEM
==>
  produced := produced + 1;
end;

rule "testing ends"
  es = E_TEST & produced = NMEM & up.count + 1 < DEPTH
==>
  es := E_DRAIN;
  push(up, make(RESULT, tag_e, 0, 0, 0, false));
  push(up, make(DONE, tag_e, 0, 0, produced, false));
end;

rule "send result word"
  es != E_IDLE & sent < produced & (word_e > 0 | credit = 1)
  & up.count < DEPTH
==>
  if word_e = 0 then credit := 0; endif;
  push(up, make(MEM_RESULT, tag_e, sent, word_e, 0, false));
  word_e := word_e + 1;
  if word_e = WORDS then
    word_e := 0;
    sent := sent + 1;
  endif;
end;

rule "engine drained"
  es = E_DRAIN & sent = produced
==>
  es := E_IDLE;
end;

-- -----------------------------------------------------------------------------
-- Link loss: an engine reset clears the engine and both FIFOs
-- -----------------------------------------------------------------------------

rule "link down"
  resets_left > 0
==>
  resets_left := 0;
  down.count := 0; up.count := 0;
  undefine down.slot; undefine up.slot;
  clear_engine();
  if cs = C_START | cs = C_LIVE | cs = C_ENDING | cs = C_RECORD then
    cs := C_RECORD;
    link_lost := true;
    cred_owed := 0;
    -- a partial result is dropped, a complete one is still written
    if slot_words != WORDS then slot_words := 0; endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

function in_link(f : fifo_t; k : kind_t) : boolean;
begin
  for i : 0 .. DEPTH - 1 do
    if i < f.count then
      if f.slot[i].kind = k then return true; endif;
    endif;
  end;
  return false;
end;

-- One token circulates per session: the engine's credit, a credit owed or on
-- its way down, or one result on its way up or in the slot
invariant "one result slot token per session"
  cs = C_IDLE | link_lost | es = E_IDLE
  | (credit + cred_owed + (in_link(down, MEM_CRED) ? 1 : 0)
     + ((slot_words > 0 | word_e > 0 | in_link(up, MEM_RESULT)) ? 1 : 0)) <= 1;

invariant "never more results written than produced"
  cs = C_IDLE | link_lost | written <= produced;
