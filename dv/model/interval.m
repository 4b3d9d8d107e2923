-- Interval protocol of the rollback mode and its change to fail-silent.

-- SIZES
const
  NUM_ADDR: 2;
  MAX_VAL: 2;
  LOG_DEPTH: 2;
  LOG_HIGH_WATER: 1;
  CB_WRITES: 1;
  CKPT_WORDS: 2;
  PROG_LEN: 7;
  MAX_SEQ: 15;
  MAX_CKPT: 15;
  MAX_FAULTS: 3;
  MAX_EXTRA_CKPT: 2;
  RB_LIMIT: 2;
  MAX_UPSETS: 2;

type
  addr_t: 0..NUM_ADDR-1;
  val_t: 0..MAX_VAL;
  seq_t: 0..MAX_SEQ;
  ckpt_seq_t: 0..MAX_CKPT;
  pc_t: 0..PROG_LEN;
  slot_t: 0..1;
  word_t: 0..CKPT_WORDS;
  log_index_t: 0..LOG_DEPTH-1;
  tcm_t: array [addr_t] of val_t;
  ar_t: 0..1;          -- AR fields of a side-effecting read: 0 as programmed, 1 upset
  read_count_t: 0..2;

  op_kind_t: enum { OP_STORE, OP_STORE_REG, OP_WRITE, OP_SE_READ };

  -- CORE_HALTED: port closed after a rollback start or fatal fault, reset still to come
  core_state_t: enum { CORE_RUN, CORE_WAIT_R, CORE_HALTED, CORE_RESET, CORE_DONE };
  ckpt_state_t: enum { CK_IDLE, CK_REQ, CK_STREAM, CK_HDR0, CK_HDR1 };
  rb_state_t: enum { RB_IDLE, RB_DRAIN, RB_REPLAY, RB_RESTORE };
  rec_state_t: enum { REC_NONE, REC_ISSUED, REC_FILLED };
  phase_t: enum { PH_RUN, PH_FATAL, PH_RESET_DONE };
  cmd_state_t: enum { CMD_EMPTY, CMD_TAKEN, CMD_DECODED };
  cause_t: enum { CAUSE_NONE, CAUSE_OTHER, CAUSE_CB_UE, CAUSE_SE_AR };

  -- MC_START: the change has started and waits for the checkpoint controller
  mode_state_t: enum { MC_NONE, MC_WAIT, MC_START, MC_CKPT, MC_FAIL_SILENT };

  log_entry_t: record
    seq: seq_t;
    addr: addr_t;
    old: val_t;
  end;

  store_t: record
    seq: seq_t;
    addr: addr_t;
    data: val_t;
  end;

  held_write_t: record
    pc: pc_t;        -- program position identifies the write
    interval: 0..MAX_CKPT;
    cmd_bad: boolean;   -- two bits flipped in the stored command
    beat_bad: boolean;  -- two bits flipped in one stored beat
  end;

  -- The pc names the program's read, for the checks only.
  bus_read_t: record
    pc: pc_t;
    ar: ar_t;
    answered: boolean;
    data: val_t;
    to_main: boolean;     -- no rollback since the issue
    to_record: boolean;   -- the record of this read still lives
  end;

  slot_rec_t: record
    data_seq: ckpt_seq_t;  -- 0 while the words are mixed or never written
    pc: pc_t;
    reg: val_t;
    image: tcm_t;          -- TCM content at the snapshot, for the invariant only
    h0_seq: ckpt_seq_t;
    h0_mark: seq_t;
    h1_seq: ckpt_seq_t;
  end;

