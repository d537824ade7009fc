-- ============================================================================
-- lq_buf_pipe.m : done-count, free FIFO and head-removal pipelines
-- ============================================================================

const
  CHUNKS: 3;
  PORTS:  2;
  DESCS:  2;
  SLOTS:  4;

type
  chunk_t:  scalarset(CHUNKS);
  port_t:   0..PORTS-1;
  desc_t:   0..DESCS-1;
  copy_t:   0..2;
  done_t:   0..1;
  fill_t:   0..CHUNKS;
  count_t:  0..DESCS;
  phase_t:  0..SLOTS-1;

  -- tsel request of one cycle
  action_t: enum { T_NONE, T_SELECT, T_DESELECT, T_DEQUEUE };

  desc_rec_t: record
    on:      boolean;
    chunk:   chunk_t;
    copies:  copy_t;
    expired: boolean;
  end;

  port_rec_t: record
    desc:       array[desc_t] of desc_rec_t;
    queue:      array[0..DESCS-1] of desc_t;
    count:      count_t;
    lock_on:    boolean;
    lock:       desc_t;
    expiry_on:  boolean;
    expiry:     desc_t;
    disc:       array[0..DESCS-1] of desc_t;
    disc_count: count_t;
    read_on:    boolean;
    read_chunk: chunk_t;
    read_copies: copy_t;
    held_on:    boolean;
    held:       chunk_t;
  end;

  -- One release in flight through the done-count pipeline
  op_t: record
    on:     boolean;
    chunk:  chunk_t;
    copies: copy_t;
  end;

var
  phase:       phase_t;
  done:        array[chunk_t] of done_t;
  fifo:        array[0..CHUNKS-1] of chunk_t;
  fifo_count:  fill_t;
  -- Chunks not yet handed out by the bump counter
  fresh:       array[chunk_t] of boolean;
  refs:        array[chunk_t] of copy_t;

  oq:          array[port_t] of port_rec_t;

  issue:       op_t;
  ram_out:     done_t;
  wb_on:       boolean;
  wb_chunk:    chunk_t;
  wb_value:    done_t;
  push_on:     boolean;
  push_chunk:  chunk_t;

  walk_on:     boolean;
  walk_chunk:  chunk_t;
  walk_copies: copy_t;

-- ============================================================================
-- Helpers
-- ============================================================================

-- Calendar: even phases are write slots, odd phases read slots
function slot_port(ph: phase_t): port_t;
begin
  return ph / 2;
end;

