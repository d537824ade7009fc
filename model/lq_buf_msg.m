-- ============================================================================
-- lq_buf_msg.m : chunk and descriptor message protocol of lq_buf
-- ============================================================================

const
  CHUNKS:   4;
  PORTS:    2;
  DESCS:    2;
  MAX_LEN:  2;
  MAX_COPY: 2;

  -- Frames enter on this port only, to keep the run under five minutes
  FRAME_SOURCE: 0;

type
  chunk_t:  scalarset(CHUNKS);
  port_t:   0..PORTS-1;
  desc_t:   scalarset(DESCS);
  index_t:  0..MAX_LEN-1;
  len_t:    0..MAX_LEN;
  copy_t:   0..MAX_COPY;
  done_t:   0..MAX_COPY-1;
  refs_t:   0..MAX_COPY;
  held_t:   0..2;
  count_t:  0..DESCS;

  chain_t: array[index_t] of chunk_t;

  wstate_t: enum { W_IDLE, W_RECV, W_TAIL };
  dstate_t: enum { D_FREE, D_RESV, D_QUEUED, D_READ, D_DISC };

  -- chain[] holds the chunk numbers of the frame. Only chain[0] (the first
  -- chunk) exists in the descriptor RAM, the rest are kept to check walks.
  engine_t: record
    state:      wstate_t;
    held:       array[0..1] of chunk_t;
    held_count: held_t;
    len:        len_t;
    written:    len_t;
    dest:       array[port_t] of boolean;
    resv:       array[port_t] of desc_t;
    copies:     copy_t;
    committed:  boolean;
    chain:      chain_t;
    mark_on:    boolean;
    mark_first: chunk_t;
    mark_count: len_t;
    drop_on:    boolean;
    drop_len:   len_t;
    drop_chain: chain_t;
  end;

  desc_rec_t: record
    state:  dstate_t;
    len:    len_t;
    copies: copy_t;
    ingress: port_t;
    chain:  chain_t;
    next:   desc_t;
    age:    0..DESCS-1;
  end;

  port_rec_t: record
    desc:        array[desc_t] of desc_rec_t;
    head:        desc_t;
    tail:        desc_t;
    count:       count_t;
    sel_on:      boolean;
    sel:         desc_t;
    disc:        array[0..DESCS-1] of desc_t;
    disc_count:  count_t;
    read_on:     boolean;
    read_desc:   desc_t;
    read_index:  len_t;
    read_chunk:  chunk_t;
  end;

  walker_t: record
    on:      boolean;
    len:     len_t;
    index:   len_t;
    cur:     chunk_t;
    copies:  copy_t;
    count:   copy_t;
    removed: boolean;
    ingress: port_t;
    chain:   chain_t;
  end;

var
  in_fifo: array[chunk_t] of boolean;
  link:    array[chunk_t] of chunk_t;
  done:    array[chunk_t] of done_t;
  refs:    array[chunk_t] of refs_t;
  eng:     array[port_t] of engine_t;
  oq:      array[port_t] of port_rec_t;
  walk:    walker_t;

-- ============================================================================
-- Helpers
-- ============================================================================

-- Written-up-to mark of the ingress write engine
function chunk_written(ingress: port_t; first: chunk_t; index: len_t): boolean;
begin
  if eng[ingress].mark_on & eng[ingress].mark_first = first then
    return index < eng[ingress].mark_count;
  end;
  return true;
end;

procedure free_desc(p: port_t; d: desc_t);
begin
  oq[p].desc[d].state := D_FREE;
  undefine oq[p].desc[d].len;
  undefine oq[p].desc[d].copies;
  undefine oq[p].desc[d].ingress;
  undefine oq[p].desc[d].chain;
  undefine oq[p].desc[d].next;
  undefine oq[p].desc[d].age;
end;