var
  phase: phase_t;
  cause: cause_t;
  mode: mode_state_t;                    -- one MODE write to fail-silent per run at most

  -- memory and undo log
  tcm: tcm_t;
  arch_tcm: tcm_t;                       -- TCM after every accepted store
  tap_queue: array [0..1] of store_t;
  tap_count: 0..2;
  log_ram: array [log_index_t] of log_entry_t;
  next_seq: seq_t;
  base_seq: seq_t;
  mark_seq: seq_t;

  -- main half
  core: core_state_t;
  pc: pc_t;
  reg: val_t;
  irq_mask: boolean;

  -- commit buffer and bus
  held: array [0..CB_WRITES-1] of held_write_t;
  held_count: 0..CB_WRITES;
  cmd: cmd_state_t;                      -- command taken from the store, then decoded
  cmd_w: held_write_t;
  beat_valid: boolean;                   -- beats of a decoded write being read and checked
  beat_w: held_write_t;
  stopped: boolean;                      -- the release stopped at an uncorrectable word
  stop_pc: pc_t;
  upsets: 0..MAX_UPSETS;
  bus_aw: held_write_t;                  -- released write on the bus, one at a time
  bus_aw_valid: boolean;
  bus_b_valid: boolean;
  writes_out: 0..CB_WRITES;              -- released, waiting for B
  bus_reads: array [0..1] of bus_read_t;  -- issued reads in AXI order, one ID
  bus_read_count: read_count_t;
  core_r_valid: boolean;
  core_r_data: val_t;
  core_r_record: boolean;                -- the response shown comes from the record
  se_snap_seen: boolean;                 -- a snapshot came while the read was presented
  se_snap_seq: ckpt_seq_t;
  se_ready: boolean;                     -- that checkpoint committed
  se_wait: boolean;                      -- accepted, its cycle not yet cleared by the comparator
  se_ar: ar_t;
  diverged: boolean;                     -- an upset the comparator is still to flag
  rec: rec_state_t;
  rec_ar: ar_t;
  rec_data: val_t;
  rec_pending: boolean;
  rec_snap_after: boolean;               -- a snapshot came after the read's acceptance
  read_pc: pc_t;                         -- accepted read of the record, for the checks only
  read_seq: ckpt_seq_t;                  -- last snapshot number at that acceptance

  -- checkpoints
  ck: ckpt_state_t;
  ck_seq: ckpt_seq_t;
  ck_target: slot_t;
  ck_word: word_t;
  ck_pc: pc_t;
  ck_reg: val_t;
  ck_image: tcm_t;
  ck_interval: 0..MAX_CKPT;
  open_interval: 0..MAX_CKPT;
  committed_interval: 0..MAX_CKPT;
  committed_seq: ckpt_seq_t;
  last_seq: ckpt_seq_t;
  newest: slot_t;
  slot: array [slot_t] of slot_rec_t;
  sw_trigger: boolean;
  extra_ckpt: 0..MAX_EXTRA_CKPT;

  -- rollback
  rb: rb_state_t;
  rb_slot: slot_t;
  rb_mark: seq_t;
  rb_count: 0..RB_LIMIT;
  faults: 0..MAX_FAULTS;

  -- observers
  dev_reads: read_count_t;
  dev_writes: 0..4;
  dev_last_pc: pc_t;

-- PROGRAM
function prog_kind(p: pc_t): op_kind_t;
begin
  switch p
  case 1, 2: return OP_WRITE;
  case 3, 6: return OP_SE_READ;
  case 4: return OP_STORE_REG;
  else return OP_STORE;
  endswitch;
end;

-- The device answers its first read with 1 and its second with 2.
function prog_read_value(p: pc_t): val_t;
begin
  if p = 3 then return 1; else return 2; endif;
end;

function prog_addr(p: pc_t): addr_t;
begin
  if p = 4 then return 1; else return 0; endif;
end;

function prog_data(p: pc_t): val_t;
begin
  if p = 0 then return 1; else return 2; endif;
end;

function fail_silent(): boolean;
begin
  return mode = MC_FAIL_SILENT;
end;

-- From the main's snap_ack of the mode-change checkpoint up to its release.
function halted(): boolean;
begin
  return mode = MC_CKPT & ck != CK_REQ;
end;

-- A change to fail-silent does not start while the main's interrupt mask of a read
-- record is on, because its commit would discard a record whose read is still to be
-- re-run.
function mode_change_waits(): boolean;
begin
  return rb != RB_IDLE | irq_mask;
end;

function live(): seq_t;
begin
  return next_seq - base_seq;
end;

function slot_valid(s: slot_t): boolean;
begin
  return slot[s].data_seq != 0 & slot[s].data_seq = slot[s].h0_seq &
         slot[s].h0_seq = slot[s].h1_seq;
end;

function held_uncommitted(): boolean;
var found: boolean;
begin
  found := false;
  for i: 0..CB_WRITES-1 do
    if i < held_count then
      if held[i].interval > committed_interval then found := true; endif;
    endif;
  endfor;
  return found;
end;

-- A full buffer asks for a checkpoint only while a commit would free room.
function held_write_waiting(): boolean;
begin
  return core = CORE_RUN & pc < PROG_LEN & prog_kind(pc) = OP_WRITE &
         held_count = CB_WRITES & held_uncommitted();
end;

function se_read_waiting(): boolean;
begin
  return !fail_silent() & core = CORE_RUN & pc < PROG_LEN & prog_kind(pc) = OP_SE_READ &
         !rec_pending & !se_snap_seen;
end;

function held_bad_uncommitted(): boolean;
var found: boolean;
begin
  found := false;
  for i: 0..CB_WRITES-1 do
    if i < held_count then
      if held[i].interval > committed_interval & (held[i].cmd_bad | held[i].beat_bad) then
        found := true;
      endif;
    endif;
  endfor;
  return found;
end;

function work_left(): boolean;
begin
  return live() != 0 | held_uncommitted();
end;

function quiet(): boolean;
begin
  return !bus_aw_valid & !bus_b_valid & bus_read_count = 0 & writes_out = 0 &
         cmd = CMD_EMPTY & !beat_valid;
end;

-- A read whose record has gone is answered like an ordinary read.
procedure clear_record();
begin
  rec := REC_NONE;
  undefine rec_ar;
  rec_pending := false;
  rec_snap_after := false;
  undefine rec_data;
  undefine read_pc;
  undefine read_seq;
  for i: 0..1 do
    if i < bus_read_count then bus_reads[i].to_record := false; endif;
  endfor;
end;

