-- Ingress ring protocol

-- The ring is four words long and frames are one or two words, which is the
-- smallest size at which a frame's space, the program's accesses, the CRC
-- reader, the DMA, egress and release all meet on one word. Each boolean
-- constant selects one ring rule of the specification, and the make target
-- also runs the model with each rule switched off.

const
  RING: 4;
  MAX_LEN: 2;
  NUM_FID: 6;
  BATCH: 2;
  WINDOW: 3;
  LSU_DEPTH: 2;
  SEQ_MOD: 16;
  HOLD_LAG: 5;
  START_FULL: true;
  RELEASE_ALL: true;
  LSU_WAITS: true;
  ENGINE_AGE: true;
  PERFORM_CRC: true;
  DMA_AGE: true;
  RING_HOLD: true;

type
  word_t: 0..RING-1;
  fid_t: 0..NUM_FID-1;
  len_t: 0..MAX_LEN;
  seq_t: 0..SEQ_MOD-1;
  lag_t: 0..SEQ_MOD-1;
  kind_t: enum { STORE, CRC_READ, EGRESS_READ, DMA_READ };
  phase_t: enum { TAKE, SEND };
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

  -- Seq is the age of a store or CRC block and undefined for other reads
  access_t: record
    kind: kind_t;
    fid: fid_t;
    addr: word_t;
    seq: seq_t;
  end;

  lsu_op_t: record
    fid: fid_t;
    addr: word_t;
    seq: seq_t;
  end;

  dma_cmd_t: record
    fid: fid_t;
    addr: word_t;
    seq: seq_t;
    entered: boolean;
  end;

var
  mem: array [word_t] of word_state_t;
  frames: array [fid_t] of frame_t;

  -- Frame ids in flight run from oldest to ingress
  oldest: fid_t;
  in_flight: 0..NUM_FID;
  ingress_open: boolean;
  next_start: word_t;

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

  -- One DMA command that copies a ring word to the host
  dma_busy: boolean;
  dma: dma_cmd_t;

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

function seq_lag(s: seq_t): lag_t;
begin
  return (prog_seq + SEQ_MOD - s) % SEQ_MOD;
end;

function word_at(f: fid_t; k: len_t): word_t;
begin
  return (frames[f].start + k) % RING;
end;

function in_flight_frame(f: fid_t): boolean;
begin
  return fid_dist(oldest, f) < in_flight;
end;

-- Ring state as the core sees it
function wr_ptr(): word_t;
var
  f: fid_t;
begin
  if ingress_open then
    f := fid_add(oldest, in_flight - 1);
    return word_at(f, frames[f].written);
  end;
  return next_start;
end;

function free_end(): word_t;
begin
  if in_flight > 0 then
    return frames[oldest].start;
  end;
  return wr_ptr();
end;

-- Hold while the next frame's start lies inside a frame not yet released
function ring_hold(): boolean;
var
  f: fid_t;
begin
  if !RING_HOLD | ingress_open then
    return false;
  end;
  for n: 0..NUM_FID-1 do
    if n < in_flight then
      f := fid_add(oldest, n);
      for k: 0..MAX_LEN-1 do
        if k < frames[f].len & word_at(f, k) = next_start then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function unwritten(w: word_t): boolean;
var
  from: word_t;
  upto: word_t;
begin
  if ring_hold() then
    return false;
  end;
  from := wr_ptr();
  upto := free_end();
  return ((w + RING - from) % RING) < ((upto + RING - from) % RING);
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

-- Perform age: any load-store access, CRC read or DMA read older than seq left unperformed
function older_unperformed(seq: seq_t): boolean;
var
  f: fid_t;
begin
  if DMA_AGE & dma_busy then
    if seq_older(dma.seq, seq) then
      return true;
    end;
  end;
  for i: 0..LSU_DEPTH-1 do
    if i < lsu_count & RELEASE_ALL & seq_older(lsu_q[i].seq, seq) then
      return true;
    end;
  end;
  for i: 0..WINDOW-1 do
    if i < window_count then
      if (window[i].kind = STORE & RELEASE_ALL) | (window[i].kind = CRC_READ & PERFORM_CRC) then
        if seq_older(window[i].seq, seq) then
          return true;
        end;
      end;
    end;
  end;
  if PERFORM_CRC then
    for n: 0..NUM_FID-1 do
      if n < crc_count then
        f := fid_add(crc_next, n);
        if (n > 0 | crc_word < frames[f].len) & seq_older(frames[f].crc_seq, seq) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function max_lag(lag: lag_t; s: seq_t): lag_t;
