-- Message model of the order-entry engine's send sequence space: admission, speculative
-- groups with resolves that are not remembered, go-back retransmission, the risk gate's
-- sequence check with late rejects, the engine's gate frame queue, a lossy and reordering
-- peer, cumulative acknowledgements and the report walker. Every message is one byte of
-- sequence space, which keeps the states few and loses nothing of the ordering rules.

const
  NCONN: 1;         -- connections
  NMSG: 3;          -- messages offered in one run
  NDESC: 2;         -- descriptors per connection
  NGROUP: 2;        -- group numbers
  NQUEUE: 3;        -- gate frame queue entries
  NCHAN: 2;         -- frames in flight to the peer
  NACKS: 1;         -- acknowledgements in flight to the engine
  NVERD: 2;         -- rejects in flight from the gate

type
  conn_t: 1..NCONN;
  msg_t: 1..NMSG;
  msg0_t: 0..NMSG;
  seq_t: 0..NMSG;
  group_t: 1..NGROUP;
  group0_t: 0..NGROUP;
  queue_t: 1..NQUEUE;
  chan_t: 1..NCHAN;
  ackc_t: 1..NACKS;
  verd_t: 1..NVERD;

  status_t: enum { UNUSED, LIVE, ENDED };
  reason_t: enum { R_NONE, R_ACKED, R_CANCELLED, R_REJECTED, R_BEHIND, R_ABORTED };

  msg_rec: record
    status: status_t;
    conn: conn_t;
    seq: seq_t;
    group: group0_t;       -- 0 when not speculative
    open: boolean;         -- speculative and not yet resolved
    good_sent: boolean;    -- a frame of it left with a good FCS
    reason: reason_t;
    reported: boolean;
    peer_has: boolean;     -- ghost: the peer took it into its stream
  end;

  conn_rec: record
    alive: boolean;        -- ESTABLISHED, not aborted
    snd_una: seq_t;
    snd_ptr: seq_t;
    snd_nxt: seq_t;
    snd_max: seq_t;
    open_group: group0_t;
    gate_e: seq_t;         -- the gate's expected sequence number for the session
    rcv_nxt: seq_t;        -- the peer's RCV.NXT
    stream_len: seq_t;
    stream: array [seq_t] of msg0_t;  -- the peer's in-order stream, by position
  end;

  wire_rec: record
    busy: boolean;
    msg: msg_t;
  end;

  qentry: record
    used: boolean;
    conn: conn_t;
    seq: seq_t;
    msg: msg_t;
    good: boolean;
    first_good: boolean;
    pending: 0..NVERD;     -- ghost: rejects for this frame still in flight
  end;

  frame_rec: record
    used: boolean;
    conn: conn_t;
    seq: seq_t;
    msg: msg_t;
  end;

  ack_rec: record
    used: boolean;
    conn: conn_t;
    ack: seq_t;
  end;

  verd_rec: record
    used: boolean;
    conn: conn_t;
    seq: seq_t;
    entry: queue_t;        -- ghost: the queue entry of the frame it belongs to
  end;

var
  msgs: array [msg_t] of msg_rec;
  conns: array [conn_t] of conn_rec;
  offered: msg0_t;
  wire: wire_rec;
  queue: array [queue_t] of qentry;
  to_peer: array [chan_t] of frame_rec;
  to_engine: array [ackc_t] of ack_rec;
  verdicts: array [verd_t] of verd_rec;

-- Helpers

function live_count(c: conn_t): 0..NMSG;
var n: 0..NMSG;
begin
  n := 0;
  for m: msg_t do
    if msgs[m].status != UNUSED & msgs[m].conn = c & !msgs[m].reported then
      n := n + 1;
    end;
  end;
  return n;
end;

-- The live message of c at sequence number s, 0 when there is none
function live_at(c: conn_t; s: seq_t): msg0_t;
begin
  for m: msg_t do
    if msgs[m].status = LIVE & msgs[m].conn = c & msgs[m].seq = s then
      return m;
    end;
  end;
  return 0;
