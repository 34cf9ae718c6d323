-- Rendezvous protocol, message level

const
  -- Set by run.sh for each configuration
  SENDERS: 1;
  SEND_SLOTS: 2;
  RECV_SLOTS: 2;
  GENS: 4;
  TAGS: 2;
  CREDITS: 1;
  ABORTS: 0;
  CURRENT: 0;

  -- Protocol rules, each switchable to replay its counterexample
  CANCEL_ON_FIN: true;
  CANCEL_RCV_RDY_ON_START: true;
  REANSWER_ON_FIN: true;
  RESTART_ON_FIN: true;
  CANCEL_POSTED_ON_ABORT: true;
  FREE_WITHOUT_FIN_ACK: true;
  CANCEL_COPIES_ON_START: true;

type
  -- sending ranks; every receive belongs to the one receiving rank
  Rank: scalarset(SENDERS);
  SSlot: scalarset(SEND_SLOTS);
  RSlot: scalarset(RECV_SLOTS);
  Tag: scalarset(TAGS);
  Depth: 0..CREDITS;
  Position: 0..RECV_SLOTS-1;
  Count: 0..RECV_SLOTS;

  -- A generation is stored relative to the slot that it names. The slot is
  -- always at CURRENT, and a free moves every reference to the slot one step
  -- older, modulo GENS. Wrap and alias are the same as with a counter per
  -- slot, but slots that differ only in their use count are one state.
  Gen: 0..GENS-1;

  SState: enum { S_FREE, S_UNMATCHED, S_MATCHED, S_DONE };
  RState: enum { R_FREE, R_POSTED, R_STARTED, R_FINWAIT, R_CLOSING };
  Kind: enum { SND_RDY, ACK, FIN_ACK, RCV_RDY, FIN, RCV_CANCEL };

  Msg: record
    kind: Kind;
    sslot: SSlot;
    sgen: Gen;
    rslot: RSlot;
    rgen: Gen;
    tag: Tag;
    any_tag: boolean;
    any_source: boolean;
  end;

  Channel: record
    count: Depth;
    entry: array [0..CREDITS-1] of Msg;
  end;

  -- rslot and rgen hold the receive that asked (S_MATCHED) or finished (S_DONE)
  Send: record
    state: SState;
    tag: Tag;
    rslot: RSlot;
    rgen: Gen;
    any_tag: boolean;
    any_source: boolean;
    owe_snd_rdy: boolean;
    owe_ack: boolean;
    owe_fin_ack: boolean;
    aborting: boolean;
    taken: boolean;
  end;

  -- R_CLOSING: the receive has ended and waits only for its RCV_CANCELs to leave.
  -- seq is the posting order among the receives in the matcher.
  Recv: record
    state: RState;
    seq: Position;
    tag: Tag;
    src: Rank;
    any_tag: boolean;
    any_source: boolean;
    speer: Rank;
    sslot: SSlot;
    sgen: Gen;
    owe_rcv_rdy: array [Rank] of boolean;
    owe_cancel: array [Rank] of boolean;
    owe_fin: boolean;
    aborting: boolean;
    orphan: boolean;
  end;

var
  snd: array [Rank] of array [SSlot] of Send;
  rcv: array [RSlot] of Recv;
  to_rcv: array [Rank] of Channel;
  to_snd: array [Rank] of Channel;
  closed: boolean;

-- Channels

procedure push(var c: Channel; m: Msg);
begin
  assert c.count < CREDITS "send without control credit";
  c.entry[c.count] := m;
  c.count := c.count + 1;
end;

procedure pop(var c: Channel);
begin
  for i := 0 to CREDITS - 1 do
    if i + 1 < CREDITS then
      c.entry[i] := c.entry[i + 1];
    endif;
  endfor;
  undefine c.entry[CREDITS - 1];
  c.count := c.count - 1;
end;

function head(c: Channel; k: Kind): boolean;
begin
  return c.count > 0 & c.entry[0].kind = k;
end;

function older(g: Gen): Gen;
begin
  if g = 0 then return GENS - 1; endif;
  return g - 1;
end;

-- Envelope

function pattern_match(at: boolean; pt: Tag; t: Tag): boolean;
begin
  if at then return true; endif;
  return pt = t;
end;

