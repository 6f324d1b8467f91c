-- ----------------------------------------------------------------------------
-- hf_bank_pipe.m : one bank pipeline, cycle by cycle
-- ----------------------------------------------------------------------------

-- ============================================================================
-- Options
-- ============================================================================

const
  HOLD_LIMIT   : 12;              -- host cycles on a locked word
  AGE_LIMIT    : 8;               -- maintenance wait before priority 3
  HOST_FIRST   : true;            -- a waiting host beat passes before a new lock
  HELD_FIRST   : true;            -- a beat released from a lock ranks second, reads first
  HOST_BEATS   : 2;               -- host beats in one run

-- ============================================================================
-- Types
-- ============================================================================

type
  word_t   : 0..1;
  row_t    : 0..2;                -- 0..1 home, 2 the spare of the one entry
  value_t  : 0..3;
  age_t    : 0..AGE_LIMIT;
  hold_t   : 0..HOLD_LIMIT;
  slot_t   : 0..11;

  source_t : enum { HostRead, HostWrite, RmwBack, March, Remap, Scrub };

  stage_t : record
    valid : boolean;
    src   : source_t;
    word  : word_t;
    value : value_t;
    soft  : boolean;
    ue    : boolean;
  end;

  host_beat_t : record
    valid   : boolean;
    word    : word_t;
    partial : boolean;
    value   : value_t;            -- full data, or the lane for a partial write
    held    : boolean;            -- waited on a lock
    hold    : hold_t;             -- cycles since the lock first held it
  end;

  rmw_t : record
    busy  : boolean;
    ready : boolean;              -- merged word waits for its write-back
    lane  : 0..1;
    value : value_t;
  end;

  scrub_state_t : enum { ScrubIdle, ScrubWantRead, ScrubWaitRead, ScrubWantBack, ScrubWantVerify, ScrubWaitVerify };
  march_state_t : enum { MarchIdle, MarchWant, MarchRun };
  remap_state_t : enum { RemapIdle, RemapWant, RemapRun, RemapDone };

-- ============================================================================
-- State
-- ============================================================================

var
  -- array, CAM, fault table
  memory      : array [row_t] of value_t;
  soft        : array [row_t] of boolean;
  pair        : array [row_t] of boolean;    -- two hard cells
  listed      : array [row_t] of boolean;
  mapped      : boolean;                     -- the entry holds word 0

  -- pipeline after L
  stage_a     : stage_t;
  stage_s     : stage_t;
  stage_c     : stage_t;

  -- ownership
  lock_held   : boolean;
  lock_word   : word_t;
  lock_owner  : source_t;
  rmw         : array [word_t] of rmw_t;
  watch_armed : boolean;
  watch_word  : word_t;

  -- requesters
  host_rd     : host_beat_t;
  host_wr     : host_beat_t;
  host_turn   : source_t;                    -- host port served last
  scrub_state : scrub_state_t;
  scrub_word  : word_t;
  scrub_value : value_t;
  scrub_age   : age_t;
  march_state : march_state_t;
  march_word  : word_t;
  march_slot  : slot_t;
  march_age   : age_t;
  remap_state : remap_state_t;
  remap_slot  : slot_t;
  remap_value : value_t;
  remap_ue    : boolean;
  round       : source_t;                    -- round robin between March and scrub

  -- ghosts
  last        : array [word_t] of value_t;
  soft_left   : 0..1;
  march_left  : 0..1;
  host_left   : 0..HOST_BEATS;
  scrub_left  : 0..1;

-- ============================================================================
-- Functions
-- ============================================================================

function lookup(w : word_t) : row_t;
begin
  if w = 0 & mapped then return 2; endif;
  return w;
end;

function locked_for(s : source_t; w : word_t) : boolean;
begin
  return lock_held & lock_word = w & lock_owner != s;
end;

function blocked(s : source_t; w : word_t) : boolean;
begin
  return locked_for(s, w) | rmw[w].busy;
end;

function seq_open() : boolean;
begin
  return march_state = MarchRun | remap_state = RemapRun;
end;

function host_waiting_on(w : word_t) : boolean;
begin
  return (host_rd.valid & host_rd.word = w) | (host_wr.valid & host_wr.word = w);
end;

function may_lock(w : word_t) : boolean;
begin
  if lock_held | seq_open() | rmw[w].busy then return false; endif;
  if HOST_FIRST & host_waiting_on(w) then return false; endif;
  return true;
end;

