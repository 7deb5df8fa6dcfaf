-- receive pipeline: contexts, queues, cells, commit and rollback, read engine

const
  NSRC: 2;
  NQ: 2;
  NCELL: 5;
  LIMIT: 3;
  NSEQ: 2;
  NSEG: 3;
  -- unsafe orders of the read engine, each must end in a counterexample
  END_WITH_FILL: false;
  LATE_START: false;
  WALK_KEEPS_HEAD_CELL: false;
  WAIT_MISSES_COMMIT: false;
  TIMEOUT_WALKS_READ_PACKET: false;

type
  src_t: 1..NSRC;
  queue_t: 1..NQ;
  cell_t: 0..NCELL-1;
  count_t: 0..NCELL;
  qseq_t: 0..NSEQ-1;
  seg_t: 0..NSEG-1;
  ctx_state_t: enum { IDLE, OPEN, DROP };
  lane_state_t: enum { LANE_IDLE, LANE_REQ, LANE_SEND, LANE_DISCARD };
  lane_input_t: enum { NO_INPUT, END_INPUT, DONE_INPUT };

  desc_t: record
    end_flag: boolean;
    eep: boolean;
    next: cell_t;
    next_pkt: cell_t;
    head: boolean;
    src: src_t;
    queue: queue_t;
    qseq: qseq_t;
    seg: seg_t;
    last_seg: boolean;
  end;

  context_t: record
    state: ctx_state_t;
    res: cell_t;
    queue: queue_t;
    qseq: qseq_t;
    seg: seg_t;
  end;

  queue_state_t: record
    res: cell_t;
    count: count_t;
    qseq: qseq_t;
  end;

  -- read context of one queue, qseq is a ghost
  read_context_t: record
    started: boolean;
    loaded: boolean;
    cell: cell_t;
    head_cell: cell_t;
    data_left: boolean;
    end_flag: boolean;
    eep: boolean;
    next: cell_t;
    next_pkt: cell_t;
    src: src_t;
    succ_valid: boolean;
    succ_end: boolean;
    succ_eep: boolean;
    succ_next: cell_t;
    wait_pending: boolean;
    wait: boolean;
    qseq: qseq_t;
  end;

  lane_t: record
    state: lane_state_t;
    end_pending: boolean;
    input: lane_input_t;
  end;

var
  free: array [cell_t] of boolean;
  alloc_mask: array [cell_t] of boolean;
  -- ghost: descriptor written in this frame, or by a committed frame
  written: array [cell_t] of boolean;
  committed: array [cell_t] of boolean;
  desc: array [cell_t] of desc_t;

  ctx_w: array [src_t] of context_t;
  ctx_c: array [src_t] of context_t;
  q_w: array [queue_t] of queue_state_t;
  q_c: array [queue_t] of queue_state_t;
  context: array [queue_t] of read_context_t;
  lane: array [queue_t] of lane_t;

  in_frame: boolean;
  rec_active: boolean;
  rec_src: src_t;
  rec_last: boolean;
  rec_eep: boolean;
  rec_left: 0..2;
  rec_cell: cell_t;
  rec_new_res: cell_t;
  rec_head: boolean;
  rec_next_pkt: cell_t;
  rec_queue: queue_t;
  rec_qseq: qseq_t;
  rec_seg: seg_t;

function free_count(): count_t;
var n: count_t;
begin
  n := 0;
  for c: cell_t do
    if free[c] then n := n + 1; end;
  end;
  return n;
end;

function take_cell(): cell_t;
begin
  for c: cell_t do
    if free[c] then
      free[c] := false;
      alloc_mask[c] := true;
      written[c] := false;
      committed[c] := false;
      undefine desc[c];
      return c;
    end;
  end;
  error "allocation with no free cell";
  return 0;
end;

procedure write_end(c: cell_t; eep: boolean; s: src_t);
begin
  assert !free[c] "end written into a free cell";
  desc[c].end_flag := true;
  desc[c].eep := eep;
  desc[c].head := false;
  desc[c].src := s;
  desc[c].queue := ctx_w[s].queue;
  desc[c].qseq := ctx_w[s].qseq;
  desc[c].seg := ctx_w[s].seg;
  desc[c].last_seg := !eep;
  undefine desc[c].next;
  undefine desc[c].next_pkt;
  written[c] := true;
end;