function recv_accepts(r: RSlot; p: Rank; t: Tag): boolean;
begin
  if !rcv[r].any_source then
    if rcv[r].src != p then return false; endif;
  endif;
  if rcv[r].any_tag then return true; endif;
  return rcv[r].tag = t;
end;

function holds(r: RSlot; p: Rank; s: SSlot; g: Gen): boolean;
begin
  if rcv[r].state = R_STARTED | rcv[r].state = R_FINWAIT then
    return rcv[r].speer = p & rcv[r].sslot = s & rcv[r].sgen = g;
  endif;
  return false;
end;

function believes(p: Rank; s: SSlot; r: RSlot; g: Gen): boolean;
begin
  if snd[p][s].state = S_MATCHED then
    return snd[p][s].rslot = r & snd[p][s].rgen = g;
  endif;
  return false;
end;

-- A posted receive's RCV_RDY to rank p has left
function rdy_sent(r: RSlot; p: Rank): boolean;
begin
  if rcv[r].owe_rcv_rdy[p] then return false; endif;
  if rcv[r].any_source then return true; endif;
  return rcv[r].src = p;
end;

function owes_any(r: RSlot): boolean;
begin
  if rcv[r].owe_fin then return true; endif;
  return exists p: Rank do rcv[r].owe_rcv_rdy[p] | rcv[r].owe_cancel[p] endexists;
end;

-- Receiver started index

function started(p: Rank; s: SSlot; g: Gen): boolean;
begin
  return exists r: RSlot do holds(r, p, s, g) endexists;
end;

-- Matcher

function in_matcher(r: RSlot): boolean;
begin
  return !isundefined(rcv[r].seq);
end;

function posted_count(): Count;
var n: Count;
begin
  n := 0;
  for r: RSlot do
    if in_matcher(r) then n := n + 1; endif;
  endfor;
  return n;
end;

function eligible(p: Rank; t: Tag): boolean;
begin
  return exists r: RSlot do in_matcher(r) & recv_accepts(r, p, t) endexists;
end;

function earliest(p: Rank; t: Tag): RSlot;
var best: RSlot;
    found: boolean;
begin
  found := false;
  for r: RSlot do
    if in_matcher(r) & recv_accepts(r, p, t) then
      if !found then
        best := r;
        found := true;
      elsif rcv[r].seq < rcv[best].seq then
        best := r;
      endif;
    endif;
  endfor;
  assert found "matcher decision without an eligible receive";
  return best;
end;

-- Close the gap that a leaving receive makes in the posting order
procedure unpost(r: RSlot);
begin
  assert in_matcher(r) "posted receive missing from the matcher";
  for q: RSlot do
    if in_matcher(q) then
      if rcv[q].seq > rcv[r].seq then
        rcv[q].seq := rcv[q].seq - 1;
      endif;
    endif;
  endfor;
  undefine rcv[r].seq;
end;

-- Generation references, for the no-alias check at reuse

function msg_names_send(m: Msg; s: SSlot; g: Gen): boolean;
begin
  switch m.kind
  case SND_RDY, ACK, FIN_ACK, FIN:
    return m.sslot = s & m.sgen = g;
  else
    return false;
  endswitch;
end;

-- A RCV_CANCEL in flight does not hold its generation, and neither does a
-- send matched to the receive that it cancels. The RCV_CANCEL travels ahead of
-- every message of a later use of the slot on its channel, so it can only
-- restart sends that answered an earlier use.
function cancel_in_flight(p: Rank; r: RSlot; g: Gen): boolean;
begin
  for i := 0 to CREDITS - 1 do
    if i < to_snd[p].count then
      if to_snd[p].entry[i].kind = RCV_CANCEL & to_snd[p].entry[i].rslot = r
         & to_snd[p].entry[i].rgen = g then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function msg_names_recv(m: Msg; r: RSlot; g: Gen): boolean;
begin
  switch m.kind
  case ACK, FIN_ACK, RCV_RDY, FIN:
    return m.rslot = r & m.rgen = g;
  else
    return false;
  endswitch;
end;

function send_referenced(p: Rank; s: SSlot; g: Gen): boolean;
begin
  for i := 0 to CREDITS - 1 do
    if i < to_rcv[p].count then
      if msg_names_send(to_rcv[p].entry[i], s, g) then return true; endif;
    endif;
    if i < to_snd[p].count then
      if msg_names_send(to_snd[p].entry[i], s, g) then return true; endif;
    endif;
  endfor;
  return started(p, s, g);