procedure drop_held_uncommitted();
var kept: 0..CB_WRITES;
begin
  kept := 0;
  for i: 0..CB_WRITES-1 do
    if i < held_count then
      if held[i].interval <= committed_interval then
        held[kept] := held[i];
        kept := kept + 1;
      endif;
    endif;
  endfor;
  for i: 0..CB_WRITES-1 do
    if i >= kept then
      undefine held[i];
    endif;
  endfor;
  held_count := kept;
end;

-- A read still waiting for the comparator is never issued and leaves no record.
procedure drop_se_wait();
begin
  if se_wait then
    assert rec = REC_NONE "a waiting side-effecting read was issued";
    rec_snap_after := false;
    undefine read_pc;
    undefine read_seq;
  endif;
  se_wait := false;
  undefine se_ar;
  diverged := false;
end;

procedure go_fatal(c: cause_t);
begin
  assert phase = PH_RUN "a second fatal event";
  phase := PH_FATAL;
  cause := c;
  -- The fatal hold asserts the half resets later, and a response shown now stays
  -- shown until then or its handshake.
  if core != CORE_RESET then core := CORE_HALTED; endif;
  for i: 0..1 do
    if i < bus_read_count then bus_reads[i].to_main := false; endif;
  endfor;
  drop_se_wait();
  ck := CK_IDLE;
  rb := RB_IDLE;
  undefine ck_seq; undefine ck_target; undefine ck_word; undefine ck_pc;
  undefine ck_reg; undefine ck_image; undefine ck_interval;
  undefine rb_slot; undefine rb_mark;
  -- Writes of uncommitted intervals go at once. Whether committed writes not
  -- yet taken by the release still leave is left open, see the rule below.
  drop_held_uncommitted();
end;

procedure clear_release();
begin
  cmd := CMD_EMPTY;
  undefine cmd_w;
  beat_valid := false;
  undefine beat_w;
  stopped := false;
  undefine stop_pc;
  upsets := 0;
end;

-- The release stops at write p, and nothing from p on may leave.
procedure stop_release(p: pc_t);
begin
  if !stopped | p < stop_pc then
    stop_pc := p;
  endif;
  stopped := true;
  if phase = PH_RUN then
    go_fatal(CAUSE_CB_UE);
  endif;
end;

procedure init_state();
begin
  phase := PH_RUN;
  cause := CAUSE_NONE;
  mode := MC_NONE;
  clear_release();
  for a: addr_t do tcm[a] := 0; arch_tcm[a] := 0; endfor;
  tap_count := 0;
  undefine tap_queue;
  undefine log_ram;
  next_seq := 0;
  base_seq := 0;
  undefine mark_seq;
  core := CORE_RUN;
  pc := 0;
  reg := 0;
  irq_mask := false;
  undefine held;
  held_count := 0;
  undefine bus_aw;
  bus_aw_valid := false;
  bus_b_valid := false;
  writes_out := 0;
  undefine bus_reads;
  bus_read_count := 0;
  core_r_valid := false;
  undefine core_r_data;
  core_r_record := false;
  se_snap_seen := false;
  undefine se_snap_seq;
  se_ready := false;
  se_wait := false;
  undefine se_ar;
  diverged := false;
  clear_record();
  ck := CK_IDLE;
  undefine ck_seq; undefine ck_target; undefine ck_word; undefine ck_pc;
  undefine ck_reg; undefine ck_image; undefine ck_interval;
  open_interval := 1;
  committed_interval := 0;
  -- rollback mode was entered at checkpoint 1 in slot 0; slot 1 holds garbage
  committed_seq := 1;
  last_seq := 1;
  newest := 0;
  slot[0].data_seq := 1;
  slot[0].pc := 0;
  slot[0].reg := 0;
  for a: addr_t do slot[0].image[a] := 0; endfor;
  slot[0].h0_seq := 1;
  slot[0].h0_mark := 0;
  slot[0].h1_seq := 1;
  slot[1].data_seq := 0;
  slot[1].pc := 0;
  slot[1].reg := 0;
  for a: addr_t do slot[1].image[a] := 0; endfor;
  slot[1].h0_seq := 0;
  slot[1].h0_mark := 0;
  slot[1].h1_seq := 0;
  sw_trigger := false;
  extra_ckpt := 0;
  rb := RB_IDLE;
  undefine rb_slot;
  undefine rb_mark;
  rb_count := 0;
  faults := 0;
  dev_reads := 0;
  dev_writes := 0;
  dev_last_pc := 0;
end;

startstate "reset"
begin
  init_state();
end;

-- CORE AND TAP

rule "tap accepts a store"
  phase = PH_RUN & rb = RB_IDLE & core = CORE_RUN & !halted() & pc < PROG_LEN &
  (prog_kind(pc) = OP_STORE | prog_kind(pc) = OP_STORE_REG) &
  live() < LOG_DEPTH & tap_count < 2
==>
var s: store_t;
begin
  s.addr := prog_addr(pc);
  if prog_kind(pc) = OP_STORE then s.data := prog_data(pc); else s.data := reg; endif;
  if !fail_silent() then
    assert next_seq < MAX_SEQ "sequence range of the model exceeded";
    s.seq := next_seq;
    next_seq := next_seq + 1;
    arch_tcm[s.addr] := s.data;
  endif;
  tap_queue[tap_count] := s;
  tap_count := tap_count + 1;
  pc := pc + 1;