function clear_stage() : stage_t;
var t : stage_t;
begin
  undefine t;
  t.valid := false;
  return t;
end;

-- A read captures the macro word in L and carries its decode down the pipe.
function read_stage(s : source_t; w : word_t) : stage_t;
var t : stage_t;
    r : row_t;
begin
  r := lookup(w);
  undefine t;
  t.valid := true;
  t.src   := s;
  t.word  := w;
  t.ue    := pair[r] & !listed[r];
  t.soft  := soft[r];
  t.value := memory[r];
  return t;
end;

procedure write_word(w : word_t; v : value_t);
var r : row_t;
begin
  r := lookup(w);
  memory[r] := v;
  soft[r]   := false;
end;

procedure host_write_seen(w : word_t);
begin
  if watch_armed & watch_word = w then
    watch_armed := false;
    undefine watch_word;
  endif;
end;

procedure take_lock(s : source_t; w : word_t);
begin
  lock_held  := true;
  lock_word  := w;
  lock_owner := s;
  host_write_seen(w);
end;

procedure drop_lock();
begin
  lock_held := false;
  undefine lock_word;
  undefine lock_owner;
end;

function march_step() : boolean;
begin
  return march_state = MarchRun & march_slot >= 2 & march_slot != 10;
end;

function remap_step() : boolean;
begin
  return remap_state = RemapRun & remap_slot >= 4;
end;

function back_ready() : boolean;
begin
  return exists w : word_t do rmw[w].ready endexists;
end;

function back_word() : word_t;
begin
  if rmw[0].ready then return 0; endif;
  return 1;
end;

-- ============================================================================
-- Arbitration
-- ============================================================================

function host_can(s : source_t) : boolean;
begin
  if s = HostRead then
    return host_rd.valid & !blocked(HostRead, host_rd.word);
  endif;
  return host_wr.valid & !blocked(HostWrite, host_wr.word);
end;

function scrub_can() : boolean;
begin
  switch scrub_state
    case ScrubWantRead, ScrubWantBack, ScrubWantVerify:
      return !blocked(Scrub, scrub_word);
    else
      return false;
  endswitch;
end;

function march_can() : boolean;
begin
  return march_state = MarchWant & may_lock(march_word);
end;

function remap_can() : boolean;
begin
  return remap_state = RemapWant & may_lock(0);
end;

function grant() : source_t;
begin
  -- priority 1 and 2
  if march_step() then return March; endif;
  if remap_step() then return Remap; endif;
  -- A held partial write that went first would make a held read wait for
  -- its write-back as well, so the held read goes first.
  if HELD_FIRST then
    if host_can(HostRead) & host_rd.held then return HostRead; endif;
    if host_can(HostWrite) & host_wr.held then return HostWrite; endif;
  endif;
  if back_ready() then return RmwBack; endif;

  -- priority 3
  if remap_can() then return Remap; endif;
  if march_can() & march_age >= AGE_LIMIT then return March; endif;
  if scrub_can() & scrub_age >= AGE_LIMIT then return Scrub; endif;

  -- priority 4, alternating
  if host_can(HostRead) & host_can(HostWrite) then
    if host_turn = HostRead then return HostWrite; endif;
    return HostRead;
  endif;
  if host_can(HostRead) then return HostRead; endif;
  if host_can(HostWrite) then return HostWrite; endif;

  -- priority 5, round robin
  if march_can() & scrub_can() then
    if round = March then return Scrub; endif;
    return March;
  endif;
  if march_can() then return March; endif;
  if scrub_can() then return Scrub; endif;
  return RmwBack;
end;

function anyone() : boolean;
begin
  return march_step() | remap_step() | back_ready() | remap_can() | march_can()
         | scrub_can() | host_can(HostRead) | host_can(HostWrite);
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

procedure stage_l(var entry : stage_t);
var g : source_t;
    w : word_t;