end;

function recv_referenced(r: RSlot; g: Gen): boolean;
begin
  for p: Rank do
    for i := 0 to CREDITS - 1 do
      if i < to_rcv[p].count then
        if msg_names_recv(to_rcv[p].entry[i], r, g) then return true; endif;
      endif;
      if i < to_snd[p].count then
        if msg_names_recv(to_snd[p].entry[i], r, g) then return true; endif;
      endif;
    endfor;
  endfor;
  return exists p: Rank do exists s: SSlot do
    (believes(p, s, r, g) & !cancel_in_flight(p, r, g))
    | (snd[p][s].state = S_DONE & snd[p][s].rslot = r & snd[p][s].rgen = g)
  endexists endexists;
end;

-- Generation advance

procedure age_send_message(var m: Msg; s: SSlot);
begin
  switch m.kind
  case SND_RDY, ACK, FIN_ACK, FIN:
    if m.sslot = s then m.sgen := older(m.sgen); endif;
  else
  endswitch;
end;

procedure age_recv_message(var m: Msg; r: RSlot);
begin
  switch m.kind
  case ACK, FIN_ACK, RCV_RDY, FIN, RCV_CANCEL:
    if m.rslot = r then m.rgen := older(m.rgen); endif;
  else
  endswitch;
end;

procedure age_send_references(p: Rank; s: SSlot);
begin
  for i := 0 to CREDITS - 1 do
    if i < to_rcv[p].count then age_send_message(to_rcv[p].entry[i], s); endif;
    if i < to_snd[p].count then age_send_message(to_snd[p].entry[i], s); endif;
  endfor;
  for r: RSlot do
    if !isundefined(rcv[r].sslot) then
      if rcv[r].speer = p & rcv[r].sslot = s then
        rcv[r].sgen := older(rcv[r].sgen);
      endif;
    endif;
  endfor;
end;

procedure age_recv_references(r: RSlot);
begin
  for p: Rank do
    for i := 0 to CREDITS - 1 do
      if i < to_rcv[p].count then age_recv_message(to_rcv[p].entry[i], r); endif;
      if i < to_snd[p].count then age_recv_message(to_snd[p].entry[i], r); endif;
    endfor;
    for s: SSlot do
      if !isundefined(snd[p][s].rslot) then
        if snd[p][s].rslot = r then
          snd[p][s].rgen := older(snd[p][s].rgen);
        endif;
      endif;
    endfor;
  endfor;
end;

-- Slot reset

procedure clear_send(p: Rank; s: SSlot);
begin
  snd[p][s].state := S_FREE;
  undefine snd[p][s].tag;
  undefine snd[p][s].rslot;
  undefine snd[p][s].rgen;
  undefine snd[p][s].any_tag;
  undefine snd[p][s].any_source;
  snd[p][s].owe_snd_rdy := false;
  snd[p][s].owe_ack := false;
  snd[p][s].owe_fin_ack := false;
  snd[p][s].aborting := false;
  snd[p][s].taken := false;
end;

procedure clear_recv(r: RSlot);
begin
  rcv[r].state := R_FREE;
  undefine rcv[r].seq;
  undefine rcv[r].tag;
  undefine rcv[r].src;
  undefine rcv[r].any_tag;
  undefine rcv[r].any_source;
  undefine rcv[r].speer;
  undefine rcv[r].sslot;
  undefine rcv[r].sgen;
  for p: Rank do
    rcv[r].owe_rcv_rdy[p] := false;
    rcv[r].owe_cancel[p] := false;
  endfor;
  rcv[r].owe_fin := false;
  rcv[r].aborting := false;
  rcv[r].orphan := false;
end;

-- Drop the envelope once no RCV_RDY can still carry it
procedure forget_envelope(r: RSlot);
begin
  if !exists p: Rank do rcv[r].owe_rcv_rdy[p] endexists then
    undefine rcv[r].tag;
    undefine rcv[r].src;
    undefine rcv[r].any_tag;
    undefine rcv[r].any_source;
  endif;
end;

-- Free a receive slot and advance its generation
procedure free_recv(r: RSlot);
begin
  age_recv_references(r);
  clear_recv(r);
end;

