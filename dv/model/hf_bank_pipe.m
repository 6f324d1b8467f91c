-- ----------------------------------------------------------------------------
-- hf_bank_pipe.m : one bank pipeline, cycle by cycle
-- ----------------------------------------------------------------------------

-- ============================================================================
-- Options
-- ============================================================================

-- The make fragment runs the settled rules with one kind of maintenance work
-- at a time, and replays each counterexample with one rule set back.
const
  HOLD_LIMIT        : 12;         -- host cycles held on a locked word
  AGE_LIMIT         : 8;          -- maintenance wait before the aged rank
  LOCK_AGE_LIMIT    : 16;         -- pass element cycles waiting on host beats
  CHAIN_GAP_LIMIT   : 2;          -- cycles a chain continuation waits
  RMW_GAP           : 4;          -- more when a held partial write to its word passed
  START_LIMIT       : 16;         -- cycles a repair-path first request waits
  HELD_FIRST        : true;       -- held beats rank below the owner, reads first
  READ_AT_CLOSE     : true;       -- a host read may pass in the owner's close cycle
  CHAIN_BEHIND_HELD : true;       -- a chain continuation waits for held beats
  CHAIN_TAKES_LOCK  : true;       -- a chain continuation never waits on host beats
  CHAIN_KEEPS_BANK  : true;       -- no other sequence opens before a pending continuation
  DIAG_ORDER        : true;       -- a bank's pairs and repairs start in the order they were found
  LATE_MULTI        : false;      -- an older entry may turn multi-fault after a younger pair starts
  REPAIR_AFTER_PAIR : true;       -- a repair waits while any pair of its bank runs
  PASS_ELEMENTS     : 1;
  PAIRS             : 0;
  CHAINS            : 0;
  SCRUB_SLOTS       : 1;
  HOST_READS        : 0;          -- reads in a run, 0 for a stream without end
  HOST_WRITES       : 1;          -- writes in a run

  PATTERN           : 4;          -- a value no host ever writes
  SPARE             : 2;          -- the spare row
  NO_WORD           : 2;          -- spare row free
  NO_SOURCE         : 3;
  MNT_MARCH         : 0;
  MNT_REMAP         : 1;
  MNT_SCRUB         : 2;

-- ============================================================================
-- Types
-- ============================================================================

type
  word_t     : 0..1;
  row_t      : 0..2;              -- 0..1 home, 2 the spare of the one entry
  value_t    : 0..4;
  map_t      : 0..2;
  mnt_t      : 0..2;
  age_t      : 0..AGE_LIMIT;
  lock_age_t : 0..LOCK_AGE_LIMIT;
  hold_t     : 0..HOLD_LIMIT;
  slot_t     : 0..11;
  gap_t      : 0..CHAIN_GAP_LIMIT + RMW_GAP;
  start_t    : 0..START_LIMIT;
  timer_t    : 0..5;

  kind_t : enum { PassElement, PairFirst, PairSecond, ScrubSlot, CopyBack, SpareTest, Migration };
  item_t : enum { ItemNone, ItemSingle, ItemPending, ItemRunning, ItemDone };
  scrub_phase_t : enum { ScrubWait, ScrubBack, ScrubVerify, ScrubClose };

  grant_t : enum {
    GNone, GOwner, GHeldRead, GHeldWrite, GChain, GBack, GRepair, GAged,
    GHostRead, GHostWrite, GMaint
  };

  pick_t : record
    what : grant_t;
    src  : mnt_t;
  end;

  -- first request of a sequence, one per maintenance source
  request_t : record
    valid     : boolean;
    kind      : kind_t;
    word      : word_t;
    found     : boolean;          -- the element lists the row at its close
    age       : age_t;
    lock_wait : lock_age_t;
    gap       : gap_t;            -- cycles waited as a chain continuation
    rmw_gap   : boolean;          -- a partial write to its word passed meanwhile
    start     : start_t;          -- cycles waited as a repair-path start
  end;

  host_beat_t : record
    valid   : boolean;
    word    : word_t;
    partial : boolean;
    value   : value_t;            -- full data, or the lane for a partial write
    held    : boolean;
    hold    : hold_t;
  end;

  rmw_t : record
    busy  : boolean;
    timer : timer_t;              -- cycles since its read passed L
    ue    : boolean;
    row   : row_t;
    value : value_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- array, fault table, CAM entry
  memory      : array [row_t] of value_t;
  soft        : array [row_t] of boolean;
  pair        : array [row_t] of boolean;    -- two hard cells
  listed      : array [row_t] of boolean;
  spare_word  : map_t;                       -- word in the spare, or NO_WORD

  -- open sequence and lock
  seq_open    : boolean;
  seq_src     : mnt_t;
  seq_kind    : kind_t;
  seq_word    : word_t;
  seq_slot    : slot_t;
  seq_found   : boolean;
  seq_write   : slot_t;                      -- remap write slot
  seq_by_last : boolean;                     -- remap write carries last
  seq_value   : value_t;                     -- base, or word read by the owner
  seq_soft    : boolean;
  seq_ue      : boolean;
  scrub_phase : scrub_phase_t;
  chain_src   : 0..3;                        -- source that ended last, or NO_SOURCE
  watch_armed : boolean;
  watch_word  : word_t;

  -- requesters
  mnt         : array [mnt_t] of request_t;
  round       : mnt_t;
  host_rd     : host_beat_t;
  host_wr     : host_beat_t;
  host_last_wr: boolean;
  rmw         : array [word_t] of rmw_t;

  -- remap chain shape, chosen at its start
  copy_write  : slot_t;
  copy_last   : boolean;
  move_write  : slot_t;
  move_last   : boolean;

  -- diagnosis entries of the bank
  pair_item   : item_t;                      -- the word that wants a pair
  chain_item  : item_t;                      -- the word whose repair is the chain
  chain_older : boolean;                     -- both taken, the chain's entry first

  -- work left in the run
  pass_left   : 0..1;
  pair_left   : 0..1;
  chain_left  : 0..1;
  scrub_left  : 0..1;
  soft_left   : 0..1;
  reads_left  : 0..3;
  writes_left : 0..3;

  -- ghosts
  last        : array [word_t] of value_t;
  seq_gap     : gap_t;                       -- cycles its continuation waited

