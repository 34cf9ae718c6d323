-- Rendezvous protocol, message level

const
  SEND_SLOTS: 2;
  RECV_SLOTS: 2;
  GENS: 4;
  TAGS: 2;
  CREDITS: 1;

  -- Set by run.sh: 0 no abort, 1 slot abort and timeout
  ABORTS: 0;

  -- Protocol rules, each switchable to replay its counterexample
  CANCEL_ON_FIN: true;
  CANCEL_RCV_RDY_ON_START: true;
  REANSWER_ON_FIN: true;
  RESTART_ON_FIN: true;
  CANCEL_POSTED_ON_ABORT: true;
  FREE_WITHOUT_FIN_ACK: true;

type
  SSlot: scalarset(SEND_SLOTS);
  RSlot: scalarset(RECV_SLOTS);
  Gen: 0..GENS-1;
  Tag: 0..TAGS-1;
  Depth: 0..CREDITS;
  Position: 0..RECV_SLOTS;

  SState: enum { S_FREE, S_UNMATCHED, S_MATCHED, S_DONE };
  RState: enum { R_FREE, R_POSTED, R_STARTED, R_FINWAIT };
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
    gen: Gen;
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

  Recv: record
    state: RState;
    gen: Gen;
    tag: Tag;
    any_tag: boolean;
    any_source: boolean;
    sslot: SSlot;
    sgen: Gen;
    owe_rcv_rdy: boolean;
    owe_fin: boolean;
    owe_cancel: boolean;
    aborting: boolean;
    orphan: boolean;
  end;

var
  snd: array [SSlot] of Send;
  rcv: array [RSlot] of Recv;
  order: array [0..RECV_SLOTS-1] of RSlot;
  posted: Position;
  to_rcv: Channel;
  to_snd: Channel;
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

function next_gen(g: Gen): Gen;
begin
  if g = GENS - 1 then return 0; endif;
  return g + 1;
end;

-- Envelope

function pattern_match(at: boolean; pt: Tag; t: Tag): boolean;
begin
  if at then return true; endif;
  return pt = t;
end;

function recv_accepts(r: RSlot; t: Tag): boolean;
begin
  if rcv[r].any_tag then return true; endif;
  return rcv[r].tag = t;
end;

function holds(r: RSlot; s: SSlot; g: Gen): boolean;
begin
  if rcv[r].state = R_STARTED | rcv[r].state = R_FINWAIT then
    return rcv[r].sslot = s & rcv[r].sgen = g;
  endif;
  return false;
end;

function believes(s: SSlot; r: RSlot; g: Gen): boolean;
begin
  if snd[s].state = S_MATCHED then
    return snd[s].rslot = r & snd[s].rgen = g;
  endif;
  return false;
end;

-- Receiver started index

function started(s: SSlot; g: Gen): boolean;
begin
  return exists r: RSlot do holds(r, s, g) endexists;
end;

-- Matcher

function earliest(t: Tag): Position;
begin
  for p := 0 to RECV_SLOTS - 1 do
    if p < posted then
      if recv_accepts(order[p], t) then return p; endif;
    endif;
  endfor;
  return RECV_SLOTS;
end;

procedure unpost_at(p: Position);
begin
  for i := 0 to RECV_SLOTS - 2 do
    if i >= p & i + 1 < posted then
      order[i] := order[i + 1];
    endif;
  endfor;
  posted := posted - 1;
  undefine order[posted];
end;

procedure unpost(r: RSlot);
var p: Position;
begin
  p := RECV_SLOTS;
  for i := 0 to RECV_SLOTS - 1 do
    if i < posted then
      if order[i] = r then p := i; endif;
    endif;
  endfor;
  assert p < RECV_SLOTS "posted receive missing from the matcher";
  unpost_at(p);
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

function msg_names_recv(m: Msg; r: RSlot; g: Gen): boolean;
begin
  switch m.kind
  case ACK, FIN_ACK, RCV_RDY, FIN, RCV_CANCEL:
    return m.rslot = r & m.rgen = g;
  else
    return false;
  endswitch;
end;

function send_referenced(s: SSlot; g: Gen): boolean;
begin
  for i := 0 to CREDITS - 1 do
    if i < to_rcv.count then
      if msg_names_send(to_rcv.entry[i], s, g) then return true; endif;
    endif;
    if i < to_snd.count then
      if msg_names_send(to_snd.entry[i], s, g) then return true; endif;
    endif;
  endfor;
  return started(s, g);
end;

