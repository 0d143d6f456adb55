-- Frame-slot ownership of one head

const
  NUM_SLOTS: 2;
  NUM_TILES: 2;
  NUM_EPOCHS: 2;
  QUEUE_DEPTH: 3;

  -- Design choices, each set to true in the checked model
  DRAIN_WAITS_ENGINES: true;
  DRAIN_WAITS_DOPPLER: true;
  MARKER_NEEDS_FENCE: true;
  RANGE_TAG_BY_COUNT: true;
  COUNT_CLEARED_ON_EPOCH: true;
  OLDER_FIRST: true;

  -- Off only to see the data-level symptom of a stale job
  CHECK_STALE_JOBS: true;

type
  SlotId: 0..NUM_SLOTS-1;
  TileId: 0..NUM_TILES-1;
  TileCount: 0..NUM_TILES;
  Epoch: 0..NUM_EPOCHS-1;
  QueueCount: 0..QUEUE_DEPTH;
  QueueIndex: 0..QUEUE_DEPTH-1;

  SlotState: enum { FREE, FILLING, WRITTEN, TRANSFORMING, GATHERING, ABORTING };
  Client: enum { CUBE_WR, DOPPLER_RD, DOPPLER_WR, ANGLE_RD };
  RegionPhase: enum { EMPTY, RANGE_DATA, VC_DATA, JUNK };
  DopplerPhase: enum { DOP_READ, DOP_READ_WAIT, DOP_WORK, DOP_WRITE, DOP_WRITE_WAIT };
  AnglePhase: enum { ANG_GATHER, ANG_GATHER_WAIT, ANG_REPLY };
  ItemKind: enum { CELL, MARKER };
  FreeKind: enum { NONE_YET, BY_DONE, BY_ABORT };

  Slot: record
    state: SlotState;
    epoch: Epoch;
    cc_sent: boolean;
    next_tile: TileCount;
    fenced: TileCount;
    done: boolean;
  end;

  TxnState: enum { NO_TXN, REQUESTED, ANSWERED };

  Tagged: record
    valid: boolean;
    slot: SlotId;
    epoch: Epoch;
  end;

  TileMsg: record
    valid: boolean;
    slot: SlotId;
    tile: TileId;
    epoch: Epoch;
  end;

  Region: record
    phase: RegionPhase;
    acked: boolean;
  end;

  CubeBuffer: record
    valid: boolean;
    slot: SlotId;
    epoch: Epoch;
    next_tile: TileCount;
  end;

  CubeCount: record
    counting: boolean;
    epoch: Epoch;
    acked: TileCount;
  end;

  DopplerJob: record
    valid: boolean;
    slot: SlotId;
    tile: TileId;
    epoch: Epoch;
    phase: DopplerPhase;
  end;

  DetectFrame: record
    open: boolean;
    slot: SlotId;
    epoch: Epoch;
    next_tile: TileCount;
  end;

  Item: record
    kind: ItemKind;
    slot: SlotId;
    tile: TileId;
    epoch: Epoch;
  end;

  AngleJob: record
    valid: boolean;
    kind: ItemKind;
    slot: SlotId;
    tile: TileId;
    epoch: Epoch;
    phase: AnglePhase;
  end;

var
  slot: array [SlotId] of Slot;
  older: SlotId;
  purge: boolean;
  last_free: FreeKind;

  ingest_open: Tagged;
  ingest_cc: Tagged;
  range_job: Tagged;
  cube_buf: CubeBuffer;
  cube_count: array [SlotId] of CubeCount;
  written_msg: Tagged;
  txns: array [Client] of array [SlotId] of array [TileId] of array [Epoch] of TxnState;
  memory: array [SlotId] of array [TileId] of Region;
  doppler: DopplerJob;
  nci_msg: TileMsg;
  fence_msg: TileMsg;
  detect: DetectFrame;
  queue: array [QueueIndex] of Item;
  queue_count: QueueCount;
  angle: AngleJob;
  done_msg: Tagged;

