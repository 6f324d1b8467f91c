-- ----------------------------------------------------------------------------
-- hf_ownership.m : word ownership between host, scrub, March and remap
-- ----------------------------------------------------------------------------

-- ============================================================================
-- Options
-- ============================================================================

-- The four rules below are the ones the specification settled. The make
-- fragment also runs the model with each of them off to replay its
-- counterexample.
const
  MIGRATE_UE_RULE      : 2;      -- 0 copy raw, 1 element first, 2 never copy raw
  CANCEL_KEEPS_UE      : true;   -- an uncorrectable spare is never copied back
  REHOME_PROVEN_ONLY   : true;   -- re-home only for hard bits found in the spare
  RESTORE_CORRECTED    : true;   -- a correctable base is restored corrected
  SOFT_FLIPS           : 1;

-- ============================================================================
-- Types
-- ============================================================================

type
  word_t    : 0..1;                 -- logical rows
  entry_t   : 0..1;                 -- CAM entries, entry e owns spare row 2 + e
  row_t     : 0..3;                 -- physical rows, 0..1 home, 2..3 spare
  value_t   : 0..3;                 -- data bit k is stored on cell k
  cell_t    : 0..1;                 -- cells that can turn hard faulty
  bit_t     : 0..2;                 -- cells 0 and 1, and bit 2 for soft flips
  count_t   : 0..3;
  pointer_t : -1..2;

  fault_t   : enum { Good, Stuck1, NoRise };
  status_t  : enum { Clean, Corrected, Pair, Uncorrectable, Miscorrect };
  rank_t    : enum { Lost, Recoverable, Readable };
  state_t   : enum { Free, Valid, Retired };
  class_t   : enum { Single, Multi };
  need_t    : enum { NoNeed, NeedSingle, NeedMulti };
  source_t  : enum { Host, Scrub, March, Remap };

  -- A codeword is the encoding of val with the bits in err inverted.
  code_t : record
    val : value_t;
    err : array [bit_t] of boolean;
  end;

  cell_row_t : record
    code : code_t;
    cell : array [cell_t] of fault_t;
  end;

  entry_rec_t : record
    state  : state_t;
    word   : word_t;                -- valid only
    class  : class_t;               -- valid only
    tested : boolean;               -- free only
  end;

  kind_t : enum {
    HostRead, HostWrite, HostRmwRead, HostRmwWrite,
    ScrubRead, ScrubWrite, ScrubVerify,
    MarchOpen, MarchTest,
    RowTest, RepairOpen, RepairWrite, CopyBack, RepairClose
  };

  request_t : record
    kind  : kind_t;
    word  : word_t;
    row   : row_t;
    entry : entry_t;
    code  : code_t;
    value : value_t;
  end;

  response_t : record
    kind   : kind_t;
    status : status_t;
    code   : code_t;                -- raw word as read
    fixed  : code_t;                -- corrected word, or raw when uncorrectable
    fails  : count_t;
    done   : boolean;
    value  : value_t;
  end;

  host_state_t   : enum { HostIdle, HostBusy, HostMerge };
  scrub_state_t  : enum { ScrubIdle, ScrubFirst, ScrubBack, ScrubCheck };
  march_state_t  : enum { MarchIdle, MarchFirst, MarchRest };
  remap_state_t  : enum {
    RemapIdle, RemapTest, RemapOpen, RemapWrite, RemapAbort,
    CancelTest, CancelOpen, CancelWrite, CancelKeep
  };

-- ============================================================================
-- State
-- ============================================================================