end;

rule "tap writes the TCM and appends the log"
  tap_count > 0
==>
var s: store_t;
var e: log_entry_t;
begin
  s := tap_queue[0];
  if !fail_silent() then
    e.seq := s.seq;
    e.addr := s.addr;
    e.old := tcm[s.addr];
    assert isundefined(log_ram[s.seq % LOG_DEPTH].seq) |
           log_ram[s.seq % LOG_DEPTH].seq < base_seq |
           log_ram[s.seq % LOG_DEPTH].seq >= s.seq "log overwrote a live entry";
    log_ram[s.seq % LOG_DEPTH] := e;
  endif;
  tcm[s.addr] := s.data;
  tap_queue[0] := tap_queue[1];
  undefine tap_queue[1];
  tap_count := tap_count - 1;
end;

-- A write of fail-silent mode may leave once compared, so it is taken as committed.
rule "buffer accepts a write"
  phase = PH_RUN & rb = RB_IDLE & core = CORE_RUN & !halted() & pc < PROG_LEN &
  prog_kind(pc) = OP_WRITE & held_count < CB_WRITES
==>
begin
  held[held_count].pc := pc;
  if fail_silent() then
    held[held_count].interval := committed_interval;
  else
    held[held_count].interval := open_interval;
  endif;
  held[held_count].cmd_bad := false;
  held[held_count].beat_bad := false;
  held_count := held_count + 1;
  pc := pc + 1;
end;

-- An upset of the main's AR fields is flagged by the comparator. The read waits
-- for the comparator to clear its acceptance cycle and only then goes to the bus,
-- with its record in rollback mode. In fail-silent mode it waits for nothing else.
ruleset a: ar_t do
  rule "buffer accepts a side-effecting read"
    phase = PH_RUN & rb = RB_IDLE & core = CORE_RUN & !halted() & pc < PROG_LEN &
    prog_kind(pc) = OP_SE_READ & ck != CK_REQ & (a = 0 | faults < MAX_FAULTS) &
    (fail_silent() |
     (!rec_pending & se_ready & held_count = 0 & cmd = CMD_EMPTY & !beat_valid &
      writes_out = 0 & !bus_aw_valid))
  ==>
  begin
    assert rec = REC_NONE "second side-effecting read while a record lives";
    if a != 0 then
      faults := faults + 1;
    endif;
    se_wait := true;
    se_ar := a;
    diverged := a != 0;
    core := CORE_WAIT_R;
    se_snap_seen := false;
    undefine se_snap_seq;
    se_ready := false;
    rec_snap_after := false;
    read_pc := pc;
    read_seq := last_seq;
  end;
endruleset;

rule "comparator clears the side-effecting read and it is issued"
  phase = PH_RUN & rb = RB_IDLE & se_wait & !diverged
==>
begin
  assert bus_read_count < 2 "more reads on the bus than the model holds";
  cover "read issued behind a read whose response is to be discarded" bus_read_count > 0;
  bus_reads[bus_read_count].pc := read_pc;
  bus_reads[bus_read_count].ar := se_ar;
  bus_reads[bus_read_count].answered := false;
  bus_reads[bus_read_count].to_main := true;
  bus_reads[bus_read_count].to_record := !fail_silent();
  bus_read_count := bus_read_count + 1;
  if fail_silent() then
    rec_snap_after := false;
    undefine read_pc;
    undefine read_seq;
  else
    rec := REC_ISSUED;
    rec_ar := se_ar;
  endif;
  se_wait := false;
  undefine se_ar;
end;

-- The re-executed read is compared with the AR kept in the record. An upset one
-- escalates, whether or not the bus has answered the record yet.
ruleset a: ar_t do
  rule "main presents the re-executed read"
    phase = PH_RUN & rb = RB_IDLE & core = CORE_RUN & !halted() & pc < PROG_LEN &
    prog_kind(pc) = OP_SE_READ & rec_pending & (a = 0 | faults < MAX_FAULTS) &
    (a != rec_ar | (rec = REC_FILLED & !core_r_valid & ck != CK_REQ))
  ==>
  begin
    assert pc = read_pc "a read other than the record's own is taken for its re-run";
    if a != 0 then
      faults := faults + 1;
    endif;
    if a != rec_ar then
      cover "upset re-executed read before the record is filled" rec = REC_ISSUED;
      go_fatal(CAUSE_SE_AR);
    else
      core_r_valid := true;
      core_r_data := rec_data;
      core_r_record := true;
      core := CORE_WAIT_R;
      rec_pending := false;
      read_seq := last_seq;
    endif;
  end;
endruleset;

rule "core takes a read response"
  core_r_valid