procedure close_context(s: src_t; dropping: boolean);
begin
  if dropping then
    ctx_w[s].state := DROP;
  else
    ctx_w[s].state := IDLE;
  end;
  undefine ctx_w[s].res;
  undefine ctx_w[s].queue;
  undefine ctx_w[s].qseq;
  undefine ctx_w[s].seg;
end;

procedure sweep();
begin
  for s: src_t do
    if ctx_w[s].state = OPEN then
      write_end(ctx_w[s].res, true, s);
    end;
    close_context(s, false);
  end;
end;

procedure clear_record();
begin
  rec_active := false;
  undefine rec_src;
  undefine rec_last;
  undefine rec_eep;
  rec_left := 0;
  undefine rec_cell;
  undefine rec_new_res;
  undefine rec_head;
  undefine rec_next_pkt;
  undefine rec_queue;
  undefine rec_qseq;
  undefine rec_seg;
end;

procedure commit();
begin
  for s: src_t do
    ctx_c[s] := ctx_w[s];
  end;
  for q: queue_t do
    q_c[q] := q_w[q];
    context[q].wait := false;
    if !WAIT_MISSES_COMMIT then
      context[q].wait_pending := false;
    end;
  end;
  for c: cell_t do
    alloc_mask[c] := false;
    if written[c] then
      committed[c] := true;
    end;
  end;
end;

-- every cell is free or reachable from a root, never both
function ownership_ok(): boolean;
var r: array [cell_t] of boolean;
var changed: boolean;
begin
  for c: cell_t do
    r[c] := false;
  end;
  for q: queue_t do
    r[q_w[q].res] := true;
    r[q_c[q].res] := true;
    if context[q].started then
      r[context[q].cell] := true;
    end;
    if context[q].loaded then
      r[context[q].next_pkt] := true;
    end;
  end;
  for s: src_t do
    if ctx_w[s].state = OPEN then r[ctx_w[s].res] := true; end;
    if ctx_c[s].state = OPEN then r[ctx_c[s].res] := true; end;
  end;
  if rec_active then
    r[rec_cell] := true;
    if !isundefined(rec_new_res) then r[rec_new_res] := true; end;
  end;
  changed := true;
  while changed do
    changed := false;
    for c: cell_t do
      if r[c] & (written[c] | committed[c]) then
        if !desc[c].end_flag & !r[desc[c].next] then
          r[desc[c].next] := true;
          changed := true;
        end;
        if desc[c].head & !r[desc[c].next_pkt] then
          r[desc[c].next_pkt] := true;
          changed := true;
        end;
      end;
    end;
  end;
  for c: cell_t do
    if free[c] = r[c] then
      return false;
    end;
  end;
  return true;
end;

startstate
  for c: cell_t do
    free[c] := true;
    alloc_mask[c] := false;
    written[c] := false;
    committed[c] := false;
    undefine desc[c];
  end;
  for s: src_t do
    ctx_w[s].state := IDLE;
    undefine ctx_w[s].res;
    undefine ctx_w[s].queue;
    undefine ctx_w[s].qseq;
    undefine ctx_w[s].seg;
    ctx_c[s] := ctx_w[s];
  end;
  -- every queue holds one cell in reserve for its next packet
  for q: queue_t do
    free[q - 1] := false;
    q_w[q].res := q - 1;
    q_w[q].count := 1;
    q_w[q].qseq := 0;
    q_c[q] := q_w[q];
    undefine context[q];
    context[q].loaded := false;
    context[q].succ_valid := false;
    context[q].wait_pending := false;
    context[q].wait := false;
    context[q].qseq := 0;
    -- the context must hold the first reserve before any commit can move
    -- queue_res on
    if LATE_START then
      context[q].started := false;
    else
      context[q].started := true;
      context[q].cell := q - 1;
      context[q].head_cell := q - 1;
    end;
    lane[q].state := LANE_IDLE;
    lane[q].end_pending := false;
    lane[q].input := NO_INPUT;
  end;
  in_frame := false;
  clear_record();
end;

-- frame start, with or without a sweep for a sequence gap or a new session
ruleset sweep_open: boolean do
  rule "frame start"
    !in_frame
  ==>
  begin
    in_frame := true;
    if sweep_open then
      sweep();
    end;
  end;
end;