var
  -- array, fault table, CAM
  memory      : array [row_t] of cell_row_t;
  listed      : array [row_t] of boolean;
  cam         : array [entry_t] of entry_rec_t;
  rc2f        : pointer_t;
  rc1f        : pointer_t;

  -- bank ownership
  lock_held   : boolean;
  lock_word   : word_t;
  lock_owner  : source_t;
  rmw_busy    : boolean;
  rmw_word    : word_t;
  watch_armed : boolean;
  watch_word  : word_t;

  -- channels
  req_valid   : array [source_t] of boolean;
  req         : array [source_t] of request_t;

  -- host
  host_state  : host_state_t;
  host_word   : word_t;
  host_value  : value_t;

  -- scrub slot
  scrub_state : scrub_state_t;
  scrub_word  : word_t;

  -- March element
  march_state : march_state_t;
  march_word  : word_t;
  march_ue    : boolean;

  -- repair sequencer
  remap_state : remap_state_t;
  remap_word  : word_t;
  remap_entry : entry_t;
  remap_class : class_t;
  remap_ue    : boolean;

  -- diagnosis
  need        : array [word_t] of need_t;

  -- ghosts
  active      : array [word_t] of boolean;
  last        : array [word_t] of value_t;
  soft_left   : 0..SOFT_FLIPS;
  march_rank  : rank_t;
  march_hit   : boolean;
  remap_rank  : rank_t;
  remap_hit   : boolean;

-- ============================================================================
-- Array and code
-- ============================================================================

function data_bit(v : value_t; k : cell_t) : boolean;
begin
  return ((v >> k) & 1) = 1;
end;

function error_count(c : code_t) : count_t;
var n : count_t;
begin
  n := 0;
  for b : bit_t do
    if c.err[b] then n := n + 1; endif;
  endfor;
  return n;
end;

function decode(r : row_t) : status_t;
var n : count_t;
begin
  n := error_count(memory[r].code);
  if n = 0 then return Clean; endif;
  if n = 1 then return Corrected; endif;
  if n = 2 then
    if listed[r] & memory[r].code.err[0] & memory[r].code.err[1] then
      return Pair;
    endif;
    return Uncorrectable;
  endif;
  -- Three errors can alias a single-bit syndrome, so the worst case is taken.
  return Miscorrect;
end;

function usable(s : status_t) : boolean;
begin
  return s = Clean | s = Corrected | s = Pair;
end;

function clean_code(v : value_t) : code_t;
var c : code_t;
begin
  c.val := v;
  for b : bit_t do c.err[b] := false; endfor;
  return c;
end;

function inverted(c : code_t) : code_t;
var d : code_t;
begin
  d.val := c.val;
  for b : bit_t do d.err[b] := !c.err[b]; endfor;
  return d;
end;

function read_fixed(r : row_t) : code_t;
begin
  if usable(decode(r)) then return clean_code(memory[r].code.val); endif;
  return memory[r].code;
end;

procedure store(r : row_t; c : code_t);
var wanted, before, after : array [cell_t] of boolean;
begin
  for k : cell_t do
    before[k] := data_bit(memory[r].code.val, k) != memory[r].code.err[k];
    wanted[k] := data_bit(c.val, k) != c.err[k];
    switch memory[r].cell[k]
      case Good:   after[k] := wanted[k];
      case Stuck1: after[k] := true;
      case NoRise: after[k] := wanted[k] & before[k];
    endswitch;
  endfor;
  memory[r].code.val := c.val;
  memory[r].code.err[2] := c.err[2];
  for k : cell_t do
    memory[r].code.err[k] := after[k] != data_bit(c.val, k);
  endfor;
end;

-- cells that fail an eight-access pattern test, which writes every cell both ways
function row_test(r : row_t) : count_t;
var n : count_t;
begin
  n := 0;
  for k : cell_t do
    if memory[r].cell[k] != Good then n := n + 1; endif;
  endfor;
  return n;
end;

-- ============================================================================
-- Remap lookup and CAM
-- ============================================================================

function mapped(w : word_t) : boolean;
begin
  return exists e : entry_t do cam[e].state = Valid & cam[e].word = w endexists;
end;

function entry_of(w : word_t) : entry_t;
begin
  for e : entry_t do
    if cam[e].state = Valid then
      if cam[e].word = w then return e; endif;
    endif;
  endfor;
  error "entry_of on an unmapped word";
end;

function lookup(w : word_t) : row_t;
begin
  if mapped(w) then return 2 + entry_of(w); endif;
  return w;
end;

function full() : boolean;
begin
  return rc2f > rc1f;
end;

procedure skip_retired();
begin
  while rc2f <= rc1f & cam[rc2f].state = Retired do rc2f := rc2f + 1; endwhile;
  while rc1f >= rc2f & cam[rc1f].state = Retired do rc1f := rc1f - 1; endwhile;
