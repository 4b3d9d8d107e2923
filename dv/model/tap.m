-- TCM write tap and undo log, cycle by cycle.

-- SIZES
-- A doubleword is two byte lanes of one bit each, enough to show a partial store merge.
const
  NUM_ADDR: 2;
  LANES: 2;
  WORD_MAX: 3;
  LOG_DEPTH: 2;
  SEQ_MOD: 4;
  MAX_STORES: 4;     -- stores per run before the model starts again

type
  addr_t: 0..NUM_ADDR-1;
  word_t: 0..WORD_MAX;
  strb_t: 1..WORD_MAX;
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..SEQ_MOD;
  index_t: 0..LOG_DEPTH-1;
  mem_t: array [addr_t] of word_t;

  kind_t: enum { REQ_NONE, REQ_LOAD, REQ_STORE };
  event_t: enum { EV_NONE, EV_SNAP, EV_COMMIT, EV_ROLLBACK };
  mode_t: enum { MODE_RUN, MODE_DRAIN, MODE_REPLAY };

  -- write stage: the request accepted in the previous cycle, held in flops
  stage1_t: record
    valid: boolean;
    kind: kind_t;
    seq: seq_t;
    addr: addr_t;
    data: word_t;
    strb: strb_t;
    fwd: boolean;           -- registered select of the forward mux
    expect: word_t;         -- memory content before this request, for the checks
  end;

  -- append stage: registered old data of the store written in the previous cycle
  stage2_t: record
    valid: boolean;
    seq: seq_t;
    addr: addr_t;
    old: word_t;
    expect: word_t;
  end;

  entry_t: record
    seq: seq_t;
    addr: addr_t;
    old: word_t;
  end;

  replay_t: record
    valid: boolean;
    entry: entry_t;
    expect_seq: seq_t;
  end;

var
  mem: mem_t;               -- TCM macro
  rdata_q: word_t;          -- macro read data of the previous cycle's read
  arch: mem_t;              -- memory after every accepted store, in order
  ready_q: boolean;         -- port ready, a flop
  s1: stage1_t;
  fwd_q: word_t;            -- forwarding register, merged doubleword of the last store
  s2: stage2_t;
  log_ram: array [index_t] of entry_t;
  next_seq: seq_t;
  base_seq: seq_t;
  mark_seq: seq_t;
  mark_valid: boolean;
  mode: mode_t;
  pending: array [seq_t] of boolean;   -- accepted and not yet appended
  snap_image: mem_t;
  committed_image: mem_t;
  replay_ptr: count_t;                 -- entries still to read
  rp: replay_t;                        -- replay write register
  stores_left: 0..MAX_STORES;
  rollback_left: 0..1;

-- HELPERS
function lane(w: word_t; i: 0..LANES-1): 0..1;
begin
  if i = 0 then return w % 2; else return w / 2; endif;
end;

function merge(old: word_t; data: word_t; strb: strb_t): word_t;
var r: word_t;
begin
  r := 0;
  for i: 0..LANES-1 do
    if lane(strb, i) = 1 then
      r := r + lane(data, i) * (i + 1);
    else
      r := r + lane(old, i) * (i + 1);
    endif;
  endfor;
  return r;
end;

function live(): count_t;
begin
  return (next_seq + SEQ_MOD - base_seq) % SEQ_MOD;
end;

function is_live(s: seq_t; upto: seq_t): boolean;
begin
  return (s + SEQ_MOD - base_seq) % SEQ_MOD < (upto + SEQ_MOD - base_seq) % SEQ_MOD;
end;

procedure clear_s1();
begin
  s1.valid := false;
  undefine s1.kind; undefine s1.seq; undefine s1.addr; undefine s1.data;
  undefine s1.strb; undefine s1.fwd; undefine s1.expect;
end;

procedure clear_s2();
begin
  s2.valid := false;
  undefine s2.seq; undefine s2.addr; undefine s2.old; undefine s2.expect;
end;

