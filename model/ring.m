-- Ingress ring protocol

-- The ring is a few words long and frames are one or two words, which is the
-- smallest size at which a frame's space, the program's accesses, the CRC
-- reader, egress and release all meet on one word. Each boolean constant
-- selects one ring rule of the specification; the make target also runs the
-- model with each rule switched off and expects a counterexample.

const
  RING: 4;
  MAX_LEN: 2;
  NUM_FID: 6;
  BATCH: 2;
  WINDOW: 3;
  LSU_DEPTH: 2;
  SEQ_MOD: 8;
  START_FULL: true;
  RELEASE_ALL: true;
  LSU_WAITS: true;
  ENGINE_AGE: true;

type
  word_t: 0..RING-1;
  fid_t: 0..NUM_FID-1;
  len_t: 0..MAX_LEN;
  seq_t: 0..SEQ_MOD-1;
  kind_t: enum { STORE, CRC_READ, EGRESS_READ };
  phase_t: enum { TAKE, WAIT_CRC, SEND };
  tx_t: enum { TX_NONE, TX_SEND, TX_DROP };

  word_state_t: record
    busy: boolean;
    written: boolean;
    owner: fid_t;
    stored: boolean;
  end;

  frame_t: record
    start: word_t;
    len: len_t;
    written: len_t;
    last: boolean;
    crc_seq: seq_t;
    crc_done: boolean;
    tx: tx_t;
    tx_seq: seq_t;
    egress_read: len_t;
    egress_done: boolean;
  end;

  access_t: record
    kind: kind_t;
    fid: fid_t;
    addr: word_t;
  end;

  lsu_op_t: record
    fid: fid_t;
    addr: word_t;
    seq: seq_t;
  end;

var
  mem: array [word_t] of word_state_t;
  frames: array [fid_t] of frame_t;

  -- Frame ids in flight run from oldest to ingress
  oldest: fid_t;
  in_flight: 0..NUM_FID;
  ingress_open: boolean;
  ingress_ptr: word_t;

  -- Program
  phase: phase_t;
  prog_next: fid_t;
  batch_base: fid_t;
  batch_count: 0..BATCH;
  batch_size: 0..BATCH;
  prog_seq: seq_t;

  -- Load-store queue before the window, in program order
  lsu_q: array [0..LSU_DEPTH-1] of lsu_op_t;
  lsu_count: 0..LSU_DEPTH;

  -- Memory window in age order, slot 0 oldest
  window: array [0..WINDOW-1] of access_t;
  window_count: 0..WINDOW;

  -- CRC reader and egress work on frames in order
  crc_next: fid_t;
  crc_count: 0..NUM_FID;
  crc_word: len_t;
  egress_next: fid_t;
  egress_count: 0..NUM_FID;

function fid_add(f: fid_t; n: 0..NUM_FID): fid_t;
begin
  return (f + n) % NUM_FID;
end;

function fid_dist(a: fid_t; b: fid_t): 0..NUM_FID-1;
begin
  return (b + NUM_FID - a) % NUM_FID;
end;

function seq_older(a: seq_t; b: seq_t): boolean;
begin
  return a != b & ((b + SEQ_MOD - a) % SEQ_MOD) < SEQ_MOD / 2;
end;

function word_at(f: fid_t; k: len_t): word_t;
begin
  return (frames[f].start + k) % RING;
end;

-- An engine block may enter the window once every older load-store access has
function older_lsu_entered(seq: seq_t): boolean;
begin
  if !ENGINE_AGE then
    return true;
  end;
  for i: 0..LSU_DEPTH-1 do
    if i < lsu_count & seq_older(lsu_q[i].seq, seq) then
      return false;
    end;
  end;
  return true;
end;

function frame_has_pending(f: fid_t; stores_too: boolean): boolean;
begin
  for i: 0..WINDOW-1 do
    if i < window_count & window[i].fid = f & (stores_too | window[i].kind != STORE) then
      return true;
    end;
  end;
  if stores_too then
    for i: 0..LSU_DEPTH-1 do
      if i < lsu_count & lsu_q[i].fid = f then
        return true;
      end;
    end;
  end;
  return false;
end;

function free_from(start: word_t): 0..RING;
var
  n: 0..RING;
begin
  n := 0;
  for k: 0..RING-1 do
    if start + k < RING then
      if !mem[start + k].busy & n = k then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure window_push(kind: kind_t; f: fid_t; addr: word_t);
begin
  window[window_count].kind := kind;
  window[window_count].fid := f;
  window[window_count].addr := addr;
  window_count := window_count + 1;
end;