-- ============================================================================
-- Array and lookup
-- ============================================================================

function lookup(w : word_t) : row_t;
begin
  if spare_word = w then return SPARE; endif;
  return w;
end;

function row_ue(r : row_t) : boolean;
begin
  return pair[r] & !listed[r];
end;

procedure write_row(r : row_t; v : value_t);
begin
  memory[r] := v;
  soft[r]   := false;
end;

-- A logical read outside its own lock must never see a pattern, and reads
-- the last write unless the word is flagged uncorrectable.
procedure check_read(w : word_t);
var r : row_t;
begin
  r := lookup(w);
  assert memory[r] != PATTERN "read of a test pattern";
  assert row_ue(r) | memory[r] = last[w] "read of stale data";
end;

procedure host_write_seen(w : word_t);
begin
  if watch_armed & watch_word = w then
    watch_armed := false;
    undefine watch_word;
  endif;
end;

-- ============================================================================
-- Diagnosis order
-- ============================================================================

-- A pair is not picked while the bank runs a repair or an older entry has a
-- multi-fault repair pending.
function pair_held() : boolean;
begin
  if !DIAG_ORDER then return false; endif;
  if chain_item = ItemRunning then return true; endif;
  if chain_item = ItemPending then return chain_older; endif;
  return false;
end;

-- A repair is not dispatched while an older entry wants or runs a pair, or
-- while any pair of the bank runs.
function repair_held() : boolean;
begin
  if !DIAG_ORDER then return false; endif;
  if REPAIR_AFTER_PAIR & pair_item = ItemRunning then return true; endif;
  if pair_item = ItemPending | pair_item = ItemRunning then return !chain_older; endif;
  return false;
end;

-- ============================================================================
-- Sequences
-- ============================================================================

function is_element(k : kind_t) : boolean;
begin
  return k = PassElement | k = PairFirst | k = PairSecond;
end;

function kind_locks(k : kind_t) : boolean;
begin
  return k != ScrubSlot & k != SpareTest;
end;

function kind_logical(k : kind_t) : boolean;
begin
  return k != SpareTest;
end;

function kind_repair(k : kind_t) : boolean;
begin
  return k = PairFirst | k = CopyBack;
end;

function kind_chain(k : kind_t) : boolean;
begin
  return k = PairSecond | k = SpareTest | k = Migration;
end;

function lock_held() : boolean;
begin
  return seq_open & kind_locks(seq_kind);
end;