function recv_referenced(r: RSlot; g: Gen): boolean;
begin
  for i := 0 to CREDITS - 1 do
    if i < to_rcv.count then
      if msg_names_recv(to_rcv.entry[i], r, g) then return true; endif;
    endif;
    if i < to_snd.count then
      if msg_names_recv(to_snd.entry[i], r, g) then return true; endif;
    endif;
  endfor;
  return exists s: SSlot do
    believes(s, r, g) | (snd[s].state = S_DONE & snd[s].rslot = r & snd[s].rgen = g)
  endexists;
end;

-- Slot reset

procedure clear_send(s: SSlot);
begin
  snd[s].state := S_FREE;
  undefine snd[s].tag;
  undefine snd[s].rslot;
  undefine snd[s].rgen;
  undefine snd[s].any_tag;
  undefine snd[s].any_source;
  snd[s].owe_snd_rdy := false;
  snd[s].owe_ack := false;
  snd[s].owe_fin_ack := false;
  snd[s].aborting := false;
  snd[s].taken := false;
end;

procedure clear_recv(r: RSlot);
begin
  rcv[r].state := R_FREE;
  undefine rcv[r].tag;
  undefine rcv[r].any_tag;
  undefine rcv[r].any_source;
  undefine rcv[r].sslot;
  undefine rcv[r].sgen;
  rcv[r].owe_rcv_rdy := false;
  rcv[r].owe_fin := false;
  rcv[r].owe_cancel := false;
  rcv[r].aborting := false;
  rcv[r].orphan := false;
end;

-- Free a receive slot and advance its generation
procedure free_recv(r: RSlot);
begin
  rcv[r].gen := next_gen(rcv[r].gen);
  clear_recv(r);
end;

-- Sender actions

procedure forget_match(s: SSlot);
begin
  undefine snd[s].rslot;
  undefine snd[s].rgen;
  undefine snd[s].any_tag;
  undefine snd[s].any_source;
end;

-- Put a send back in the unmatched index and announce it again
procedure restart(s: SSlot);
begin
  snd[s].state := S_UNMATCHED;
  forget_match(s);
  snd[s].owe_ack := false;
  snd[s].owe_snd_rdy := !snd[s].aborting;
end;

-- A wildcard RCV_RDY is answered by SND_RDY so the receiver's matcher chooses
procedure answer(s: SSlot; r: RSlot; g: Gen; at: boolean; asrc: boolean);
begin
  snd[s].state := S_MATCHED;
  snd[s].rslot := r;
  snd[s].rgen := g;
  snd[s].any_tag := at;
  snd[s].any_source := asrc;
  if at | asrc then
    snd[s].owe_snd_rdy := true;
  else
    snd[s].owe_ack := true;
  endif;
end;

function can_answer(s: SSlot; at: boolean; t: Tag): boolean;
begin
  return snd[s].state = S_UNMATCHED & !snd[s].aborting & pattern_match(at, t, snd[s].tag);
end;

function can_answer_msg(s: SSlot; m: Msg): boolean;
begin
  if snd[s].state != S_UNMATCHED | snd[s].aborting then return false; endif;
  if m.any_tag then return true; endif;
  return m.tag = snd[s].tag;
end;


-- Free a send slot and advance its generation; receives reading it lose their peer
procedure free_send(s: SSlot);
var g: Gen;
begin
  g := snd[s].gen;
  for r: RSlot do
    if holds(r, s, g) & snd[s].state != S_DONE then
      assert ABORTS = 1 "send freed while a receive still reads it";
      rcv[r].orphan := true;
    endif;
  endfor;
  snd[s].gen := next_gen(g);
  clear_send(s);
end;

-- Free a finished send once nothing is owed
procedure free_if_done(s: SSlot);
begin
  if snd[s].state = S_DONE & !snd[s].owe_snd_rdy & !snd[s].owe_ack & !snd[s].owe_fin_ack then
    free_send(s);
  endif;
end;

-- Receiver actions

procedure start(r: RSlot; s: SSlot; g: Gen);
begin
  rcv[r].state := R_STARTED;
  rcv[r].sslot := s;
  rcv[r].sgen := g;
  if CANCEL_RCV_RDY_ON_START then
    rcv[r].owe_rcv_rdy := false;
  endif;

  -- check the send still exists and was read by no other receive
  if snd[s].gen = g & (snd[s].state = S_UNMATCHED | snd[s].state = S_MATCHED) & !snd[s].taken then
    snd[s].taken := true;
  else
    assert ABORTS = 1 "double match: send started by a second receive or after it finished";
    rcv[r].orphan := true;
  endif;
end;