end;

procedure end_msg(m: msg_t; r: reason_t);
begin
  if msgs[m].status = LIVE then
    msgs[m].status := ENDED;
    msgs[m].reason := r;
    msgs[m].open := false;
  end;
end;

-- Remove every live message of c from sequence number s on: SND.NXT back to s, and
-- SND.PTR and SND.MAX follow when they are beyond it
procedure rewind(c: conn_t; s: seq_t; first: reason_t; rest: reason_t);
begin
  for m: msg_t do
    if msgs[m].status = LIVE & msgs[m].conn = c & msgs[m].seq >= s then
      if msgs[m].seq = s then
        end_msg(m, first);
      else
        end_msg(m, rest);
      end;
    end;
  end;
  conns[c].snd_nxt := s;
  if conns[c].snd_ptr > s then conns[c].snd_ptr := s; end;
  if conns[c].snd_max > s then conns[c].snd_max := s; end;
  conns[c].open_group := 0;
end;

function chan_free(): 0..NCHAN;
begin
  for i: chan_t do
    if !to_peer[i].used then return i; end;
  end;
  return 0;
end;

function ack_free(): 0..NACKS;
begin
  for i: ackc_t do
    if !to_engine[i].used then return i; end;
  end;
  return 0;
end;

function verd_free(): 0..NVERD;
begin
  for i: verd_t do
    if !verdicts[i].used then return i; end;
  end;
  return 0;
end;

function queue_free(): 0..NQUEUE;
begin
  for i: queue_t do
    if !queue[i].used then return i; end;
  end;
  return 0;
end;

procedure clear_frame(i: chan_t);
begin
  to_peer[i].used := false;
  undefine to_peer[i].conn;
  undefine to_peer[i].seq;
  undefine to_peer[i].msg;
end;

procedure clear_ack(i: ackc_t);
begin
  to_engine[i].used := false;
  undefine to_engine[i].conn;
  undefine to_engine[i].ack;
end;

procedure clear_verdict(i: verd_t);
begin
  verdicts[i].used := false;
  undefine verdicts[i].conn;
  undefine verdicts[i].seq;
  undefine verdicts[i].entry;
end;

procedure clear_entry(i: queue_t);
begin
  queue[i].used := false;
  undefine queue[i].conn;
  undefine queue[i].seq;
  undefine queue[i].msg;
  undefine queue[i].good;
  undefine queue[i].first_good;
  queue[i].pending := 0;
end;

-- Verdicts are delivered in order, so the oldest is the one with the lowest slot after
-- compaction; pushes go to the first free slot behind the used ones
procedure push_verdict(c: conn_t; s: seq_t; e: queue_t);
var i: 0..NVERD;
begin
  i := verd_free();
  assert i != 0 "verdict channel overflow";
  verdicts[i].used := true;
  verdicts[i].conn := c;
  verdicts[i].seq := s;
  verdicts[i].entry := e;
  queue[e].pending := queue[e].pending + 1;
end;

procedure pop_verdict();
begin
  for i: verd_t do
    if i < NVERD then
      verdicts[i] := verdicts[i + 1];
    end;
  end;
  clear_verdict(NVERD);
end;

-- The queue is kept in send order from slot 1
procedure push_entry(i: queue_t; c: conn_t; s: seq_t; m: msg_t; good: boolean; first_good: boolean);
begin
  queue[i].used := true;
  queue[i].conn := c;
  queue[i].seq := s;
  queue[i].msg := m;
  queue[i].good := good;
  queue[i].first_good := first_good;
  queue[i].pending := 0;
end;