end;

procedure retire(e : entry_t);
begin
  assert row_test(2 + e) > 0 "spare without a faulty cell retired";
  cam[e].state := Retired;
  undefine cam[e].word;
  undefine cam[e].class;
  undefine cam[e].tested;
  skip_retired();
end;

-- A row out of service keeps no data, so its contents are reset to one value.
procedure park(r : row_t);
begin
  store(r, clean_code(0));
end;

procedure free_entry(e : entry_t);
begin
  cam[e].state := Free;
  undefine cam[e].word;
  undefine cam[e].class;
  cam[e].tested := false;
end;

-- ============================================================================
-- Data ranks
-- ============================================================================

-- A word is recoverable when its errors sit only on its own faulty cells,
-- which an element can find and the fault table can then correct.
function rank(w : word_t) : rank_t;
var r : row_t;
    own : boolean;
begin
  r := lookup(w);
  if memory[r].code.val != last[w] then return Lost; endif;
  if usable(decode(r)) then return Readable; endif;
  own := !memory[r].code.err[2];
  for k : cell_t do
    if memory[r].code.err[k] & memory[r].cell[k] = Good then own := false; endif;
  endfor;
  if own then return Recoverable; endif;
  return Lost;
end;

function rank_order(k : rank_t) : 0..2;
begin
  switch k
    case Lost:        return 0;
    case Recoverable: return 1;
    else              return 2;
  endswitch;
end;

procedure check_rank(w : word_t; before : rank_t; disturbed : boolean);
begin
  if !disturbed then
    assert rank_order(rank(w)) >= rank_order(before) "maintenance degraded a word";
  endif;
end;

-- ============================================================================
-- Diagnosis
-- ============================================================================

procedure raise_need(w : word_t; n : need_t);
begin
  if n = NeedMulti | need[w] = NoNeed then need[w] := n; endif;
end;

-- An unlisted uncorrectable word waits for an element, which lists a found
-- pair or proves a spare faulty before anything is copied.
procedure report_uncorrectable(w : word_t);
begin
  if mapped(w) then
    if !REHOME_PROVEN_ONLY then raise_need(w, NeedMulti); endif;
  elsif MIGRATE_UE_RULE = 0 | listed[lookup(w)] then
    raise_need(w, NeedMulti);
  endif;
end;

procedure report_march(w : word_t; fails : count_t; first_ue : boolean);
begin
  if fails >= 2 then
    raise_need(w, NeedMulti);
  elsif fails = 1 then
    raise_need(w, NeedSingle);
  endif;
  if MIGRATE_UE_RULE < 2 & !mapped(w) & first_ue then raise_need(w, NeedMulti); endif;
end;

-- ============================================================================
-- Bank ownership
-- ============================================================================

procedure disturb();
begin
  if !isundefined(march_hit) then march_hit := true; endif;
  if !isundefined(remap_hit) then remap_hit := true; endif;
end;

function logical_kind(k : kind_t) : boolean;
begin
  return k != RowTest;
end;

function opens_lock(k : kind_t) : boolean;
begin
  return k = MarchOpen | k = RepairOpen;
end;

function admits(s : source_t; k : kind_t; w : word_t) : boolean;
begin
  if !logical_kind(k) then return true; endif;
  if lock_held & lock_word = w & lock_owner != s then return false; endif;
  if rmw_busy & rmw_word = w & k != HostRmwWrite then return false; endif;
  if opens_lock(k) & lock_held then return false; endif;
  return true;
end;

function admissible(s : source_t) : boolean;
begin
  if !logical_kind(req[s].kind) then return true; endif;
  return admits(s, req[s].kind, req[s].word);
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

procedure send(s : source_t; k : kind_t; w : word_t);
begin
  undefine req[s];
  req[s].kind := k;
  req[s].word := w;
  req_valid[s] := true;
end;

-- ============================================================================
-- Host
-- ============================================================================

procedure host_receive(a : response_t);
begin
  if host_state = HostBusy & a.kind = HostRmwRead & usable(a.status) then
    host_state := HostMerge;
    host_value := a.value;
  elsif host_state = HostBusy then
    host_state := HostIdle;
    undefine host_word;
    undefine host_value;
  else
    error "host: unexpected response";
  endif;
