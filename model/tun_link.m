-- tunnel messages: records in frames, frame loss, bad frames, tunnel off and on

const
  NSRC: 2;
  NSEG: 2;
  NPKT: 3;
  SEQ_MOD: 3;
  MAX_RECS: 2;
  SESS_MOD: 2;
  REMOTE_RESTART: true;
  -- the receiver compares the session number of every frame
  SESSION_CHECK: true;

type
  src_t: scalarset(NSRC);
  seg_t: 0..NSEG-1;
  pkt_t: 0..NPKT-1;
  seq_t: 0..SEQ_MOD-1;
  -- only equality of session numbers matters
  session_t: scalarset(SESS_MOD);
  ctx_state_t: enum { IDLE, OPEN, DROP };

  record_t: record
    src: src_t;
    pkt: pkt_t;
    seg: seg_t;
    first: boolean;
    last: boolean;
  end;

  tx_source_t: record
    pkt: pkt_t;
    seg: seg_t;
    len: 1..NSEG;
  end;

  context_t: record
    state: ctx_state_t;
    pkt: pkt_t;
    seg: seg_t;
  end;

  delivered_t: record
    open: boolean;
    pkt: pkt_t;
    seg: seg_t;
    len: 1..NSEG;
    any: boolean;
    done_pkt: pkt_t;
  end;

var
  tx: array [src_t] of tx_source_t;
  tx_seq: seq_t;
  tx_session: session_t;
  tx_restart: boolean;
  frame_full: boolean;
  frame_seq: seq_t;
  frame_session: session_t;
  frame_restart: boolean;
  frame_count: 0..MAX_RECS;
  frame: array [1..MAX_RECS] of record_t;
  -- frames lost since the last one taken stay below the modulus, as the
  -- 16-bit field allows in practice
  lost_run: 0..SEQ_MOD-1;

  tunnel_on: boolean;
  seq_valid: boolean;
  expected: seq_t;
  session: session_t;
  ctx: array [src_t] of context_t;
  out: array [src_t] of delivered_t;

procedure clear_frame();
begin
  frame_full := false;
  frame_count := 0;
  undefine frame;
  undefine frame_seq;
  undefine frame_session;
  undefine frame_restart;
end;

procedure tx_next_packet(s: src_t; len: 1..NSEG);
begin
  tx[s].pkt := (tx[s].pkt + 1) % NPKT;
  tx[s].seg := 0;
  tx[s].len := len;
end;

-- receiver output, checked against what the transmitter sent
procedure out_end(s: src_t; eep: boolean);
begin
  assert out[s].open "end marker with no packet open";
  if !eep then
    assert out[s].seg = out[s].len - 1 "EOP on an incomplete packet";
  end;
  out[s].open := false;
  out[s].done_pkt := out[s].pkt;
  undefine out[s].seg;
  undefine out[s].pkt;
  undefine out[s].len;
end;

procedure out_segment(r: record_t; len: 1..NSEG);
begin
  if r.first then
    assert !out[r.src].open "new packet inside an open one";
    out[r.src].open := true;
    out[r.src].any := true;
    out[r.src].pkt := r.pkt;
    out[r.src].seg := 0;
    out[r.src].len := len;
  else
    assert out[r.src].open "continuation with no packet open";
    assert out[r.src].pkt = r.pkt "continuation joined to another packet";
    assert r.seg = out[r.src].seg + 1 "segment out of order";
    out[r.src].seg := r.seg;
  end;
end;

procedure end_all_open();
begin
  for s: src_t do
    if ctx[s].state = OPEN then
      out_end(s, true);
    end;
    ctx[s].state := IDLE;
    undefine ctx[s].pkt;
    undefine ctx[s].seg;
  end;
end;

procedure apply_record(r: record_t; len: 1..NSEG; refuse: boolean);
begin
  if r.first then
    if ctx[r.src].state = OPEN then
      out_end(r.src, true);
    end;
    if refuse then
      if r.last then
        ctx[r.src].state := IDLE;
        undefine ctx[r.src].pkt;
        undefine ctx[r.src].seg;
      else
        ctx[r.src].state := DROP;
        undefine ctx[r.src].pkt;
        undefine ctx[r.src].seg;
      end;
    else
      out_segment(r, len);
      if r.last then
        out_end(r.src, false);
        ctx[r.src].state := IDLE;
        undefine ctx[r.src].pkt;
        undefine ctx[r.src].seg;
      else
        ctx[r.src].state := OPEN;
        ctx[r.src].pkt := r.pkt;
        ctx[r.src].seg := r.seg;
      end;
    end;
  else
    switch ctx[r.src].state
    case IDLE:
      -- orphan, discarded and counted
    case DROP:
      if r.last then
        ctx[r.src].state := IDLE;
      end;
    case OPEN:
      -- a state that does not expect this record is an error
      assert ctx[r.src].pkt = r.pkt & r.seg = ctx[r.src].seg + 1 "unexpected continuation";
      if refuse then
        out_end(r.src, true);
        if r.last then
          ctx[r.src].state := IDLE;
        else
          ctx[r.src].state := DROP;
        end;
        undefine ctx[r.src].pkt;
        undefine ctx[r.src].seg;
      else
        out_segment(r, len);
        if r.last then
          out_end(r.src, false);
          ctx[r.src].state := IDLE;
          undefine ctx[r.src].pkt;
          undefine ctx[r.src].seg;
        else
          ctx[r.src].seg := r.seg;
        end;
      end;
    end;
  end;