-- record header; cells is the number of cells of its data, 0 for no data
ruleset s: src_t; first: boolean; last: boolean; cells: 0..2; q: queue_t do
  rule "record"
    in_frame & !rec_active & (first | q = 1)
  ==>
  var needed: count_t;
  var queue: queue_t;
  var eep: boolean;
  var spill: boolean;
  begin
    -- an EEP carried by a last segment and a routing spill behave like
    -- the EOP and refusal paths, so they are left out to bound the run
    eep := false;
    spill := false;
    if first then
      if ctx_w[s].state = OPEN then
        write_end(ctx_w[s].res, true, s);
      end;
      close_context(s, false);
      if cells = 0 then
        -- no address: the record only ends the open packet
      elsif spill then
        close_context(s, !last);
      else
        needed := cells - 1 + (last ? 0 : 1) + 1;
        if q_w[q].count + needed > LIMIT | free_count() < needed then
          close_context(s, !last);
        else
          rec_active := true;
          rec_src := s;
          rec_last := last;
          rec_eep := eep;
          rec_left := cells;
          rec_head := true;
          rec_cell := q_w[q].res;
          rec_next_pkt := take_cell();
          rec_queue := q;
          rec_qseq := q_w[q].qseq;
          rec_seg := 0;
          q_w[q].res := rec_next_pkt;
          q_w[q].qseq := (q_w[q].qseq + 1) % NSEQ;
          q_w[q].count := q_w[q].count + needed;
          if !last then
            rec_new_res := take_cell();
          end;
        end;
      end;
    else
      switch ctx_w[s].state
      case IDLE:
        -- orphan
      case DROP:
        if last then
          close_context(s, false);
        end;
      case OPEN:
        queue := ctx_w[s].queue;
        if cells = 0 then
          if last then
            ctx_w[s].seg := (ctx_w[s].seg + 1) % NSEG;
            write_end(ctx_w[s].res, eep, s);
            close_context(s, false);
          end;
        else
          needed := cells - 1 + (last ? 0 : 1);
          if q_w[queue].count + needed > LIMIT | free_count() < needed then
            write_end(ctx_w[s].res, true, s);
            close_context(s, !last);
          else
            rec_active := true;
            rec_src := s;
            rec_last := last;
            rec_eep := eep;
            rec_left := cells;
            rec_head := false;
            rec_cell := ctx_w[s].res;
            undefine rec_next_pkt;
            rec_queue := queue;
            rec_qseq := ctx_w[s].qseq;
            rec_seg := (ctx_w[s].seg + 1) % NSEG;
            q_w[queue].count := q_w[queue].count + needed;
            if !last then
              rec_new_res := take_cell();
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- one cell of the record's data and its descriptor
rule "write cell"
  in_frame & rec_active
==>
var c: cell_t;
begin
  c := rec_cell;
  assert !free[c] "data written into a free cell";
  desc[c].head := rec_head;
  desc[c].src := rec_src;
  desc[c].queue := rec_queue;
  desc[c].qseq := rec_qseq;
  desc[c].seg := rec_seg;
  if rec_head then
    desc[c].next_pkt := rec_next_pkt;
  else
    undefine desc[c].next_pkt;
  end;
  written[c] := true;
  rec_head := false;
  undefine rec_next_pkt;
  if rec_left = 2 then
    desc[c].end_flag := false;
    desc[c].eep := false;
    desc[c].last_seg := false;
    desc[c].next := take_cell();
    rec_cell := desc[c].next;
    rec_left := 1;
  else
    desc[c].last_seg := rec_last;
    if rec_last then
      desc[c].end_flag := true;
      desc[c].eep := rec_eep;
      undefine desc[c].next;
      close_context(rec_src, false);
    else
      desc[c].end_flag := false;
      desc[c].eep := false;
      desc[c].next := rec_new_res;
      ctx_w[rec_src].state := OPEN;
      ctx_w[rec_src].res := rec_new_res;
      ctx_w[rec_src].queue := rec_queue;
      ctx_w[rec_src].qseq := rec_qseq;
      ctx_w[rec_src].seg := rec_seg;
    end;
    clear_record();
  end;
end;

rule "commit"
  in_frame & !rec_active
==>
begin
  commit();
  in_frame := false;
end;

-- a bad or malformed frame, possibly in the middle of a record
rule "rollback"
  in_frame