-- The gate: a frame at E passes or is rejected, one before E is a retransmission that
-- passes or is rejected, one after E is out of sequence and rejected. A frame with a bad
-- FCS never moves E, and it may still be rejected.
procedure gate_frame(c: conn_t; s: seq_t; m: msg_t; good: boolean; e: queue_t; reject: boolean);
var i: 0..NCHAN;
begin
  if !good then
    if reject then push_verdict(c, s, e); end;
  elsif s > conns[c].gate_e | reject then
    push_verdict(c, s, e);
  else
    if s = conns[c].gate_e then
      conns[c].gate_e := s + 1;
    end;
    i := chan_free();
    if i != 0 then
      to_peer[i].used := true;
      to_peer[i].conn := c;
      to_peer[i].seq := s;
      to_peer[i].msg := m;
    end;
  end;
end;

startstate
begin
  for m: msg_t do
    msgs[m].status := UNUSED;
    undefine msgs[m].conn;
    undefine msgs[m].seq;
    undefine msgs[m].group;
    msgs[m].open := false;
    msgs[m].good_sent := false;
    msgs[m].reason := R_NONE;
    msgs[m].reported := false;
    msgs[m].peer_has := false;
  end;
  for c: conn_t do
    conns[c].alive := true;
    conns[c].snd_una := 0;
    conns[c].snd_ptr := 0;
    conns[c].snd_nxt := 0;
    conns[c].snd_max := 0;
    conns[c].open_group := 0;
    conns[c].gate_e := 0;
    conns[c].rcv_nxt := 0;
    conns[c].stream_len := 0;
    for s: seq_t do conns[c].stream[s] := 0; end;
  end;
  offered := 0;
  wire.busy := false;
  undefine wire.msg;
  for i: queue_t do clear_entry(i); end;
  for i: chan_t do clear_frame(i); end;
  for i: ackc_t do clear_ack(i); end;
  for i: verd_t do clear_verdict(i); end;
end;

-- Admission of the next message, speculative in group g or not (g = 0). A dropped
-- message takes no sequence number and no descriptor, and its report is not modelled.
ruleset c: conn_t; g: group0_t do
  rule "admit"
    offered < NMSG & conns[c].snd_nxt < NMSG
  ==>
  var m: msg_t;
  begin
    offered := offered + 1;
    m := offered;
    if conns[c].alive
       & !(conns[c].open_group != 0 & conns[c].open_group != g)
       & live_count(c) < NDESC then
      msgs[m].status := LIVE;
      msgs[m].conn := c;
      msgs[m].seq := conns[c].snd_nxt;
      msgs[m].group := g;
      msgs[m].open := g != 0;
      conns[c].snd_nxt := conns[c].snd_nxt + 1;
      if g != 0 then conns[c].open_group := g; end;
    else
      msgs[m].status := ENDED;
      msgs[m].conn := c;
      msgs[m].seq := 0;
      msgs[m].group := 0;
      msgs[m].reason := R_NONE;
      msgs[m].reported := true;
    end;
  end;
end;

-- A resolve covers every message of its group admitted so far and is not remembered
ruleset g: group_t; commit: boolean do
  rule "resolve"
    exists m: msg_t do msgs[m].status = LIVE & msgs[m].open & msgs[m].group = g end
  ==>
  begin
    for c: conn_t do
      if conns[c].open_group = g then
        if commit then
          for m: msg_t do
            if msgs[m].status = LIVE & msgs[m].conn = c & msgs[m].open then
              msgs[m].open := false;
            end;
          end;
          conns[c].open_group := 0;
        else
          -- the group's messages are the connection's tail
          for s: seq_t do
            if live_at(c, s) != 0 then
              if msgs[live_at(c, s)].open & conns[c].open_group = g then
                rewind(c, s, R_CANCELLED, R_CANCELLED);
              end;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- The scheduler starts the live message at SND.PTR
ruleset c: conn_t do
  rule "send"
    !wire.busy & conns[c].alive & conns[c].snd_ptr < conns[c].snd_nxt
    & live_at(c, conns[c].snd_ptr) != 0
    & !(exists i: queue_t do
          queue[i].used & queue[i].conn = c & queue[i].seq = conns[c].snd_ptr
        end)
  ==>
  begin
    wire.busy := true;
    wire.msg := live_at(c, conns[c].snd_ptr);
    conns[c].snd_ptr := conns[c].snd_ptr + 1;
    if conns[c].snd_max < conns[c].snd_ptr then
      conns[c].snd_max := conns[c].snd_ptr;
    end;
  end;