-- Helpers

function next_epoch(e: Epoch): Epoch;
begin
  if e = NUM_EPOCHS - 1 then
    return 0;
  else
    return e + 1;
  endif;
end;

function other(s: SlotId): SlotId;
begin
  if s = 0 then
    return 1;
  else
    return 0;
  endif;
end;

function stale(s: SlotId; e: Epoch): boolean;
begin
  return slot[s].epoch != e;
end;

function has_free_slot(): boolean;
begin
  return exists s: SlotId do slot[s].state = FREE endexists;
end;

function lowest_free(): SlotId;
begin
  for s: SlotId do
    if slot[s].state = FREE then
      return s;
    endif;
  endfor;
  error "no free slot";
  return 0;
end;

function txn_pending(s: SlotId; c: Client): boolean;
begin
  return exists t: TileId do exists e: Epoch do txns[c][s][t][e] != NO_TXN endexists endexists;
end;

function tag_holds(m: Tagged; s: SlotId): boolean;
begin
  return m.valid & m.slot = s;
end;

function tile_holds(m: TileMsg; s: SlotId): boolean;
begin
  return m.valid & m.slot = s;
end;

function queue_holds(s: SlotId): boolean;
begin
  return exists i: QueueIndex do i < queue_count & queue[i].slot = s endexists;
end;

-- Busy bits as the units drive them
function ingest_busy(s: SlotId): boolean;
begin
  return tag_holds(ingest_open, s) | tag_holds(ingest_cc, s) | tag_holds(range_job, s);
end;

function cube_busy(s: SlotId): boolean;
begin
  return (cube_buf.valid & cube_buf.slot = s) | txn_pending(s, CUBE_WR)
         | tag_holds(written_msg, s);
end;

function doppler_busy(s: SlotId): boolean;
begin
  return (doppler.valid & doppler.slot = s) | txn_pending(s, DOPPLER_RD)
         | txn_pending(s, DOPPLER_WR) | tile_holds(nci_msg, s) | tile_holds(fence_msg, s);
end;

function detect_busy(s: SlotId): boolean;
begin
  return (detect.open & detect.slot = s) | queue_holds(s);
end;

function angle_busy(s: SlotId): boolean;
begin
  return (angle.valid & angle.slot = s) | txn_pending(s, ANGLE_RD) | tag_holds(done_msg, s);
end;

function fabric_busy(s: SlotId): boolean;
begin
  return exists c: Client do txn_pending(s, c) endexists;
end;

function slot_idle(s: SlotId): boolean;
begin
  if DRAIN_WAITS_ENGINES then
    return !ingest_busy(s) & !cube_busy(s) & (!DRAIN_WAITS_DOPPLER | !doppler_busy(s))
           & !detect_busy(s) & !angle_busy(s) & !fabric_busy(s) & !tile_holds(nci_msg, s);
  else
    return !fabric_busy(s);
  endif;
end;

-- A stale job anywhere once its slot has left ABORTING
function stale_outside_abort(s: SlotId): boolean;
begin
  if slot[s].state = ABORTING then
    return false;
  endif;
  return (ingest_cc.valid & ingest_cc.slot = s & stale(s, ingest_cc.epoch))
       | (range_job.valid & range_job.slot = s & stale(s, range_job.epoch))
       | (cube_buf.valid & cube_buf.slot = s & stale(s, cube_buf.epoch))
       | (written_msg.valid & written_msg.slot = s & stale(s, written_msg.epoch))
       | (doppler.valid & doppler.slot = s & stale(s, doppler.epoch))
       | (nci_msg.valid & nci_msg.slot = s & stale(s, nci_msg.epoch))
       | (fence_msg.valid & fence_msg.slot = s & stale(s, fence_msg.epoch))
       | (angle.valid & angle.slot = s & stale(s, angle.epoch))
       | (done_msg.valid & done_msg.slot = s & stale(s, done_msg.epoch))
       | (exists i: QueueIndex do
            i < queue_count & queue[i].slot = s & stale(s, queue[i].epoch) endexists)
       | (exists c: Client do exists t: TileId do exists e: Epoch do
            txns[c][s][t][e] != NO_TXN & stale(s, e) endexists endexists endexists);