==>
begin
  if core = CORE_HALTED then
    -- A response shown at the rollback start may still be taken. It answers
    -- nothing, because the main is reset before it runs again.
    cover "main takes a response after the rollback start" phase = PH_RUN;
    cover "main takes a response after the rollback start with the record pending" rec_pending;
    core_r_valid := false;
    undefine core_r_data;
    core_r_record := false;
    return;
  endif;
  if core != CORE_WAIT_R then
    error "read response in a state that expects none";
  endif;
  cover "answer from the record ends the wait of a mode change"
    mode = MC_WAIT & core_r_record;
  assert core_r_data = prog_read_value(pc) "the main received the data of another read";
  reg := core_r_data;
  core_r_valid := false;
  undefine core_r_data;
  core_r_record := false;
  core := CORE_RUN;
  pc := pc + 1;
  irq_mask := false;
end;

rule "core finishes the program"
  phase = PH_RUN & rb = RB_IDLE & core = CORE_RUN & !halted() & pc = PROG_LEN
==>
begin
  core := CORE_DONE;
end;

-- BUS AND DEVICE

-- Release in three steps: the command is taken from the store once its write
-- may leave, decoded in a stage of its own, and then the beats are read and
-- checked before the AW is presented. Taking a command frees its entry.
rule "buffer takes a committed command"
  phase != PH_RESET_DONE & !stopped & held_count > 0 &
  held[0].interval <= committed_interval & cmd = CMD_EMPTY
==>
begin
  cmd_w := held[0];
  cmd := CMD_TAKEN;
  for i: 0..CB_WRITES-1 do
    if i < CB_WRITES-1 then held[i] := held[i+1]; endif;
  endfor;
  undefine held[CB_WRITES-1];
  held_count := held_count - 1;
end;

rule "buffer decodes the command"
  phase != PH_RESET_DONE & cmd = CMD_TAKEN
==>
begin
  if cmd_w.cmd_bad then
    cover "uncorrectable command while an older write's beats are checked" beat_valid;
    cover "uncorrectable command during a rollback" phase = PH_RUN & rb != RB_IDLE;
    cover "uncorrectable command after an earlier fatal fault" phase = PH_FATAL;
    -- no beat of the write is read, and nothing after it leaves
    stop_release(cmd_w.pc);
    cmd := CMD_EMPTY;
    undefine cmd_w;
  else
    cmd := CMD_DECODED;
  endif;
end;

rule "buffer reads the beats of the decoded write"
  phase != PH_RESET_DONE & cmd = CMD_DECODED & !beat_valid
==>
begin
  beat_w := cmd_w;
  beat_valid := true;
  cmd := CMD_EMPTY;
  undefine cmd_w;
end;

rule "buffer checks the beats and presents the AW"
  phase != PH_RESET_DONE & beat_valid & !bus_aw_valid & writes_out < CB_WRITES
==>
begin
  if beat_w.beat_bad then
    cover "uncorrectable beat with the next command in the stage" cmd != CMD_EMPTY;
    cover "uncorrectable beat after the release stopped at a later command" stopped;
    cover "uncorrectable beat during a rollback" phase = PH_RUN & rb != RB_IDLE;
    -- the younger write in the command stage never leaves either
    stop_release(beat_w.pc);
    if cmd != CMD_EMPTY then
      assert cmd_w.pc > beat_w.pc "release order broken in the command stage";
      cmd := CMD_EMPTY;
      undefine cmd_w;
    endif;
  else
    bus_aw := beat_w;
    bus_aw_valid := true;
    writes_out := writes_out + 1;
  endif;
  beat_valid := false;
  undefine beat_w;
end;

-- The specification drops every write not yet released at a fatal fault. The
-- model lets any suffix of the committed writes that no stage has taken go, so
-- both readings of "released" are checked.
rule "fatal fault drops the committed writes not yet taken"
  phase = PH_FATAL & held_count > 0
==>
begin
  held_count := 0;
  undefine held;
end;

rule "device takes a write"
  bus_aw_valid & !bus_b_valid
==>
begin
  assert bus_aw.pc > dev_last_pc | dev_writes = 0 "write left twice or out of order";
  assert !bus_aw.cmd_bad & !bus_aw.beat_bad "a write with an uncorrectable word left";
  assert !stopped | bus_aw.pc < stop_pc "a write left after the release stopped";
  dev_last_pc := bus_aw.pc;
  dev_writes := dev_writes + 1;
  bus_aw_valid := false;
  undefine bus_aw;
  bus_b_valid := true;
end;

rule "buffer absorbs a B response"
  bus_b_valid
==>
begin
  if writes_out = 0 then
    error "B response with no write outstanding";
  endif;
  writes_out := writes_out - 1;
  bus_b_valid := false;
end;

-- The k-th read to reach the device must be the program's k-th read, so a read
-- re-run from the record never reaches it and a read after the restored
-- checkpoint's snapshot always does.
ruleset i: 0..1 do
  rule "device answers a read"
    i < bus_read_count & !bus_reads[i].answered & (i = 0 | bus_reads[0].answered)
  ==>
  begin
    assert dev_reads < 2 "more side-effecting reads reached the device than the program has";
    dev_reads := dev_reads + 1;
    assert prog_read_value(bus_reads[i].pc) = dev_reads
           "a side-effecting read reached the device twice or out of order";
    assert dev_writes = 2 | fail_silent() "side-effecting read passed an earlier write";
    assert bus_reads[i].ar = 0 "a read with upset AR fields reached the device";
    bus_reads[i].answered := true;
    bus_reads[i].data := dev_reads;
  end;