procedure clear_rp();
begin
  rp.valid := false;
  undefine rp.entry;
  undefine rp.expect_seq;
end;

procedure init_state();
begin
  -- RAM content survives reset, so the TCM starts with any content
  for a: addr_t do mem[a] := 0; endfor;
  arch := mem;
  undefine rdata_q;
  ready_q := true;
  clear_s1();
  undefine fwd_q;
  clear_s2();
  undefine log_ram;
  next_seq := 0;
  base_seq := 0;
  undefine mark_seq;
  mark_valid := false;
  mode := MODE_RUN;
  for s: seq_t do pending[s] := false; endfor;
  undefine snap_image;
  committed_image := mem;
  undefine replay_ptr;
  clear_rp();
  stores_left := MAX_STORES;
  rollback_left := 1;
end;

startstate "reset"
begin
  init_state();
end;

-- ONE CLOCK CYCLE
-- The ruleset chooses the request the main presents and the control event of the cycle.
ruleset kind: kind_t; addr: addr_t; data: word_t; strb: strb_t; ev: event_t do
rule "cycle"
  (kind != REQ_NONE | (data = 0 & strb = WORD_MAX & addr = 0)) &
  (kind = REQ_STORE | (data = 0 & strb = WORD_MAX)) &
  (ev != EV_SNAP | (mode = MODE_RUN & !mark_valid)) &
  (ev != EV_COMMIT | (mode = MODE_RUN & mark_valid)) &
  (kind != REQ_STORE | stores_left > 0) &
  (ev != EV_ROLLBACK | (mode = MODE_RUN & rollback_left > 0))