end;

-- Dispatch order: the older frame of the head keeps the Doppler engine first
function older_first(s: SlotId): boolean;
var o: SlotId;
begin
  o := other(s);
  if older = s | !OLDER_FIRST then
    return true;
  endif;
  return slot[o].state = FREE | slot[o].state = ABORTING | slot[o].state = GATHERING
         | (slot[o].state = TRANSFORMING & slot[o].next_tile = NUM_TILES);
end;

procedure clear_tagged(var m: Tagged);
begin
  m.valid := false;
  undefine m.slot;
  undefine m.epoch;
end;

procedure clear_tile_msg(var m: TileMsg);
begin
  m.valid := false;
  undefine m.slot;
  undefine m.tile;
  undefine m.epoch;
end;

procedure clear_slot(s: SlotId);
begin
  slot[s].state := FREE;
  undefine slot[s].cc_sent;
  undefine slot[s].next_tile;
  undefine slot[s].fenced;
  undefine slot[s].done;
  for t: TileId do
    memory[s][t].phase := EMPTY;
    undefine memory[s][t].acked;
  endfor;
end;

procedure pop_queue();
begin
  for i: QueueIndex do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[queue_count - 1];
  queue_count := queue_count - 1;
end;

procedure push_queue(k: ItemKind; s: SlotId; t: TileId; e: Epoch);
begin
  assert queue_count < QUEUE_DEPTH "cell queue overflow";
  queue[queue_count].kind := k;
  queue[queue_count].slot := s;
  queue[queue_count].tile := t;
  queue[queue_count].epoch := e;
  queue_count := queue_count + 1;
end;

procedure abort_slot(s: SlotId);
begin
  slot[s].state := ABORTING;
  slot[s].epoch := next_epoch(slot[s].epoch);
  if COUNT_CLEARED_ON_EPOCH then
    cube_count[s].counting := false;
    undefine cube_count[s].epoch;
    undefine cube_count[s].acked;
  endif;
  undefine slot[s].cc_sent;
  undefine slot[s].next_tile;
  undefine slot[s].fenced;
  undefine slot[s].done;
end;

procedure add_txn(c: Client; s: SlotId; t: TileId; e: Epoch);
begin
  if txns[c][s][t][e] != NO_TXN then
    error "two requests of one job on one region";
  endif;
  txns[c][s][t][e] := REQUESTED;
end;

procedure retire_doppler();
begin
  doppler.valid := false;
  undefine doppler.slot;
  undefine doppler.tile;
  undefine doppler.epoch;
  undefine doppler.phase;
end;

startstate "reset"
begin
  for s: SlotId do
    slot[s].epoch := 0;
    clear_slot(s);
    cube_count[s].counting := false;
    undefine cube_count[s].epoch;
    undefine cube_count[s].acked;
  endfor;
  for c: Client do
    for s: SlotId do
      for t: TileId do
        for e: Epoch do
          txns[c][s][t][e] := NO_TXN;
        endfor;
      endfor;
    endfor;
  endfor;
  older := 0;
  purge := false;
  last_free := NONE_YET;
  clear_tagged(ingest_open);
  clear_tagged(ingest_cc);
  clear_tagged(range_job);
  clear_tagged(written_msg);
  clear_tagged(done_msg);
  cube_buf.valid := false;
  undefine cube_buf.slot;
  undefine cube_buf.epoch;
  undefine cube_buf.next_tile;
  doppler.valid := false;
  undefine doppler.slot;
  undefine doppler.tile;
  undefine doppler.epoch;
  undefine doppler.phase;
  clear_tile_msg(nci_msg);
  clear_tile_msg(fence_msg);
  detect.open := false;
  undefine detect.slot;
  undefine detect.epoch;
  undefine detect.next_tile;
  undefine queue;
  queue_count := 0;
  angle.valid := false;
  undefine angle.kind;
  undefine angle.slot;
  undefine angle.tile;
  undefine angle.epoch;
  undefine angle.phase;