end;

-- ============================================================================
-- Scrub slot
-- ============================================================================

procedure scrub_receive(a : response_t);
begin
  if scrub_state = ScrubFirst & a.kind = ScrubRead then
    if a.status = Corrected | a.status = Pair then
      scrub_state := ScrubBack;
      send(Scrub, ScrubWrite, scrub_word);
      req[Scrub].code := a.fixed;
    else
      -- The watch only gates this slot's write-back, and the next slot arms
      -- it again, so it is dropped here to keep idle states equal.
      watch_armed := false;
      undefine watch_word;
      if a.status = Uncorrectable then report_uncorrectable(scrub_word); endif;
      scrub_state := ScrubIdle;
      undefine scrub_word;
    endif;
  elsif scrub_state = ScrubBack & a.kind = ScrubWrite then
    if a.done then
      scrub_state := ScrubCheck;
      send(Scrub, ScrubVerify, scrub_word);
    else
      scrub_state := ScrubIdle;
      undefine scrub_word;
    endif;
  elsif scrub_state = ScrubCheck & a.kind = ScrubVerify then
    -- A soft flip between write-back and verify, or a migration that moved
    -- the word, also reads as a recurring error. A spare is therefore
    -- proven faulty only by an element.
    if a.status = Corrected then
      if !(REHOME_PROVEN_ONLY & mapped(scrub_word)) then
        raise_need(scrub_word, NeedSingle);
      endif;
    elsif a.status = Uncorrectable then
      report_uncorrectable(scrub_word);
    endif;
    scrub_state := ScrubIdle;
    undefine scrub_word;
  else
    error "scrub: unexpected response";
  endif;
end;

-- ============================================================================
-- March element
-- ============================================================================

procedure march_receive(a : response_t);
begin
  if march_state = MarchFirst & a.kind = MarchOpen then
    march_ue    := !usable(a.status);
    march_state := MarchRest;
    send(March, MarchTest, march_word);
    if RESTORE_CORRECTED & usable(a.status) then
      req[March].code := a.fixed;
    else
      req[March].code := a.code;
    endif;
  elsif march_state = MarchRest & a.kind = MarchTest then
    report_march(march_word, a.fails, march_ue);
    march_state := MarchIdle;
    undefine march_word;
    undefine march_ue;
  else
    error "March: unexpected response";
  endif;
end;

-- ============================================================================
-- Repair sequencer
-- ============================================================================

function victim(w : word_t) : pointer_t;
begin
  for e : entry_t do
    if e > rc1f & cam[e].state = Valid then
      if cam[e].class = Single & cam[e].word != w then return e; endif;
    endif;
  endfor;
  return -1;
end;

function repair_ready(w : word_t) : boolean;
begin
  if need[w] = NoNeed then return false; endif;
  if full() then return true; endif;
  if need[w] = NeedMulti then return cam[rc2f].tested; endif;
  return cam[rc1f].tested;
end;

procedure remap_done();
begin
  remap_state := RemapIdle;
  undefine remap_word;
  undefine remap_entry;
  undefine remap_class;
  undefine remap_ue;
  undefine remap_rank;
  undefine remap_hit;
end;

procedure join_multi(e : entry_t);
begin
  cam[e].class := Multi;
  rc1f := e;
  rc2f := e + 1;
end;