endruleset;

rule "buffer takes the read response"
  bus_read_count > 0 & bus_reads[0].answered & (!bus_reads[0].to_main | !core_r_valid)
==>
begin
  if bus_reads[0].to_record then
    if rec != REC_ISSUED | bus_reads[0].pc != read_pc then
      error "read response fills a record that is not its own";
    endif;
    rec := REC_FILLED;
    rec_data := bus_reads[0].data;
  endif;
  cover "response of a read without a record is discarded"
    !bus_reads[0].to_record & !bus_reads[0].to_main;
  if bus_reads[0].to_main then
    core_r_valid := true;
    core_r_data := bus_reads[0].data;
  endif;
  bus_reads[0] := bus_reads[1];
  undefine bus_reads[1];
  bus_read_count := bus_read_count - 1;
end;

-- UPSETS IN HELD WRITES
-- Two bits flip in the stored command or in a stored beat of a held write, or
-- in a beat of the write whose command is in the stage. A command is not read
-- again once it has been taken. Single flips are corrected without changing the
-- release, so the model leaves them to the tests. Runs with a MODE write have none,
-- to keep the state space small.
ruleset i: 0..CB_WRITES-1 do
  rule "uncorrectable upset in a held command"
    phase = PH_RUN & mode = MC_NONE & upsets < MAX_UPSETS & faults + upsets < MAX_FAULTS &
    i < held_count & !held[i].cmd_bad
  ==>
  begin
    upsets := upsets + 1;
    held[i].cmd_bad := true;
  end;

  rule "uncorrectable upset in a held beat"
    phase = PH_RUN & mode = MC_NONE & upsets < MAX_UPSETS & faults + upsets < MAX_FAULTS &
    i < held_count & !held[i].beat_bad
  ==>
  begin
    upsets := upsets + 1;
    held[i].beat_bad := true;
  end;
endruleset;

rule "uncorrectable upset in a beat of the write in the command stage"
  phase = PH_RUN & mode = MC_NONE & upsets < MAX_UPSETS & faults + upsets < MAX_FAULTS &
  cmd != CMD_EMPTY & !cmd_w.beat_bad
==>
begin
  upsets := upsets + 1;
  cmd_w.beat_bad := true;
end;

-- CHECKPOINTS

rule "checkpoint is requested"
  phase = PH_RUN & rb = RB_IDLE & ck = CK_IDLE & mode != MC_START & !fail_silent() &
  (live() >= LOG_HIGH_WATER | held_write_waiting() | se_read_waiting() | sw_trigger |
   (core = CORE_DONE & work_left()) | extra_ckpt < MAX_EXTRA_CKPT)
==>
begin
  if !(live() >= LOG_HIGH_WATER | held_write_waiting() | se_read_waiting() | sw_trigger |
       (core = CORE_DONE & work_left())) then
    extra_ckpt := extra_ckpt + 1;
  endif;
  sw_trigger := false;
  ck := CK_REQ;
end;

-- The main need not wait for a read's data before its next boundary. The
-- shadow then follows the read and holds the value it returns.
rule "main acknowledges the snapshot"
  phase = PH_RUN & ck = CK_REQ & (core = CORE_RUN | core = CORE_WAIT_R | core = CORE_DONE)
==>
begin
  assert last_seq < MAX_CKPT "checkpoint range of the model exceeded";
  last_seq := last_seq + 1;
  ck_seq := last_seq;
  ck_target := 1 - newest;
  ck_word := 0;
  if core = CORE_WAIT_R then
    ck_pc := pc + 1;
    ck_reg := prog_read_value(pc);
  else
    ck_pc := pc;
    ck_reg := reg;
  endif;
  ck_image := arch_tcm;
  ck_interval := open_interval;
  open_interval := open_interval + 1;
  mark_seq := next_seq;
  if se_read_waiting() then
    se_snap_seen := true;
    se_snap_seq := last_seq;
  endif;
  cover "snapshot in the compare wait of a read" se_wait;
  cover "snapshot while a read with a record is on the bus" core = CORE_WAIT_R & rec = REC_ISSUED;
  cover "snapshot after the re-run read is answered from the record"
    core = CORE_WAIT_R & rec = REC_FILLED & core_r_valid;
  if (se_wait | rec != REC_NONE) & !rec_pending then
    rec_snap_after := true;
  endif;
  ck := CK_STREAM;
end;

rule "stream word is written to the slot"
  phase = PH_RUN & ck = CK_STREAM
==>
begin
  ck_word := ck_word + 1;
  if ck_word = CKPT_WORDS then
    slot[ck_target].data_seq := ck_seq;
    slot[ck_target].pc := ck_pc;
    slot[ck_target].reg := ck_reg;
    slot[ck_target].image := ck_image;
    ck := CK_HDR0;
  else
    slot[ck_target].data_seq := 0;
  endif;
end;

rule "header word 0 is written"
  phase = PH_RUN & ck = CK_HDR0
