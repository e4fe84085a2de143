-- Read reorder buffer of the initiator network interface

const
  ENTRIES: 3;
  SLOTS: 3;
  IDS: 2;
  MAX_CHUNKS: 2;
  TRANSACTIONS: 4;
  RESETS: 1;

type
  entry_t: 0..ENTRIES-1;
  entry_count_t: 0..ENTRIES;
  slot_t: 0..SLOTS-1;
  id_t: 0..IDS-1;
  chunk_t: 0..MAX_CHUNKS-1;
  chunks_t: 1..MAX_CHUNKS;
  seq_t: 0..TRANSACTIONS-1;
  seq_count_t: 0..TRANSACTIONS;
  reset_count_t: 0..RESETS;

  -- Chunk life in the read table
  chunk_state_t: enum {
    CHUNK_WAIT_SLOT,
    CHUNK_HAS_SLOT,
    CHUNK_IN_FLIGHT,
    CHUNK_FILLED,
    CHUNK_DONE
  };

  chunk_info_t: record
    state: chunk_state_t;
    slot: slot_t;
  end;

  entry_info_t: record
    valid: boolean;
    id: id_t;
    seq: seq_t;
    chunks: chunks_t;
    wait: boolean;
    next_valid: boolean;
    next: entry_t;
    chunk: array [chunk_t] of chunk_info_t;
  end;

  -- Response in the network, named by the slot in its tag
  flight_t: record
    valid: boolean;
    data: seq_t;
  end;

  slot_info_t: record
    busy: boolean;
    orphan: boolean;
    local_error: boolean;
    data: seq_t;
  end;

  txn_state_t: enum { TXN_OPEN, TXN_DONE, TXN_ABANDONED };

  -- Manager-side record of an issued read
  txn_info_t: record
    state: txn_state_t;
    id: id_t;
    chunks: chunks_t;
    delivered: 0..MAX_CHUNKS;
  end;

var
  entries: array [entry_t] of entry_info_t;
  youngest_valid: array [id_t] of boolean;
  youngest: array [id_t] of entry_t;
  alloc_count: entry_count_t;
  alloc_queue: array [entry_t] of entry_t;
  slots: array [slot_t] of slot_info_t;
  flight: array [slot_t] of flight_t;
  sequencing: boolean;
  sequenced: entry_t;
  issued: seq_count_t;
  resets: reset_count_t;
  txns: array [seq_t] of txn_info_t;