procedure window_remove(slot: 0..WINDOW-1);
begin
  for i: 0..WINDOW-2 do
    if i >= slot & i + 1 < window_count then
      window[i] := window[i + 1];
    end;
  end;
  window_count := window_count - 1;
  undefine window[window_count];
end;

startstate "reset"
begin
  for w: word_t do
    mem[w].busy := false;
    mem[w].written := false;
    mem[w].owner := 0;
    mem[w].stored := false;
  end;
  for f: fid_t do
    undefine frames[f];
  end;
  oldest := 0;
  in_flight := 0;
  ingress_open := false;
  ingress_ptr := 0;
  phase := TAKE;
  prog_next := 0;
  batch_base := 0;
  batch_count := 0;
  batch_size := 0;
  prog_seq := 0;
  undefine lsu_q;
  lsu_count := 0;
  undefine window;
  window_count := 0;
  crc_next := 0;
  crc_count := 0;
  crc_word := 0;
  egress_next := 0;
  egress_count := 0;
end;

-- Ingress: first beat of a new frame
ruleset len: 1..MAX_LEN do
  rule "ingress first beat"
    !ingress_open & in_flight < NUM_FID - 1
  ==>
  var
    start: word_t;
    f: fid_t;
  begin
    if RING - ingress_ptr < MAX_LEN then
      start := 0;
    else
      start := ingress_ptr;
    end;
    if (START_FULL & free_from(start) >= MAX_LEN) | (!START_FULL & free_from(start) >= 1) then
      f := fid_add(oldest, in_flight);
      frames[f].start := start;
      frames[f].len := len;
      frames[f].written := 1;
      frames[f].last := (len = 1);
      undefine frames[f].crc_seq;
      frames[f].crc_done := false;
      frames[f].tx := TX_NONE;
      undefine frames[f].tx_seq;
      frames[f].egress_read := 0;
      frames[f].egress_done := false;
      assert !mem[start].busy "ingress overwrites an unreleased word";
      mem[start].busy := true;
      mem[start].written := true;
      mem[start].owner := f;
      mem[start].stored := false;
      in_flight := in_flight + 1;
      ingress_open := (len > 1);
      if len = 1 then
        ingress_ptr := (start + 1) % RING;
      end;
    end;
  end;
end;

-- Ingress: later beats, waiting for space
rule "ingress next beat"
  ingress_open
==>
var
  f: fid_t;
  w: word_t;
begin
  f := fid_add(oldest, in_flight - 1);
  w := word_at(f, frames[f].written);
  if !mem[w].busy then
    mem[w].busy := true;
    mem[w].written := true;
    mem[w].owner := f;
    mem[w].stored := false;
    frames[f].written := frames[f].written + 1;
    if frames[f].written = frames[f].len then
      frames[f].last := true;
      ingress_open := false;
      ingress_ptr := (frames[f].start + frames[f].len) % RING;
    end;
  end;
end;

-- Program: take the next visible frame, rewrite one of its words, start its CRC
ruleset k: 0..MAX_LEN-1 do
rule "program takes a frame"
  phase = TAKE & fid_dist(oldest, prog_next) < in_flight & lsu_count < LSU_DEPTH
==>
begin
  if k < frames[prog_next].len then
  if batch_count = 0 then
    batch_base := prog_next;
  end;
  lsu_q[lsu_count].fid := prog_next;
  lsu_q[lsu_count].addr := word_at(prog_next, k);
  lsu_q[lsu_count].seq := prog_seq;
  lsu_count := lsu_count + 1;
  frames[prog_next].crc_seq := (prog_seq + 1) % SEQ_MOD;
  prog_seq := (prog_seq + 2) % SEQ_MOD;
  crc_count := crc_count + 1;
  prog_next := fid_add(prog_next, 1);
  batch_count := batch_count + 1;
  if batch_count = BATCH then
    phase := WAIT_CRC;
  end;
  end;
end;
end;

-- Program: close a batch early when no further frame is visible yet
rule "program closes a partial batch"
  phase = TAKE & batch_count > 0
==>
begin
  phase := WAIT_CRC;
end;

-- Program: read every CRC result of the batch before sending
rule "program reads the CRC results"
  phase = WAIT_CRC
==>
var
  ready: boolean;
begin
  ready := true;
  for k: 0..BATCH-1 do
    if k < batch_count & !frames[fid_add(batch_base, k)].crc_done then
      ready := false;
    end;
  end;
  if ready then
    phase := SEND;
    batch_size := batch_count;
    batch_count := 0;
  end;
end;