procedure remap_receive(a : response_t);
begin
  switch remap_state

    case RemapTest:
      if a.kind != RowTest then error "remap: unexpected response"; endif;
      if a.fails > 0 then
        retire(remap_entry);
      else
        cam[remap_entry].tested := true;
      endif;
      remap_done();

    case RemapOpen:
      if a.kind != RepairOpen then error "remap: unexpected response"; endif;
      -- A raw copy into a spare whose cell failed after its test reads as
      -- three errors, so an uncorrectable word stays where it is, flagged.
      if MIGRATE_UE_RULE = 2 & !usable(a.status) then
        remap_state := RemapAbort;
        send(Remap, RepairClose, remap_word);
      else
        remap_state := RemapWrite;
        send(Remap, RepairWrite, remap_word);
        req[Remap].entry := remap_entry;
        req[Remap].code  := a.fixed;
      endif;

    case RemapAbort:
      if a.kind != RepairClose then error "remap: unexpected response"; endif;
      need[remap_word] := NoNeed;
      remap_done();

    case RemapWrite:
      if a.kind != RepairWrite then error "remap: unexpected response"; endif;
      need[remap_word] := NoNeed;
      remap_done();

    case CancelTest:
      if a.kind != RowTest then error "remap: unexpected response"; endif;
      if a.fails >= 2 then
        join_multi(remap_entry);
        remap_done();
      else
        remap_state := CancelOpen;
        send(Remap, RepairOpen, remap_word);
      endif;

    case CancelOpen:
      if a.kind != RepairOpen then error "remap: unexpected response"; endif;
      remap_ue := !usable(a.status);
      if CANCEL_KEEPS_UE & remap_ue then
        remap_state := CancelKeep;
        send(Remap, RepairClose, remap_word);
      else
        remap_state := CancelWrite;
        send(Remap, CopyBack, remap_word);
        req[Remap].entry := remap_entry;
        req[Remap].code  := a.fixed;
      endif;

    case CancelWrite:
      if a.kind != CopyBack then error "remap: unexpected response"; endif;
      remap_done();

    case CancelKeep:
      if a.kind != RepairClose then error "remap: unexpected response"; endif;
      join_multi(remap_entry);
      remap_done();

    else
      error "remap: unexpected response";
  endswitch;
end;

-- ============================================================================
-- Bank service
-- ============================================================================

procedure serve(s : source_t);
var q    : request_t;
    a    : response_t;
    r    : row_t;
    fail : array [cell_t] of boolean;
begin
  q := req[s];
  undefine a;
  a.kind := q.kind;
  if logical_kind(q.kind) then r := lookup(q.word); else r := q.row; endif;

  switch q.kind

    -- host
    case HostRead:
      a.status := decode(r);
      if a.status = Uncorrectable then report_uncorrectable(q.word); endif;
    case HostWrite:
      store(r, clean_code(q.value));
      last[q.word] := q.value;
      host_write_seen(q.word);
    case HostRmwRead:
      a.status := decode(r);
      host_write_seen(q.word);
      if usable(a.status) then
        rmw_busy := true;
        rmw_word := q.word;
        a.value  := (memory[r].code.val / 2) * 2 + q.value;
      elsif a.status = Uncorrectable then
        report_uncorrectable(q.word);
      endif;
    case HostRmwWrite:
      store(r, clean_code(q.value));
      last[q.word] := q.value;
      rmw_busy := false;
      undefine rmw_word;
      host_write_seen(q.word);

    -- scrub slot
    case ScrubRead:
      a.status := decode(r);
      a.fixed  := read_fixed(r);
      watch_armed := true;
      watch_word  := q.word;
    case ScrubWrite:
      a.done := watch_armed & watch_word = q.word;
      if a.done then store(r, q.code); endif;
      if watch_armed then
        watch_armed := false;
        undefine watch_word;
      endif;
    case ScrubVerify:
      a.status := decode(r);

    -- March element
    case MarchOpen:
      take_lock(s, q.word);
      march_rank := rank(q.word);
      march_hit  := false;
      a.status := decode(r);
      a.code   := memory[r].code;
      a.fixed  := read_fixed(r);
    -- One step here writes the inverted base and then the base, each with a
    -- read. With independent cells this finds every stuck and transition
    -- cell, as the two masked elements of the design do.
    case MarchTest:
      store(r, inverted(q.code));
      for k : cell_t do
        fail[k] := memory[r].code.err[k] = q.code.err[k];
      endfor;
      store(r, q.code);
      a.fails := 0;
      for k : cell_t do
        if fail[k] | memory[r].code.err[k] != q.code.err[k] then a.fails := a.fails + 1; endif;
      endfor;
      if a.fails >= 2 then listed[r] := true; endif;
      drop_lock();
      check_rank(q.word, march_rank, march_hit);
      undefine march_rank;
      undefine march_hit;

    -- repair sequencer
    case RowTest:
      a.fails := row_test(r);
      store(r, clean_code(0));
    case RepairOpen:
      take_lock(s, q.word);
      remap_rank := rank(q.word);
      remap_hit  := false;
      a.status := decode(r);
      a.fixed  := read_fixed(r);
    -- The write, the entry update, the fault-table clear and the release
    -- are one step here, since only the owner can reach the word meanwhile.
    case RepairWrite:
      store(2 + q.entry, q.code);
      listed[r] := false;
      park(r);
      if mapped(q.word) then retire(entry_of(q.word)); endif;
      cam[q.entry].state  := Valid;
      cam[q.entry].word   := q.word;
      cam[q.entry].class  := remap_class;
      undefine cam[q.entry].tested;
      if remap_class = Multi then
        rc2f := q.entry + 1;
      else
        rc1f := q.entry - 1;
      endif;
      skip_retired();
      drop_lock();
      check_rank(q.word, remap_rank, remap_hit);
      undefine remap_rank;
    case CopyBack:
      store(q.word, q.code);
      listed[2 + q.entry] := false;
      park(2 + q.entry);
      free_entry(q.entry);
      rc1f := q.entry;
      skip_retired();
      drop_lock();
      check_rank(q.word, remap_rank, remap_hit);
      undefine remap_rank;
    case RepairClose:
      drop_lock();
      check_rank(q.word, remap_rank, remap_hit);
      undefine remap_rank;

  endswitch;

  req_valid[s] := false;
  undefine req[s];
  switch s
    case Host:  host_receive(a);
    case Scrub: scrub_receive(a);
    case March: march_receive(a);
    case Remap: remap_receive(a);
  endswitch;
