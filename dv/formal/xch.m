-- exchange protocol of two clusters, each with one send and one receive engine

const
  ROWS: 2;
  CAP: 2;
  MAX_RETRY: 1;
  MAX_RESET: 1;
  MAX_NUM: 7;
  -- 0 design, 1 data matched on tag only, 2 receive number cleared by compute reset,
  -- 3 clear-to-send table cleared by compute reset
  VARIANT: 0;

type
  cluster_t: 0..1;
  tag_t: 0..1;
  op_t: 0..2;
  row_t: 0..ROWS-1;
  num_t: 0..MAX_NUM;
  kind_t: enum { CTS, DATA };

  message_t: record
    kind: kind_t;
    tag: tag_t;
    num: num_t;
    row: row_t;
    attempt: num_t;
  end;

  channel_t: record
    count: 0..CAP;
    slot: array [0..CAP-1] of message_t;
  end;

  receive_t: record
    posted: boolean;
    tag: tag_t;
    num: num_t;
    rows: 0..ROWS;
    attempt: num_t;
  end;

  send_state_t: enum { S_IDLE, S_WAIT, S_SENDING };

  send_t: record
    state: send_state_t;
    tag: tag_t;
    num: num_t;
    row: row_t;
    attempt: num_t;
  end;

  cts_entry_t: record
    valid: boolean;
    tag: tag_t;
    num: num_t;
    attempt: num_t;
  end;

  host_t: record
    send_op: op_t;
    recv_op: op_t;
    send_retries: 0..MAX_RETRY;
    recv_retries: 0..MAX_RETRY;
    recv_ok: 0..2;
  end;

var
  channel: array [cluster_t] of channel_t;
  receiver: array [cluster_t] of receive_t;
  sender: array [cluster_t] of send_t;
  cts_table: array [cluster_t] of cts_entry_t;
  host: array [cluster_t] of host_t;
  receive_number: array [cluster_t] of num_t;
  attempts: array [cluster_t] of num_t;
  in_reset: array [cluster_t] of boolean;
  timed_out: boolean;
  resets: 0..MAX_RESET;

-- programs: cluster 0 sends tags 0 then 1 and receives tag 0, cluster 1 the mirror
function send_count(c: cluster_t): op_t;
begin
  if c = 0 then return 2; else return 1; endif;
end;

function send_tag(c: cluster_t; i: op_t): tag_t;
begin
  if i = 0 then return 0; else return 1; endif;
end;

function recv_count(c: cluster_t): op_t;
begin
  return send_count(1 - c);
end;

function recv_tag(c: cluster_t; i: op_t): tag_t;
begin
  return send_tag(1 - c, i);
end;

function other(c: cluster_t): cluster_t;
begin
  return 1 - c;
end;

function faulted(): boolean;
begin
  return timed_out | resets > 0;
end;

-- channel c carries packets toward cluster c
procedure push(c: cluster_t; m: message_t);
begin
  assert channel[c].count < CAP "channel overflow";
  channel[c].slot[channel[c].count] := m;
  channel[c].count := channel[c].count + 1;
end;

procedure pop(c: cluster_t);
begin
  for i: 0..CAP-2 do
    if i + 1 < channel[c].count then
      channel[c].slot[i] := channel[c].slot[i + 1];
    endif;
  endfor;
  channel[c].count := channel[c].count - 1;
  undefine channel[c].slot[channel[c].count];
end;

procedure clear_receiver(c: cluster_t);
begin
  receiver[c].posted := false;
  undefine receiver[c].tag;
  undefine receiver[c].num;
  undefine receiver[c].rows;
  undefine receiver[c].attempt;
end;

procedure clear_sender(c: cluster_t);
begin
  sender[c].state := S_IDLE;
  undefine sender[c].tag;
  undefine sender[c].num;
  undefine sender[c].row;
  undefine sender[c].attempt;
end;

procedure clear_cts(c: cluster_t);
begin
  cts_table[c].valid := false;
  undefine cts_table[c].tag;
  undefine cts_table[c].num;
  undefine cts_table[c].attempt;
end;

procedure send_finished(c: cluster_t);
begin
  clear_sender(c);
  host[c].send_op := host[c].send_op + 1;
end;

procedure recv_finished(c: cluster_t; ok: boolean);
begin
  clear_receiver(c);
  if ok then
    host[c].recv_ok := host[c].recv_ok + 1;
  endif;
  host[c].recv_op := host[c].recv_op + 1;
end;

function matches(r: receive_t; m: message_t): boolean;
begin
  if VARIANT = 1 then
    return r.posted & m.tag = r.tag;
  else
    return r.posted & m.tag = r.tag & m.num = r.num;
  endif;
end;