-- The oldest removed copy of port p leaves the discard list
procedure take_disc(p: port_t);
var d: desc_t;
begin
  d := oq[p].disc[0];
  for i := 0 to DESCS-1 do
    if i + 1 < oq[p].disc_count then
      oq[p].disc[i] := oq[p].disc[i+1];
    else
      undefine oq[p].disc[i];
    end;
  end;
  oq[p].disc_count := oq[p].disc_count - 1;
  free_desc(p, d);
end;

-- One reference lets go of chunk c
procedure release(c: chunk_t; copies: copy_t);
var push: boolean;
begin
  assert refs[c] > 0 "release of a chunk without a reference";
  assert !in_fifo[c] "release of a free chunk";
  push := false;
  if copies = 1 then
    push := true;
  elsif done[c] + 1 = copies then
    push := true;
    done[c] := 0;
  else
    done[c] := done[c] + 1;
  end;
  refs[c] := refs[c] - 1;
  assert push = (refs[c] = 0) "chunk pushed while referenced, or never pushed";
  if push then
    assert done[c] = 0 "chunk pushed with a nonzero done count";
    in_fifo[c] := true;
    undefine link[c];
  end;
end;

-- Head removal from queue p, common to dequeue and residence drop
procedure pop_head(p: port_t);
var d: desc_t;
begin
  d := oq[p].head;
  assert oq[p].desc[d].age = 0 "queue does not release in enqueue order";
  for o: desc_t do
    if oq[p].desc[o].state = D_QUEUED & o != d then
      oq[p].desc[o].age := oq[p].desc[o].age - 1;
    end;
  end;
  undefine oq[p].desc[d].age;
  oq[p].count := oq[p].count - 1;
  if oq[p].count = 0 then
    undefine oq[p].head;
    undefine oq[p].tail;
  else
    oq[p].head := oq[p].desc[d].next;
  end;
  undefine oq[p].desc[d].next;
end;

procedure end_frame(e: port_t);
begin
  eng[e].state := W_IDLE;
  undefine eng[e].len;
  undefine eng[e].written;
  undefine eng[e].dest;
  undefine eng[e].resv;
  undefine eng[e].copies;
  undefine eng[e].committed;
  undefine eng[e].chain;
end;

-- Numbers held by write engines
function held_by(c: chunk_t): 0..4;
var n: 0..4;
begin
  n := 0;
  for e: port_t do
    for h := 0 to 1 do
      if h < eng[e].held_count & eng[e].held[h] = c then n := n + 1; end;
    end;
  end;
  return n;
end;

-- References that still have to release chunk c
-- Only written chunks count, the unwritten tail is still held by its engine
function refs_expected(c: chunk_t): refs_t;
var n: 0..8;
begin
  n := 0;
  if held_by(c) > 0 then
    return 0;
  end;
  for e: port_t do
    if eng[e].state != W_IDLE & !eng[e].committed then
      for i: index_t do
        if i < eng[e].written & eng[e].chain[i] = c then n := n + 1; end;
      end;
    end;
    if eng[e].drop_on then
      for i: index_t do
        if i < eng[e].drop_len & eng[e].drop_chain[i] = c then n := n + 1; end;
      end;
    end;
  end;
  for p: port_t do
    for d: desc_t do
      if oq[p].desc[d].state = D_QUEUED | oq[p].desc[d].state = D_DISC then
        for i: index_t do
          if i < oq[p].desc[d].len & oq[p].desc[d].chain[i] = c then
            n := n + 1;
          end;
        end;
      end;
    end;
    if oq[p].read_on then
      for i: index_t do
        if i >= oq[p].read_index & i < oq[p].desc[oq[p].read_desc].len
           & oq[p].desc[oq[p].read_desc].chain[i] = c then
          n := n + 1;
        end;
      end;
    end;
  end;
  if walk.on then
    for i: index_t do
      if i >= walk.index & i < walk.len & walk.chain[i] = c then n := n + walk.count; end;
    end;
  end;
  return n;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for c: chunk_t do
    in_fifo[c] := true;
    undefine link[c];
    done[c] := 0;
    refs[c] := 0;
  end;
  for e: port_t do
    undefine eng[e];
    eng[e].held_count := 0;
    eng[e].mark_on := false;
    eng[e].drop_on := false;
    end_frame(e);
  end;
  for p: port_t do
    undefine oq[p];
    for d: desc_t do
      free_desc(p, d);
    end;
    oq[p].count := 0;
    oq[p].sel_on := false;
    oq[p].disc_count := 0;
    oq[p].read_on := false;
  end;
  undefine walk;
  walk.on := false;