begin
  if seq_lag(s) > lag then
    return seq_lag(s);
  end;
  return lag;
end;

-- Largest lag of an age the core or the port still holds
function oldest_lag(): lag_t;
var
  lag: lag_t;
begin
  lag := 0;
  for i: 0..LSU_DEPTH-1 do
    if i < lsu_count then
      lag := max_lag(lag, lsu_q[i].seq);
    end;
  end;
  for i: 0..WINDOW-1 do
    if i < window_count & (window[i].kind = STORE | window[i].kind = CRC_READ) then
      lag := max_lag(lag, window[i].seq);
    end;
  end;
  for n: 0..NUM_FID-1 do
    if n < crc_count then
      lag := max_lag(lag, frames[fid_add(crc_next, n)].crc_seq);
    end;
    if n < in_flight & frames[fid_add(oldest, n)].tx != TX_NONE then
      lag := max_lag(lag, frames[fid_add(oldest, n)].tx_seq);
    end;
  end;
  if dma_busy then
    lag := max_lag(lag, dma.seq);
  end;
  return lag;
end;

function frame_has_pending(f: fid_t; kind: kind_t): boolean;
begin
  for i: 0..WINDOW-1 do
    if i < window_count & window[i].fid = f & window[i].kind = kind then
      return true;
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

procedure window_push(kind: kind_t; f: fid_t; addr: word_t; seq: seq_t);
begin
  window[window_count].kind := kind;
  window[window_count].fid := f;
  window[window_count].addr := addr;
  if kind = STORE | kind = CRC_READ then
    window[window_count].seq := seq;
  else
    undefine window[window_count].seq;
  end;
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

procedure lsu_push(f: fid_t; addr: word_t);
begin
  lsu_q[lsu_count].fid := f;
  lsu_q[lsu_count].addr := addr;
  lsu_q[lsu_count].seq := prog_seq;
  lsu_count := lsu_count + 1;
  prog_seq := (prog_seq + 1) % SEQ_MOD;
end;

-- Rebase every age on the oldest one still held, so that equal orders give equal states
procedure rebase();
var
  base: seq_t;
  f: fid_t;
begin
  base := (prog_seq + SEQ_MOD - oldest_lag()) % SEQ_MOD;
  prog_seq := (prog_seq + SEQ_MOD - base) % SEQ_MOD;
  for i: 0..LSU_DEPTH-1 do
    if i < lsu_count then
      lsu_q[i].seq := (lsu_q[i].seq + SEQ_MOD - base) % SEQ_MOD;
    end;
  end;
  for i: 0..WINDOW-1 do
    if i < window_count & (window[i].kind = STORE | window[i].kind = CRC_READ) then
      window[i].seq := (window[i].seq + SEQ_MOD - base) % SEQ_MOD;
    end;
  end;
  for n: 0..NUM_FID-1 do
    if n < crc_count then
      f := fid_add(crc_next, n);
      frames[f].crc_seq := (frames[f].crc_seq + SEQ_MOD - base) % SEQ_MOD;
    end;
  end;
  for n: 0..NUM_FID-1 do
    if n < in_flight then
      f := fid_add(oldest, n);
      if !isundefined(frames[f].tx_seq) then
        frames[f].tx_seq := (frames[f].tx_seq + SEQ_MOD - base) % SEQ_MOD;
      end;
    end;
  end;
  if dma_busy then
    dma.seq := (dma.seq + SEQ_MOD - base) % SEQ_MOD;
  end;
end;

-- Renumber frames by an even offset so that the oldest is 0 or 1, which keeps
-- each frame's parity and so its skew; states that differ only by the offset
-- are one
procedure renumber();
var
  base: fid_t;
  old_frames: array [fid_t] of frame_t;