-- Free an ended receive, or hold it until its RCV_CANCELs have left
procedure close_recv(r: RSlot);
begin
  if owes_any(r) then
    rcv[r].state := R_CLOSING;
    forget_envelope(r);
    if !rcv[r].owe_fin then
      undefine rcv[r].speer;
      undefine rcv[r].sslot;
      undefine rcv[r].sgen;
    endif;
  else
    free_recv(r);
  endif;
end;

-- Sender actions

procedure forget_match(p: Rank; s: SSlot);
begin
  undefine snd[p][s].rslot;
  undefine snd[p][s].rgen;
  undefine snd[p][s].any_tag;
  undefine snd[p][s].any_source;
end;

-- Put a send back in the unmatched index and announce it again
procedure restart(p: Rank; s: SSlot);
begin
  snd[p][s].state := S_UNMATCHED;
  forget_match(p, s);
  snd[p][s].owe_ack := false;
  snd[p][s].owe_snd_rdy := !snd[p][s].aborting;
end;

-- A wildcard RCV_RDY is answered by SND_RDY so the receiver's matcher chooses
procedure answer(p: Rank; s: SSlot; r: RSlot; g: Gen; at: boolean; asrc: boolean);
begin
  snd[p][s].state := S_MATCHED;
  snd[p][s].rslot := r;
  snd[p][s].rgen := g;
  snd[p][s].any_tag := at;
  snd[p][s].any_source := asrc;
  if at | asrc then
    snd[p][s].owe_snd_rdy := true;
  else
    snd[p][s].owe_ack := true;
  endif;
end;

function can_answer(p: Rank; s: SSlot; at: boolean; t: Tag): boolean;
begin
  return snd[p][s].state = S_UNMATCHED & !snd[p][s].aborting & pattern_match(at, t, snd[p][s].tag);
end;

function can_answer_msg(p: Rank; s: SSlot; m: Msg): boolean;
begin
  if snd[p][s].state != S_UNMATCHED | snd[p][s].aborting then return false; endif;
  if m.any_tag then return true; endif;
  return m.tag = snd[p][s].tag;
end;

-- Free a send slot and advance its generation; receives reading it lose their peer
procedure free_send(p: Rank; s: SSlot);
begin
  for r: RSlot do
    if holds(r, p, s, CURRENT) & snd[p][s].state != S_DONE then
      assert ABORTS = 1 "send freed while a receive still reads it";
      rcv[r].orphan := true;
    endif;
  endfor;
  age_send_references(p, s);
  clear_send(p, s);
end;

-- Free a finished send once nothing is owed
procedure free_if_done(p: Rank; s: SSlot);
begin
  if snd[p][s].state = S_DONE & !snd[p][s].owe_snd_rdy & !snd[p][s].owe_ack
     & !snd[p][s].owe_fin_ack then
    free_send(p, s);
  endif;
end;

-- Receiver actions

procedure start(r: RSlot; p: Rank; s: SSlot; g: Gen);
begin
  rcv[r].state := R_STARTED;
  rcv[r].speer := p;
  rcv[r].sslot := s;
  rcv[r].sgen := g;
  for q: Rank do
    -- ranks whose copy left may hold a send matched to this receive
    if CANCEL_COPIES_ON_START & rcv[r].any_source & q != p & rdy_sent(r, q) then
      rcv[r].owe_cancel[q] := true;
    endif;
    if CANCEL_RCV_RDY_ON_START then
      rcv[r].owe_rcv_rdy[q] := false;
    endif;
  endfor;
  forget_envelope(r);

  -- check the send still exists and was read by no other receive
  if g = CURRENT & (snd[p][s].state = S_UNMATCHED | snd[p][s].state = S_MATCHED)
     & !snd[p][s].taken then
    snd[p][s].taken := true;
  else
    assert ABORTS = 1 "double match: send started by a second receive or after it finished";
    rcv[r].orphan := true;
  endif;
end;

-- SND_RDY and ACK take the same path; the ACK's receive slot is only a hint
procedure announce(p: Rank; m: Msg);
var r: RSlot;
begin
  if started(p, m.sslot, m.sgen) then return; endif;
  if !eligible(p, m.tag) then return; endif;
  r := earliest(p, m.tag);
  unpost(r);
  start(r, p, m.sslot, m.sgen);
end;