==>
begin
  for c: cell_t do
    if alloc_mask[c] then
      free[c] := true;
      alloc_mask[c] := false;
      undefine desc[c];
    end;
    written[c] := false;
  end;
  for s: src_t do
    ctx_w[s] := ctx_c[s];
  end;
  for q: queue_t do
    q_w[q].res := q_c[q].res;
    q_w[q].qseq := q_c[q].qseq;
    q_w[q].count := q_c[q].count;
  end;
  clear_record();
  in_frame := false;
end;

rule "tunnel off"
  !in_frame
==>
begin
  sweep();
  commit();
end;

-- read engine, one visit a step
procedure release(q: queue_t; c: cell_t);
begin
  assert context[q].loaded "reader frees a cell before it has loaded the head";
  assert !free[c] & !alloc_mask[c] & committed[c] "reader frees a cell it does not own";
  assert desc[c].queue = q & desc[c].qseq = context[q].qseq "reader frees a cell of another packet";
  free[c] := true;
  q_w[q].count := q_w[q].count - 1;
  q_c[q].count := q_c[q].count - 1;
  undefine desc[c];
  written[c] := false;
  committed[c] := false;
end;

procedure load_head(q: queue_t);
var h: cell_t;
begin
  h := context[q].cell;
  assert committed[h] "reader entered an uncommitted head";
  assert !free[h] & !alloc_mask[h] "reader head not owned";
  assert desc[h].head & desc[h].queue = q "head of another queue";
  assert desc[h].qseq = context[q].qseq "packet out of queue order";
  assert desc[h].seg = 0 "packet starts with a later segment";
  -- head_cell is read only while the lane is IDLE
  if !WALK_KEEPS_HEAD_CELL then
    undefine context[q].head_cell;
  end;
  context[q].loaded := true;
  context[q].data_left := true;
  context[q].end_flag := desc[h].end_flag;
  context[q].eep := desc[h].eep;
  if desc[h].end_flag then
    undefine context[q].next;
  else
    context[q].next := desc[h].next;
  end;
  context[q].next_pkt := desc[h].next_pkt;
  context[q].src := desc[h].src;
  context[q].succ_valid := false;
  lane[q].state := LANE_REQ;
end;

-- checked read of the successor descriptor
procedure read_successor(q: queue_t);
var c: cell_t;
var n: cell_t;
var s: src_t;
begin
  c := context[q].cell;
  n := context[q].next;
  s := context[q].src;
  if !(ctx_c[s].state = OPEN & ctx_c[s].res = n) then
    assert committed[n] "reader entered an uncommitted cell";
    assert desc[n].src = desc[c].src & desc[n].qseq = desc[c].qseq & !desc[n].head "chain joins another packet";
    assert desc[n].seg = desc[c].seg | desc[n].seg = (desc[c].seg + 1) % NSEG "segment out of order";
    context[q].succ_valid := true;
    context[q].succ_end := desc[n].end_flag;
    context[q].succ_eep := desc[n].eep;
    if desc[n].end_flag then
      undefine context[q].succ_next;
    else
      context[q].succ_next := desc[n].next;
    end;
  end;
end;

-- a refused read with nothing else to do parks the queue until a commit
procedure read_or_wait(q: queue_t);
begin
  read_successor(q);
  if !context[q].succ_valid then
    context[q].wait_pending := true;
  end;
end;

-- move to the successor whose descriptor was read by an earlier visit
procedure cross(q: queue_t);
var n: cell_t;
begin
  n := context[q].next;
  assert committed[n] & desc[n].end_flag = context[q].succ_end & desc[n].eep = context[q].succ_eep "successor changed after its read";
  release(q, context[q].cell);
  context[q].cell := n;
  context[q].end_flag := context[q].succ_end;
  context[q].eep := context[q].succ_eep;
  if context[q].succ_end then
    undefine context[q].next;
  else
    assert desc[n].next = context[q].succ_next "successor changed after its read";
    context[q].next := context[q].succ_next;
  end;
  context[q].data_left := true;
  context[q].succ_valid := false;
  undefine context[q].succ_end;
  undefine context[q].succ_eep;
  undefine context[q].succ_next;
end;