begin
  base := oldest - oldest % 2;
  if base = 0 then
    return;
  end;
  old_frames := frames;
  for f: fid_t do
    frames[f] := old_frames[fid_add(f, base)];
  end;
  for w: word_t do
    if mem[w].busy then
      mem[w].owner := fid_add(mem[w].owner, NUM_FID - base);
    end;
  end;
  for i: 0..WINDOW-1 do
    if i < window_count then
      window[i].fid := fid_add(window[i].fid, NUM_FID - base);
    end;
  end;
  for i: 0..LSU_DEPTH-1 do
    if i < lsu_count then
      lsu_q[i].fid := fid_add(lsu_q[i].fid, NUM_FID - base);
    end;
  end;
  if dma_busy then
    dma.fid := fid_add(dma.fid, NUM_FID - base);
  end;
  oldest := fid_add(oldest, NUM_FID - base);
  prog_next := fid_add(prog_next, NUM_FID - base);
  batch_base := fid_add(batch_base, NUM_FID - base);
  crc_next := fid_add(crc_next, NUM_FID - base);
  egress_next := fid_add(egress_next, NUM_FID - base);
end;

-- Complete the oldest CRC command once its last block is performed
procedure crc_complete();
var
  f: fid_t;
begin
  if crc_count > 0 then
    f := crc_next;
    if crc_word = frames[f].len & !frame_has_pending(f, CRC_READ) then
      frames[f].crc_done := true;
      undefine frames[f].crc_seq;
      crc_next := fid_add(crc_next, 1);
      crc_count := crc_count - 1;
      crc_word := 0;
    end;
  end;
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
  next_start := 0;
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
  dma_busy := false;
  undefine dma;
end;

-- Place the next frame after tlast, back at the ring base plus its skew when a largest frame would not fit
procedure place_next(f: fid_t);
var
  frame_end: word_t;
begin
  frame_end := (frames[f].start + frames[f].len) % RING;
  if RING - frame_end < MAX_LEN then
    next_start := fid_add(f, 1) % 2;
  else
    next_start := frame_end;
  end;
end;

-- Ingress: first beat of a new frame
ruleset len: 1..MAX_LEN do
  rule "ingress first beat"
    !ingress_open & in_flight < NUM_FID - 1
  ==>
  var
    f: fid_t;
  begin
    if (START_FULL & free_from(next_start) >= MAX_LEN) | (!START_FULL & free_from(next_start) >= 1) then
      f := fid_add(oldest, in_flight);
      frames[f].start := next_start;
      frames[f].len := len;
      frames[f].written := 1;
      frames[f].last := (len = 1);
      undefine frames[f].crc_seq;
      frames[f].crc_done := false;
      frames[f].tx := TX_NONE;
      undefine frames[f].tx_seq;
      frames[f].egress_read := 0;
      frames[f].egress_done := false;
      assert !mem[next_start].busy "ingress overwrites an unreleased word";
      mem[next_start].busy := true;
      mem[next_start].written := true;
      mem[next_start].owner := f;
      mem[next_start].stored := false;
      in_flight := in_flight + 1;
      ingress_open := (len > 1);
      if len = 1 then
        place_next(f);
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
      place_next(f);
    end;
  end;
end;

-- Program: take the next visible frame, store to one of its words, start its CRC,
-- and copy its header to the host when the DMA is free
ruleset k: 0..MAX_LEN-1; copy: boolean do
rule "program takes a frame"
  phase = TAKE & in_flight_frame(prog_next) & lsu_count < LSU_DEPTH & oldest_lag() < HOLD_LAG
==>
begin
  if k < frames[prog_next].len & (!copy | !dma_busy) then
    if batch_count = 0 then
      batch_base := prog_next;
    end;
    lsu_push(prog_next, word_at(prog_next, k));
    frames[prog_next].crc_seq := prog_seq;
    prog_seq := (prog_seq + 1) % SEQ_MOD;
    crc_count := crc_count + 1;
    if copy then
      dma_busy := true;
      dma.fid := prog_next;
      dma.addr := frames[prog_next].start;
      dma.seq := prog_seq;
      dma.entered := false;
      prog_seq := (prog_seq + 1) % SEQ_MOD;
    end;
    prog_next := fid_add(prog_next, 1);
    batch_count := batch_count + 1;
    if batch_count = BATCH then
      phase := SEND;
      batch_size := batch_count;
      batch_count := 0;
    end;
  end;