-- SND_RDY and ACK take the same path; the ACK's receive slot is only a hint
procedure announce(m: Msg);
var p: Position;
begin
  if started(m.sslot, m.sgen) then return; endif;
  p := earliest(m.tag);
  if p = RECV_SLOTS then return; endif;
  start(order[p], m.sslot, m.sgen);
  unpost_at(p);
end;

startstate "idle"
begin
  for s: SSlot do
    snd[s].gen := 0;
    clear_send(s);
  endfor;
  for r: RSlot do
    rcv[r].gen := 0;
    clear_recv(r);
  endfor;
  for i := 0 to RECV_SLOTS - 1 do
    undefine order[i];
  endfor;
  posted := 0;
  to_rcv.count := 0;
  to_snd.count := 0;
  for i := 0 to CREDITS - 1 do
    undefine to_rcv.entry[i];
    undefine to_snd.entry[i];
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

ruleset s: SSlot; t: Tag do
  rule "post send"
    !closed & snd[s].state = S_FREE
  ==>
  begin
    if send_referenced(s, snd[s].gen) then
      assert ABORTS = 1 "send generation reused while still named";
    else
      snd[s].state := S_UNMATCHED;
      snd[s].tag := t;
      snd[s].owe_snd_rdy := true;
    endif;
  end;
endruleset;

ruleset r: RSlot; t: Tag; at: boolean; asrc: boolean do
  rule "post receive"
    !closed & rcv[r].state = R_FREE & (!at | (t = 0 & !asrc))
  ==>
  begin
    if recv_referenced(r, rcv[r].gen) then
      assert ABORTS = 1 "receive generation reused while still named";
    else
      rcv[r].state := R_POSTED;
      rcv[r].any_tag := at;
      if !at then rcv[r].tag := t; endif;
      rcv[r].any_source := asrc;
      rcv[r].owe_rcv_rdy := true;
      order[posted] := r;
      posted := posted + 1;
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
      assert snd[rcv[r].sslot].gen = rcv[r].sgen & snd[rcv[r].sslot].state != S_FREE
             & snd[rcv[r].sslot].state != S_DONE "data read from a finished send";
    endif;
    rcv[r].state := R_FINWAIT;
    rcv[r].owe_fin := true;
  end;
endruleset;

-- Sender pending work, drained in any order under control credit

ruleset s: SSlot do
  rule "send SND_RDY"
    snd[s].owe_snd_rdy & to_rcv.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := SND_RDY;
    m.sslot := s;
    m.sgen := snd[s].gen;
    m.tag := snd[s].tag;
    push(to_rcv, m);
    snd[s].owe_snd_rdy := false;
    free_if_done(s);
  end;

  rule "send ACK"
    snd[s].owe_ack & to_rcv.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := ACK;
    m.sslot := s;
    m.sgen := snd[s].gen;
    m.rslot := snd[s].rslot;
    m.rgen := snd[s].rgen;
    m.tag := snd[s].tag;
    push(to_rcv, m);
    snd[s].owe_ack := false;
    free_if_done(s);
  end;

  rule "send FIN_ACK"
    snd[s].owe_fin_ack & to_rcv.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := FIN_ACK;
    m.sslot := s;
    m.sgen := snd[s].gen;
    m.rslot := snd[s].rslot;
    m.rgen := snd[s].rgen;
    push(to_rcv, m);
    snd[s].owe_fin_ack := false;
    free_if_done(s);
  end;
endruleset;

-- Receiver pending work

ruleset r: RSlot do
  rule "send RCV_RDY"
    rcv[r].owe_rcv_rdy & to_snd.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := RCV_RDY;
    m.rslot := r;
    m.rgen := rcv[r].gen;
    m.any_tag := rcv[r].any_tag;
    m.any_source := rcv[r].any_source;
    if !rcv[r].any_tag then m.tag := rcv[r].tag; endif;
    push(to_snd, m);
    rcv[r].owe_rcv_rdy := false;
  end;

  rule "send FIN"
    rcv[r].owe_fin & to_snd.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := FIN;
    m.sslot := rcv[r].sslot;
    m.sgen := rcv[r].sgen;
    m.rslot := r;
    m.rgen := rcv[r].gen;
    push(to_snd, m);
    rcv[r].owe_fin := false;
    if rcv[r].aborting & FREE_WITHOUT_FIN_ACK then
      free_recv(r);
    endif;
  end;

  rule "send RCV_CANCEL"
    rcv[r].owe_cancel & to_snd.count < CREDITS
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := RCV_CANCEL;
    m.rslot := r;
    m.rgen := rcv[r].gen;
    push(to_snd, m);
    rcv[r].owe_cancel := false;
    free_recv(r);
  end;
