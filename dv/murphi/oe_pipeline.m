-- Cycle model of how amb_oe_accept and amb_oe_conn apply the events of one connection

const
  NDESC: 2;         -- descriptors in the connection's ring
  NMSG: 4;          -- admissions in one run
  NQUEUE: 2;        -- gate frame queue entries
  NPOS: 2 * NDESC;  -- ring positions, with the wrap bit

type
  seq_t: 0..NMSG;
  id_t: 0..NMSG;
  desc_t: 0..NDESC - 1;
  pos_t: 0..NPOS - 1;
  count_t: 0..NDESC;
  queue_t: 1..NQUEUE;
  queue0_t: 0..NQUEUE;

  dstate_t: enum { FREE, LIVE, REMOVED };
  stage_t: enum { S_IDLE, S_READ, S_RAM, S_DATA, S_FIND, S_SEARCH1, S_SEARCH2, S_ANSWER };
  event_t: enum { E_NONE, E_FRAME, E_SKIP, E_JUMP };
  admit_t: enum { A_NONE, A_PLAIN, A_SPEC };
  resolve_t: enum { R_NONE, R_COMMIT, R_CANCEL };
  finish_t: enum { F_NONE, F_GOOD, F_REJECTED, F_SELF };
  ack_t: enum { K_NONE, K_NEXT, K_ALL };

  desc_rec: record
    state: dstate_t;
    seq: seq_t;
    open: boolean;         -- speculative and unresolved
    good_sent: boolean;    -- a frame of it left with a good FCS
    pos: pos_t;            -- ring position it was admitted at
    id: id_t;              -- ghost: admission number
  end;

  entry_rec: record
    used: boolean;
    seq: seq_t;
    desc: pos_t;
    first_good: boolean;
    live: boolean;
    reject: boolean;       -- the gate's reject for this frame is still to come
    id: id_t;              -- ghost
  end;

var
  -- amb_oe_accept
  acc_nxt: seq_t;
  desc: array [desc_t] of desc_rec;
  acc_head: pos_t;
  acc_count: count_t;
  group_open: boolean;
  adm_valid: boolean;      -- acc_adm_*
  adm_desc: pos_t;
  adm_seq: seq_t;
  rw_valid: boolean;       -- acc_rewind_*
  rw_seq: seq_t;
  rw_desc: pos_t;
  rw_from: seq_t;          -- ghost: SND.NXT before the rewind
  queue: array [queue_t] of entry_rec;
  admitted: 0..NMSG;

  -- amb_oe_conn
  alive: boolean;
  con_una: seq_t;
  con_ptr: seq_t;
  con_max: seq_t;
  con_pdesc: pos_t;
  abort_valid: boolean;    -- con_abort_valid

  -- amb_oe_sched
  stage: stage_t;
  rd_desc: pos_t;
  rd_live: boolean;
  rd_seq: seq_t;
  rd_stale: boolean;       -- a stale cycle of the connection since the read left
  look_found: boolean;     -- acc_find_*
  look_to: pos_t;
  ev_kind: event_t;        -- sch_ev_*
  ev_desc: pos_t;
  ev_seq: seq_t;
  ev_to: pos_t;

  -- amb_oe_tx
  wire_busy: boolean;
  wire_desc: pos_t;
  wire_seq: seq_t;
  wire_id: id_t;           -- ghost
  end_valid: boolean;      -- otx_end_*
  end_desc: pos_t;
  end_seq: seq_t;
  end_self: boolean;       -- poisoned by the engine itself (underrun, sum mismatch)

  -- the inputs of amb_oe_accept for the cycle, chosen before the others
  inputs_set: boolean;
  admit: admit_t;
  resolve: resolve_t;
  reject: boolean;
  report: boolean;

  -- the peer and the run
  peer_nxt: seq_t;
  may_abort: boolean;      -- ghost: runs with aborts are not asked to finish without one

-- Helpers

function tail(): pos_t;
begin
  return (acc_head + acc_count) % NPOS;
end;

function queue_holds(s: seq_t): boolean;
begin
  for i: queue_t do
    if queue[i].used & queue[i].seq = s then return true; end;
  end;
  return false;
end;

function reject_before(s: seq_t): boolean;
begin
  for i: queue_t do
    if queue[i].used & queue[i].reject & queue[i].seq < s then return true; end;
  end;
  return false;