-- The owner pulses its close input in this cycle and makes no access.
function closing() : boolean;
begin
  if !seq_open then return false; endif;
  switch seq_kind
    case PassElement, PairFirst, PairSecond:
      return seq_slot = 11;
    case CopyBack, Migration:
      return !seq_by_last & seq_slot = 11;
    case ScrubSlot:
      return scrub_phase = ScrubClose;
    else
      return false;
  endswitch;
end;

function owner_access() : boolean;
begin
  if !seq_open then return false; endif;
  switch seq_kind
    case PassElement, PairFirst, PairSecond:
      return seq_slot >= 2 & seq_slot <= 9;
    case CopyBack, Migration:
      return seq_slot = seq_write;
    case SpareTest:
      return seq_slot >= 1 & seq_slot <= 7;
    case ScrubSlot:
      return scrub_phase = ScrubBack | scrub_phase = ScrubVerify;
  endswitch;
end;

function owner_ok() : boolean;
begin
  if !owner_access() then return false; endif;
  if seq_kind = ScrubSlot & scrub_phase = ScrubBack then
    return !rmw[seq_word].busy;
  endif;
  return true;
end;

-- Another source's lock refuses a host beat. A read may use the word in the
-- owner's close cycle, a write may not.
function lock_refuses(w : word_t; is_read : boolean) : boolean;
begin
  if !(lock_held() & seq_word = w) then return false; endif;
  return !(READ_AT_CLOSE & is_read & closing());
end;

function held_waits() : boolean;
begin
  return (host_rd.valid & host_rd.held) | (host_wr.valid & host_wr.held);
end;

function host_offers(w : word_t) : boolean;
begin
  return (host_rd.valid & host_rd.word = w) | (host_wr.valid & host_wr.word = w);
end;

-- ============================================================================
-- Eligibility
-- ============================================================================

function host_read_ok() : boolean;
begin
  return host_rd.valid & !lock_refuses(host_rd.word, true) & !rmw[host_rd.word].busy;
end;

function host_write_ok() : boolean;
begin
  return host_wr.valid & !lock_refuses(host_wr.word, false) & !rmw[host_wr.word].busy;
end;

function back_ready() : boolean;
begin
  return exists w : word_t do rmw[w].busy & !rmw[w].ue & rmw[w].timer >= 4 endexists;
end;

function back_word() : word_t;
begin
  if rmw[0].busy & !rmw[0].ue & rmw[0].timer >= 4 then return 0; endif;
  return 1;
end;

-- The continuation of the source whose sequence ended last, while no other
-- sequence has opened since.
function is_continuation(m : mnt_t) : boolean;
begin
  if !(mnt[m].valid & kind_chain(mnt[m].kind)) then return false; endif;
  return chain_src = m | (closing() & seq_src = m);
end;

function continuation_pending() : boolean;
begin
  return exists m : mnt_t do is_continuation(m) endexists;
end;

function waits_host(m : mnt_t) : boolean;
var k : kind_t;
begin
  k := mnt[m].kind;
  if !kind_locks(k) | kind_repair(k) then return false; endif;
  if kind_chain(k) & CHAIN_TAKES_LOCK then return false; endif;
  return true;
end;

function mnt_ok(m : mnt_t) : boolean;
var k : kind_t;
    w : word_t;
begin
  if !mnt[m].valid then return false; endif;
  k := mnt[m].kind;

  -- one sequence at a time, a continuation may take its owner's close cycle
  if seq_open then
    if !(is_continuation(m) & closing() & seq_src = m) then return false; endif;
  endif;
  if CHAIN_KEEPS_BANK & continuation_pending() & !is_continuation(m) then return false; endif;

  -- no sequence opens while a held beat waits
  if held_waits() & (CHAIN_BEHIND_HELD | !is_continuation(m)) then return false; endif;

  if kind_logical(k) then
    w := mnt[m].word;
    if lock_held() & seq_word = w & seq_src != m then return false; endif;
    if rmw[w].busy then return false; endif;
  endif;
  if waits_host(m) & host_offers(w) & mnt[m].lock_wait < LOCK_AGE_LIMIT then return false; endif;
  return true;
end;

-- ============================================================================
-- Arbitration
-- ============================================================================

function pick(w : grant_t; m : mnt_t) : pick_t;
var p : pick_t;
begin
  p.what := w;
  p.src  := m;
  return p;
end;

function round_pick(w : grant_t; aged_only : boolean) : pick_t;
var m : mnt_t;
    p : pick_t;