startstate "idle"
begin
  for p: Rank do
    for s: SSlot do
      clear_send(p, s);
    endfor;
    to_rcv[p].count := 0;
    to_snd[p].count := 0;
    for i := 0 to CREDITS - 1 do
      undefine to_rcv[p].entry[i];
      undefine to_snd[p].entry[i];
    endfor;
  endfor;
  for r: RSlot do
    clear_recv(r);
  endfor;
  closed := false;
end;

-- Environment

rule "close"
  !closed
==>
begin
  closed := true;
end;

ruleset p: Rank; s: SSlot; t: Tag do
  rule "post send"
    !closed & snd[p][s].state = S_FREE
  ==>
  begin
    if send_referenced(p, s, CURRENT) then
      assert ABORTS = 1 "send generation reused while still named";
    else
      snd[p][s].state := S_UNMATCHED;
      snd[p][s].tag := t;
      snd[p][s].owe_snd_rdy := true;
    endif;
  end;
endruleset;

procedure post_recv(r: RSlot);
begin
  rcv[r].state := R_POSTED;
  rcv[r].seq := posted_count();
end;

procedure post_from(r: RSlot; p: Rank);
begin
  post_recv(r);
  rcv[r].src := p;
  rcv[r].any_source := false;
  rcv[r].owe_rcv_rdy[p] := true;
end;

-- A receive from one rank, with a specific tag or ANY_TAG
ruleset r: RSlot; t: Tag; p: Rank do
  rule "post receive"
    !closed & rcv[r].state = R_FREE
  ==>
  begin
    if recv_referenced(r, CURRENT) then
      assert ABORTS = 1 "receive generation reused while still named";
    else
      post_from(r, p);
      rcv[r].tag := t;
      rcv[r].any_tag := false;
    endif;
  end;
endruleset;

ruleset r: RSlot; p: Rank do
  rule "post ANY_TAG receive"
    !closed & rcv[r].state = R_FREE
  ==>
  begin
    if recv_referenced(r, CURRENT) then
      assert ABORTS = 1 "receive generation reused while still named";
    else
      post_from(r, p);
      rcv[r].any_tag := true;
    endif;
  end;
endruleset;

-- An ANY_SOURCE receive sends a copy of its RCV_RDY to every rank
ruleset r: RSlot; t: Tag do
  rule "post ANY_SOURCE receive"
    !closed & rcv[r].state = R_FREE
  ==>
  begin
    if recv_referenced(r, CURRENT) then
      assert ABORTS = 1 "receive generation reused while still named";
    else
      post_recv(r);
      rcv[r].tag := t;
      rcv[r].any_tag := false;
      rcv[r].any_source := true;
      for p: Rank do
        rcv[r].owe_rcv_rdy[p] := true;
      endfor;
    endif;
  end;
endruleset;

-- Receive data: every read of the transfer completes and every write is acknowledged
ruleset r: RSlot do
  rule "receive data done"
    rcv[r].state = R_STARTED
  ==>
  begin
    if !rcv[r].orphan then
      assert rcv[r].sgen = CURRENT
             & snd[rcv[r].speer][rcv[r].sslot].state != S_FREE
             & snd[rcv[r].speer][rcv[r].sslot].state != S_DONE "data read from a finished send";
    endif;
    rcv[r].state := R_FINWAIT;
    rcv[r].owe_fin := true;
  end;
endruleset;

-- Sender pending work, drained in any order under control credit

ruleset p: Rank; s: SSlot do
  rule "send SND_RDY"
    snd[p][s].owe_snd_rdy & to_rcv[p].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := SND_RDY;
    m.sslot := s;
    m.sgen := CURRENT;
    m.tag := snd[p][s].tag;
    push(to_rcv[p], m);
    snd[p][s].owe_snd_rdy := false;
    free_if_done(p, s);
  end;

  rule "send ACK"
    snd[p][s].owe_ack & to_rcv[p].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := ACK;
    m.sslot := s;
    m.sgen := CURRENT;
    m.rslot := snd[p][s].rslot;
    m.rgen := snd[p][s].rgen;
    m.tag := snd[p][s].tag;
    push(to_rcv[p], m);
    snd[p][s].owe_ack := false;
    free_if_done(p, s);
  end;

  rule "send FIN_ACK"
    snd[p][s].owe_fin_ack & to_rcv[p].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := FIN_ACK;
    m.sslot := s;
    m.sgen := CURRENT;
    m.rslot := snd[p][s].rslot;
    m.rgen := snd[p][s].rgen;
    push(to_rcv[p], m);
    snd[p][s].owe_fin_ack := false;
    free_if_done(p, s);
  end;