==>
begin
  slot[ck_target].h0_seq := ck_seq;
  slot[ck_target].h0_mark := mark_seq;
  ck := CK_HDR1;
end;

-- The compare wait of a read is four cycles, shorter than any checkpoint, so a
-- checkpoint that snapped after the read's acceptance never commits in it.
rule "header word 1 commits"
  phase = PH_RUN & ck = CK_HDR1 & !(se_wait & rec_snap_after)
==>
begin
  if mode = MC_CKPT then
    assert !se_wait "a read waits for its compare at the mode-change commit";
    cover "mode change commits while a record lives" rec != REC_NONE;
    cover "mode change commits with a read on the bus" bus_read_count > 0;
  endif;
  slot[ck_target].h1_seq := ck_seq;
  newest := ck_target;
  committed_seq := ck_seq;
  committed_interval := ck_interval;
  base_seq := mark_seq;
  rb_count := 0;
  if se_snap_seen & se_snap_seq = ck_seq then
    se_ready := true;
  endif;
  if rec != REC_NONE & rec_snap_after then
    cover "commit frees the record of a read still on the bus" rec = REC_ISSUED;
    cover "commit frees the record before the main takes the answer" core = CORE_WAIT_R;
    cover "commit frees the record before the main takes the answer from it" core_r_record;
    clear_record();
  endif;
  ck := CK_IDLE;
  undefine ck_seq; undefine ck_target; undefine ck_word; undefine ck_pc;
  undefine ck_reg; undefine ck_image; undefine ck_interval;
  undefine mark_seq;

  -- The commit buffer clears its record as its mode leaves rollback. Fail-silent
  -- mode rolls nothing back, so the model drops the log and takes no more
  -- checkpoints there.
  if mode = MC_CKPT then
    mode := MC_FAIL_SILENT;
    clear_record();
    se_snap_seen := false;
    undefine se_snap_seq;
    se_ready := false;
    undefine log_ram;
    next_seq := 0;
    base_seq := 0;
    undefine arch_tcm;
    extra_ckpt := 0;
  endif;
end;

-- MODE CHANGE

-- The write can come at any point of a run, also during a rollback.
rule "software writes MODE to fail-silent"
  phase = PH_RUN & mode = MC_NONE & upsets = 0
==>
begin
  cover "MODE write during a rollback that found a record" rb != RB_IDLE & rec_pending;
  if mode_change_waits() then
    mode := MC_WAIT;
  else
    mode := MC_START;
  endif;
end;

rule "mode change starts"
  phase = PH_RUN & mode = MC_WAIT & !mode_change_waits()
==>
begin
  mode := MC_START;
end;

-- The mode-change checkpoint raises halt with snap_req, and the main stops at its
-- next boundary and stays halted after its snap_ack until the release.
rule "mode-change checkpoint is requested"
  phase = PH_RUN & rb = RB_IDLE & ck = CK_IDLE & mode = MC_START
==>
begin
  sw_trigger := false;
  ck := CK_REQ;
  mode := MC_CKPT;
end;

-- MISMATCH AND ROLLBACK

-- An upset AR is one of these mismatches, counted when the read was accepted.
rule "mismatch starts a rollback"
  phase = PH_RUN & rb = RB_IDLE & (faults < MAX_FAULTS | diverged) & core != CORE_DONE
==>
begin
  if !diverged then
    faults := faults + 1;
  endif;
  cover "mismatch drops a read waiting for the comparator" se_wait;
  cover "mismatch drops a read with upset AR fields" diverged;
  cover "response shown at the rollback start" core_r_valid;
  cover "mismatch in fail-silent mode" fail_silent();
  cover "rollback abandons the mode-change checkpoint" mode = MC_CKPT;
  cover "rollback while a mode change waits for the re-run read"
    mode = MC_WAIT & rec_pending;
  if fail_silent() | (RB_LIMIT != 0 & rb_count = RB_LIMIT) then
    go_fatal(CAUSE_OTHER);
  else
    if mode = MC_START | mode = MC_CKPT then
      mode := MC_WAIT;
    endif;
    rb := RB_DRAIN;
    -- The port closes now. A response already shown stays shown until the main
    -- takes it or the half resets.
    core := CORE_HALTED;
    drop_se_wait();
    ck := CK_IDLE;
    undefine ck_seq; undefine ck_target; undefine ck_word; undefine ck_pc;
    undefine ck_reg; undefine ck_image; undefine ck_interval;
    undefine mark_seq;
    cover "rollback drops a write with an uncorrectable word" held_bad_uncommitted();
    drop_held_uncommitted();
    se_snap_seen := false;
    undefine se_snap_seq;
    se_ready := false;
    for i: 0..1 do
      if i < bus_read_count then bus_reads[i].to_main := false; endif;
    endfor;
    cover "rollback with a read on the bus whose record has gone"
      rec = REC_NONE & bus_read_count > 0;
    irq_mask := rec != REC_NONE;
    if rec != REC_NONE then
      rec_pending := true;
      rec_snap_after := false;
    endif;
  endif;
end;

rule "half resets are asserted"
  phase != PH_RESET_DONE & core = CORE_HALTED