end;

-- Ingest: frame start, frame end and frame drop

rule "ingest frame start"
  !ingest_open.valid & !purge & has_free_slot()
==>
var s: SlotId;
begin
  s := lowest_free();
  if slot[other(s)].state = FREE then
    older := s;
  else
    older := other(s);
  endif;
  slot[s].state := FILLING;
  slot[s].cc_sent := false;
  slot[s].next_tile := 0;
  slot[s].fenced := 0;
  slot[s].done := false;
  ingest_open.valid := true;
  ingest_open.slot := s;
  ingest_open.epoch := slot[s].epoch;
end;

rule "ingest frame end"
  ingest_open.valid & !ingest_cc.valid
==>
begin
  ingest_cc := ingest_open;
  clear_tagged(ingest_open);
end;

rule "ingest frame drop"
  ingest_open.valid
==>
var s: SlotId;
begin
  s := ingest_open.slot;
  if slot[s].state != FILLING | stale(s, ingest_open.epoch) then
    error "frame drop for a slot that is not filling";
  endif;
  abort_slot(s);
  clear_tagged(ingest_open);
end;

-- Scheduler: range dispatch, tagged with the slot the channel-chirp belongs to

rule "range dispatch"
  ingest_cc.valid & !range_job.valid & !cube_buf.valid & !purge
  & (exists s: SlotId do slot[s].state = FILLING endexists)
==>
var s: SlotId;
begin
  if RANGE_TAG_BY_COUNT then
    if slot[older].state = FILLING & !slot[older].cc_sent then
      s := older;
    else
      s := other(older);
    endif;
  else
    if slot[older].state = FILLING then
      s := older;
    else
      s := other(older);
    endif;
  endif;
  if s != ingest_cc.slot | stale(s, ingest_cc.epoch) | slot[s].state != FILLING then
    error "range dispatch tag differs from the channel-chirp";
  endif;
  slot[s].cc_sent := true;
  range_job := ingest_cc;
  clear_tagged(ingest_cc);
end;

-- Cube writer: chirp buffer, segment writes and write responses

rule "range output reaches cube writer"
  range_job.valid & !cube_buf.valid
==>
begin
  if !stale(range_job.slot, range_job.epoch) then
    cube_buf.valid := true;
    cube_buf.slot := range_job.slot;
    cube_buf.epoch := range_job.epoch;
    cube_buf.next_tile := 0;
  endif;
  clear_tagged(range_job);
end;

rule "cube writer issues segment"
  cube_buf.valid
==>
begin
  add_txn(CUBE_WR, cube_buf.slot, cube_buf.next_tile, cube_buf.epoch);
  if cube_buf.next_tile = NUM_TILES - 1 then
    cube_buf.valid := false;
    undefine cube_buf.slot;
    undefine cube_buf.epoch;
    undefine cube_buf.next_tile;
  else
    cube_buf.next_tile := cube_buf.next_tile + 1;
  endif;
end;

ruleset s: SlotId do
  rule "scheduler takes written"
    written_msg.valid & written_msg.slot = s
  ==>
  begin
    if !stale(s, written_msg.epoch) then
      if slot[s].state = FILLING then
        slot[s].state := WRITTEN;
      else
        error "written for a slot that is not filling";
      endif;
    endif;
    clear_tagged(written_msg);
  end;
endruleset;

-- Memory: requests land, then their responses return to the client