begin
  undefine p;
  p.what := GNone;
  for i : 0..2 do
    m := (round + i) % 3;
    if p.what = GNone & mnt_ok(m) & (!aged_only | mnt[m].age >= AGE_LIMIT) then
      p := pick(w, m);
    endif;
  endfor;
  return p;
end;

function grant() : pick_t;
var p : pick_t;
begin
  -- 1, the owner's step
  if owner_ok() then return pick(GOwner, seq_src); endif;

  -- 2, held beats, the read first
  if HELD_FIRST then
    if host_read_ok() & host_rd.held then return pick(GHeldRead, 0); endif;
    if host_write_ok() & host_wr.held then return pick(GHeldWrite, 0); endif;
  endif;

  -- 3, chain continuation
  for m : mnt_t do
    if is_continuation(m) & mnt_ok(m) then return pick(GChain, m); endif;
  endfor;

  -- 4, read-modify-write write-back
  if back_ready() then return pick(GBack, 0); endif;

  -- 5, repair-path starts
  for m : mnt_t do
    if mnt_ok(m) & kind_repair(mnt[m].kind) then return pick(GRepair, m); endif;
  endfor;

  -- 6, aged maintenance
  p := round_pick(GAged, true);
  if p.what != GNone then return p; endif;

  -- 7, host beats, alternating
  if host_read_ok() & host_write_ok() then
    if host_last_wr then return pick(GHostRead, 0); endif;
    return pick(GHostWrite, 0);
  endif;
  if host_read_ok() then return pick(GHostRead, 0); endif;
  if host_write_ok() then return pick(GHostWrite, 0); endif;

  -- 8, other maintenance
  return round_pick(GMaint, false);
end;

-- ============================================================================
-- Sequence steps
-- ============================================================================

procedure raise_request(m : mnt_t; k : kind_t; w : word_t; f : boolean);
begin
  mnt[m].valid     := true;
  mnt[m].kind      := k;
  mnt[m].word      := w;
  mnt[m].found     := f;
  mnt[m].age       := 0;
  mnt[m].lock_wait := 0;
  mnt[m].gap       := 0;
  mnt[m].rmw_gap   := false;
  mnt[m].start     := 0;
end;

procedure clear_request(m : mnt_t);
begin
  undefine mnt[m];
  mnt[m].valid := false;
end;

-- The next sequence of a chain is offered from the close cycle, or from the
-- cycle after the last access.
procedure offer_next(m : mnt_t; k : kind_t);
begin
  switch k
    case PairFirst:
      raise_request(m, PairSecond, seq_word, true);
    case CopyBack:
      raise_request(m, SpareTest, 0, false);
      undefine mnt[m].word;
    case SpareTest:
      raise_request(m, Migration, 0, false);
  endswitch;
end;

procedure end_seq();
var k : kind_t;
begin
  k := seq_kind;
  if is_element(k) then
    if seq_found & pair[lookup(seq_word)] then listed[lookup(seq_word)] := true; endif;
  endif;
  if k = PairSecond then
    pair_item := ItemDone;
    undefine chain_older;
  endif;
  chain_src := seq_src;
  seq_open  := false;
  undefine seq_src;
  undefine seq_kind;
  undefine seq_word;
  undefine seq_slot;
  undefine seq_found;
  undefine seq_write;
  undefine seq_by_last;
  undefine seq_value;
  undefine seq_soft;
  undefine seq_ue;
  undefine scrub_phase;
  undefine seq_gap;
end;

procedure open_seq(m : mnt_t);
var k : kind_t;
    w : word_t;
    r : row_t;
begin
  k := mnt[m].kind;
  if kind_chain(k) then
    assert chain_src = m "a chain continued after another sequence";
    seq_gap := mnt[m].gap;
  endif;
  seq_open  := true;
  seq_src   := m;
  seq_kind  := k;
  seq_slot  := 0;
  chain_src := NO_SOURCE;
  if kind_logical(k) then
    w := mnt[m].word;
    r := lookup(w);
    seq_word := w;
    if kind_locks(k) then host_write_seen(w); endif;
    assert memory[r] != PATTERN "read of a test pattern";
    seq_value := memory[r];
    seq_soft  := soft[r];
    seq_ue    := row_ue(r);
  endif;
  switch k
    case PassElement, PairFirst, PairSecond:
      seq_found := mnt[m].found;
    case ScrubSlot:
      check_read(w);
      watch_armed := true;
      watch_word  := w;
      scrub_phase := ScrubWait;
    case CopyBack:
      seq_write   := copy_write;
      seq_by_last := copy_last;
      undefine copy_write;
      undefine copy_last;
    case Migration:
      seq_write   := move_write;
      seq_by_last := move_last;
      undefine move_write;
      undefine move_last;
    case SpareTest:
      assert spare_word = NO_WORD "spare test on a mapped spare";
      memory[SPARE] := PATTERN;
  endswitch;
  clear_request(m);