==>
var old1: word_t;
var merged1: word_t;
var accept: boolean;
var n1: stage1_t;
var n2: stage2_t;
var e: entry_t;
var rd_next: word_t;
var mem_next: mem_t;
var rd_valid: boolean;
var wr_valid: boolean;
var wr_addr: addr_t;
var fwd_next: word_t;
begin
  mem_next := mem;
  undefine rd_next;
  undefine fwd_next;
  undefine wr_addr;
  rd_valid := false;
  wr_valid := false;

  -- write stage: the store's own bytes from flops, the merge only into registers
  undefine n2;
  n2.valid := false;
  if s1.valid then
    if s1.fwd then old1 := fwd_q; else old1 := rdata_q; endif;
    assert old1 = s1.expect "old data is not the memory content before the request";
    if s1.kind = REQ_STORE then
      merged1 := merge(old1, s1.data, s1.strb);
      fwd_next := merged1;
      mem_next[s1.addr] := merge(mem[s1.addr], s1.data, s1.strb);
      wr_valid := true;
      wr_addr := s1.addr;
      n2.valid := true;
      n2.seq := s1.seq;
      n2.addr := s1.addr;
      n2.old := old1;
      n2.expect := s1.expect;
    endif;
  endif;

  -- append stage
  if s2.valid then
    e.seq := s2.seq;
    e.addr := s2.addr;
    e.old := s2.old;
    assert e.old = s2.expect "logged old value differs from the memory before the store";
    assert pending[s2.seq] "store logged twice";
    -- the entry at this index belongs to store seq - LOG_DEPTH, which must be dead by now
    if is_live(s2.seq, next_seq) then
      assert (s2.seq + SEQ_MOD - base_seq) % SEQ_MOD < LOG_DEPTH "append overwrote a live entry";
    endif;
    log_ram[s2.seq % LOG_DEPTH] := e;
    pending[s2.seq] := false;
  endif;

  -- acceptance by the ready flop, and a handshake in the rollback start cycle is discarded
  accept := kind != REQ_NONE & ready_q & ev != EV_ROLLBACK;
  undefine n1;
  n1.valid := false;
  if accept then
    assert mode = MODE_RUN "request accepted during a rollback";
    n1.valid := true;
    n1.kind := kind;
    n1.addr := addr;
    n1.expect := arch[addr];
    rd_valid := true;
    -- A read of the doubleword written in this cycle is undefined. It returns a value that
    -- differs from the right one, so that any use of it fails a check.
    if wr_valid & wr_addr = addr then
      rd_next := (arch[addr] + 1) % (WORD_MAX + 1);
      n1.fwd := true;
    else
      rd_next := mem[addr];
      n1.fwd := false;
    endif;
    if kind = REQ_STORE then
      stores_left := stores_left - 1;
      assert !pending[next_seq] "sequence number reused while in flight";
      assert live() < LOG_DEPTH "store accepted into a full log";
      n1.seq := next_seq;
      n1.data := data;
      n1.strb := strb;
      pending[next_seq] := true;
      next_seq := (next_seq + 1) % SEQ_MOD;
      arch[addr] := merge(arch[addr], data, strb);
    endif;
  endif;

  -- interval events
  switch ev
  case EV_SNAP:
    mark_seq := next_seq;
    mark_valid := true;
    snap_image := arch;
  case EV_COMMIT:
    base_seq := mark_seq;
    -- entries below the new base are dead
    for i: index_t do
      if !isundefined(log_ram[i].seq) then
        if !is_live(log_ram[i].seq, next_seq) then undefine log_ram[i]; endif;
      endif;
    endfor;
    committed_image := snap_image;
    mark_valid := false;
    undefine mark_seq;
    undefine snap_image;
  case EV_ROLLBACK:
    rollback_left := 0;
    mode := MODE_DRAIN;
    mark_valid := false;
    undefine mark_seq;
    undefine snap_image;
  else
  endswitch;

  -- replay: log read and output register, then the write register drives the macro
  if rp.valid then
    if rp.entry.seq != rp.expect_seq then
      error "out-of-sequence log entry during replay";
    endif;
    assert !wr_valid "replay write and store write in one cycle";
    mem_next[rp.entry.addr] := rp.entry.old;
  endif;
  clear_rp();
  if mode = MODE_REPLAY then
    if replay_ptr > 0 then
      assert !s2.valid "single-port log RAM read and written in one cycle";
      rp.valid := true;
      rp.expect_seq := (base_seq + replay_ptr - 1) % SEQ_MOD;
      rp.entry := log_ram[rp.expect_seq % LOG_DEPTH];
      replay_ptr := replay_ptr - 1;
    endif;
  endif;

  -- replay ends once the last write has been made
  if mode = MODE_REPLAY & replay_ptr = 0 & !rp.valid & ev = EV_NONE then
    assert mem_next = committed_image "TCM differs from the restored checkpoint";
    next_seq := base_seq;
    undefine log_ram;
    arch := mem_next;
    mode := MODE_RUN;
    undefine replay_ptr;
  endif;

  -- the replay starts only once no accepted store is left in the tap
  if mode = MODE_DRAIN & !n1.valid & !n2.valid then
    mode := MODE_REPLAY;
    replay_ptr := live();
  endif;

  -- ready for the next cycle, from the state that cycle will start with
  ready_q := mode = MODE_RUN & live() < LOG_DEPTH;

  if !rd_valid then undefine rdata_q; else rdata_q := rd_next; endif;
  if n1.valid & n1.fwd then fwd_q := fwd_next; else undefine fwd_q; endif;
  mem := mem_next;
  s1 := n1;
  s2 := n2;
end;
end;

rule "run ends and the model starts again"
  stores_left = 0 & mode = MODE_RUN & !s1.valid & !s2.valid
==>
begin
  init_state();
end;

-- INVARIANTS

invariant "memory holds every accepted store once the tap is empty"
  mode != MODE_RUN | s1.valid | s2.valid | mem = arch;

invariant "live entries never exceed the log"
  live() <= LOG_DEPTH;

invariant "nothing is pending once the tap is empty"
  s1.valid | s2.valid | forall s: seq_t do !pending[s] end;

invariant "ready is 0 while a rollback is in progress or the log is full"
  !ready_q | (mode = MODE_RUN & live() < LOG_DEPTH);

liveness "a rollback always completes"
  mode = MODE_RUN;