ruleset c: Client; s: SlotId; t: TileId; e: Epoch do
  rule "memory takes request"
    txns[c][s][t][e] = REQUESTED
  ==>
  var late: boolean;
  begin
    late := stale(s, e);
    switch c
    case CUBE_WR:
      if late then
        if slot[s].state != ABORTING then
          error "stale range write lands in a reused slot";
        endif;
        memory[s][t].phase := JUNK;
        undefine memory[s][t].acked;
      else
        if memory[s][t].phase != EMPTY then
          error "cube region written twice in one frame";
        endif;
        memory[s][t].phase := RANGE_DATA;
        memory[s][t].acked := false;
      endif;
    case DOPPLER_RD:
      if !late & !(memory[s][t].phase = RANGE_DATA & memory[s][t].acked) then
        error "tile read before its range data was acknowledged";
      endif;
    case DOPPLER_WR:
      if late then
        if slot[s].state != ABORTING then
          error "stale write-back lands in a reused slot";
        endif;
        memory[s][t].phase := JUNK;
        undefine memory[s][t].acked;
      else
        if memory[s][t].phase != RANGE_DATA then
          error "write-back into a region without range data";
        endif;
        memory[s][t].phase := VC_DATA;
        memory[s][t].acked := false;
      endif;
    case ANGLE_RD:
      if !late & !(memory[s][t].phase = VC_DATA & memory[s][t].acked) then
        error "gather from a tile that is not fenced";
      endif;
    endswitch;
    txns[c][s][t][e] := ANSWERED;
  end;
endruleset;

ruleset s: SlotId; t: TileId; e: Epoch do
  rule "cube writer takes response"
    txns[CUBE_WR][s][t][e] = ANSWERED & !written_msg.valid
  ==>
  begin
    txns[CUBE_WR][s][t][e] := NO_TXN;
    if !stale(s, e) then
      memory[s][t].acked := true;
      if !cube_count[s].counting then
        cube_count[s].counting := true;
        cube_count[s].epoch := e;
        cube_count[s].acked := 0;
      elsif cube_count[s].epoch != e then
        cube_count[s].epoch := e;
        cube_count[s].acked := 0;
      endif;
      cube_count[s].acked := cube_count[s].acked + 1;
      if cube_count[s].acked = NUM_TILES then
        cube_count[s].counting := false;
        undefine cube_count[s].epoch;
        undefine cube_count[s].acked;
        written_msg.valid := true;
        written_msg.slot := s;
        written_msg.epoch := e;
      endif;
    endif;
  end;

  rule "doppler takes read data"
    txns[DOPPLER_RD][s][t][e] = ANSWERED
  ==>
  begin
    if !(doppler.valid & doppler.phase = DOP_READ_WAIT & doppler.slot = s
         & doppler.tile = t & doppler.epoch = e) then
      error "read data that the doppler engine does not expect";
    endif;
    txns[DOPPLER_RD][s][t][e] := NO_TXN;
    doppler.phase := DOP_WORK;
  end;

  rule "doppler takes write response"
    txns[DOPPLER_WR][s][t][e] = ANSWERED & !fence_msg.valid
  ==>
  begin
    if !(doppler.valid & doppler.phase = DOP_WRITE_WAIT & doppler.slot = s
         & doppler.tile = t & doppler.epoch = e) then
      error "write response that the doppler engine does not expect";
    endif;
    txns[DOPPLER_WR][s][t][e] := NO_TXN;
    if !stale(s, e) then
      memory[s][t].acked := true;
      fence_msg.valid := true;
      fence_msg.slot := s;
      fence_msg.tile := t;
      fence_msg.epoch := e;
    endif;
    retire_doppler();
  end;

  rule "angle takes gather data"
    txns[ANGLE_RD][s][t][e] = ANSWERED
  ==>
  begin
    if !(angle.valid & angle.phase = ANG_GATHER_WAIT & angle.slot = s
         & angle.tile = t & angle.epoch = e) then
      error "gather data that the angle engine does not expect";
    endif;
    txns[ANGLE_RD][s][t][e] := NO_TXN;
    angle.phase := ANG_REPLY;
  end;