end;

-- The frame's FCS leaves once its message is resolved, good unless the message was removed
-- or the engine poisons it itself (late payload or wrong sum), which keeps the message and
-- sends SND.PTR back to it. The gate sees the frame at once.
ruleset self_poison: boolean; reject: boolean do
  rule "frame end"
    wire.busy & !(msgs[wire.msg].status = LIVE & msgs[wire.msg].open)
    & queue_free() != 0 & verd_free() != 0
  ==>
  var m: msg_t; c: conn_t; s: seq_t; good: boolean; first: boolean; e: 0..NQUEUE;
  begin
    m := wire.msg;
    c := msgs[m].conn;
    s := msgs[m].seq;
    good := msgs[m].status = LIVE & !self_poison;
    first := good & !msgs[m].good_sent;
    if good then msgs[m].good_sent := true; end;
    if msgs[m].status = LIVE & self_poison & conns[c].snd_ptr > s then
      conns[c].snd_ptr := s;
    end;
    e := queue_free();
    push_entry(e, c, s, m, good, first);
    gate_frame(c, s, m, good, e, reject);
    wire.busy := false;
    undefine wire.msg;
  end;
end;

-- A reject from the gate, matched to the oldest queue entry with its sequence number
rule "reject"
  verdicts[1].used
==>
var c: conn_t; s: seq_t; hit: 0..NQUEUE; own: queue_t;
begin
  c := verdicts[1].conn;
  s := verdicts[1].seq;
  own := verdicts[1].entry;
  queue[own].pending := queue[own].pending - 1;
  pop_verdict();
  hit := 0;
  for i: queue_t do
    if hit = 0 & queue[i].used & queue[i].conn = c & queue[i].seq = s then
      hit := i;
    end;
  end;
  assert hit = own "a reject matches another frame than the one it was given for";
  if hit != 0 then
    if queue[hit].first_good & msgs[queue[hit].msg].status = LIVE & conns[c].alive then
      rewind(c, s, R_REJECTED, R_BEHIND);
    end;
  end;
end;

-- The gate window closes on the oldest entry once no reject for it is in flight
rule "queue expiry"
  queue[1].used & queue[1].pending = 0
==>
begin
  for i: queue_t do
    if i < NQUEUE then queue[i] := queue[i + 1]; end;
  end;
  clear_entry(NQUEUE);
  for i: verd_t do
    if verdicts[i].used then verdicts[i].entry := verdicts[i].entry - 1; end;
  end;
end;

-- The peer takes a frame at its RCV.NXT and acknowledges; the path drops and reorders
ruleset i: chan_t; take: boolean do
  rule "peer receive"
    to_peer[i].used
  ==>
  var c: conn_t; j: 0..NACKS;
  begin
    c := to_peer[i].conn;
    if take then
      if to_peer[i].seq = conns[c].rcv_nxt then
        conns[c].stream[conns[c].stream_len] := to_peer[i].msg;
        conns[c].stream_len := conns[c].stream_len + 1;
        conns[c].rcv_nxt := conns[c].rcv_nxt + 1;
        msgs[to_peer[i].msg].peer_has := true;
      end;
      j := ack_free();
      if j != 0 then
        to_engine[j].used := true;
        to_engine[j].conn := c;
        to_engine[j].ack := conns[c].rcv_nxt;
      end;
    end;
    clear_frame(i);
  end;
end;