end;

-- ============================================================================
-- Write engines
-- ============================================================================

-- Numbers are popped only for the frame in reception
ruleset e: port_t; c: chunk_t do
  rule "allocate"
    eng[e].state = W_RECV
    & eng[e].held_count < eng[e].len - eng[e].written
    & in_fifo[c]
  ==>
  begin
    in_fifo[c] := false;
    eng[e].held[eng[e].held_count] := c;
    eng[e].held_count := eng[e].held_count + 1;
  end;
end;

-- Admission reserves one descriptor in every destination queue
ruleset e: port_t; len: 1..MAX_LEN; target: port_t; multicast: boolean do
  rule "frame start"
    eng[e].state = W_IDLE & e = FRAME_SOURCE
    & forall p: port_t do
        (multicast | p = target) -> exists d: desc_t do oq[p].desc[d].state = D_FREE end
      end
  ==>
  var found: boolean;
  begin
    eng[e].state := W_RECV;
    eng[e].len := len;
    eng[e].written := 0;
    eng[e].committed := false;
    eng[e].copies := 0;
    for p: port_t do
      eng[e].dest[p] := multicast | p = target;
      if eng[e].dest[p] then
        eng[e].copies := eng[e].copies + 1;
        found := false;
        for d: desc_t do
          if !found & oq[p].desc[d].state = D_FREE then
            found := true;
            oq[p].desc[d].state := D_RESV;
            eng[e].resv[p] := d;
          end;
        end;
      end;
    end;
  end;
end;