endruleset;

-- Sender inbox

ruleset c: SSlot do
  rule "RCV_RDY answered"
    head(to_snd, RCV_RDY)
    & can_answer_msg(c, to_snd.entry[0])
  ==>
  var m: Msg;
  begin
    m := to_snd.entry[0];
    pop(to_snd);
    assert ABORTS = 1 | !exists s: SSlot do believes(s, m.rslot, m.rgen) endexists
      "second RCV_RDY from one receive";
    answer(c, m.rslot, m.rgen, m.any_tag, m.any_source);
  end;
endruleset;

rule "RCV_RDY dropped"
  head(to_snd, RCV_RDY)
  & !exists c: SSlot do can_answer_msg(c, to_snd.entry[0]) endexists
==>
begin
  pop(to_snd);
end;

-- FIN from receive R for send S. Sends that took R's request wrongly are
-- restarted, and a request that S took but did not serve is answered again.

function fin_live(m: Msg): boolean;
begin
  return snd[m.sslot].gen = m.sgen
         & (snd[m.sslot].state = S_UNMATCHED | snd[m.sslot].state = S_MATCHED);
end;

function fin_reanswer(m: Msg): boolean;
begin
  if !REANSWER_ON_FIN | !fin_live(m) then return false; endif;
  if snd[m.sslot].state != S_MATCHED then return false; endif;
  return !(snd[m.sslot].rslot = m.rslot & snd[m.sslot].rgen = m.rgen);
end;

-- Candidates for the re-answer, after the restarts of this FIN
function fin_candidate(m: Msg; c: SSlot): boolean;
var s: SSlot;
begin
  s := m.sslot;
  if c = s | snd[c].aborting then return false; endif;
  if !(snd[c].state = S_UNMATCHED | (RESTART_ON_FIN & believes(c, m.rslot, m.rgen))) then
    return false;
  endif;
  return pattern_match(snd[s].any_tag, snd[s].tag, snd[c].tag);
end;

procedure take_fin(m: Msg);
var s: SSlot;
begin
  s := m.sslot;

  -- check the FIN is expected
  if snd[s].gen = m.sgen then
    assert snd[s].state != S_FREE | ABORTS = 1 "FIN for a free send slot at its own generation";
    assert snd[s].state != S_DONE | ABORTS = 1 "second FIN for one send";
  endif;

  -- restart sends matched to this receive
  if RESTART_ON_FIN then
    for c: SSlot do
      if believes(c, m.rslot, m.rgen) & !(c = s & fin_live(m)) then
        restart(c);
      endif;
    endfor;
  endif;

  -- complete the send
  if fin_live(m) then
    assert snd[s].taken "FIN for a send that no receive started";
    snd[s].state := S_DONE;
    snd[s].rslot := m.rslot;
    snd[s].rgen := m.rgen;
    undefine snd[s].any_tag;
    undefine snd[s].any_source;
    if CANCEL_ON_FIN then
      snd[s].owe_snd_rdy := false;
      snd[s].owe_ack := false;
    endif;
    snd[s].owe_fin_ack := true;
  endif;
end;

ruleset c: SSlot do
  rule "FIN, request answered again"
    head(to_snd, FIN) & fin_reanswer(to_snd.entry[0]) & fin_candidate(to_snd.entry[0], c)
  ==>
  var m: Msg;
      s: SSlot;
  begin
    m := to_snd.entry[0];
    pop(to_snd);
    s := m.sslot;
    answer(c, snd[s].rslot, snd[s].rgen, snd[s].any_tag, snd[s].any_source);
    take_fin(m);
  end;
endruleset;

rule "FIN"
  head(to_snd, FIN)
  & !(fin_reanswer(to_snd.entry[0])
      & exists c: SSlot do fin_candidate(to_snd.entry[0], c) endexists)
==>
var m: Msg;
begin
  m := to_snd.entry[0];
  pop(to_snd);
  take_fin(m);
end;

rule "RCV_CANCEL"
  head(to_snd, RCV_CANCEL)
==>
var m: Msg;
begin
  m := to_snd.entry[0];
  pop(to_snd);
  for c: SSlot do
    if believes(c, m.rslot, m.rgen) then
      restart(c);
    endif;
  endfor;
end;

-- Receiver inbox

rule "SND_RDY or ACK"
  head(to_rcv, SND_RDY) | head(to_rcv, ACK)
==>
var m: Msg;
begin
  m := to_rcv.entry[0];
  pop(to_rcv);
  announce(m);