endruleset;

-- Receiver pending work

ruleset r: RSlot; p: Rank do
  rule "send RCV_RDY"
    rcv[r].owe_rcv_rdy[p] & to_snd[p].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := RCV_RDY;
    m.rslot := r;
    m.rgen := CURRENT;
    m.any_tag := rcv[r].any_tag;
    m.any_source := rcv[r].any_source;
    if !rcv[r].any_tag then m.tag := rcv[r].tag; endif;
    push(to_snd[p], m);
    rcv[r].owe_rcv_rdy[p] := false;
    if rcv[r].state != R_POSTED then
      forget_envelope(r);
    endif;
  end;

  rule "send RCV_CANCEL"
    rcv[r].owe_cancel[p] & to_snd[p].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := RCV_CANCEL;
    m.rslot := r;
    m.rgen := CURRENT;
    push(to_snd[p], m);
    rcv[r].owe_cancel[p] := false;
    if rcv[r].state = R_CLOSING then
      close_recv(r);
    endif;
  end;
endruleset;

ruleset r: RSlot do
  rule "send FIN"
    rcv[r].owe_fin & to_snd[rcv[r].speer].count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := FIN;
    m.sslot := rcv[r].sslot;
    m.sgen := rcv[r].sgen;
    m.rslot := r;
    m.rgen := CURRENT;
    push(to_snd[rcv[r].speer], m);
    rcv[r].owe_fin := false;
    if rcv[r].aborting & FREE_WITHOUT_FIN_ACK then
      close_recv(r);
    endif;
  end;
endruleset;

-- Sender inbox

ruleset p: Rank; c: SSlot do
  rule "RCV_RDY answered"
    head(to_snd[p], RCV_RDY)
    & can_answer_msg(p, c, to_snd[p].entry[0])
  ==>
  var m: Msg;
  begin
    m := to_snd[p].entry[0];
    pop(to_snd[p]);
    assert ABORTS = 1 | !exists s: SSlot do believes(p, s, m.rslot, m.rgen) endexists
      "second RCV_RDY from one receive";
    answer(p, c, m.rslot, m.rgen, m.any_tag, m.any_source);
  end;
endruleset;

ruleset p: Rank do
  rule "RCV_RDY dropped"
    head(to_snd[p], RCV_RDY)
    & !exists c: SSlot do can_answer_msg(p, c, to_snd[p].entry[0]) endexists
  ==>
  begin
    pop(to_snd[p]);
  end;
endruleset;

-- FIN from receive R for send S. Sends that took R's request wrongly are
-- restarted, and a request that S took but did not serve is answered again.

function fin_live(p: Rank; m: Msg): boolean;
begin
  return m.sgen = CURRENT
         & (snd[p][m.sslot].state = S_UNMATCHED | snd[p][m.sslot].state = S_MATCHED);
end;

function fin_reanswer(p: Rank; m: Msg): boolean;
begin
  if !REANSWER_ON_FIN | !fin_live(p, m) then return false; endif;
  if snd[p][m.sslot].state != S_MATCHED then return false; endif;
  return !(snd[p][m.sslot].rslot = m.rslot & snd[p][m.sslot].rgen = m.rgen);
end;

-- Candidates for the re-answer, after the restarts of this FIN
function fin_candidate(p: Rank; m: Msg; c: SSlot): boolean;
var s: SSlot;
begin
  s := m.sslot;
  if c = s | snd[p][c].aborting then return false; endif;
  if !(snd[p][c].state = S_UNMATCHED | (RESTART_ON_FIN & believes(p, c, m.rslot, m.rgen))) then
    return false;
  endif;
  return pattern_match(snd[p][s].any_tag, snd[p][s].tag, snd[p][c].tag);
end;