-- Chunk write: data, then the link to the next held number, in one slot
ruleset e: port_t do
  rule "write chunk"
    (eng[e].state = W_RECV | eng[e].state = W_TAIL)
    & eng[e].written < eng[e].len
    & eng[e].held_count >= 1
    & (eng[e].written + 1 = eng[e].len | eng[e].held_count = 2)
  ==>
  var c: chunk_t;
  begin
    c := eng[e].held[0];
    assert refs[c] = 0 & !in_fifo[c] "write engine holds a chunk in use";
    if eng[e].committed then
      refs[c] := eng[e].copies;
    else
      refs[c] := 1;
    end;
    if eng[e].written + 1 < eng[e].len then
      link[c] := eng[e].held[1];
    end;
    if eng[e].held_count = 2 then
      eng[e].held[0] := eng[e].held[1];
    else
      undefine eng[e].held[0];
    end;
    undefine eng[e].held[1];
    eng[e].held_count := eng[e].held_count - 1;
    eng[e].chain[eng[e].written] := c;
    if eng[e].written = 0 & eng[e].state = W_RECV then
      eng[e].mark_on := true;
      eng[e].mark_first := c;
      eng[e].mark_count := 0;
    end;
    eng[e].written := eng[e].written + 1;
    eng[e].mark_count := eng[e].mark_count + 1;
    if eng[e].written = eng[e].len & eng[e].state = W_TAIL then
      eng[e].mark_on := false;
      undefine eng[e].mark_first;
      undefine eng[e].mark_count;
      end_frame(e);
    end;
  end;

  -- Last byte and commit; every unwritten chunk must already hold a number
  rule "commit enqueue"
    eng[e].state = W_RECV
    & eng[e].held_count >= eng[e].len - eng[e].written
  ==>
  var d: desc_t;
  begin
    for i: index_t do
      if i >= eng[e].written & i < eng[e].len then
        eng[e].chain[i] := eng[e].held[i - eng[e].written];
      end;
    end;

    -- Arm the mark here because chunk 0 can still be unwritten at commit
    if eng[e].written = 0 then
      eng[e].mark_on := true;
      eng[e].mark_first := eng[e].chain[0];
      eng[e].mark_count := 0;
    end;

    for p: port_t do
      if eng[e].dest[p] then
        d := eng[e].resv[p];
        oq[p].desc[d].state := D_QUEUED;
        oq[p].desc[d].len := eng[e].len;
        oq[p].desc[d].copies := eng[e].copies;
        oq[p].desc[d].ingress := e;
        oq[p].desc[d].chain := eng[e].chain;
        oq[p].desc[d].age := oq[p].count;
        if oq[p].count = 0 then
          oq[p].head := d;
        else
          oq[p].desc[oq[p].tail].next := d;
        end;
        oq[p].tail := d;
        oq[p].count := oq[p].count + 1;
      end;
    end;
    for i: index_t do
      if i < eng[e].written then
        refs[eng[e].chain[i]] := eng[e].copies;
      end;
    end;
    eng[e].committed := true;
    if eng[e].written = eng[e].len then
      eng[e].mark_on := false;
      undefine eng[e].mark_first;
      undefine eng[e].mark_count;
      end_frame(e);
    else
      eng[e].state := W_TAIL;
    end;
  end;

  -- Error, truncation or policing; written chunks go to the walker and
  -- unwritten numbers stay held
  rule "commit drop"
    eng[e].state = W_RECV & !eng[e].drop_on
  ==>
  begin
    for p: port_t do
      if eng[e].dest[p] then
        free_desc(p, eng[e].resv[p]);
      end;
    end;
    if eng[e].written > 0 then
      eng[e].drop_on := true;
      eng[e].drop_len := eng[e].written;
      eng[e].drop_chain := eng[e].chain;
    end;
    eng[e].mark_on := false;
    undefine eng[e].mark_first;
    undefine eng[e].mark_count;
    end_frame(e);
  end;
end;

-- ============================================================================
-- Output queues and read engines
-- ============================================================================

ruleset p: port_t do
  rule "select head"
    !oq[p].sel_on & oq[p].count > 0 & !oq[p].read_on
  ==>
  begin
    oq[p].sel_on := true;
    oq[p].sel := oq[p].head;
  end;

  rule "deselect"
    oq[p].sel_on
  ==>
  begin
    oq[p].sel_on := false;
    undefine oq[p].sel;
  end;

  -- A dequeue names its descriptor and is refused if the head changed
  rule "dequeue"
    oq[p].sel_on & !oq[p].read_on
  ==>
  var d: desc_t;
  begin
    d := oq[p].sel;
    oq[p].sel_on := false;
    undefine oq[p].sel;
    if oq[p].count > 0 & oq[p].head = d then
      pop_head(p);
      oq[p].desc[d].state := D_READ;
      oq[p].read_on := true;
      oq[p].read_desc := d;
      oq[p].read_index := 0;
      oq[p].read_chunk := oq[p].desc[d].chain[0];
    end;
  end;

  -- Residence drop; a selected head is locked against it
  rule "residence drop"
    oq[p].count > 0 & !(oq[p].sel_on & oq[p].sel = oq[p].head)
  ==>
  var d: desc_t;
  begin
    d := oq[p].head;
    pop_head(p);
    oq[p].desc[d].state := D_DISC;
    oq[p].disc[oq[p].disc_count] := d;
    oq[p].disc_count := oq[p].disc_count + 1;
  end;

  -- Read and release one chunk of the frame being read
  rule "read chunk"
    oq[p].read_on
    & chunk_written(oq[p].desc[oq[p].read_desc].ingress,
                    oq[p].desc[oq[p].read_desc].chain[0],
                    oq[p].read_index)
  ==>
  var d: desc_t; c: chunk_t;
  begin
    d := oq[p].read_desc;
    c := oq[p].read_chunk;
    assert c = oq[p].desc[d].chain[oq[p].read_index] "read follows a wrong link";
    assert refs[c] > 0 & held_by(c) = 0 & !in_fifo[c] "read of an unwritten or freed chunk";
    if oq[p].read_index + 1 < oq[p].desc[d].len then
      assert !isundefined(link[c]) "link followed before it was written";
      oq[p].read_chunk := link[c];
    else
      undefine oq[p].read_chunk;
    end;
    release(c, oq[p].desc[d].copies);
    oq[p].read_index := oq[p].read_index + 1;
    if oq[p].read_index = oq[p].desc[d].len then
      oq[p].read_on := false;
      undefine oq[p].read_desc;
      undefine oq[p].read_index;
      free_desc(p, d);
    end;
  end;