endruleset;

-- Scheduler: Doppler dispatch, tiles of a slot in order, older frame first

ruleset s: SlotId do
  rule "doppler dispatch"
    !doppler.valid & !purge
    & (slot[s].state = WRITTEN | slot[s].state = TRANSFORMING)
    & slot[s].next_tile < NUM_TILES & older_first(s)
  ==>
  begin
    doppler.valid := true;
    doppler.slot := s;
    doppler.tile := slot[s].next_tile;
    doppler.epoch := slot[s].epoch;
    doppler.phase := DOP_READ;
    slot[s].state := TRANSFORMING;
    slot[s].next_tile := slot[s].next_tile + 1;
  end;
endruleset;

-- Doppler engine: read, transform, NCI rows, write-back; a stale job retires at each step



rule "doppler issues read"
  doppler.valid & doppler.phase = DOP_READ
==>
begin
  if stale(doppler.slot, doppler.epoch) then
    retire_doppler();
  else
    add_txn(DOPPLER_RD, doppler.slot, doppler.tile, doppler.epoch);
    doppler.phase := DOP_READ_WAIT;
  endif;
end;

rule "doppler sends NCI rows"
  doppler.valid & doppler.phase = DOP_WORK & !nci_msg.valid
==>
begin
  if stale(doppler.slot, doppler.epoch) then
    retire_doppler();
  else
    nci_msg.valid := true;
    nci_msg.slot := doppler.slot;
    nci_msg.tile := doppler.tile;
    nci_msg.epoch := doppler.epoch;
    doppler.phase := DOP_WRITE;
  endif;
end;

rule "doppler issues write-back"
  doppler.valid & doppler.phase = DOP_WRITE
==>
begin
  if stale(doppler.slot, doppler.epoch) then
    retire_doppler();
  else
    add_txn(DOPPLER_WR, doppler.slot, doppler.tile, doppler.epoch);
    doppler.phase := DOP_WRITE_WAIT;
  endif;
end;

-- Scheduler takes fences, in order per slot

rule "scheduler takes fence"
  fence_msg.valid
==>
var s: SlotId;
begin
  s := fence_msg.slot;
  if !stale(s, fence_msg.epoch) then
    if slot[s].state = TRANSFORMING & fence_msg.tile = slot[s].fenced then
      slot[s].fenced := slot[s].fenced + 1;
      if slot[s].fenced = NUM_TILES then
        slot[s].state := GATHERING;
      endif;
    else
      error "fence that the slot does not expect";
    endif;
  endif;
  clear_tile_msg(fence_msg);
end;

-- Detection: NCI rows of a head in frame order, detected cells and the frame-end marker

ruleset found: boolean do
  rule "detection takes NCI rows"
    nci_msg.valid & queue_count + 2 <= QUEUE_DEPTH
  ==>
  var s: SlotId; t: TileId; e: Epoch;
  begin
    s := nci_msg.slot;
    t := nci_msg.tile;
    e := nci_msg.epoch;
    clear_tile_msg(nci_msg);
    if !stale(s, e) then
      if !detect.open then
        if t != 0 then
          error "NCI rows start a frame in mid-cube";
        endif;
        detect.open := true;
        detect.slot := s;
        detect.epoch := e;
        detect.next_tile := 0;
      endif;
      if detect.slot != s | detect.epoch != e | detect.next_tile != t then
        error "NCI rows out of frame order";
      endif;
      if found then
        push_queue(CELL, s, t, e);
      endif;
      if t = NUM_TILES - 1 then
        push_queue(MARKER, s, t, e);
        detect.open := false;
        undefine detect.slot;
        undefine detect.epoch;
        undefine detect.next_tile;
      else
        detect.next_tile := t + 1;
      endif;
    endif;
  end;
endruleset;

-- Scheduler: angle pop, a cell only from a fenced tile