procedure take_fin(p: Rank; m: Msg);
var s: SSlot;
begin
  s := m.sslot;

  -- check the FIN is expected
  if m.sgen = CURRENT then
    assert snd[p][s].state != S_FREE | ABORTS = 1 "FIN for a free send slot at its own generation";
    assert snd[p][s].state != S_DONE | ABORTS = 1 "second FIN for one send";
  endif;

  -- restart sends matched to this receive
  if RESTART_ON_FIN then
    for c: SSlot do
      if believes(p, c, m.rslot, m.rgen) & !(c = s & fin_live(p, m)) then
        restart(p, c);
      endif;
    endfor;
  endif;

  -- complete the send
  if fin_live(p, m) then
    assert snd[p][s].taken "FIN for a send that no receive started";
    snd[p][s].state := S_DONE;
    snd[p][s].rslot := m.rslot;
    snd[p][s].rgen := m.rgen;
    undefine snd[p][s].any_tag;
    undefine snd[p][s].any_source;
    if CANCEL_ON_FIN then
      snd[p][s].owe_snd_rdy := false;
      snd[p][s].owe_ack := false;
      undefine snd[p][s].tag;
    endif;
    snd[p][s].owe_fin_ack := true;
  endif;
end;

ruleset p: Rank; c: SSlot do
  rule "FIN, request answered again"
    head(to_snd[p], FIN) & fin_reanswer(p, to_snd[p].entry[0])
    & fin_candidate(p, to_snd[p].entry[0], c)
  ==>
  var m: Msg;
      s: SSlot;
  begin
    m := to_snd[p].entry[0];
    pop(to_snd[p]);
    s := m.sslot;
    answer(p, c, snd[p][s].rslot, snd[p][s].rgen, snd[p][s].any_tag, snd[p][s].any_source);
    take_fin(p, m);
  end;
endruleset;

ruleset p: Rank do
  rule "FIN"
    head(to_snd[p], FIN)
    & !(fin_reanswer(p, to_snd[p].entry[0])
        & exists c: SSlot do fin_candidate(p, to_snd[p].entry[0], c) endexists)
  ==>
  var m: Msg;
  begin
    m := to_snd[p].entry[0];
    pop(to_snd[p]);
    take_fin(p, m);
  end;

  rule "RCV_CANCEL"
    head(to_snd[p], RCV_CANCEL)
  ==>
  var m: Msg;
  begin
    m := to_snd[p].entry[0];
    pop(to_snd[p]);
    for c: SSlot do
      if believes(p, c, m.rslot, m.rgen) then
        restart(p, c);
      endif;
    endfor;
  end;

  -- Receiver inbox

  rule "SND_RDY or ACK"
    head(to_rcv[p], SND_RDY) | head(to_rcv[p], ACK)
  ==>
  var m: Msg;
  begin
    m := to_rcv[p].entry[0];
    pop(to_rcv[p]);
    announce(p, m);
  end;

  rule "FIN_ACK"
    head(to_rcv[p], FIN_ACK)
  ==>
  var m: Msg;
      r: RSlot;
  begin
    m := to_rcv[p].entry[0];
    pop(to_rcv[p]);
    r := m.rslot;

    -- drop it at a free slot; with abort the next generation can equal the old one
    if rcv[r].state = R_FREE then
      assert ABORTS = 1 | m.rgen != CURRENT "FIN_ACK for a free receive slot at its own generation";
    elsif m.rgen = CURRENT then
      -- an aborted receive held for its RCV_CANCELs counts as free
      if !(rcv[r].state = R_CLOSING & rcv[r].aborting) then
        assert rcv[r].state = R_FINWAIT & !rcv[r].owe_fin "FIN_ACK before FIN";
        assert rcv[r].speer = p & rcv[r].sslot = m.sslot & rcv[r].sgen = m.sgen
          "FIN_ACK from another send";
        assert !rcv[r].orphan "receive completed with data of a send that was not its own";
        close_recv(r);
      endif;
    endif;
  end;
endruleset;

-- Abort and timeout

ruleset p: Rank; s: SSlot do
  rule "abort send"
    !closed & ABORTS = 1 & snd[p][s].state != S_FREE & !snd[p][s].aborting
  ==>
  begin
    snd[p][s].aborting := true;
    snd[p][s].owe_snd_rdy := false;
    snd[p][s].owe_ack := false;
  end;
endruleset;

-- A matched send that goes away hands the request it took to another send
ruleset p: Rank; s: SSlot; c: SSlot do
  rule "free aborted send, request answered again"
    snd[p][s].aborting & !snd[p][s].owe_fin_ack & snd[p][s].state = S_MATCHED
    & c != s & can_answer(p, c, snd[p][s].any_tag, snd[p][s].tag)
  ==>
  begin
    answer(p, c, snd[p][s].rslot, snd[p][s].rgen, snd[p][s].any_tag, snd[p][s].any_source);
    free_send(p, s);
  end;