begin
  entry := clear_stage();
  if !anyone() then return; endif;
  g := grant();
  switch g

    -- Reads whose data no owner keeps leave no entry, since the array
    -- invariant already checks the word they read in L.
    case HostRead:
      host_turn := HostRead;
      undefine host_rd;
      host_rd.valid := false;

    case HostWrite:
      w := host_wr.word;
      host_turn := HostWrite;
      host_write_seen(w);
      if host_wr.partial then
        entry := read_stage(HostWrite, w);
        rmw[w].busy  := true;
        rmw[w].ready := false;
        rmw[w].lane  := host_wr.value;
      else
        write_word(w, host_wr.value);
        last[w] := host_wr.value;
      endif;
      undefine host_wr;
      host_wr.valid := false;

    case RmwBack:
      w := back_word();
      assert rmw[w].value / 2 = last[w] / 2 "partial write merged stale data";
      write_word(w, rmw[w].value);
      last[w] := rmw[w].value;
      host_write_seen(w);
      undefine rmw[w];
      rmw[w].busy  := false;
      rmw[w].ready := false;

    case March:
      if march_state = MarchWant then
        round := March;
        undefine march_age;
        take_lock(March, march_word);
        march_state := MarchRun;
        march_slot  := 0;
      elsif march_slot = 11 then
        -- The element restores the base, so only the fault table changes.
        if pair[lookup(march_word)] then listed[lookup(march_word)] := true; endif;
        drop_lock();
        march_state := MarchIdle;
        undefine march_word;
        undefine march_slot;
      endif;

    case Remap:
      if remap_state = RemapWant then
        take_lock(Remap, 0);
        entry := read_stage(Remap, 0);
        remap_state := RemapRun;
        remap_slot  := 0;
      elsif remap_slot = 4 then
        if !remap_ue then
          memory[2] := remap_value;
          soft[2]   := false;
          mapped    := true;
        endif;
      else
        if !remap_ue then listed[0] := false; endif;
        drop_lock();
        remap_state := RemapDone;
        undefine remap_slot;
        undefine remap_value;
        undefine remap_ue;
      endif;

    case Scrub:
      round := Scrub;
      undefine scrub_age;
      switch scrub_state
        case ScrubWantRead:
          entry := read_stage(Scrub, scrub_word);
          watch_armed := true;
          watch_word  := scrub_word;
          scrub_state := ScrubWaitRead;
        case ScrubWantBack:
          if watch_armed & watch_word = scrub_word then
            write_word(scrub_word, scrub_value);
            scrub_state := ScrubWantVerify;
            scrub_age   := 0;
          else
            scrub_state := ScrubIdle;
            undefine scrub_word;
          endif;
          watch_armed := false;
          undefine watch_word;
          undefine scrub_value;
        case ScrubWantVerify:
          entry := read_stage(Scrub, scrub_word);
          scrub_state := ScrubWaitVerify;
      endswitch;
  endswitch;
end;

procedure stage_c_result();
var t : stage_t;
begin
  t := stage_c;
  if !t.valid then return; endif;
  switch t.src


    case HostWrite:
      if t.ue then
        undefine rmw[t.word];
        rmw[t.word].busy  := false;
        rmw[t.word].ready := false;
      else
        rmw[t.word].ready := true;
        rmw[t.word].value := (t.value / 2) * 2 + rmw[t.word].lane;
      endif;

    case Scrub:
      if scrub_state = ScrubWaitRead then
        if t.soft & !t.ue then
          scrub_state := ScrubWantBack;
          scrub_value := t.value;
          scrub_age   := 0;
        else
          scrub_state := ScrubIdle;
          undefine scrub_word;
        endif;
      elsif scrub_state = ScrubWaitVerify then
        scrub_state := ScrubIdle;
        undefine scrub_word;
      else
        error "scrub: unexpected result";
      endif;

    case Remap:
      if remap_state != RemapRun then error "remap: unexpected result"; endif;
      remap_value := t.value;
      remap_ue    := t.ue;

    else
      error "result from a source that never reads";
  endswitch;
end;

procedure clock();
var entry : stage_t;
begin
  stage_l(entry);
  stage_c_result();

  stage_c := stage_s;
  stage_s := stage_a;
  stage_a := entry;

  -- sequence slots
  if march_state = MarchRun then
    march_slot := march_slot + 1;
  endif;
  if remap_state = RemapRun then
    remap_slot := remap_slot + 1;
  endif;

  -- ages and host waits
  if march_state = MarchWant & march_age < AGE_LIMIT then march_age := march_age + 1; endif;
  if (scrub_state = ScrubWantRead | scrub_state = ScrubWantBack | scrub_state = ScrubWantVerify)
     & scrub_age < AGE_LIMIT then
    scrub_age := scrub_age + 1;
  endif;
  if host_rd.valid then
    if !host_rd.held & locked_for(HostRead, host_rd.word) then
      host_rd.held := true;
      host_rd.hold := 0;
    endif;
    if host_rd.held then
      assert host_rd.hold < HOLD_LIMIT "host read held on a locked word";
      host_rd.hold := host_rd.hold + 1;
    endif;
  endif;
  if host_wr.valid then
    if !host_wr.held & locked_for(HostWrite, host_wr.word) then
      host_wr.held := true;
      host_wr.hold := 0;
    endif;
    if host_wr.held then
      assert host_wr.hold < HOLD_LIMIT "host write held on a locked word";
      host_wr.hold := host_wr.hold + 1;
    endif;
  endif;