end;


-- ============================================================================
-- Rules
-- ============================================================================

-- A source whose request can pass at once is served in the same step,
-- since nothing else can observe a request that has not yet waited.
procedure issue(s : source_t);
begin
  if admissible(s) then serve(s); endif;
end;

-- The host, the scrub and the March offer the first request of a sequence
-- only when the bank can take it. Such a request changes nothing while it
-- waits, so offering it later reaches the same states, and its wait would
-- only repeat every state of the sequence that blocks it. The owner of a
-- lock is checked to move on instead (invariant "a lock owner can always
-- move").

ruleset w : word_t; v : value_t do
  rule "host writes a full word"
    active[w] & admits(Host, HostWrite, w) & host_state = HostIdle
  ==>
  begin
    host_state := HostBusy;
    host_word  := w;
    send(Host, HostWrite, w);
    req[Host].value := v;
    issue(Host);
  end;
endruleset;

ruleset w : word_t; d : 0..1 do
  rule "host starts a partial write"
    active[w] & admits(Host, HostRmwRead, w) & host_state = HostIdle
  ==>
  begin
    host_state := HostBusy;
    host_word  := w;
    send(Host, HostRmwRead, w);
    req[Host].value := d;
    issue(Host);
  end;
endruleset;

ruleset w : word_t do
  rule "host reads"
    active[w] & admits(Host, HostRead, w) & host_state = HostIdle
  ==>
  begin
    host_state := HostBusy;
    host_word  := w;
    send(Host, HostRead, w);
    issue(Host);
  end;
endruleset;

rule "host writes back the merged word"
  host_state = HostMerge
==>
begin
  host_state := HostBusy;
  send(Host, HostRmwWrite, host_word);
  req[Host].value := host_value;
  issue(Host);
end;

ruleset w : word_t do
  rule "scrub starts a slot"
    active[w] & admits(Scrub, ScrubRead, w) & scrub_state = ScrubIdle
  ==>
  begin
    scrub_state := ScrubFirst;
    scrub_word  := w;
    send(Scrub, ScrubRead, w);
    issue(Scrub);
  end;

  rule "March opens an element"
    active[w] & admits(March, MarchOpen, w) & march_state = MarchIdle
  ==>
  begin
    march_state := MarchFirst;
    march_word  := w;
    send(March, MarchOpen, w);
    issue(March);
  end;

  rule "remap starts a repair"
    remap_state = RemapIdle & repair_ready(w)
  ==>
  var c : class_t;
      e : pointer_t;
  begin
    if need[w] = NeedMulti then c := Multi; else c := Single; endif;
    if full() then
      e := victim(w);
      if c = Single | e < 0 then
        need[w] := NoNeed;
      else
        remap_state := CancelTest;
        remap_word  := cam[e].word;
        remap_entry := e;
        undefine req[Remap];
        req[Remap].kind := RowTest;
        req[Remap].row  := cam[e].word;
        req_valid[Remap] := true;
        serve(Remap);
      endif;
    else
      if c = Multi then e := rc2f; else e := rc1f; endif;
      remap_state := RemapOpen;
      remap_word  := w;
      remap_entry := e;
      remap_class := c;
      send(Remap, RepairOpen, w);
      issue(Remap);
    endif;
  end;
endruleset;

-- A background test reads no word and writes only its free spare, so it
-- commutes with every step but a repair start. It is therefore tried only
-- while a repair need waits, which keeps every order that a start can see.
ruleset e : entry_t do
  rule "remap tests a free spare"
    remap_state = RemapIdle & cam[e].state = Free & !cam[e].tested
    & exists w : word_t do need[w] != NoNeed endexists
  ==>
  begin
    remap_state := RemapTest;
    remap_entry := e;
    undefine req[Remap];
    req[Remap].kind := RowTest;
    req[Remap].row  := 2 + e;
    req_valid[Remap] := true;
    serve(Remap);
  end;
endruleset;

ruleset s : source_t do
  rule "bank serves a waiting request"
    req_valid[s] & admissible(s)
  ==>
  begin
    serve(s);
  end;
endruleset;

ruleset w : word_t do
  rule "a soft error flips a bit"
    active[w] & soft_left > 0 & row_test(lookup(w)) < 2
  ==>
  var r : row_t;
  begin
    r := lookup(w);
    memory[r].code.err[2] := !memory[r].code.err[2];
    soft_left := soft_left - 1;
    disturb();
  end;
endruleset;
-- ============================================================================
-- Start states
-- ============================================================================

procedure clear_all();
begin
  for r : row_t do
    memory[r].code := clean_code(3);
    for k : cell_t do memory[r].cell[k] := Good; endfor;
    listed[r] := false;
  endfor;
  for e : entry_t do
    cam[e].state := Free;
    undefine cam[e].word;
    undefine cam[e].class;
    cam[e].tested := e = 1;
  endfor;
  rc2f := 0;
  rc1f := 1;
  lock_held := false;
  undefine lock_word;
  undefine lock_owner;
  rmw_busy := false;
  undefine rmw_word;
  watch_armed := false;
  undefine watch_word;
  for s : source_t do
    req_valid[s] := false;
    undefine req[s];
  endfor;
  host_state := HostIdle;
  undefine host_word;
  undefine host_value;
  scrub_state := ScrubIdle;
  undefine scrub_word;
  march_state := MarchIdle;
  undefine march_word;
  undefine march_ue;
  undefine march_rank;
  undefine march_hit;
  remap_state := RemapIdle;
  undefine remap_word;
  undefine remap_entry;
  undefine remap_class;
  undefine remap_ue;
  undefine remap_rank;
  undefine remap_hit;
  for w : word_t do
    need[w]    := NoNeed;
    last[w]    := 3;
    active[w]  := true;
  endfor;
  soft_left  := SOFT_FLIPS;
end;

-- Latent cells are in place before the first access. Every cell starts at
-- one, so a cell that cannot rise still shows as a transition fault. Spare 1
-- starts out tested, so a latent cell there is one that failed after its test.
procedure place(r : row_t; k : cell_t; f : fault_t);
begin
  if f != Good & memory[r].cell[k] = Good then
    memory[r].cell[k] := f;
    if f = Stuck1 then
      memory[r].code.err[k] := !data_bit(memory[r].code.val, k);
    endif;
  endif;
end;

-- Word 1 stays idle and fault free here. The full-CAM start covers two
-- active words.
ruleset r1 : row_t; k1 : cell_t; f1 : fault_t; r2 : row_t; k2 : cell_t; f2 : fault_t do
  startstate "fresh bank"
  begin
    clear_all();
    active[1] := false;
    if r1 != 1 then place(r1, k1, f1); endif;
    if r2 != 1 then place(r2, k2, f2); endif;
  end;
endruleset;

-- Word 1 already lives in entry 1 as a single-fault word, entry 0 is retired
-- and word 0 carries two stuck cells that nothing has found yet, so the CAM
-- is full when word 0 needs a spare. The retired row 2 is never read again,
-- so a further cell there would only repeat the start without it.
ruleset r1 : row_t; k1 : cell_t; f1 : fault_t do
  startstate "full CAM"
  begin
    clear_all();
    place(0, 0, Stuck1);
    place(0, 1, Stuck1);
    place(1, 0, Stuck1);
    place(2, 1, NoRise);
    cam[0].state := Retired;
    undefine cam[0].tested;
    cam[1].state := Valid;
    cam[1].word  := 1;
    cam[1].class := Single;
    undefine cam[1].tested;
    rc2f := 1;
    rc1f := 0;
    if r1 != 2 then place(r1, k1, f1); endif;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

-- Outside an element's lock, a word reads as its last write or is flagged.
invariant "no silent data error"
  forall w : word_t do
    (lock_held & lock_word = w & lock_owner = March)
    | (decode(lookup(w)) != Miscorrect
       & (decode(lookup(w)) = Uncorrectable | memory[lookup(w)].code.val = last[w]))
  endforall;

invariant "each word at most once in the CAM"
  forall e : entry_t do forall f : entry_t do
    (e != f & cam[e].state = Valid & cam[f].state = Valid) -> cam[e].word != cam[f].word
  endforall endforall;

invariant "CAM regions do not overlap"
  rc2f <= rc1f + 1
  & forall e : entry_t do
      cam[e].state = Valid ->
        ((cam[e].class = Multi & e < rc2f) | (cam[e].class = Single & e > rc1f))
    endforall;

invariant "free entries lie between the pointers"
  forall e : entry_t do cam[e].state = Free -> (e >= rc2f & e <= rc1f) endforall
  & (!full() -> (cam[rc2f].state = Free & cam[rc1f].state = Free));

-- The old row stays listed until the repair closes, under its lock.
invariant "fault table lists only rows in service"
  (lock_held & lock_owner = Remap) |
  forall r : row_t do
    listed[r] ->
      ((r < 2 & !mapped(r)) | (r >= 2 & cam[r - 2].state = Valid))
  endforall;

-- Every sequence issues its next request as soon as the previous one is
-- answered, so a wait ends unless the owner it waits on is itself stuck.
invariant "no circular wait"
  forall s : source_t do
    (req_valid[s] & !admissible(s)) ->
      ((lock_held & req_valid[lock_owner] & admissible(lock_owner))
       | (rmw_busy & (host_state = HostMerge | (req_valid[Host] & admissible(Host)))))
  endforall;

-- This stands in for the host's own waits, which the model leaves out.
invariant "a lock owner can always move"
  lock_held -> (req_valid[lock_owner] & admissible(lock_owner));

-- ============================================================================
-- Cover points
-- ============================================================================

-- Each must be reached, so that the reductions above leave the collisions in.
cover "a request waits on another source's lock"
  exists s : source_t do req_valid[s] & lock_held & lock_owner != s & !admissible(s) endexists;

cover "a request waits on a partial write"
  exists s : source_t do req_valid[s] & s != Host & rmw_busy & !admissible(s) endexists;

cover "a scrub write-back waits with its watch armed"
  scrub_state = ScrubBack & req_valid[Scrub] & watch_armed;

cover "a scrub write-back finds its watch disarmed"
  scrub_state = ScrubBack & !watch_armed;

cover "an element holds a word with a soft flip"
  lock_held & lock_owner = March & soft_left = 0;

cover "a victim is copied home"
  remap_state = CancelWrite;

cover "a victim joins the multi-fault region"
  exists e : entry_t do cam[e].state = Valid & cam[e].class = Multi & cam[e].word = 1 endexists;

cover "a multi-fault word is served from a spare"
  exists e : entry_t do cam[e].state = Valid & cam[e].class = Multi & cam[e].word = 0 endexists;

cover "a spare is retired in a fresh bank"
  !active[1] & cam[0].state = Retired;

cover "a single-fault word is served from a spare in a fresh bank"
  !active[1] & exists e : entry_t do cam[e].state = Valid & cam[e].class = Single endexists;