-- An acknowledgement, taken or duplicated (kept in the channel)
ruleset i: ackc_t; keep: boolean do
  rule "ack"
    to_engine[i].used
  ==>
  var c: conn_t; a: seq_t;
  begin
    c := to_engine[i].conn;
    a := to_engine[i].ack;
    if !keep then clear_ack(i); end;
    if conns[c].alive & a > conns[c].snd_una & a <= conns[c].snd_max then
      conns[c].snd_una := a;
      if conns[c].snd_ptr < a then conns[c].snd_ptr := a; end;
      for m: msg_t do
        if msgs[m].status = LIVE & msgs[m].conn = c & msgs[m].seq < a then
          end_msg(m, R_ACKED);
        end;
      end;
    end;
  end;
end;

-- Retransmission timeout: go back to SND.UNA
ruleset c: conn_t do
  rule "timeout"
    conns[c].alive & conns[c].snd_una < conns[c].snd_max
    & conns[c].snd_ptr != conns[c].snd_una
  ==>
  begin
    conns[c].snd_ptr := conns[c].snd_una;
  end;

  rule "abort"
    conns[c].alive
  ==>
  begin
    conns[c].alive := false;
    for m: msg_t do
      if msgs[m].status = LIVE & msgs[m].conn = c then
        end_msg(m, R_ABORTED);
      end;
    end;
    conns[c].open_group := 0;
  end;
end;

-- The walker reports each connection's messages in admission order, once each
ruleset m: msg_t do
  rule "report"
    msgs[m].status = ENDED & !msgs[m].reported
    & forall n: msg_t do
        (n < m & msgs[n].status != UNUSED & msgs[n].conn = msgs[m].conn) -> msgs[n].reported
      end
  ==>
  begin
    msgs[m].reported := true;
    undefine msgs[m].group;
    msgs[m].good_sent := false;
  end;
end;

-- Every message offered and reported, nothing in flight: the run is over
rule "done"
  offered = NMSG & (forall m: msg_t do msgs[m].reported end)
  & !wire.busy
==>
begin
end;

-- Checks

invariant "the peer's stream is the committed messages minus the removed ones, in order"
  forall c: conn_t do
    forall s: seq_t do
      s < conns[c].stream_len ->
        (conns[c].stream[s] != 0
         & msgs[conns[c].stream[s]].conn = c
         & msgs[conns[c].stream[s]].seq = s
         & !msgs[conns[c].stream[s]].open
         & (msgs[conns[c].stream[s]].status = LIVE
            | msgs[conns[c].stream[s]].reason = R_ACKED
            | msgs[conns[c].stream[s]].reason = R_ABORTED))
    end
  end;

invariant "an acknowledged message is in the peer's stream, a removed one never"
  forall m: msg_t do
    (msgs[m].reason = R_ACKED -> msgs[m].peer_has)
    & ((msgs[m].reason = R_CANCELLED | msgs[m].reason = R_REJECTED
        | msgs[m].reason = R_BEHIND) -> !msgs[m].peer_has)
  end;

invariant "the send variables keep their order"
  forall c: conn_t do
    conns[c].snd_una <= conns[c].snd_max
    & conns[c].snd_ptr <= conns[c].snd_nxt
    & conns[c].snd_una <= conns[c].snd_nxt
  end;

invariant "every live message fills the sequence space from SND.UNA to SND.NXT"
  forall c: conn_t do
    forall s: seq_t do
      (conns[c].alive & s >= conns[c].snd_una & s < conns[c].snd_nxt) -> live_at(c, s) != 0
    end
  end;

invariant "at most one group is open on a connection and its messages are the tail"
  forall m: msg_t do
    (msgs[m].status = LIVE & msgs[m].open) ->
      (conns[msgs[m].conn].open_group = msgs[m].group
       & forall n: msg_t do
           (msgs[n].status = LIVE & msgs[n].conn = msgs[m].conn & msgs[n].seq > msgs[m].seq)
             -> msgs[n].open
         end)
  end;

invariant "when the run is over every message has exactly one final reason"
  (offered = NMSG & forall m: msg_t do msgs[m].reported end) ->
    forall m: msg_t do msgs[m].status != LIVE end;