end;

-- An acknowledgement of the next message or of all the peer holds
function ack_value(k: ack_t): seq_t;
begin
  if k = K_NEXT then return con_una + 1; end;
  return peer_nxt;
end;

-- Verdicts come in send order, so a reject is for the oldest entry still waiting for one
function oldest_reject(): queue0_t;
begin
  for i: queue_t do
    if queue[i].used & queue[i].reject then return i; end;
  end;
  return 0;
end;

-- PTR.DESC as the scheduler takes it: a pointer behind the walker's head counts as the head
function ptr_desc(): pos_t;
begin
  if (con_pdesc + NPOS - acc_head) % NPOS > NDESC then return acc_head; end;
  return con_pdesc;
end;

-- The first live descriptor from position p on and before the tail, searched by index as
-- amb_oe_accept does: the range wraps when p's index is at or above the tail's, and an
-- index below p's takes the other wrap bit
procedure look_up(p: pos_t);
var
  n: 0..NDESC;
begin
  n := (tail() % NDESC + NDESC - p % NDESC) % NDESC;
  if n = 0 & p != tail() then n := NDESC; end;
  look_found := false;
  undefine look_to;
  for j: 0..NDESC - 1 do
    if !look_found & j < n & desc[(p + j) % NDESC].state = LIVE then
      look_found := true;
      look_to := (p + j) % NPOS;
    end;
  end;
end;

-- Remove every live message from sequence number s on and register the rewind for conn
procedure rewind(s: seq_t);
begin
  for d: desc_t do
    if desc[d].state = LIVE & desc[d].seq >= s then
      desc[d].state := REMOVED;
      desc[d].open := false;
    end;
  end;
  for i: queue_t do
    if queue[i].used & queue[i].seq >= s then queue[i].live := false; end;
  end;
  -- a second rewind in one cycle is lower and replaces the first
  if !rw_valid then rw_from := acc_nxt; end;
  rw_valid := true;
  rw_seq := s;
  rw_desc := tail();
  acc_nxt := s;
  group_open := false;
end;

procedure clear_entry(i: queue_t);
begin
  queue[i].used := false;
  undefine queue[i].seq;
  undefine queue[i].desc;
  undefine queue[i].first_good;
  undefine queue[i].live;
  queue[i].reject := false;
  undefine queue[i].id;
end;

procedure free_desc(d: desc_t);
begin
  desc[d].state := FREE;
  undefine desc[d].seq;
  desc[d].open := false;
  desc[d].good_sent := false;
  undefine desc[d].pos;
  undefine desc[d].id;
end;

ruleset aborts: boolean do
startstate "start"
begin
  acc_nxt := 0;
  for d: desc_t do free_desc(d); end;
  acc_head := 0;
  acc_count := 0;
  group_open := false;
  adm_valid := false;
  undefine adm_desc;
  undefine adm_seq;
  rw_valid := false;
  undefine rw_seq;
  undefine rw_desc;
  undefine rw_from;
  for i: queue_t do clear_entry(i); end;
  admitted := 0;
  alive := true;
  con_una := 0;
  con_ptr := 0;
  con_max := 0;
  con_pdesc := 0;
  abort_valid := false;
  stage := S_IDLE;
  undefine rd_desc;
  undefine rd_live;
  undefine rd_seq;
  undefine rd_stale;
  undefine look_found;
  undefine look_to;
  ev_kind := E_NONE;
  undefine ev_desc;
  undefine ev_seq;
  undefine ev_to;
  wire_busy := false;
  undefine wire_desc;
  undefine wire_seq;
  undefine wire_id;
  end_valid := false;
  undefine end_desc;
  undefine end_seq;
  undefine end_self;
  peer_nxt := 0;
  may_abort := aborts;
  inputs_set := false;
  admit := A_NONE;
  resolve := R_NONE;
  reject := false;
  report := false;
end;
end;