function owners(c: chunk_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for k := 0 to CHUNKS-1 do
    if k < fifo_count then
      if fifo[k] = c then n := n + 1; end;
    end;
  end;
  if fresh[c] then n := n + 1; end;
  for p: port_t do
    if oq[p].held_on & oq[p].held = c then n := n + 1; end;
  end;
  if push_on & push_chunk = c then n := n + 1; end;
  if refs[c] > 0 then n := n + 1; end;
  return n;
end;

function refs_expected(c: chunk_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for p: port_t do
    for d: desc_t do
      if oq[p].desc[d].on & oq[p].desc[d].chunk = c then n := n + 1; end;
    end;
    if oq[p].read_on & oq[p].read_chunk = c then n := n + 1; end;
  end;
  if walk_on & walk_chunk = c then n := n + 1; end;
  if issue.on & issue.chunk = c then n := n + 1; end;
  return n;
end;

procedure free_desc(p: port_t; d: desc_t);
begin
  oq[p].desc[d].on := false;
  undefine oq[p].desc[d].chunk;
  undefine oq[p].desc[d].copies;
  undefine oq[p].desc[d].expired;
end;

procedure pop_queue(p: port_t);
begin
  for i := 0 to DESCS-1 do
    if i + 1 < oq[p].count then
      oq[p].queue[i] := oq[p].queue[i+1];
    else
      undefine oq[p].queue[i];
    end;
  end;
  oq[p].count := oq[p].count - 1;
end;

-- ============================================================================
-- Slot work
-- ============================================================================

-- Write slot: done-count stage 2, write-back, pop, chunk write and commit
procedure write_slot(e: port_t; target: 0..3);
var value: 0..2; push: boolean; c: chunk_t; room: boolean; found: boolean;
begin
  -- Stage 2 of the release issued in the previous read slot
  if issue.on then
    c := issue.chunk;
    value := ram_out;
    if wb_on & wb_chunk = c then
      value := wb_value;
    end;
    assert value = issue.copies - refs[c] "done count read stale";
    push := false;
    if issue.copies = 1 then
      push := true;
    elsif value + 1 = issue.copies then
      push := true;
    end;
    refs[c] := refs[c] - 1;
    assert push = (refs[c] = 0) "chunk pushed while referenced, or never pushed";
  end;

  -- Pending write-back goes into the RAM in this write slot
  if wb_on then
    done[wb_chunk] := wb_value;
    wb_on := false;
    undefine wb_chunk;
    undefine wb_value;
  end;

  if issue.on then
    if issue.copies > 1 then
      wb_on := true;
      wb_chunk := c;
      if push then wb_value := 0; else wb_value := value + 1; end;
    end;
    if push then
      assert !push_on "second push before the read slot";
      push_on := true;
      push_chunk := c;
    end;
    undefine issue;
    issue.on := false;
  end;

  -- Chunk write and commit; target 0 or 1 is unicast, 2 both ports, 3 none.
  -- Only port 0 writes, to keep the state count within the run limit.
  if e = 0 & oq[e].held_on & target < 3 then
    room := true;
    for p: port_t do
      if (target = 2 | target = p)
         & !(exists d: desc_t do !oq[p].desc[d].on end) then
        room := false;
      end;
    end;
    if room then
      c := oq[e].held;
      assert refs[c] = 0 & done[c] = 0 "write into a chunk in use";
      if target = 2 then refs[c] := 2; else refs[c] := 1; end;
      for p: port_t do
        if target = 2 | target = p then
          found := false;
          for d: desc_t do
            if !found & !oq[p].desc[d].on then
              found := true;
              oq[p].desc[d].on := true;
              oq[p].desc[d].chunk := c;
              oq[p].desc[d].copies := refs[c];
              oq[p].desc[d].expired := false;
              oq[p].queue[oq[p].count] := d;
              oq[p].count := oq[p].count + 1;
            end;
          end;
        end;
      end;
      oq[e].held_on := false;
      undefine oq[e].held;
    end;
  end;

  -- Refill the held number; it is used from the next write slot on
  if e = 0 & !oq[e].held_on then
    if exists c2: chunk_t do fresh[c2] end then
      for c2: chunk_t do
        if fresh[c2] & !oq[e].held_on then
          oq[e].held_on := true;
          oq[e].held := c2;
          fresh[c2] := false;
        end;
      end;
    elsif fifo_count > 0 then
      oq[e].held_on := true;
      oq[e].held := fifo[0];
      for i := 0 to CHUNKS-1 do
        if i + 1 < fifo_count then
          fifo[i] := fifo[i+1];
        else
          undefine fifo[i];
        end;
      end;
      fifo_count := fifo_count - 1;
    end;
  end;
end;

-- Read slot: push, then stage 1 (done-count read) of a reader or the walker
procedure read_slot(p: port_t);
begin
  if push_on then
    fifo[fifo_count] := push_chunk;
    fifo_count := fifo_count + 1;
    push_on := false;
    undefine push_chunk;
  end;

  assert !issue.on "read slot while a release is in stage 2";
  if oq[p].read_on then
    issue.on := true;
    issue.chunk := oq[p].read_chunk;
    issue.copies := oq[p].read_copies;
    oq[p].read_on := false;
    undefine oq[p].read_chunk;
    undefine oq[p].read_copies;
  elsif walk_on then
    issue.on := true;
    issue.chunk := walk_chunk;
    issue.copies := walk_copies;
    walk_on := false;
    undefine walk_chunk;
    undefine walk_copies;
  end;
  if issue.on then
    ram_out := done[issue.chunk];
  else
    undefine ram_out;
  end;
end;

-- ============================================================================
-- Head-removal arbiter, one per queue, every cycle
-- ============================================================================

procedure arbiter(p: port_t; action: action_t);
var head: desc_t; head_on: boolean; removed: boolean;
begin
  head_on := oq[p].count > 0;
  if head_on then head := oq[p].queue[0]; end;
  removed := false;

  -- Dequeue names the locked descriptor and is refused if the head changed
  if action = T_DEQUEUE & oq[p].lock_on & !oq[p].read_on then
    if head_on & head = oq[p].lock then
      oq[p].read_on := true;
      oq[p].read_chunk := oq[p].desc[head].chunk;
      oq[p].read_copies := oq[p].desc[head].copies;
      free_desc(p, head);
      pop_queue(p);
      removed := true;
    end;
    oq[p].lock_on := false;
    undefine oq[p].lock;
  end;

  -- A select takes effect in its own cycle, ahead of a residence removal
  if action = T_SELECT & !oq[p].lock_on & !removed then
    if head_on then
      oq[p].lock_on := true;
      oq[p].lock := head;
    end;
  end;
  if action = T_DESELECT & oq[p].lock_on then
    oq[p].lock_on := false;
    undefine oq[p].lock;
  end;

  -- Residence removal from last cycle's comparison of this same head
  if !removed & head_on & oq[p].expiry_on & oq[p].expiry = head
     & !(oq[p].lock_on & oq[p].lock = head) then
    assert oq[p].desc[head].expired "residence removal of a head that had not expired";
    assert oq[p].disc_count < DESCS "discard list overflow";
    oq[p].disc[oq[p].disc_count] := head;
    oq[p].disc_count := oq[p].disc_count + 1;
    pop_queue(p);
  end;

  -- Residence comparison of this cycle's head, used in the next cycle
  if oq[p].count > 0 then
    head := oq[p].queue[0];
    oq[p].expiry_on := oq[p].desc[head].expired;
    if oq[p].expiry_on then
      oq[p].expiry := head;
    else
      undefine oq[p].expiry;
    end;
  else
    oq[p].expiry_on := false;
    undefine oq[p].expiry;
  end;
end;

-- Walker accepts a removed copy and frees its descriptor
procedure walker_accept();
var d: desc_t; taken: boolean;
begin
  taken := false;
  for p: port_t do
    if !walk_on & !taken & oq[p].disc_count > 0 then
      d := oq[p].disc[0];
      walk_on := true;
      walk_chunk := oq[p].desc[d].chunk;
      walk_copies := oq[p].desc[d].copies;
      free_desc(p, d);
      for i := 0 to DESCS-1 do
        if i + 1 < oq[p].disc_count then
          oq[p].disc[i] := oq[p].disc[i+1];
        else
          undefine oq[p].disc[i];
        end;
      end;
      oq[p].disc_count := oq[p].disc_count - 1;
      taken := true;
    end;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine oq;
  phase := 0;
  for c: chunk_t do
    done[c] := 0;
    refs[c] := 0;
    fresh[c] := true;
  end;
  undefine fifo;
  fifo_count := 0;
  for p: port_t do
    for d: desc_t do
      free_desc(p, d);
    end;
    oq[p].count := 0;
    oq[p].lock_on := false;
    oq[p].expiry_on := false;
    oq[p].disc_count := 0;
    oq[p].read_on := false;
    oq[p].held_on := false;
  end;
  undefine issue;
  issue.on := false;
  undefine ram_out;
  wb_on := false;
  undefine wb_chunk;
  undefine wb_value;
  push_on := false;
  undefine push_chunk;
  walk_on := false;
  undefine walk_chunk;
  undefine walk_copies;
end;

-- ============================================================================
-- One core cycle
-- ============================================================================

-- One tsel request per cycle, on either port
ruleset target: 0..3; port: port_t; action: action_t do
  rule "write slot cycle"
    phase % 2 = 0
  ==>
  begin
    write_slot(slot_port(phase), target);
    for p: port_t do
      if p = port then arbiter(p, action); else arbiter(p, T_NONE); end;
    end;
    walker_accept();
    phase := (phase + 1) % SLOTS;
  end;
end;

ruleset port: port_t; action: action_t do
  rule "read slot cycle"
    phase % 2 = 1
  ==>
  begin
    read_slot(slot_port(phase));
    for p: port_t do
      if p = port then arbiter(p, action); else arbiter(p, T_NONE); end;
    end;
    walker_accept();
    phase := (phase + 1) % SLOTS;
  end;
end;

-- Time passes: a queued frame goes past its residence bound
ruleset p: port_t; d: desc_t do
  rule "residence bound passed"
    oq[p].desc[d].on & !oq[p].desc[d].expired
    & exists i: 0..DESCS-1 do i < oq[p].count & oq[p].queue[i] = d end
  ==>
  begin
    oq[p].desc[d].expired := true;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "free plus held equals total"
  forall c: chunk_t do owners(c) = 1 end;

invariant "one reference per copy"
  forall c: chunk_t do refs[c] = refs_expected(c) end;

invariant "done count zero on a free chunk"
  forall c: chunk_t do refs[c] = 0 -> done[c] = 0 | (wb_on & wb_chunk = c & wb_value = 0) end;

invariant "locked head stays at the head"
  forall p: port_t do
    oq[p].lock_on -> (oq[p].count > 0 & oq[p].queue[0] = oq[p].lock)
  end;