function live_entries(): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for e: entry_t do
    if entries[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function slot_holder(s: slot_t; state: chunk_state_t): boolean;
begin
  return exists e: entry_t do exists c: chunk_t do
    entries[e].valid & c < entries[e].chunks
    & entries[e].chunk[c].state = state & entries[e].chunk[c].slot = s
  end end;
end;

procedure free_slot(s: slot_t);
begin
  if !slots[s].busy then
    error "slot released twice";
  end;
  undefine slots[s];
  slots[s].busy := false;
end;

-- Pass the ID order on to the successor and release the entry
procedure finish_entry(e: entry_t);
var id: id_t;
begin
  id := entries[e].id;
  if entries[e].next_valid then
    entries[entries[e].next].wait := false;
  end;
  if youngest_valid[id] & youngest[id] = e then
    youngest_valid[id] := false;
    undefine youngest[id];
  end;
  undefine entries[e];
  entries[e].valid := false;
end;

procedure pop_alloc_queue();
begin
  for i: entry_t do
    if i + 1 < alloc_count then
      alloc_queue[i] := alloc_queue[i + 1];
    end;
  end;
  alloc_count := alloc_count - 1;
  undefine alloc_queue[alloc_count];
end;

startstate
begin
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
    undefine alloc_queue[e];
  end;
  for id: id_t do
    youngest_valid[id] := false;
    undefine youngest[id];
  end;
  alloc_count := 0;
  for s: slot_t do
    undefine slots[s];
    slots[s].busy := false;
    undefine flight[s];
    flight[s].valid := false;
  end;
  sequencing := false;
  undefine sequenced;
  issued := 0;
  resets := 0;
  for t: seq_t do
    undefine txns[t];
  end;
end;

-- Accept an AR into the lowest free table entry
ruleset e: entry_t; id: id_t; chunks: chunks_t do
  rule "accept AR"
    issued < TRANSACTIONS & !entries[e].valid
    & forall f: entry_t do f < e -> entries[f].valid end
  ==>
  var t: seq_t;
  begin
    t := issued;
    issued := issued + 1;

    txns[t].state := TXN_OPEN;
    txns[t].id := id;
    txns[t].chunks := chunks;
    txns[t].delivered := 0;

    undefine entries[e];
    entries[e].valid := true;
    entries[e].id := id;
    entries[e].seq := t;
    entries[e].chunks := chunks;
    entries[e].next_valid := false;
    for c: chunk_t do
      if c < chunks then
        entries[e].chunk[c].state := CHUNK_WAIT_SLOT;
      end;
    end;

    -- Link behind the youngest live entry of the same ID
    entries[e].wait := youngest_valid[id];
    if youngest_valid[id] then
      entries[youngest[id]].next_valid := true;
      entries[youngest[id]].next := e;
    end;
    youngest_valid[id] := true;
    youngest[id] := e;

    alloc_queue[alloc_count] := e;
    alloc_count := alloc_count + 1;
  end;
end;

-- Give the next chunk of the oldest queued read the lowest free slot
ruleset s: slot_t do
  rule "allocate slot"
    alloc_count > 0 & !slots[s].busy
    & forall r: slot_t do r < s -> slots[r].busy end
  ==>
  var e: entry_t;
  var placed: boolean;
  var waiting: boolean;
  begin
    e := alloc_queue[0];
    placed := false;
    waiting := false;
    for c: chunk_t do
      if c < entries[e].chunks & entries[e].chunk[c].state = CHUNK_WAIT_SLOT then
        if placed then
          waiting := true;
        else
          entries[e].chunk[c].state := CHUNK_HAS_SLOT;
          entries[e].chunk[c].slot := s;
          slots[s].busy := true;
          slots[s].orphan := false;
          placed := true;
        end;
      end;
    end;
    assert placed "allocation queue head has no chunk waiting";
    cover "last free slot allocated" forall r: slot_t do r = s | slots[r].busy end;
    if !waiting then
      pop_alloc_queue();
    end;
  end;
end;

-- Send a chunk, or answer it locally on a decode or firewall error
ruleset e: entry_t; c: chunk_t; refused: boolean do
  rule "inject chunk"
    entries[e].valid & c < entries[e].chunks
    & entries[e].chunk[c].state = CHUNK_HAS_SLOT
    & (c = 0 | entries[e].chunk[0].state != CHUNK_HAS_SLOT)
  ==>
  var s: slot_t;
  begin
    s := entries[e].chunk[c].slot;
    if refused then
      entries[e].chunk[c].state := CHUNK_FILLED;
      slots[s].local_error := true;
    else
      if flight[s].valid then
        error "second request in flight on one slot";
      end;
      entries[e].chunk[c].state := CHUNK_IN_FLIGHT;
      flight[s].valid := true;
      flight[s].data := entries[e].seq;
    end;
  end;
end;

-- A target answers; responses return in any order
ruleset s: slot_t do
  rule "response arrives"
    flight[s].valid
  ==>
  var found: boolean;
  begin
    if !slots[s].busy then
      error "response for a free slot";
    end;
    if slots[s].orphan then
      cover "orphan response discarded after reset" true;
      free_slot(s);
    else
      found := false;
      for e: entry_t do
        for c: chunk_t do
          if entries[e].valid & c < entries[e].chunks then
            if entries[e].chunk[c].state = CHUNK_IN_FLIGHT & entries[e].chunk[c].slot = s then
              cover "younger same-ID read answered first" entries[e].wait;
              entries[e].chunk[c].state := CHUNK_FILLED;
              found := true;
            end;
          end;
        end;
      end;
      if !found then
        error "response the table does not expect";
      end;
      slots[s].local_error := false;
      slots[s].data := flight[s].data;
    end;
    undefine flight[s];
    flight[s].valid := false;
  end;
end;

-- Send the next chunk on R; one read at a time, after its predecessor
ruleset e: entry_t; c: chunk_t do
  rule "deliver chunk on R"
    entries[e].valid & !entries[e].wait
    & c < entries[e].chunks
    & entries[e].chunk[c].state = CHUNK_FILLED
    & (c = 0 | entries[e].chunk[0].state = CHUNK_DONE)
    & (forall d: chunk_t do d < entries[e].chunks -> entries[e].chunk[d].state != CHUNK_WAIT_SLOT end)
    & (!sequencing | sequenced = e)
  ==>
  var t: seq_t;
  var s: slot_t;
  begin
    t := entries[e].seq;
    s := entries[e].chunk[c].slot;

    -- Manager checks order and data
    if txns[t].state != TXN_OPEN then
      error "R data for a read the manager does not have open";
    end;
    if txns[t].id != entries[e].id then
      error "R beat carries the wrong ID";
    end;
    if txns[t].delivered != c then
      error "chunk out of order within its burst";
    end;
    for u: seq_t do
      if u < issued & u != t then
        if txns[u].state = TXN_OPEN & txns[u].id = txns[t].id then
          if u < t then
            error "read returned ahead of an older read with the same ID";
          end;
          if txns[u].delivered > 0 then
            error "reads with one ID interleaved on R";
          end;
        end;
      end;
    end;
    cover "error chunk answered locally" slots[s].local_error;
    cover "error on the second chunk only" slots[s].local_error & c = 1;
    if !slots[s].local_error & slots[s].data != t then
      error "read data belongs to another transaction";
    end;
    free_slot(s);

    txns[t].delivered := txns[t].delivered + 1;
    entries[e].chunk[c].state := CHUNK_DONE;
    undefine entries[e].chunk[c].slot;
    sequencing := true;
    sequenced := e;
    if c + 1 = entries[e].chunks then
      undefine txns[t];
      txns[t].state := TXN_DONE;
      sequencing := false;
      undefine sequenced;
      finish_entry(e);
    end;
  end;
end;

-- Tile reset: free the table and every slot not in flight, orphan the rest
rule "tile reset"
  resets < RESETS & live_entries() > 0
==>
begin
  resets := resets + 1;
  for t: seq_t do
    if t < issued & txns[t].state = TXN_OPEN then
      undefine txns[t];
      txns[t].state := TXN_ABANDONED;
    end;
  end;
  for s: slot_t do
    if slots[s].busy then
      if flight[s].valid then
        slots[s].orphan := true;
        undefine slots[s].local_error;
        undefine slots[s].data;
      else
        free_slot(s);
      end;
    end;
  end;
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
    undefine alloc_queue[e];
  end;
  alloc_count := 0;
  sequencing := false;
  undefine sequenced;
  for id: id_t do
    youngest_valid[id] := false;
    undefine youngest[id];
  end;
end;

invariant "every busy slot is held by exactly one chunk or is orphaned"
  forall s: slot_t do
    slots[s].busy ->
      ((slots[s].orphan ? 1 : 0)
       + (slot_holder(s, CHUNK_HAS_SLOT) ? 1 : 0)
       + (slot_holder(s, CHUNK_IN_FLIGHT) ? 1 : 0)
       + (slot_holder(s, CHUNK_FILLED) ? 1 : 0)) = 1
  end;

invariant "a response in flight always has its slot reserved"
  forall s: slot_t do
    flight[s].valid -> slots[s].busy & (slots[s].orphan | slot_holder(s, CHUNK_IN_FLIGHT))
  end;

invariant "no two chunks hold one slot"
  forall e: entry_t do forall c: chunk_t do forall f: entry_t do forall d: chunk_t do
    (entries[e].valid & entries[f].valid & c < entries[e].chunks & d < entries[f].chunks
     & (e != f | c != d)
     & entries[e].chunk[c].state != CHUNK_WAIT_SLOT & entries[e].chunk[c].state != CHUNK_DONE
     & entries[f].chunk[d].state != CHUNK_WAIT_SLOT & entries[f].chunk[d].state != CHUNK_DONE)
    -> entries[e].chunk[c].slot != entries[f].chunk[d].slot
  end end end end;

liveness "every read completes or is abandoned and the table drains"
  issued = TRANSACTIONS & live_entries() = 0
  & (forall s: slot_t do !slots[s].busy end)
  & (forall t: seq_t do txns[t].state != TXN_OPEN end);