-- One clock cycle is two rules, which keeps the number of rules per state small. The first
-- picks the inputs of amb_oe_accept: a first beat, a resolve, a gate reject and a report
-- taken. The second picks the rest and clocks every unit: the end of the frame on the wire
-- (good, rejected by the gate or poisoned by the engine itself), an acknowledgement, a
-- go-back (retransmission timeout or third duplicate acknowledgement) and an ABORT command.
ruleset a: admit_t; r: resolve_t; j: boolean; k: boolean do
  rule "accept inputs"
    !inputs_set
    & (a != A_NONE -> (admitted < NMSG & alive & acc_count < NDESC
                       & !(group_open & a = A_PLAIN)))
    & (r != R_NONE -> (group_open | a = A_SPEC))
    & (j -> oldest_reject() != 0)
    & (k -> acc_count > 0)
  ==>
  begin
    inputs_set := true;
    admit := a;
    resolve := r;
    reject := j;
    report := k;
  end;
end;

ruleset finish: finish_t; ack: ack_t; go_back: boolean; abort: boolean do
  rule "cycle"
    inputs_set
    & (finish != F_NONE -> (wire_busy & !desc[wire_desc % NDESC].open
                            & exists i: queue_t do !queue[i].used end))
    & (ack != K_NONE -> (alive & con_una < peer_nxt & !reject_before(ack_value(ack))))
    & (ack = K_ALL -> con_una + 1 < peer_nxt)
    & (go_back -> (alive & con_una < con_max))
    & (abort -> (alive & may_abort))
  ==>
  var
    -- the flops as they stood before the edge, which every unit reads
    p_acc_nxt: seq_t; p_head: pos_t; p_alive: boolean; p_una: seq_t; p_ptr: seq_t;
    p_pdesc: pos_t; p_abort: boolean; p_rw_valid: boolean; p_rw_seq: seq_t;
    p_rw_desc: pos_t; p_ev_kind: event_t; p_ev_desc: pos_t; p_ev_seq: seq_t;
    p_end_valid: boolean; p_end_desc: pos_t; p_end_seq: seq_t; p_end_self: boolean;
    p_wire_busy: boolean; p_adm_valid: boolean; p_adm_desc: pos_t; p_adm_seq: seq_t;
    p_desc: array [desc_t] of desc_rec;
    p_stage: stage_t; p_rd_desc: pos_t; p_rd_live: boolean; p_rd_seq: seq_t;
    p_rd_stale: boolean; p_look_found: boolean; p_look_to: pos_t; p_ev_to: pos_t;
    d: pos_t; s: seq_t; hit: queue0_t; una_moved: boolean; chosen: boolean;
    good: boolean; e: queue0_t; frame_end: boolean; self_poison: boolean;
    gate_rejects: boolean; a: seq_t; stale: boolean; steady: boolean; current: boolean;
    look: boolean; rewound: boolean;
  begin
    frame_end := finish != F_NONE;
    self_poison := finish = F_SELF;
    gate_rejects := finish = F_REJECTED;
    p_acc_nxt := acc_nxt; p_head := acc_head; p_alive := alive; p_una := con_una;
    p_ptr := con_ptr; p_pdesc := con_pdesc; p_abort := abort_valid;
    p_rw_valid := rw_valid; p_ev_kind := ev_kind; p_end_valid := end_valid;
    p_wire_busy := wire_busy; p_adm_valid := adm_valid; p_stage := stage;
    p_desc := desc;
    if rw_valid then p_rw_seq := rw_seq; p_rw_desc := rw_desc; end;
    if ev_kind != E_NONE then p_ev_desc := ev_desc; end;
    if ev_kind = E_FRAME then p_ev_seq := ev_seq; end;
    if ev_kind = E_JUMP then p_ev_to := ev_to; end;
    if end_valid then p_end_desc := end_desc; p_end_seq := end_seq; p_end_self := end_self; end;
    if adm_valid then p_adm_desc := adm_desc; p_adm_seq := adm_seq; end;
    if stage != S_IDLE then p_rd_desc := rd_desc; p_rd_stale := rd_stale; end;
    if stage = S_DATA then
      p_rd_live := rd_live;
      if rd_live then p_rd_seq := rd_seq; end;
    end;
    if stage = S_ANSWER then
      p_look_found := look_found;
      if look_found then p_look_to := look_to; end;
    end;

    inputs_set := false;

    -- amb_oe_accept: admission, resolve, gate reject, abort, then the walker
    adm_valid := false;
    undefine adm_desc;
    undefine adm_seq;
    rw_valid := false;
    undefine rw_seq;
    undefine rw_desc;
    undefine rw_from;

    if admit != A_NONE then
      d := tail();
      admitted := admitted + 1;
      desc[d % NDESC].state := LIVE;
      desc[d % NDESC].seq := acc_nxt;
      desc[d % NDESC].open := admit = A_SPEC;
      desc[d % NDESC].good_sent := false;
      desc[d % NDESC].pos := d;
      desc[d % NDESC].id := admitted;
      acc_count := acc_count + 1;
      adm_valid := true;
      adm_desc := d;
      adm_seq := acc_nxt;
      acc_nxt := acc_nxt + 1;
      if admit = A_SPEC then group_open := true; end;
    end;

    if resolve = R_COMMIT then
      for i: desc_t do desc[i].open := false; end;
      group_open := false;
    elsif resolve = R_CANCEL then
      s := acc_nxt;
      for i: desc_t do
        if desc[i].state = LIVE & desc[i].open & desc[i].seq < s then s := desc[i].seq; end;
      end;
      rewind(s);
    end;

    if reject then
      e := oldest_reject();
      s := queue[e].seq;
      hit := 0;
      for i: queue_t do
        if hit = 0 & queue[i].used & queue[i].seq = s then hit := i; end;
      end;
      queue[e].reject := false;
      if queue[hit].first_good & queue[hit].live then
        assert desc[queue[hit].desc % NDESC].state = LIVE
               & desc[queue[hit].desc % NDESC].id = queue[hit].id
          "a gate reject rewinds a message other than the rejected one";
        rewind(s);
      end;
    end;

    if p_abort then
      for i: desc_t do
        if desc[i].state = LIVE then
          desc[i].state := REMOVED;
          desc[i].open := false;
        end;
      end;
      for i: queue_t do
        if queue[i].used then queue[i].live := false; end;
      end;
      group_open := false;
    end;

    -- A message removed in its own admission cycle is not offered to the scheduler, which
    -- would otherwise start it from acc_adm_* a cycle after the removal.
    if adm_valid & desc[adm_desc % NDESC].state != LIVE then
      adm_valid := false;
      undefine adm_desc;
      undefine adm_seq;
    end;

    if report & acc_count > 0 then
      d := acc_head;
      if desc[d % NDESC].state = REMOVED
         | (desc[d % NDESC].state = LIVE & desc[d % NDESC].seq < p_una) then
        free_desc(d % NDESC);
        acc_head := (acc_head + 1) % NPOS;
        acc_count := acc_count - 1;
      end;
    end;

    -- amb_oe_tx: the frame on the wire ends, poisoned when its message is removed
    end_valid := false;
    undefine end_desc;
    undefine end_seq;
    undefine end_self;
    if frame_end then
      d := wire_desc;
      -- tx takes the abort from conn, since accept applies it a cycle later
      good := p_desc[d % NDESC].state = LIVE & p_desc[d % NDESC].pos = d & !self_poison
              & !p_abort;
      if good then
        assert p_desc[d % NDESC].id = wire_id "a frame leaves good under another message's name";
      end;
      e := 0;
      for i: queue_t do
        if e = 0 & !queue[i].used then e := i; end;
      end;
      queue[e].used := true;
      queue[e].seq := wire_seq;
      queue[e].desc := d;
      queue[e].first_good := good & !p_desc[d % NDESC].good_sent;
      -- the entry's live bit includes removals of this cycle
      queue[e].live := desc[d % NDESC].state = LIVE & desc[d % NDESC].id = wire_id;
      queue[e].reject := gate_rejects;
      queue[e].id := wire_id;
      if good & desc[d % NDESC].state = LIVE then desc[d % NDESC].good_sent := true; end;
      if good & !gate_rejects & wire_seq = peer_nxt then peer_nxt := peer_nxt + 1; end;
      end_valid := true;
      end_desc := d;
      end_seq := wire_seq;
      end_self := self_poison & p_desc[d % NDESC].state = LIVE;
      wire_busy := false;
      undefine wire_desc;
      undefine wire_seq;
      undefine wire_id;
    end;

    -- amb_oe_conn: rewind, segment, transmit event, timer, host command
    abort_valid := false;
    if p_alive then
      -- PTR.DESC behind the walker's head is taken as the head
      if (con_pdesc + NPOS - p_head) % NPOS > NDESC then con_pdesc := p_head; end;

      -- Move PTR.DESC to the tail also when SND.PTR is at the new SND.NXT. It may sit on a
      -- removed descriptor there, which the walker can free and an admission reuse.
      rewound := false;
      if p_rw_valid & con_ptr >= p_rw_seq then
        con_ptr := p_rw_seq;
        con_pdesc := p_rw_desc;
        rewound := true;
      end;
      if p_rw_valid & con_max > p_rw_seq then con_max := p_rw_seq; end;

      una_moved := false;
      if ack != K_NONE then
        a := ack_value(ack);
        if a <= con_max then
          con_una := a;
          una_moved := true;
          if con_ptr < a then con_ptr := a; end;
        end;
      end;

      -- A frame chosen before a rewind of its message reached conn leaves poisoned and
      -- moves nothing. A transmit event moves PTR.DESC only while PTR.DESC is still its
      -- descriptor, because a go-back or rewind applied since the read has moved it.
      if p_ev_kind = E_FRAME & !(p_rw_valid & p_ev_seq >= p_rw_seq) then
        if con_pdesc = p_ev_desc then
          -- an acknowledgement earlier in the cycle may have moved SND.PTR past the frame
          if con_ptr < p_ev_seq + 1 then con_ptr := p_ev_seq + 1; end;
          con_pdesc := (p_ev_desc + 1) % NPOS;
        end;
        if con_max < p_ev_seq + 1 then con_max := p_ev_seq + 1; end;
      elsif p_ev_kind = E_SKIP & con_pdesc = p_ev_desc then
        con_pdesc := (p_ev_desc + 1) % NPOS;
      -- The walker may have moved PTR.DESC forward among the removed descriptors since the
      -- look-up, so a jump applies wherever PTR.DESC now lies in the span it passes. A
      -- rewind of this cycle has put PTR.DESC at the ring tail, past the span, and in a
      -- small ring the tail can alias the span's start, so a jump then never applies.
      elsif p_ev_kind = E_JUMP & !rewound
            & (con_pdesc + NPOS - p_ev_desc) % NPOS < (p_ev_to + NPOS - p_ev_desc) % NPOS then
        for j: 0..NDESC - 1 do
          if j < (p_ev_to + NPOS - p_ev_desc) % NPOS then
            assert !(desc[(p_ev_desc + j) % NDESC].state = LIVE
                     & desc[(p_ev_desc + j) % NDESC].pos = (p_ev_desc + j) % NPOS)
              "a jump passes a live descriptor";
          end;
        end;
        con_pdesc := p_ev_to;
      end;
      -- a message acknowledged earlier in this cycle is no longer live
      if p_end_valid & p_end_self & con_ptr > p_end_seq & p_end_seq >= con_una then
        con_ptr := p_end_seq;
        con_pdesc := p_end_desc;
      end;

      if go_back & !una_moved then
        con_ptr := con_una;
        con_pdesc := p_head;
      end;

      if abort then
        alive := false;
        abort_valid := true;
      end;
    end;

    -- amb_oe_sched: a first transmission from the admission, or the descriptor at PTR.DESC
    -- read over two cycles, with a look-up past a descriptor that is not live
    ev_kind := E_NONE;
    undefine ev_desc;
    undefine ev_seq;
    undefine ev_to;
    chosen := false;
    if p_alive & !p_wire_busy & p_adm_valid & p_ptr = p_adm_seq
       & !queue_holds(p_adm_seq) then
      chosen := true;
      d := p_adm_desc;
    end;

    -- A read or look-up answer is used only while current. A transmit event or a rewind on
    -- its way to conn makes the connection stale for that cycle. A look-up and its jump
    -- need no PTR.DESC equal to the position read, because the walker moves PTR.DESC
    -- during nearly every read over a run of removed descriptors.
    stale := p_ev_kind != E_NONE | p_rw_valid;
    steady := false;
    current := false;
    if p_stage != S_IDLE then
      steady := p_alive & !p_rd_stale & !stale;
      current := steady & p_rd_desc = p_pdesc;
    end;
    look := false;
    if !chosen & p_stage = S_DATA & steady then
      if !p_rd_live then
        look := true;
      elsif current & p_rd_seq < p_una then
        ev_kind := E_SKIP;
        ev_desc := p_rd_desc;
      elsif current & p_rd_seq = p_ptr & !p_wire_busy & !queue_holds(p_rd_seq) then
        chosen := true;
        d := p_rd_desc;
      end;
    end;
    if !chosen & p_stage = S_ANSWER & steady & p_look_found then
      ev_kind := E_JUMP;
      ev_desc := p_rd_desc;
      ev_to := p_look_to;
    end;
    if chosen then
      assert p_desc[d % NDESC].state = LIVE & p_desc[d % NDESC].pos = d
        "a frame starts after its message's removal was applied";
      ev_kind := E_FRAME;
      ev_desc := d;
      ev_seq := p_desc[d % NDESC].seq;
      wire_busy := true;
      wire_desc := d;
      wire_seq := p_desc[d % NDESC].seq;
      wire_id := p_desc[d % NDESC].id;
    end;

    -- A read is issued only when no transmit event or rewind is on its way to conn, since
    -- PTR.DESC would still be the old one.
    if p_stage != S_IDLE then rd_stale := p_rd_stale | stale; end;
    switch p_stage
    case S_IDLE:
      if p_alive & p_ptr != p_acc_nxt & ev_kind = E_NONE & !stale then
        stage := S_READ;
        rd_desc := p_pdesc;
        rd_stale := false;
      end;
    case S_READ:
      stage := S_RAM;
    case S_RAM:
      stage := S_DATA;
      -- acc_desc_live is registered from the live bit as this cycle's events leave it
      rd_live := desc[rd_desc % NDESC].state = LIVE & desc[rd_desc % NDESC].pos = rd_desc;
      if rd_live then rd_seq := desc[rd_desc % NDESC].seq; else undefine rd_seq; end;
    case S_DATA:
      undefine rd_live;
      undefine rd_seq;
      if look then stage := S_FIND; else stage := S_IDLE; end;
    case S_FIND:
      -- accept registers the request, then searches the live bits as this cycle leaves them
      stage := S_SEARCH1;
      look_up(rd_desc);
    case S_SEARCH1:
      stage := S_SEARCH2;
    case S_SEARCH2:
      stage := S_ANSWER;
    case S_ANSWER:
      stage := S_IDLE;
      undefine look_found;
      undefine look_to;
    endswitch;
    if stage = S_IDLE then
      undefine rd_desc;
      undefine rd_stale;
    end;

    admit := A_NONE;
    resolve := R_NONE;
    reject := false;
    report := false;

    -- the gate window closes on the oldest entry once its reject has come
    if queue[1].used & !queue[1].reject & !frame_end then
      queue[1] := queue[2];
      clear_entry(2);
    end;
  end;