ruleset c: cluster_t do

  -- host issues
  rule "issue recv"
    !in_reset[c] & !receiver[c].posted & host[c].recv_op < recv_count(c)
    & channel[other(c)].count < CAP
  ==>
  var m: message_t;
  begin
    assert receive_number[c] < MAX_NUM "receive number range";
    receive_number[c] := receive_number[c] + 1;
    attempts[c] := attempts[c] + 1;
    receiver[c].posted := true;
    receiver[c].tag := recv_tag(c, host[c].recv_op);
    receiver[c].num := receive_number[c];
    receiver[c].rows := 0;
    receiver[c].attempt := attempts[c];
    undefine m;
    m.kind := CTS;
    m.tag := receiver[c].tag;
    m.num := receiver[c].num;
    m.attempt := attempts[c];
    push(other(c), m);
  endrule;

  rule "issue send"
    !in_reset[c] & sender[c].state = S_IDLE & host[c].send_op < send_count(c)
  ==>
  begin
    sender[c].state := S_WAIT;
    sender[c].tag := send_tag(c, host[c].send_op);
  endrule;

  -- send engine
  rule "take clear-to-send"
    sender[c].state = S_WAIT & cts_table[c].valid & cts_table[c].tag = sender[c].tag
  ==>
  begin
    cover "send takes a clear-to-send of a receive that timed out"
      receiver[other(c)].posted & receiver[other(c)].num != cts_table[c].num;
    sender[c].state := S_SENDING;
    sender[c].num := cts_table[c].num;
    sender[c].attempt := cts_table[c].attempt;
    sender[c].row := 0;
    clear_cts(c);
  endrule;

  rule "send row"
    sender[c].state = S_SENDING & channel[other(c)].count < CAP
  ==>
  var m: message_t;
  begin
    m.kind := DATA;
    m.tag := sender[c].tag;
    m.num := sender[c].num;
    m.row := sender[c].row;
    m.attempt := sender[c].attempt;
    push(other(c), m);
    if sender[c].row = ROWS - 1 then
      send_finished(c);
    else
      sender[c].row := sender[c].row + 1;
    endif;
  endrule;

  rule "send times out"
    sender[c].state = S_WAIT
  ==>
  begin
    timed_out := true;
    clear_sender(c);
    if host[c].send_retries < MAX_RETRY then
      host[c].send_retries := host[c].send_retries + 1;
    else
      host[c].send_op := host[c].send_op + 1;
    endif;
  endrule;

  -- receive engine
  rule "recv times out"
    receiver[c].posted
  ==>
  begin
    timed_out := true;
    cover "receive times out after rows arrived" receiver[c].rows > 0;
    if host[c].recv_retries < MAX_RETRY then
      host[c].recv_retries := host[c].recv_retries + 1;
      clear_receiver(c);
    else
      recv_finished(c, false);
    endif;
  endrule;

  -- local delivery of the packet at the head of the channel
  rule "deliver"
    channel[c].count > 0
  ==>
  var m: message_t;
  begin
    m := channel[c].slot[0];
    pop(c);
    cover "stale data discarded by a posted receive"
      m.kind = DATA & receiver[c].posted & m.tag = receiver[c].tag & m.num != receiver[c].num;
    if m.kind = CTS & !(in_reset[c] & VARIANT = 3) then
      cts_table[c].valid := true;
      cts_table[c].tag := m.tag;
      cts_table[c].num := m.num;
      cts_table[c].attempt := m.attempt;
    elsif m.kind = DATA & !in_reset[c] & matches(receiver[c], m) then
      if m.attempt != receiver[c].attempt then
        error "data written to a receive that did not send its clear-to-send";
      endif;
      if m.row != receiver[c].rows then
        error "row out of order";
      endif;
      receiver[c].rows := receiver[c].rows + 1;
      if receiver[c].rows = ROWS then
        recv_finished(c, true);
      endif;
    endif;
  endrule;

  -- compute-domain reset, forwarding goes on
  rule "compute reset"
    !in_reset[c] & resets < MAX_RESET
  ==>
  begin
    resets := resets + 1;
    in_reset[c] := true;
    clear_receiver(c);
    clear_sender(c);
    if VARIANT = 3 then
      clear_cts(c);
    endif;
    if VARIANT = 2 then
      receive_number[c] := 0;
    endif;
  endrule;

  rule "reset ends"
    in_reset[c]
  ==>
  begin
    in_reset[c] := false;
  endrule;

endruleset;

function finished(): boolean;
begin
  for c: cluster_t do
    if host[c].send_op != send_count(c) | host[c].recv_op != recv_count(c) then
      return false;
    endif;
    if channel[c].count != 0 | in_reset[c] then
      return false;
    endif;
  endfor;
  return true;
end;

-- nothing in flight and no engine can move without a time-out
function quiet(): boolean;
begin
  for c: cluster_t do
    if channel[c].count != 0 | in_reset[c] then
      return false;
    endif;
    if sender[c].state = S_SENDING then
      return false;
    endif;
    if sender[c].state = S_WAIT & cts_table[c].valid & cts_table[c].tag = sender[c].tag then
      return false;
    endif;
    if sender[c].state = S_IDLE & host[c].send_op < send_count(c) then
      return false;
    endif;
    if !receiver[c].posted & host[c].recv_op < recv_count(c) then
      return false;
    endif;
  endfor;
  return true;
end;

rule "finished"
  finished()
==>
begin
end;

startstate
begin
  for c: cluster_t do
    channel[c].count := 0;
    undefine channel[c].slot;
    clear_receiver(c);
    clear_sender(c);
    clear_cts(c);
    host[c].send_op := 0;
    host[c].recv_op := 0;
    host[c].send_retries := 0;
    host[c].recv_retries := 0;
    host[c].recv_ok := 0;
    receive_number[c] := 0;
    attempts[c] := 0;
    in_reset[c] := false;
  endfor;
  timed_out := false;
  resets := 0;
endstartstate;

invariant "no stall without a fault"
  quiet() -> (finished() | faulted());

invariant "every receive succeeds without a fault"
  (finished() & !faulted()) -> (forall c: cluster_t do host[c].recv_ok = recv_count(c) endforall);