end;

procedure owner_step();
var m : mnt_t;
    k : kind_t;
    w : word_t;
    ends : boolean;
begin
  m := seq_src;
  k := seq_kind;
  ends := false;
  switch k

    case PassElement, PairFirst, PairSecond:
      w := seq_word;
      if seq_slot = 2 then
        memory[lookup(w)] := PATTERN;
      elsif seq_slot = 8 then
        assert seq_value = last[w] "element restored stale data";
        memory[lookup(w)] := seq_value;
        soft[lookup(w)]   := seq_ue & seq_soft;
      endif;

    case CopyBack:
      w := seq_word;
      assert seq_value = last[w] "copy-back of stale data";
      write_row(w, seq_value);
      spare_word := NO_WORD;
      ends := seq_by_last;

    case Migration:
      w := seq_word;
      if !seq_ue then
        assert seq_value = last[w] "migration of stale data";
        write_row(SPARE, seq_value);
        spare_word := w;
        listed[w]  := false;
      endif;
      chain_item := ItemDone;
      undefine chain_older;
      ends := seq_by_last;

    case SpareTest:
      ends := seq_slot = 7;

    case ScrubSlot:
      w := seq_word;
      if scrub_phase = ScrubBack then
        if watch_armed & watch_word = w then
          assert seq_slot = 4 "a held scrub write-back was performed";
          assert seq_value = last[w] "scrub write-back over a newer host write";
          write_row(lookup(w), seq_value);
        endif;
        watch_armed := false;
        undefine watch_word;
        if seq_slot = 4 then
          scrub_phase := ScrubVerify;
        else
          scrub_phase := ScrubClose;
        endif;
      else
        assert !rmw[w].busy "scrub verify read blocked";
        check_read(w);
        ends := true;
      endif;
  endswitch;
  if ends then
    end_seq();
    offer_next(m, k);
  endif;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

procedure host_read_pass();
begin
  check_read(host_rd.word);
  host_last_wr := false;
  undefine host_rd;
  host_rd.valid := false;
end;

procedure host_write_pass();
var w : word_t;
    r : row_t;
begin
  w := host_wr.word;
  r := lookup(w);
  host_last_wr := true;
  host_write_seen(w);
  if host_wr.partial then
    check_read(w);
    rmw[w].busy  := true;
    rmw[w].timer := 0;
    rmw[w].ue    := row_ue(r);
    rmw[w].row   := r;
    rmw[w].value := (memory[r] / 2) * 2 + host_wr.value;
  else
    write_row(r, host_wr.value);
    last[w] := host_wr.value;
  endif;
  undefine host_wr;
  host_wr.valid := false;
end;

procedure write_back();
var w : word_t;
begin
  w := back_word();
  assert rmw[w].row = lookup(w) "mapping changed under an in-flight write";
  assert rmw[w].value / 2 = last[w] / 2 "partial write merged stale data";
  write_row(rmw[w].row, rmw[w].value);
  last[w] := rmw[w].value;
  host_write_seen(w);
  undefine rmw[w];
  rmw[w].busy := false;
end;

procedure clock();
var g          : pick_t;
    rd_refused : boolean;
    wr_refused : boolean;
    rd_passed  : boolean;
    wr_passed  : boolean;
    took_lock  : boolean;
    owner_lock : boolean;
    owner_word : word_t;
    waiting    : array [mnt_t] of boolean;
    beat_on    : array [mnt_t] of boolean;
    wr_partial : boolean;
    wr_word    : word_t;