==>
begin
  core := CORE_RESET;
  core_r_valid := false;
  undefine core_r_data;
  core_r_record := false;
end;

rule "rollback takes the committed slot once the tap is empty and the halves are in reset"
  phase = PH_RUN & rb = RB_DRAIN & tap_count = 0 & core = CORE_RESET
==>
begin
  -- the slot, sequence and mark of the last commit are kept in registers
  if slot_valid(newest) & slot[newest].h0_seq = committed_seq then
    assert slot[newest].h0_mark = base_seq "committed mark is not the log base";
    rb_slot := newest;
    rb_mark := base_seq;
    rb := RB_REPLAY;
  else
    error "the committed slot fails its check";
  endif;
end;

rule "replay undoes the newest live entry"
  phase = PH_RUN & rb = RB_REPLAY & next_seq > rb_mark
==>
var e: log_entry_t;
begin
  e := log_ram[(next_seq - 1) % LOG_DEPTH];
  if e.seq != next_seq - 1 then
    error "out-of-sequence log entry";
  endif;
  tcm[e.addr] := e.old;
  next_seq := next_seq - 1;
end;

rule "replay is done"
  phase = PH_RUN & rb = RB_REPLAY & next_seq = rb_mark
==>
begin
  rb := RB_RESTORE;
end;

rule "mismatch after the re-arm is fatal"
  phase = PH_RUN & (rb = RB_REPLAY | rb = RB_RESTORE) & faults < MAX_FAULTS
==>
begin
  faults := faults + 1;
  go_fatal(CAUSE_OTHER);
end;

rule "halves are restored and released"
  phase = PH_RUN & rb = RB_RESTORE
==>
begin
  assert tcm = slot[rb_slot].image "TCM differs from the restored checkpoint";
  pc := slot[rb_slot].pc;
  reg := slot[rb_slot].reg;
  arch_tcm := tcm;
  base_seq := rb_mark;
  open_interval := committed_interval + 1;
  rb_count := rb_count + 1;
  core := CORE_RUN;
  rb := RB_IDLE;
  undefine rb_slot;
  undefine rb_mark;
end;

-- RESET

rule "reset during operation"
  phase = PH_RUN
==>
var found: boolean;
begin
  -- the slot check after reset must find the last committed checkpoint intact
  found := false;
  for s: slot_t do
    if slot_valid(s) & slot[s].h0_seq = committed_seq then
      found := true;
    endif;
  endfor;
  assert found "reset lost the last committed checkpoint";
  for s: slot_t do
    if slot_valid(s) then
      assert slot[s].h0_seq <= committed_seq "an uncommitted slot is valid after reset";
    endif;
  endfor;
  phase := PH_RESET_DONE;
end;

-- END OF A RUN

rule "run ends and the model starts again"
  (phase = PH_RUN & core = CORE_DONE & ck = CK_IDLE & rb = RB_IDLE & !work_left() &
   held_count = 0 & tap_count = 0 & quiet() & (mode = MC_NONE | fail_silent())) |
  (phase = PH_FATAL & tap_count = 0 & quiet() & held_count = 0) |
  phase = PH_RESET_DONE
==>
begin
  if phase = PH_RUN then
    assert dev_writes = 2 & dev_last_pc = 2 "a committed write never left";
    assert dev_reads = 2 "a side-effecting read did not reach the device once";
    assert tcm[0] = 2 & tcm[1] = 1 "final TCM content is wrong";
    assert !stopped & cause = CAUSE_NONE "the release stopped without a fatal fault";
  endif;
  init_state();
end;

-- INVARIANTS

invariant "no write of an uncommitted interval is released"
  (!bus_aw_valid | bus_aw.interval <= committed_interval) &
  (cmd = CMD_EMPTY | cmd_w.interval <= committed_interval) &
  (!beat_valid | beat_w.interval <= committed_interval);

invariant "the release stops only in a fatal fault"
  !stopped | (phase != PH_RUN & cause != CAUSE_NONE);

invariant "live entries never exceed the log"
  next_seq - base_seq <= LOG_DEPTH;

invariant "interrupts are masked while a record waits for its re-executed read"
  !(rec_pending & phase = PH_RUN & rb = RB_IDLE) | irq_mask;

invariant "interrupts stay masked until the main takes the answer from the record"
  !(core_r_record & core = CORE_WAIT_R & phase = PH_RUN & rb = RB_IDLE) | irq_mask;

invariant "a read waiting for the comparator has no record and is not on the bus"
  !se_wait | (rec = REC_NONE &
              forall i: 0..1 do i >= bus_read_count | bus_reads[i].pc != read_pc endforall);

invariant "a record never outlives the first commit whose snapshot follows its read"
  rec = REC_NONE | rec_pending | committed_seq <= read_seq;

invariant "the record keeps the AR as programmed"
  rec = REC_NONE | rec_ar = 0;

invariant "nothing is shown to a main in reset"
  !(core_r_valid & core = CORE_RESET);

liveness "every run can finish"
  phase = PH_RESET_DONE |
  (phase = PH_RUN & core = CORE_DONE & !work_left() & (mode = MC_NONE | fail_silent()));