rule "angle pop"
  queue_count > 0 & !angle.valid
  & (stale(queue[0].slot, queue[0].epoch)
     | (queue[0].kind = CELL & !isundefined(slot[queue[0].slot].fenced)
        & slot[queue[0].slot].fenced > queue[0].tile)
     | (queue[0].kind = MARKER
        & (!MARKER_NEEDS_FENCE | slot[queue[0].slot].state = GATHERING)))
==>
begin
  angle.valid := true;
  angle.kind := queue[0].kind;
  angle.slot := queue[0].slot;
  angle.tile := queue[0].tile;
  angle.epoch := queue[0].epoch;
  if queue[0].kind = CELL then
    angle.phase := ANG_GATHER;
  else
    angle.phase := ANG_REPLY;
  endif;
  pop_queue();
end;

-- Angle engine and point output

rule "angle issues gather"
  angle.valid & angle.phase = ANG_GATHER
==>
begin
  if stale(angle.slot, angle.epoch) then
    angle.phase := ANG_REPLY;
  else
    add_txn(ANGLE_RD, angle.slot, angle.tile, angle.epoch);
    angle.phase := ANG_GATHER_WAIT;
  endif;
end;

rule "angle replies"
  angle.valid & angle.phase = ANG_REPLY & !done_msg.valid
==>
begin
  if angle.kind = MARKER then
    done_msg.valid := true;
    done_msg.slot := angle.slot;
    done_msg.epoch := angle.epoch;
  endif;
  angle.valid := false;
  undefine angle.kind;
  undefine angle.slot;
  undefine angle.tile;
  undefine angle.epoch;
  undefine angle.phase;
end;

rule "scheduler takes frame done"
  done_msg.valid
==>
var s: SlotId;
begin
  s := done_msg.slot;
  if !stale(s, done_msg.epoch) then
    if slot[s].state = GATHERING & !slot[s].done then
      slot[s].done := true;
    else
      error "frame done that the slot does not expect";
    endif;
  endif;
  clear_tagged(done_msg);
end;

-- Scheduler: release of finished and aborted slots

ruleset s: SlotId do
  rule "slot released"
    ((slot[s].state = GATHERING & slot[s].done) | slot[s].state = ABORTING) & slot_idle(s)
  ==>
  begin
    if slot[s].state = GATHERING then
      last_free := BY_DONE;
    else
      last_free := BY_ABORT;
    endif;
    clear_slot(s);
  end;
endruleset;

rule "head drained"
  purge & forall s: SlotId do slot[s].state = FREE endforall
==>
begin
  purge := false;
end;

-- Control: head abort (soft reset or fatal error) at any point

rule "head abort"
  !purge
==>
begin
  for s: SlotId do
    if slot[s].state != FREE then
      abort_slot(s);
    endif;
  endfor;
  purge := true;
  clear_tagged(ingest_open);
  clear_tagged(ingest_cc);
  cube_buf.valid := false;
  undefine cube_buf.slot;
  undefine cube_buf.epoch;
  undefine cube_buf.next_tile;
  detect.open := false;
  undefine detect.slot;
  undefine detect.epoch;
  undefine detect.next_tile;
  undefine queue;
  queue_count := 0;
end;

-- Properties

invariant "no stale job outlives its abort"
  !CHECK_STALE_JOBS | forall s: SlotId do !stale_outside_abort(s) endforall;

invariant "fenced tiles were dispatched"
  forall s: SlotId do
    (slot[s].state = TRANSFORMING | slot[s].state = GATHERING)
    -> slot[s].fenced <= slot[s].next_tile
  endforall;

invariant "a gathering slot has every tile fenced"
  forall s: SlotId do
    slot[s].state = GATHERING -> slot[s].fenced = NUM_TILES
  endforall;

invariant "purge shows no free slot to ingest"
  purge -> !ingest_open.valid;

liveness "every slot can return to free"
  forall s: SlotId do slot[s].state = FREE endforall;

liveness "a frame can always complete"
  last_free = BY_DONE;