end;

-- ============================================================================
-- Discard walker
-- ============================================================================

ruleset e: port_t do
  rule "walker takes commit drop"
    !walk.on & eng[e].drop_on
  ==>
  begin
    walk.on := true;
    walk.len := eng[e].drop_len;
    walk.index := 0;
    walk.cur := eng[e].drop_chain[0];
    walk.copies := 1;
    walk.count := 1;
    walk.removed := false;
    walk.ingress := e;
    walk.chain := eng[e].drop_chain;
    eng[e].drop_on := false;
    undefine eng[e].drop_len;
    undefine eng[e].drop_chain;
  end;
end;

-- Frames dropped at commit go first; the descriptor is freed on acceptance
ruleset p: port_t do
  rule "walker takes removed copy"
    !walk.on & oq[p].disc_count > 0
    & forall e: port_t do !eng[e].drop_on end
  ==>
  var d: desc_t;
  begin
    d := oq[p].disc[0];
    walk.on := true;
    walk.len := oq[p].desc[d].len;
    walk.index := 0;
    walk.cur := oq[p].desc[d].chain[0];
    walk.copies := oq[p].desc[d].copies;
    walk.count := 1;
    walk.removed := true;
    walk.ingress := oq[p].desc[d].ingress;
    walk.chain := oq[p].desc[d].chain;
    take_disc(p);
  end;
end;

-- Another port's removed copy of the walked frame joins the walk before its
-- first release, and every chunk is then released once for both copies
ruleset p: port_t do
  rule "walker merges copy"
    walk.on & walk.removed & walk.index = 0 & oq[p].disc_count > 0
    & oq[p].desc[oq[p].disc[0]].chain[0] = walk.chain[0]
  ==>
  begin
    assert walk.count < walk.copies "more copies merged than the frame has";
    walk.count := walk.count + 1;
    take_disc(p);
  end;
end;

rule "walker step"
  walk.on & chunk_written(walk.ingress, walk.chain[0], walk.index)
==>
var c: chunk_t;
begin
  c := walk.cur;
  assert c = walk.chain[walk.index] "walker follows a wrong link";
  assert refs[c] > 0 & held_by(c) = 0 & !in_fifo[c] "walker touches an unwritten or freed chunk";
  if walk.index + 1 < walk.len then
    assert !isundefined(link[c]) "walker follows a link before it was written";
    walk.cur := link[c];
  end;
  for k: 1..MAX_COPY do
    if k <= walk.count then release(c, walk.copies); end;
  end;
  walk.index := walk.index + 1;
  if walk.index = walk.len then
    undefine walk;
    walk.on := false;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "free plus held equals total"
  forall c: chunk_t do
    (in_fifo[c] ? 1 : 0) + held_by(c) + (refs[c] > 0 ? 1 : 0) = 1
  end;

invariant "one reference per copy"
  forall c: chunk_t do refs[c] = refs_expected(c) end;

invariant "done count below copy count"
  forall c: chunk_t do refs[c] = 0 -> done[c] = 0 end;

invariant "selected head stays at the head"
  forall p: port_t do
    oq[p].sel_on -> (oq[p].count > 0 & oq[p].head = oq[p].sel)
  end;