begin
  g := grant();
  for m : mnt_t do
    waiting[m] := mnt[m].valid;
    beat_on[m] := mnt[m].valid & kind_logical(mnt[m].kind);
    if beat_on[m] then beat_on[m] := host_offers(mnt[m].word); endif;
  endfor;

  -- lock state seen by the host this cycle
  rd_refused := host_rd.valid & lock_refuses(host_rd.word, true);
  wr_refused := host_wr.valid & lock_refuses(host_wr.word, false);
  owner_lock := lock_held();
  if owner_lock then owner_word := seq_word; endif;

  if closing() then end_seq(); endif;

  rd_passed  := false;
  wr_passed  := false;
  wr_partial := false;
  took_lock := false;
  switch g.what
    case GOwner:
      owner_step();
    case GHeldRead, GHostRead:
      rd_passed := true;
      host_read_pass();
    case GHeldWrite, GHostWrite:
      assert !(owner_lock & owner_word = host_wr.word) "host write under another owner's lock";
      wr_passed  := true;
      wr_partial := host_wr.partial;
      wr_word    := host_wr.word;
      host_write_pass();
    case GBack:
      assert !(owner_lock & owner_word = back_word()) "write-back under another owner's lock";
      write_back();
    case GChain, GRepair, GAged, GMaint:
      if g.what != GChain then round := (g.src + 1) % 3; endif;
      open_seq(g.src);
      took_lock := kind_locks(seq_kind);
  endswitch;

  -- A beat is held from the first cycle a lock refuses it, or from the cycle
  -- a lock is taken on its word while it is offered.
  if host_rd.valid & !rd_passed then
    if !host_rd.held & (rd_refused | (took_lock & seq_word = host_rd.word)) then
      host_rd.held := true;
      host_rd.hold := 0;
    endif;
    if host_rd.held then
      assert host_rd.hold < HOLD_LIMIT "host read held on a locked word";
      host_rd.hold := host_rd.hold + 1;
    endif;
  endif;
  if host_wr.valid & !wr_passed then
    if !host_wr.held & (wr_refused | (took_lock & seq_word = host_wr.word)) then
      host_wr.held := true;
      host_wr.hold := 0;
    endif;
    if host_wr.held then
      assert host_wr.hold < HOLD_LIMIT "host write held on a locked word";
      host_wr.hold := host_wr.hold + 1;
    endif;
  endif;

  -- waiting maintenance requests, from the cycle after they were raised
  for m : mnt_t do
    if waiting[m] & mnt[m].valid then
      if mnt[m].age < AGE_LIMIT then mnt[m].age := mnt[m].age + 1; endif;
      if waits_host(m) & beat_on[m] & mnt[m].lock_wait < LOCK_AGE_LIMIT then
        mnt[m].lock_wait := mnt[m].lock_wait + 1;
      endif;
      if kind_repair(mnt[m].kind) then
        assert mnt[m].start < START_LIMIT "repair start waited too long";
        mnt[m].start := mnt[m].start + 1;
      endif;
      if is_continuation(m) then
        if wr_partial & kind_logical(mnt[m].kind) then
          if mnt[m].word = wr_word then mnt[m].rmw_gap := true; endif;
        endif;
        if mnt[m].rmw_gap then
          assert mnt[m].gap < CHAIN_GAP_LIMIT + RMW_GAP "chain gap exceeded";
        else
          assert mnt[m].gap < CHAIN_GAP_LIMIT "chain gap exceeded";
        endif;
        mnt[m].gap := mnt[m].gap + 1;
      endif;
    endif;
  endfor;

  -- in-flight writes
  for w : word_t do
    if rmw[w].busy then
      if rmw[w].ue & rmw[w].timer = 4 then
        undefine rmw[w];
        rmw[w].busy := false;
      elsif rmw[w].timer < 4 then
        rmw[w].timer := rmw[w].timer + 1;
      endif;
    endif;
  endfor;

  -- sequence slots
  if seq_open then
    assert seq_slot < 11 "sequence longer than twelve cycles";
    seq_slot := seq_slot + 1;
    if seq_kind = ScrubSlot & seq_slot = 4 then
      if seq_soft & !seq_ue then
        scrub_phase := ScrubBack;
      else
        scrub_phase := ScrubClose;
      endif;
    endif;
    if closing() then offer_next(seq_src, seq_kind); endif;
  endif;
end;

-- ============================================================================
-- Rules
-- ============================================================================

-- Requests raised before a clock edge are seen together by that edge.
ruleset w : word_t do
  rule "host offers a read"
    !host_rd.valid & (HOST_READS = 0 | reads_left > 0)
  ==>
  begin
    if HOST_READS > 0 then reads_left := reads_left - 1; endif;
    host_rd.valid := true;
    host_rd.word  := w;
    host_rd.held  := false;
  end;
endruleset;