endruleset;

ruleset p: Rank; s: SSlot do
  rule "free aborted send"
    snd[p][s].aborting & !snd[p][s].owe_fin_ack
    & !(snd[p][s].state = S_MATCHED
        & exists c: SSlot do c != s & can_answer(p, c, snd[p][s].any_tag, snd[p][s].tag) endexists)
  ==>
  begin
    free_send(p, s);
  end;
endruleset;

-- A receive times out only once in the closed phase, where its peer is gone
ruleset r: RSlot do
  rule "abort receive"
    ABORTS = 1 & rcv[r].state != R_FREE & !rcv[r].aborting
    & (!closed | rcv[r].orphan)
  ==>
  begin
    rcv[r].aborting := true;
    if rcv[r].state = R_POSTED then
      unpost(r);
      for p: Rank do
        if CANCEL_POSTED_ON_ABORT & rdy_sent(r, p) then
          rcv[r].owe_cancel[p] := true;
        endif;
        rcv[r].owe_rcv_rdy[p] := false;
      endfor;
      close_recv(r);
    elsif rcv[r].state = R_FINWAIT & !rcv[r].owe_fin & FREE_WITHOUT_FIN_ACK then
      close_recv(r);
    endif;
  end;
endruleset;

-- Properties

invariant "one receive per send"
  forall a: RSlot do forall b: RSlot do
    (a != b & (rcv[a].state = R_STARTED | rcv[a].state = R_FINWAIT) & !rcv[a].orphan
            & (rcv[b].state = R_STARTED | rcv[b].state = R_FINWAIT) & !rcv[b].orphan)
    -> !(rcv[a].speer = rcv[b].speer & rcv[a].sslot = rcv[b].sslot & rcv[a].sgen = rcv[b].sgen)
  endforall endforall;

invariant "one send of a rank per receive request"
  ABORTS = 1 |
  forall p: Rank do forall a: SSlot do forall b: SSlot do
    (a != b & snd[p][a].state = S_MATCHED & snd[p][b].state = S_MATCHED)
    -> !(snd[p][a].rslot = snd[p][b].rslot & snd[p][a].rgen = snd[p][b].rgen)
  endforall endforall endforall;

invariant "matcher holds the posted receives"
  forall r: RSlot do
    (rcv[r].state = R_POSTED & !rcv[r].aborting)
    = in_matcher(r)
  endforall
  & forall a: RSlot do forall b: RSlot do
    (a != b & in_matcher(a) & in_matcher(b)) -> rcv[a].seq != rcv[b].seq
  endforall endforall
  & forall r: RSlot do
    in_matcher(r) -> rcv[r].seq < posted_count()
  endforall;

function settled(): boolean;
begin
  for p: Rank do
    if to_rcv[p].count != 0 | to_snd[p].count != 0 then return false; endif;
    for s: SSlot do
      if snd[p][s].aborting | snd[p][s].owe_snd_rdy | snd[p][s].owe_ack | snd[p][s].owe_fin_ack then
        return false;
      endif;
      if snd[p][s].state = S_MATCHED | snd[p][s].state = S_DONE then return false; endif;
      if snd[p][s].state = S_UNMATCHED & snd[p][s].taken then return false; endif;
    endfor;
  endfor;
  for r: RSlot do
    if rcv[r].aborting | owes_any(r) then return false; endif;
    if rcv[r].state = R_STARTED | rcv[r].state = R_FINWAIT | rcv[r].state = R_CLOSING then
      return false;
    endif;
    if rcv[r].state = R_POSTED then
      for p: Rank do
        for s: SSlot do
          if snd[p][s].state = S_UNMATCHED then
            if recv_accepts(r, p, snd[p][s].tag) then return false; endif;
          endif;
        endfor;
      endfor;
    endif;
  endfor;
  return true;
end;

-- Every posted pair completes and every abort drains, once posting stops.
-- The closed phase has no cycles, so a stuck state that has not settled is a
-- deadlock, and the check runs with --deadlock-detection stuck.
rule "settled"
  closed & settled()
==>
begin
end;