end;

rule "FIN_ACK"
  head(to_rcv, FIN_ACK)
==>
var m: Msg;
    r: RSlot;
begin
  m := to_rcv.entry[0];
  pop(to_rcv);
  r := m.rslot;

  -- drop it at a free slot; with abort the next generation can equal the old one
  if rcv[r].state = R_FREE then
    assert ABORTS = 1 | rcv[r].gen != m.rgen "FIN_ACK for a free receive slot at its own generation";
  elsif rcv[r].gen = m.rgen then
    assert rcv[r].state = R_FINWAIT & !rcv[r].owe_fin "FIN_ACK before FIN";
    assert rcv[r].sslot = m.sslot & rcv[r].sgen = m.sgen "FIN_ACK from another send";
    assert !rcv[r].orphan "receive completed with data of a send that was not its own";
    free_recv(r);
  endif;
end;

-- Abort and timeout

ruleset s: SSlot do
  rule "abort send"
    !closed & ABORTS = 1 & snd[s].state != S_FREE & !snd[s].aborting
  ==>
  begin
    snd[s].aborting := true;
    snd[s].owe_snd_rdy := false;
    snd[s].owe_ack := false;
  end;
endruleset;

-- A matched send that goes away hands the request it took to another send
ruleset s: SSlot; c: SSlot do
  rule "free aborted send, request answered again"
    snd[s].aborting & !snd[s].owe_fin_ack & snd[s].state = S_MATCHED
    & c != s & can_answer(c, snd[s].any_tag, snd[s].tag)
  ==>
  begin
    answer(c, snd[s].rslot, snd[s].rgen, snd[s].any_tag, snd[s].any_source);
    free_send(s);
  end;
endruleset;

ruleset s: SSlot do
  rule "free aborted send"
    snd[s].aborting & !snd[s].owe_fin_ack
    & !(snd[s].state = S_MATCHED
        & exists c: SSlot do c != s & can_answer(c, snd[s].any_tag, snd[s].tag) endexists)
  ==>
  begin
    free_send(s);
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
      if rcv[r].owe_rcv_rdy then
        rcv[r].owe_rcv_rdy := false;
        free_recv(r);
      elsif CANCEL_POSTED_ON_ABORT then
        rcv[r].owe_cancel := true;
      else
        free_recv(r);
      endif;
    elsif rcv[r].state = R_FINWAIT & !rcv[r].owe_fin & FREE_WITHOUT_FIN_ACK then
      free_recv(r);
    endif;
  end;
endruleset;

-- Properties

invariant "one receive per send"
  forall a: RSlot do forall b: RSlot do
    (a != b & (rcv[a].state = R_STARTED | rcv[a].state = R_FINWAIT) & !rcv[a].orphan
            & (rcv[b].state = R_STARTED | rcv[b].state = R_FINWAIT) & !rcv[b].orphan)
    -> !(rcv[a].sslot = rcv[b].sslot & rcv[a].sgen = rcv[b].sgen)
  endforall endforall;

invariant "one send per receive request"
  ABORTS = 1 |
  forall a: SSlot do forall b: SSlot do
    (a != b & snd[a].state = S_MATCHED & snd[b].state = S_MATCHED)
    -> !(snd[a].rslot = snd[b].rslot & snd[a].rgen = snd[b].rgen)
  endforall endforall;

invariant "matcher holds the posted receives"
  forall r: RSlot do
    (rcv[r].state = R_POSTED & !rcv[r].aborting) = (exists p: 0..RECV_SLOTS-1 do p < posted & order[p] = r endexists)
  endforall;

function settled(): boolean;
begin
  if to_rcv.count != 0 | to_snd.count != 0 then return false; endif;
  for s: SSlot do
    if snd[s].aborting | snd[s].owe_snd_rdy | snd[s].owe_ack | snd[s].owe_fin_ack then return false; endif;
    if snd[s].state = S_MATCHED | snd[s].state = S_DONE then return false; endif;
    if snd[s].state = S_UNMATCHED & snd[s].taken then return false; endif;
  endfor;
  for r: RSlot do
    if rcv[r].aborting | rcv[r].owe_rcv_rdy | rcv[r].owe_fin | rcv[r].owe_cancel then return false; endif;
    if rcv[r].state = R_STARTED | rcv[r].state = R_FINWAIT then return false; endif;
    if rcv[r].state = R_POSTED then
      for s: SSlot do
        if snd[s].state = S_UNMATCHED then
          if recv_accepts(r, snd[s].tag) then return false; endif;
        endif;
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