-- Program: rewrite the header, then send or drop the frame
ruleset send: boolean do
  rule "program queues a tx descriptor"
    phase = SEND & lsu_count < LSU_DEPTH
  ==>
  var
    f: fid_t;
  begin
    f := fid_add(batch_base, batch_count);
    lsu_q[lsu_count].fid := f;
    lsu_q[lsu_count].addr := frames[f].start;
    lsu_q[lsu_count].seq := prog_seq;
    lsu_count := lsu_count + 1;
    prog_seq := (prog_seq + 1) % SEQ_MOD;
    if send then
      frames[f].tx := TX_SEND;
    else
      frames[f].tx := TX_DROP;
    end;
    frames[f].tx_seq := prog_seq;
    prog_seq := (prog_seq + 1) % SEQ_MOD;
    egress_count := egress_count + 1;
    batch_count := batch_count + 1;
    if batch_count = batch_size then
      phase := TAKE;
      batch_count := 0;
    end;
  end;
end;

-- Load-store queue head enters the window once its word is written
rule "load-store access enters the window"
  lsu_count > 0 & window_count < WINDOW
==>
var
  f: fid_t;
  w: word_t;
begin
  f := lsu_q[0].fid;
  w := lsu_q[0].addr;
  if mem[w].written | !LSU_WAITS then
    window_push(STORE, f, w);
    for i: 0..LSU_DEPTH-2 do
      if i + 1 < lsu_count then
        lsu_q[i] := lsu_q[i + 1];
      end;
    end;
    lsu_count := lsu_count - 1;
    undefine lsu_q[lsu_count];
  end;
end;

-- CRC reader: one block of the oldest command, outside the window until written
rule "CRC block enters the window"
  crc_count > 0 & window_count < WINDOW
==>
var
  f: fid_t;
  w: word_t;
begin
  f := crc_next;
  if crc_word < frames[f].written & older_lsu_entered(frames[f].crc_seq) then
    w := word_at(f, crc_word);
    window_push(CRC_READ, f, w);
    crc_word := crc_word + 1;
  end;
end;

rule "CRC command completes"
  crc_count > 0
==>
var
  f: fid_t;
begin
  f := crc_next;
  if frames[f].last & crc_word = frames[f].len & !frame_has_pending(f, false) then
    frames[f].crc_done := true;
    crc_next := fid_add(crc_next, 1);
    crc_count := crc_count - 1;
    crc_word := 0;
  end;
end;

-- Egress: frames in descriptor order, cut-through reads
rule "egress reads a block"
  egress_count > 0 & window_count < WINDOW
==>
var
  f: fid_t;
begin
  f := egress_next;
  if frames[f].tx = TX_SEND & frames[f].egress_read < frames[f].written & older_lsu_entered(frames[f].tx_seq) then
    window_push(EGRESS_READ, f, word_at(f, frames[f].egress_read));
    frames[f].egress_read := frames[f].egress_read + 1;
  end;
end;

rule "egress finishes a frame"
  egress_count > 0
==>
var
  f: fid_t;
begin
  f := egress_next;
  if frames[f].tx = TX_DROP | (frames[f].last & frames[f].egress_read = frames[f].len & !frame_has_pending(f, false)) then
    frames[f].egress_done := true;
    egress_next := fid_add(egress_next, 1);
    egress_count := egress_count - 1;
  end;
end;

-- Window: any access with no older access to the same word is performed
ruleset slot: 0..WINDOW-1 do
  rule "window performs an access"
    slot < window_count
  ==>
  var
    blocked: boolean;
    a: access_t;
  begin
    blocked := false;
    for i: 0..WINDOW-1 do
      if i < slot & window[i].addr = window[slot].addr then
        blocked := true;
      end;
    end;
    if !blocked then
      a := window[slot];
      assert mem[a.addr].written & mem[a.addr].owner = a.fid "access reaches another frame's bytes";
      if a.kind = STORE then
        mem[a.addr].stored := true;
      end;
      if a.kind = EGRESS_READ & a.addr = frames[a.fid].start then
        assert mem[a.addr].stored "egress sends a header before its rewrite";
      end;
      window_remove(slot);
    end;
  end;
end;

-- Release the oldest frame in frame order
rule "release the oldest frame"
  in_flight > 0 & frames[oldest].egress_done
==>
begin
  if !frame_has_pending(oldest, RELEASE_ALL) then
    for k: 0..MAX_LEN-1 do
      if k < frames[oldest].len then
        mem[word_at(oldest, k)].busy := false;
        mem[word_at(oldest, k)].written := false;
        mem[word_at(oldest, k)].stored := false;
        mem[word_at(oldest, k)].owner := 0;
      end;
    end;
    undefine frames[oldest];
    oldest := fid_add(oldest, 1);
    in_flight := in_flight - 1;
  end;
end;

invariant "in-flight frames fit the ring"
  in_flight <= RING;

invariant "queues stay within their bounds"
  window_count <= WINDOW & lsu_count <= LSU_DEPTH;