end;
end;

-- Program: close a batch early when no further frame is visible yet
rule "program closes a partial batch"
  phase = TAKE & batch_count > 0
==>
begin
  phase := SEND;
  batch_size := batch_count;
  batch_count := 0;
end;

-- Program: rewrite the header, then send the frame once its CRC is read, or drop it
ruleset send: boolean do
  rule "program queues a tx descriptor"
    phase = SEND & lsu_count < LSU_DEPTH & oldest_lag() < HOLD_LAG
  ==>
  var
    f: fid_t;
  begin
    f := fid_add(batch_base, batch_count);
    if !send | frames[f].crc_done then
      lsu_push(f, frames[f].start);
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
        batch_size := 0;
      end;
    end;
  end;
end;

-- Load-store queue head enters the window once its word is written
rule "load-store access enters the window"
  lsu_count > 0 & window_count < WINDOW
==>
begin
  if !unwritten(lsu_q[0].addr) | !LSU_WAITS then
    window_push(STORE, lsu_q[0].fid, lsu_q[0].addr, lsu_q[0].seq);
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
  if crc_word < frames[f].len then
    w := word_at(f, crc_word);
    if !unwritten(w) & older_lsu_entered(frames[f].crc_seq) then
      window_push(CRC_READ, f, w, frames[f].crc_seq);
      crc_word := crc_word + 1;
    end;
  end;
end;

-- DMA: reads its source once older stores have entered the window
rule "DMA read enters the window"
  dma_busy & !dma.entered & window_count < WINDOW
==>
begin
  if older_lsu_entered(dma.seq) then
    window_push(DMA_READ, dma.fid, dma.addr, dma.seq);
    dma.entered := true;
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
    window_push(EGRESS_READ, f, word_at(f, frames[f].egress_read), 0);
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
  if frames[f].tx = TX_DROP | (frames[f].last & frames[f].egress_read = frames[f].len & !frame_has_pending(f, EGRESS_READ)) then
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
      if a.kind = DMA_READ then
        assert mem[a.addr].written & mem[a.addr].owner = a.fid "a DMA read reaches another frame's bytes";
      else
        assert mem[a.addr].written & mem[a.addr].owner = a.fid "access reaches another frame's bytes";
      end;
      if a.kind = STORE then
        mem[a.addr].stored := true;
      end;
      if a.kind = EGRESS_READ & a.addr = frames[a.fid].start then
        assert mem[a.addr].stored "egress sends a header before its rewrite";
      end;
      if a.kind = DMA_READ then
        dma_busy := false;
        undefine dma;
      end;
      window_remove(slot);
      if a.kind = CRC_READ then
        crc_complete();
      end;
      rebase();
    end;
  end;
end;

-- Release the oldest frame once its descriptor is done and no older access is left
rule "release the oldest frame"
  in_flight > 0 & frames[oldest].egress_done & frames[oldest].last
==>
begin
  if !older_unperformed(frames[oldest].tx_seq) then
    for k: 0..MAX_LEN-1 do
      if k < frames[oldest].len then
        mem[word_at(oldest, k)].busy := false;
        mem[word_at(oldest, k)].written := false;
        mem[word_at(oldest, k)].stored := false;
        mem[word_at(oldest, k)].owner := 0;
      end;
    end;
    if fid_dist(crc_next, oldest) < crc_count then
      undefine frames[oldest].tx;
      undefine frames[oldest].tx_seq;
      undefine frames[oldest].egress_read;
      undefine frames[oldest].egress_done;
    else
      undefine frames[oldest];
    end;
    oldest := fid_add(oldest, 1);
    in_flight := in_flight - 1;
    rebase();
    renumber();
  end;
end;

invariant "in-flight frames fit the ring"
  in_flight <= RING;

invariant "queues stay within their bounds"
  window_count <= WINDOW & lsu_count <= LSU_DEPTH;

invariant "ages stay within the range of the sequence compare"
  oldest_lag() < SEQ_MOD / 2;