end;

ruleset first_session: session_t do
startstate
  for s: src_t do
    tx[s].pkt := 0;
    tx[s].seg := 0;
    tx[s].len := 1;
    ctx[s].state := IDLE;
    undefine ctx[s].pkt;
    undefine ctx[s].seg;
    out[s].open := false;
    out[s].any := false;
    undefine out[s].pkt;
    undefine out[s].seg;
    undefine out[s].len;
    undefine out[s].done_pkt;
  end;
  tx_seq := 0;
  tx_session := first_session;
  tx_restart := true;
  lost_run := 0;
  clear_frame();
  tunnel_on := true;
  seq_valid := false;
  undefine expected;
  undefine session;
end;
end;

-- transmitter: add the next segment of a source to the frame being built
ruleset s: src_t; len: 1..NSEG do
  rule "add record"
    !frame_full & frame_count < MAX_RECS
  ==>
  begin
    frame_count := frame_count + 1;
    frame[frame_count].src := s;
    frame[frame_count].pkt := tx[s].pkt;
    frame[frame_count].seg := tx[s].seg;
    frame[frame_count].first := tx[s].seg = 0;
    frame[frame_count].last := tx[s].seg = tx[s].len - 1;
    if tx[s].seg = tx[s].len - 1 then
      tx_next_packet(s, len);
    else
      tx[s].seg := tx[s].seg + 1;
    end;
  end;
end;

rule "send frame"
  !frame_full & frame_count > 0
==>
begin
  frame_full := true;
  frame_seq := tx_seq;
  frame_session := tx_session;
  frame_restart := tx_restart;
  tx_seq := (tx_seq + 1) % SEQ_MOD;
  tx_restart := false;
end;

-- the remote tunnel restarts in a new session: its sequence restarts and its
-- staged packets are lost. A new session never repeats the receiver's
-- current one, as the 16-bit number and the software rule after reset ensure.
ruleset len: 1..NSEG; next_session: session_t do
  rule "remote restart"
    REMOTE_RESTART & !frame_full & frame_count = 0 & (!seq_valid | next_session != session)
  ==>
  begin
    tx_seq := 0;
    tx_session := next_session;
    tx_restart := true;
    lost_run := 0;
    for s: src_t do
      if tx[s].seg != 0 then
        tx_next_packet(s, len);
      end;
    end;
  end;
end;

-- channel and receiver
rule "lose frame"
  frame_full & lost_run < SEQ_MOD - 1
==>
begin
  lost_run := lost_run + 1;
  clear_frame();
end;

rule "bad frame rolled back"
  frame_full & lost_run < SEQ_MOD - 1
==>
begin
  lost_run := lost_run + 1;
  clear_frame();
end;

ruleset refuse_mask: 0..3 do
  rule "good frame"
    frame_full
  ==>
  var len: 1..NSEG;
  var reference: seq_t;
  var new_session: boolean;
  begin
    if tunnel_on then
      -- a new session is expected to start at number 0
      if seq_valid then
        new_session := frame_restart | (SESSION_CHECK & frame_session != session);
        reference := new_session ? 0 : expected;
        if new_session | frame_seq != reference then
          end_all_open();
        end;
      end;
      for i: 1..MAX_RECS do
        if i <= frame_count then
          -- the receiver does not know the packet length, the check does
          if frame[i].first then
            if frame[i].last then
              len := 1;
            else
              len := NSEG;
            end;
          else
            len := 1;
          end;
          apply_record(frame[i], len, ((refuse_mask / (i = 1 ? 1 : 2)) % 2) = 1);
        end;
      end;
      seq_valid := true;
      expected := (frame_seq + 1) % SEQ_MOD;
      session := frame_session;
      lost_run := 0;
    else
      lost_run := (lost_run < SEQ_MOD - 1) ? lost_run + 1 : lost_run;
    end;
    clear_frame();
  end;
end;

rule "tunnel off"
  tunnel_on
==>
begin
  end_all_open();
  tunnel_on := false;
  seq_valid := false;
  undefine expected;
  undefine session;
end;

rule "tunnel on"
  !tunnel_on
==>
begin
  tunnel_on := true;
end;