end;

-- ============================================================================
-- Rules
-- ============================================================================

-- Requests raised before a clock edge are seen together by that edge.
ruleset w : word_t do
  rule "host offers a read"
    !host_rd.valid & host_left > 0
  ==>
  begin
    host_left := host_left - 1;
    host_rd.valid := true;
    host_rd.word  := w;
    host_rd.held  := false;
  end;
endruleset;

-- Full writes set bit 1 and partial writes bit 0, which is enough to see a
-- merge of stale data.
ruleset w : word_t; h : 0..1 do
  rule "host offers a full write"
    !host_wr.valid & host_left > 0
  ==>
  begin
    host_left := host_left - 1;
    host_wr.valid   := true;
    host_wr.word    := w;
    host_wr.partial := false;
    host_wr.value   := 2 * h;
    host_wr.held    := false;
  end;
endruleset;

ruleset w : word_t; d : 0..1 do
  rule "host offers a partial write"
    !host_wr.valid & host_left > 0
  ==>
  begin
    host_left := host_left - 1;
    host_wr.valid   := true;
    host_wr.word    := w;
    host_wr.partial := true;
    host_wr.value   := d;
    host_wr.held    := false;
  end;
endruleset;

ruleset w : word_t do
  rule "scrub asks for a slot"
    scrub_state = ScrubIdle & scrub_left > 0
  ==>
  begin
    scrub_left  := 0;
    scrub_state := ScrubWantRead;
    scrub_word  := w;
    scrub_age   := 0;
  end;

  rule "March asks for an element"
    march_state = MarchIdle & march_left > 0
  ==>
  begin
    march_left  := 0;
    march_state := MarchWant;
    march_word  := w;
    march_age   := 0;
  end;

  rule "a soft error flips a bit"
    soft_left > 0
  ==>
  begin
    soft[lookup(w)] := true;
    soft_left := 0;
  end;
endruleset;

rule "remap asks to migrate word 0"
  remap_state = RemapIdle
==>
begin
  remap_state := RemapWant;
end;

rule "clock"
  true
==>
begin
  clock();
end;

-- ============================================================================
-- Start state
-- ============================================================================

ruleset faulty : boolean do
  startstate "bank after reset"
  begin
    for r : row_t do
      memory[r] := 0;
      soft[r]   := false;
      pair[r]   := faulty & r = 0;
      listed[r] := false;
    endfor;
    mapped := false;
    stage_a := clear_stage();
    stage_s := clear_stage();
    stage_c := clear_stage();
    lock_held := false;
    undefine lock_word;
    undefine lock_owner;
    for w : word_t do
      undefine rmw[w];
      rmw[w].busy  := false;
      rmw[w].ready := false;
      last[w] := 0;
    endfor;
    watch_armed := false;
    undefine watch_word;
    undefine host_rd;
    host_rd.valid := false;
    undefine host_wr;
    host_wr.valid := false;
    host_turn := HostRead;
    scrub_state := ScrubIdle;
    undefine scrub_word;
    undefine scrub_value;
    undefine scrub_age;
    march_state := MarchIdle;
    undefine march_word;
    undefine march_slot;
    undefine march_age;
    remap_state := RemapIdle;
    undefine remap_slot;
    undefine remap_value;
    undefine remap_ue;
    round := March;
    soft_left  := 1;
    march_left := 1;
    host_left  := HOST_BEATS;
    scrub_left := 1;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "array holds the last write"
  forall w : word_t do
    (lock_held & lock_word = w & lock_owner = March) | memory[lookup(w)] = last[w]
  endforall;

invariant "no lock while a partial write is in flight"
  lock_held -> !rmw[lock_word].busy;

invariant "one sequence at a time"
  !(march_state = MarchRun & remap_state = RemapRun);

invariant "sequences stay within twelve cycles"
  (march_state = MarchRun -> march_slot <= 11) & (remap_state = RemapRun -> remap_slot <= 11);

invariant "the spare is written only under the lock"
  remap_state = RemapRun -> (lock_held & lock_owner = Remap & lock_word = 0);