-- A full write flips bit 1 and a partial write bit 0 of the last value, so
-- that stale data always differs from the last write.
ruleset w : word_t do
  rule "host offers a full write"
    !host_wr.valid & writes_left > 0
  ==>
  begin
    writes_left := writes_left - 1;
    host_wr.valid   := true;
    host_wr.word    := w;
    host_wr.partial := false;
    host_wr.value   := (last[w] + 2) % 4;
    host_wr.held    := false;
  end;

  rule "host offers a partial write"
    !host_wr.valid & writes_left > 0
  ==>
  begin
    writes_left := writes_left - 1;
    host_wr.valid   := true;
    host_wr.word    := w;
    host_wr.partial := true;
    host_wr.value   := 1 - last[w] % 2;
    host_wr.held    := false;
  end;
endruleset;

-- Diagnosis takes the two findings in either order, and the one taken
-- first is the older entry.
rule "diagnosis takes a word that wants a pair"
  pair_left > 0
==>
begin
  pair_left := 0;
  pair_item := ItemPending;
  if chain_item != ItemNone & chain_item != ItemDone then chain_older := true; endif;
end;

-- A single-fault entry holds no pair, so a younger pair may start ahead of
-- it. It keeps its age when a later report proves a second bit.
ruleset multi : boolean do
  rule "diagnosis takes a word for a repair chain"
    chain_left > 0 & (multi | LATE_MULTI)
  ==>
  begin
    chain_left := 0;
    if multi then chain_item := ItemPending; else chain_item := ItemSingle; endif;
    if pair_item = ItemPending | pair_item = ItemRunning then chain_older := false; endif;
  end;
endruleset;

rule "a single-fault entry turns multi-fault"
  chain_item = ItemSingle
==>
begin
  chain_item := ItemPending;
end;

-- Whether an element lists the row matters only for a row with two cells.
ruleset w : word_t; f : boolean do
  rule "March offers a pass element"
    (!f | pair[lookup(w)]) & !mnt[MNT_MARCH].valid & !(seq_open & seq_src = MNT_MARCH) & pass_left > 0
  ==>
  begin
    pass_left := 0;
    raise_request(MNT_MARCH, PassElement, w, f);
  end;

  -- A pair parks a pass element whose first access has not passed L.
  rule "diagnosis asks for a pair"
    (!f | pair[lookup(w)]) & pair_item = ItemPending & !pair_held()
    & !(seq_open & seq_src = MNT_MARCH)
    & (!mnt[MNT_MARCH].valid | mnt[MNT_MARCH].kind = PassElement)
  ==>
  begin
    pair_item := ItemRunning;
    if mnt[MNT_MARCH].valid then pass_left := 1; endif;
    raise_request(MNT_MARCH, PairFirst, w, f);
  end;
endruleset;

ruleset w : word_t do
  rule "scrub asks for a slot"
    !mnt[MNT_SCRUB].valid & !(seq_open & seq_src = MNT_SCRUB) & scrub_left > 0
  ==>
  begin
    scrub_left := 0;
    raise_request(MNT_SCRUB, ScrubSlot, w, false);
  end;

  rule "a soft error flips a bit"
    soft_left > 0 & !pair[lookup(w)]
  ==>
  begin
    soft[lookup(w)] := true;
    soft_left := 0;
  end;
endruleset;

-- Each remap sequence makes its write by slot 4 or 10 and ends with it or
-- with a close at slot 11, the extremes of the port contract.
ruleset cw : 0..1; cl : boolean; mw : 0..1; ml : boolean do
  rule "remap starts a repair chain"
    chain_item = ItemPending & !repair_held()
  ==>
  begin
    chain_item := ItemRunning;
    copy_write := 4 + 6 * cw;
    copy_last  := cl;
    move_write := 4 + 6 * mw;
    move_last  := ml;
    raise_request(MNT_REMAP, CopyBack, 1, false);
  end;
endruleset;

rule "clock"
  true