-- last cell of the packet
procedure finish_packet(q: queue_t; walk: boolean);
var c: cell_t;
begin
  c := context[q].cell;
  assert context[q].loaded "reader frees a cell before it has loaded the head";
  if !walk then
    assert desc[c].eep | desc[c].last_seg "EOP before the last segment";
  end;
  release(q, c);
  context[q].cell := context[q].next_pkt;
  if !(walk & WALK_KEEPS_HEAD_CELL) then
    context[q].head_cell := context[q].next_pkt;
  end;
  context[q].qseq := (context[q].qseq + 1) % NSEQ;
  context[q].loaded := false;
  -- pos = count and the end flag stay in the context until the next head
  -- visit
  undefine context[q].eep;
  undefine context[q].next;
  undefine context[q].src;
  -- with END_WITH_FILL the lane takes the input a step later, after the
  -- queue may already have been picked again
  if END_WITH_FILL then
    lane[q].input := walk ? DONE_INPUT : END_INPUT;
  elsif walk then
    lane[q].state := LANE_IDLE;
  else
    lane[q].end_pending := true;
  end;
end;

ruleset q: queue_t do
  rule "engine first visit"
    !context[q].started
  ==>
  begin
    context[q].started := true;
    context[q].cell := q_c[q].res;
    context[q].head_cell := q_c[q].res;
  end;

  -- the flag is set a cycle after the check, and a commit in between
  -- must cancel it
  rule "engine wait"
    context[q].wait_pending
  ==>
  begin
    context[q].wait := true;
    context[q].wait_pending := false;
  end;
end;

ruleset q: queue_t; moved_all: boolean do
  rule "engine visit"
    context[q].started & !context[q].wait_pending & !context[q].wait &
    ((lane[q].state = LANE_IDLE & context[q].head_cell != q_c[q].res) |
     ((lane[q].state = LANE_REQ | lane[q].state = LANE_SEND) & !lane[q].end_pending) |
     lane[q].state = LANE_DISCARD) &
    (!moved_all | ((lane[q].state = LANE_REQ | lane[q].state = LANE_SEND) & context[q].data_left))
  ==>
  begin
    switch lane[q].state
    case LANE_IDLE:
      load_head(q);
    case LANE_REQ, LANE_SEND:
      if context[q].data_left then
        if moved_all then
          context[q].data_left := false;
        end;
        if !context[q].end_flag & !context[q].succ_valid then
          read_successor(q);
        end;
      elsif !context[q].end_flag then
        if context[q].succ_valid then
          cross(q);
        else
          read_or_wait(q);
        end;
      else
        finish_packet(q, false);
      end;
    case LANE_DISCARD:
      if !context[q].end_flag then
        if context[q].succ_valid then
          cross(q);
        else
          read_or_wait(q);
        end;
      else
        finish_packet(q, true);
      end;
    else
    end;
  end;
end;

-- lanes
ruleset q: queue_t do
  rule "lane granted"
    lane[q].state = LANE_REQ
  ==>
  begin
    lane[q].state := LANE_SEND;
  end;

  -- a packet read to its end before the grant has no cells left to walk,
  -- so its lane drops the ring and goes to IDLE
  rule "head-of-line timeout"
    lane[q].state = LANE_REQ
  ==>
  begin
    if lane[q].end_pending & !TIMEOUT_WALKS_READ_PACKET then
      lane[q].state := LANE_IDLE;
    else
      lane[q].state := LANE_DISCARD;
    end;
    lane[q].end_pending := false;
  end;

  rule "end marker taken"
    lane[q].state = LANE_SEND & lane[q].end_pending
  ==>
  begin
    lane[q].state := LANE_IDLE;
    lane[q].end_pending := false;
  end;

  rule "lane input"
    lane[q].input != NO_INPUT
  ==>
  begin
    if lane[q].input = END_INPUT then
      lane[q].end_pending := true;
    else
      lane[q].state := LANE_IDLE;
    end;
    lane[q].input := NO_INPUT;
  end;
end;

invariant "never free and allocated in the frame"
  forall c: cell_t do !(free[c] & alloc_mask[c]) end;

invariant "no cell both free and live, none leaked"
  ownership_ok();

invariant "queue counts"
  forall q: queue_t do q_c[q].count <= NCELL & q_w[q].count <= NCELL end;

invariant "a parked queue waits on an open reserve"
  forall q: queue_t do
    context[q].wait ->
      (context[q].loaded & !context[q].end_flag & !context[q].succ_valid &
       ctx_c[context[q].src].state = OPEN &
       ctx_c[context[q].src].res = context[q].next)
  end;