end;

rule "done"
  admitted = NMSG & acc_count = 0 & !wire_busy
==>
begin
end;

-- Checks

invariant "SND.UNA <= SND.PTR <= SND.NXT and SND.PTR <= SND.MAX"
  alive ->
    (con_una <= con_ptr & con_ptr <= con_max
     & (con_ptr <= acc_nxt | (rw_valid & con_ptr <= rw_from)));

-- PTR.DESC may trail SND.PTR only over descriptors the scheduler skips, and a pointer
-- the walker passed in the last cycle counts as the head
invariant "PTR.DESC is at the live message at SND.PTR or at the ring tail"
  (alive & !rw_valid) ->
    exists k: 0..NDESC do
      ((ptr_desc() + NPOS - acc_head) % NPOS) + k <= acc_count
      & (forall j: 0..NDESC do
           j < k ->
             (desc[(ptr_desc() + j) % NDESC].state = REMOVED
              | (desc[(ptr_desc() + j) % NDESC].state = LIVE
                 & desc[(ptr_desc() + j) % NDESC].seq < con_una))
         end)
      & ((((ptr_desc() + NPOS - acc_head) % NPOS) + k = acc_count & con_ptr = acc_nxt)
         | (((ptr_desc() + NPOS - acc_head) % NPOS) + k < acc_count
            & desc[(ptr_desc() + k) % NDESC].state = LIVE
            & desc[(ptr_desc() + k) % NDESC].seq = con_ptr))
    end;

-- Checked also while a rewind is on its way, when the invariant above is not
invariant "PTR.DESC never passes the message at SND.PTR"
  alive ->
    forall j: 0..NDESC - 1 do
      j < (ptr_desc() + NPOS - acc_head) % NPOS ->
        !(desc[(acc_head + j) % NDESC].state = LIVE
          & desc[(acc_head + j) % NDESC].seq >= con_ptr)
    end;

liveness "every run can finish"
  may_abort | (admitted = NMSG & acc_count = 0 & !wire_busy);