==>
begin
  clock();
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "bank after reset"
begin
  for r : row_t do
    memory[r] := 0;
    soft[r]   := false;
    pair[r]   := false;
    listed[r] := false;
  endfor;
  spare_word := NO_WORD;

  -- A chain moves word 1 home from the spare and word 0, listed with two
  -- hard cells, into it. A pair runs on word 0 with its two cells unlisted.
  if CHAINS > 0 then
    spare_word := 1;
    pair[0]    := true;
    listed[0]  := true;
    memory[1]  := PATTERN;
  elsif PAIRS > 0 then
    pair[0] := true;
  endif;

  seq_open := false;
  undefine seq_src;
  undefine seq_kind;
  undefine seq_word;
  undefine seq_slot;
  undefine seq_found;
  undefine seq_write;
  undefine seq_by_last;
  undefine seq_value;
  undefine seq_soft;
  undefine seq_ue;
  undefine scrub_phase;
  undefine seq_gap;
  chain_src := NO_SOURCE;
  watch_armed := false;
  undefine watch_word;

  for m : mnt_t do
    undefine mnt[m];
    mnt[m].valid := false;
  endfor;
  round := 0;
  undefine host_rd;
  host_rd.valid := false;
  undefine host_wr;
  host_wr.valid := false;
  host_last_wr := false;
  for w : word_t do
    undefine rmw[w];
    rmw[w].busy := false;
    last[w] := 0;
  endfor;
  undefine copy_write;
  undefine copy_last;
  undefine move_write;
  undefine move_last;

  pair_item   := ItemNone;
  chain_item  := ItemNone;
  undefine chain_older;

  pass_left   := PASS_ELEMENTS;
  pair_left   := PAIRS;
  chain_left  := CHAINS;
  scrub_left  := SCRUB_SLOTS;
  soft_left   := 1;
  reads_left  := HOST_READS;
  writes_left := HOST_WRITES;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "array holds the last write"
  forall w : word_t do
    (seq_open & is_element(seq_kind) & seq_word = w) | memory[lookup(w)] = last[w]
  endforall;

invariant "no lock while a partial write is in flight"
  lock_held() -> !rmw[seq_word].busy;

liveness "the bank drains"
  !seq_open & !host_rd.valid & !host_wr.valid
  & forall m : mnt_t do !mnt[m].valid endforall
  & forall w : word_t do !rmw[w].busy endforall;

-- ============================================================================
-- Cover points
-- ============================================================================

-- Each is hit in every run that holds the work it needs, so that the
-- properties above are not met by a model that never reaches the case.
cover "a held read waits for the owner's close"
  closing() & host_rd.valid & host_rd.held & lock_held() & host_rd.word = seq_word;

cover "a held partial write waits with a held read"
  HOST_WRITES = 0 | (host_rd.valid & host_rd.held & host_wr.valid & host_wr.held & host_wr.partial);

cover "a held beat waits the whole hold limit"
  HOST_WRITES = 0
  | (host_rd.valid & host_rd.held & host_rd.hold = HOLD_LIMIT)
  | (host_wr.valid & host_wr.held & host_wr.hold = HOLD_LIMIT);

cover "a pass element's lock count runs out"
  PASS_ELEMENTS = 0 | HOST_READS > 0
  | (mnt[MNT_MARCH].valid & mnt[MNT_MARCH].kind = PassElement
     & mnt[MNT_MARCH].lock_wait = LOCK_AGE_LIMIT);

cover "a scrub write-back is dropped"
  SCRUB_SLOTS = 0 | HOST_WRITES = 0
  | (seq_open & seq_kind = ScrubSlot & scrub_phase = ScrubBack & !watch_armed);

cover "a scrub write-back waits on a partial write"
  SCRUB_SLOTS = 0 | HOST_WRITES = 0
  | (seq_open & seq_kind = ScrubSlot & scrub_phase = ScrubBack & seq_slot > 4);

cover "a chain continuation opens without a gap"
  PAIRS + CHAINS = 0 | (seq_open & kind_chain(seq_kind) & seq_slot = 1 & seq_gap = 0);

cover "a chain continuation waits the whole gap limit"
  PAIRS + CHAINS = 0 | (seq_open & kind_chain(seq_kind) & seq_gap = CHAIN_GAP_LIMIT);

cover "a chain continuation waits for a held partial write"
  PAIRS = 0 | HOST_WRITES = 0
  | (seq_open & kind_chain(seq_kind) & seq_gap = CHAIN_GAP_LIMIT + RMW_GAP);

cover "a pair lists its word at element 1"
  PAIRS = 0 | (seq_open & seq_kind = PairSecond & seq_slot = 11 & !listed[0]);

cover "the chain leaves word 0 in the spare"
  CHAINS = 0 | spare_word = 0;

cover "a repair chain follows a pair"
  PAIRS = 0 | CHAINS = 0 | (pair_item = ItemDone & chain_item = ItemRunning);

cover "a pair follows a repair chain"
  PAIRS = 0 | CHAINS = 0 | (chain_item = ItemDone & pair_item = ItemRunning);
