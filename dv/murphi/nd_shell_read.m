-- Stop and step protocol of nd_shell between an AXI4 master and slave.
-- Read-side sizes. nd_shell_write.m is the same model with write-side sizes.

const
  NUM_IDS: 2;
  MAX_WRITES: 1;        -- writes open at the master, counted from the first AW or W
  MAX_READS: 2;
  MAX_LEN: 1;           -- beats per burst
  MAX_READ_LEN: 2;

  -- A beat step may pick AW only when no W beat is owed to a passed AW.
  -- Set to false to see the counterexample that led to the rule.
  AW_WAITS_FOR_OWED_W: true;

type
  id_t: scalarset(NUM_IDS);
  len_t: 1..MAX_LEN;
  beats_t: 0..MAX_LEN;
  read_len_t: 1..MAX_READ_LEN;
  read_beats_t: 0..MAX_READ_LEN;
  wslot_t: 0..MAX_WRITES-1;
  wcount_t: 0..MAX_WRITES;
  rslot_t: 0..MAX_READS-1;
  rcount_t: 0..MAX_READS;
  pair_t: -MAX_WRITES..MAX_WRITES;
  units_t: 0..3;

  gran_t: enum { G_BEAT, G_BURST, G_TXN };
  step_t: enum { S_NONE, S_OPEN, S_CLOSE };
  pick_t: enum { P_NONE, P_W, P_AW, P_PAIR, P_WR, P_AR };
  chan_t: enum { C_AW, C_W, C_AR };

  -- PAIRED takes AW only with or after the first W of the same write, and
  -- that first W only with or after its AW. MIXED takes either alone, but
  -- once it lets a shown AW or W wait for the other VALID it takes the two
  -- only together. It waits only for a partner that has not arrived: an AW
  -- whose first W is still to come, or any W beat of a write whose AW is.
  slave_t: enum { SL_PAIRED, SL_MIXED };

  -- one write as the master sees it, in AW order
  write_t: record
    id: id_t;
    len: len_t;
    aw: boolean;        -- AW handshake done
    wb: beats_t;        -- W beats handed over
    old: boolean;       -- open when the stop or the step began
    st: boolean;        -- touched by the current step
  end;

  read_t: record
    id: id_t;
    len: read_len_t;
    ar: boolean;
    rb: read_beats_t;
  end;

var
  -- master
  wq: array [wslot_t] of write_t;
  wn: wcount_t;
  rq: array [rslot_t] of read_t;
  rn: rcount_t;
  aw_up: boolean;       -- upstream VALIDs, held until their handshake
  w_up: boolean;
  ar_up: boolean;

  -- downstream VALID seen and not accepted at the last edge
  aw_shown: boolean;
  w_shown: boolean;
  ar_shown: boolean;

  -- slave
  slave: slave_t;
  aw_hold: boolean;     -- MIXED slave waits for WVALID before AWREADY
  w_hold: boolean;      -- MIXED slave waits for AWVALID before WREADY

  -- shell
  running: boolean;
  cfg_gran: gran_t;
  stop_gran: gran_t;
  next_gran: gran_t;    -- taken when a closing step ends
  step: step_t;
  pick: pick_t;
  unit_cmd: boolean;
  unit_w: boolean;
  read_turn: boolean;   -- the read side is tried first at the next pick
  pair_diff: pair_t;    -- AW passed minus W bursts started
  w_open: boolean;
  wr_out: wcount_t;
  rd_out: rcount_t;

  -- observer and debugger
  ob_units: units_t;
  hold: boolean;        -- the debugger has stopped sending commands

-- master queue

function aw_head(): wcount_t;
begin
  for i: wslot_t do
    if i < wn then
      if !wq[i].aw then return i; endif;
    endif;
  endfor;
  return MAX_WRITES;
end;

function w_head(): wcount_t;
begin
  for i: wslot_t do
    if i < wn then
      if wq[i].wb < wq[i].len then return i; endif;
    endif;
  endfor;
  return MAX_WRITES;
end;

function ar_head(): rcount_t;
begin
  for i: rslot_t do
    if i < rn then
      if !rq[i].ar then return i; endif;
    endif;
  endfor;
  return MAX_READS;
end;

procedure new_write(id: id_t; len: len_t);
begin
  wq[wn].id := id;
  wq[wn].len := len;
  wq[wn].aw := false;
  wq[wn].wb := 0;
  wq[wn].old := false;
  wq[wn].st := false;
  wn := wn + 1;
end;

procedure remove_write(k: wslot_t);
begin
  for i: wslot_t do
    if i >= k & i + 1 < wn then
      wq[i] := wq[i + 1];
    endif;
  endfor;
  undefine wq[wn - 1];
  wn := wn - 1;
end;

procedure remove_read(k: rslot_t);
begin
  for i: rslot_t do
    if i >= k & i + 1 < rn then
      rq[i] := rq[i + 1];
    endif;
  endfor;
  undefine rq[rn - 1];
  rn := rn - 1;
end;

-- shell status

function coarser(a: gran_t; b: gran_t): gran_t;
begin
  if a = G_TXN | b = G_TXN then return G_TXN; endif;
  if a = G_BURST | b = G_BURST then return G_BURST; endif;
  return G_BEAT;
end;

function quiescent(): boolean;
begin
  return wr_out = 0 & rd_out = 0 & pair_diff = 0 & !w_open;
end;

function settled(g: gran_t): boolean;
begin
  if aw_shown | w_shown | ar_shown then return false; endif;
  if g = G_BEAT then return true; endif;
  if pair_diff != 0 | w_open then return false; endif;
  if g = G_BURST then return true; endif;
  return wr_out = 0 & rd_out = 0;
end;

-- shell gating, true when the channel is not blocked

function pass_aw(): boolean;
begin
  if running | aw_shown then return true; endif;

  -- coupled partner: a shown W beat whose AW has not passed
  if w_shown & (w_open -> pair_diff < 0) & (!w_open -> pair_diff <= 0) then
    return true;
  endif;

  -- command of the step
  if step = S_OPEN & (pick = P_AW | pick = P_PAIR | pick = P_WR) & !unit_cmd then
    return true;
  endif;

  -- data already ahead of its address
  return stop_gran != G_BEAT & pair_diff < 0;
end;

function pass_w(): boolean;
begin
  if running | w_shown then return true; endif;

  -- coupled partner: W runs until the first beat of the shown AW is through
  if aw_shown & pair_diff >= 0 then return true; endif;

  -- Only a beat step takes W itself. Above beat granularity the step's AW
  -- lets its burst through once it has passed or waits downstream.
  if step = S_OPEN & (pick = P_W | pick = P_PAIR) & !unit_w then
    return true;
  endif;

  -- burst owed to a passed AW, or a burst already open
  return stop_gran != G_BEAT & (w_open | pair_diff > 0);
end;

function pass_ar(): boolean;
begin
  if running | ar_shown then return true; endif;
  if step = S_OPEN & pick = P_AR then return !unit_cmd; endif;
  return false;
end;

-- step pick

-- At beat granularity the write side takes a W beat only while W is owed,
-- then an AW if no W is owed: with its first W beat when no write is open,
-- alone while data is ahead. Above beat granularity it takes an AW with its
-- burst. A W beat whose AW has not passed is no candidate.
function write_pick(): pick_t;
begin
  if stop_gran = G_BEAT then
    if w_up & (pair_diff > 0 | (w_open & pair_diff >= 0)) then return P_W; endif;
    if aw_up & !w_open & pair_diff = 0 then return P_PAIR; endif;
    if aw_up & pair_diff < 0 then return P_AW; endif;
    if aw_up & !AW_WAITS_FOR_OWED_W then return P_PAIR; endif;
  elsif aw_up then
    return P_WR;
  endif;
  return P_NONE;
end;

-- the two sides take turns, writes first after a stop
function step_pick(): pick_t;
var p: pick_t;
begin
  p := write_pick();
  if ar_up & (read_turn | p = P_NONE) then return P_AR; endif;
  return p;
end;

-- observer

function ob_settled(g: gran_t): boolean;
begin
  if aw_shown | w_shown | ar_shown then return false; endif;
  if g = G_BEAT then return true; endif;
  for i: wslot_t do
    if i < wn then
      if wq[i].aw != (wq[i].wb > 0) then return false; endif;
      if wq[i].aw & wq[i].wb != wq[i].len then return false; endif;
      if g = G_TXN & wq[i].aw then return false; endif;
    endif;
  endfor;
  if g = G_TXN then
    for i: rslot_t do
      if i < rn then
        if rq[i].ar then return false; endif;
      endif;
    endfor;
  endif;
  return true;
end;

function writes_issued(): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for i: wslot_t do
    if i < wn then
      if wq[i].aw then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function bursts_started(): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for i: wslot_t do
    if i < wn then
      if wq[i].wb > 0 then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function reads_issued(): rcount_t;
var n: rcount_t;
begin
  n := 0;
  for i: rslot_t do
    if i < rn then
      if rq[i].ar then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

procedure mark_old();
var ah: wcount_t; wh: wcount_t;
begin
  ah := aw_head();
  wh := w_head();
  for i: wslot_t do
    if i < wn then
      wq[i].old := wq[i].aw | wq[i].wb > 0 | (aw_shown & i = ah) | (w_shown & i = wh);
      wq[i].st := false;
    endif;
  endfor;
end;

procedure clear_marks();
begin
  for i: wslot_t do
    if i < wn then
      wq[i].old := false;
      wq[i].st := false;
    endif;
  endfor;
end;

-- Checks one request handshake on channel c of write k (k unused for AR).
-- Called before the shown flags are cleared.
procedure ob_handshake(c: chan_t; k: wcount_t);
begin
  if running then return; endif;

  if step = S_OPEN then
    -- A W beat passes ahead of its own AW only while that AW is raised,
    -- because the step took the AW, and at beat granularity only as its
    -- first beat
    if c = C_W & !wq[k].aw then
      assert aw_up & aw_head() = k & (stop_gran != G_BEAT | wq[k].wb = 0)
        "step admitted a W beat ahead of its AW";
    endif;
    if c = C_AR then
      ob_units := ob_units + 1;
    elsif c = C_W & stop_gran = G_BEAT & wq[k].wb > 0 then
      ob_units := ob_units + 1;
    elsif !wq[k].st then
      ob_units := ob_units + 1;
      wq[k].st := true;
    endif;
    assert ob_units <= 1 "step admitted more than one unit";
    return;
  endif;

  -- stopped, or a step that only closes what was open
  if stop_gran = G_BEAT & step = S_NONE then
    if c = C_AW then
      assert aw_shown | w_shown "AW passed a beat stop";
    elsif c = C_W then
      assert w_shown | aw_shown "W passed a beat stop";
    else
      assert ar_shown "AR passed a beat stop";
    endif;
  elsif c = C_AR then
    assert ar_shown "AR passed a stop";
  else
    assert wq[k].old "stopped port started a new write";
  endif;
end;

procedure ob_step_done();
begin
  assert ob_settled(stop_gran) "step ended unsettled";
  if step = S_OPEN then
    assert ob_units = 1 "step ended without its unit";
    if stop_gran != G_BEAT then
      for i: wslot_t do
        if i < wn then
          if wq[i].st then
            assert wq[i].aw & wq[i].wb = wq[i].len "step ended with its burst open";
          endif;
        endif;
      endfor;
    endif;
  endif;
end;

-- shell bookkeeping after every event

function unit_done(): boolean;
begin
  if pick = P_W then return unit_w; endif;
  if pick = P_AW | pick = P_AR then return unit_cmd; endif;
  return unit_cmd & unit_w;
end;

procedure end_step();
begin
  step := S_NONE;
  undefine pick;
  undefine unit_cmd;
  undefine unit_w;
  undefine ob_units;
  for i: wslot_t do
    if i < wn then wq[i].st := false; endif;
  endfor;
end;

procedure shell_update();
begin
  if running then return; endif;
  if step = S_OPEN then
    if pick != P_NONE then
      if unit_done() & (stop_gran != G_TXN | quiescent()) then
        ob_step_done();
        end_step();
      endif;
    endif;
  elsif step = S_CLOSE then
    if settled(stop_gran) then
      ob_step_done();
      end_step();
      stop_gran := next_gran;
      undefine next_gran;
    endif;
  endif;
end;

-- handshakes

procedure aw_handshake();
var k: wcount_t;
begin
  k := aw_head();
  assert k < MAX_WRITES "AW handshake with no write";
  wq[k].aw := true;
  aw_up := false;
  aw_shown := false;
  aw_hold := false;
  pair_diff := pair_diff + 1;
  wr_out := wr_out + 1;
  if !running & step = S_OPEN then
    if pick = P_AW | pick = P_PAIR | pick = P_WR then
      unit_cmd := true;
    else
      error "AW handshake outside the step unit";
    endif;
  endif;
end;

procedure w_handshake();
var k: wcount_t; last: boolean;
begin
  k := w_head();
  assert k < MAX_WRITES "W handshake with no write";
  wq[k].wb := wq[k].wb + 1;
  last := wq[k].wb = wq[k].len;
  w_up := false;
  w_shown := false;
  w_hold := false;
  if !w_open then
    pair_diff := pair_diff - 1;
  endif;
  w_open := !last;
  if !running & step = S_OPEN then
    if pick = P_W | pick = P_PAIR then
      unit_w := true;
    elsif pick = P_WR then
      unit_w := last;
    else
      error "W handshake outside the step unit";
    endif;
  endif;
end;

-- invariants

invariant "raised AW dropped" aw_shown -> pass_aw();
invariant "raised W dropped" w_shown -> pass_w();
invariant "raised AR dropped" ar_shown -> pass_ar();

invariant "shown without VALID"
  (aw_shown -> aw_up) & (w_shown -> w_up) & (ar_shown -> ar_up);

invariant "shell and observer disagree on settled"
  !running -> settled(stop_gran) = ob_settled(stop_gran);

invariant "write counters" wr_out = writes_issued();

invariant "read counters" rd_out = reads_issued();

invariant "W bursts in AW order"
  forall i: wslot_t do forall j: wslot_t do
    (i < j & j < wn) -> (wq[j].wb > 0 -> wq[i].wb = wq[i].len)
  endforall endforall;

invariant "burst pairing" pair_diff = writes_issued() - bursts_started();

-- every stopped port settles and every running port drains, once the
-- debugger leaves it alone and the master and slave keep going
liveness "stopped port settles"
  !(hold & !running) | (step = S_NONE & ob_settled(stop_gran));

liveness "running port drains"
  !(hold & running) | (wn = 0 & rn = 0 & !aw_up & !w_up & !ar_up);

-- the corner cases are reached

cover "beat step holds AW for its first W"
  !running & step = S_OPEN & pick = P_PAIR & unit_cmd & !unit_w;

cover "burst step with data ahead of its address"
  !running & step = S_OPEN & pick = P_WR & unit_w & !unit_cmd;

cover "burst step holds W until its AW waits downstream"
  !running & step = S_OPEN & stop_gran = G_BURST & pick = P_WR & !unit_cmd & !aw_shown & w_up;

cover "read turn picks AR over a write"
  !running & step = S_OPEN & pick = P_NONE & read_turn & ar_up & write_pick() != P_NONE;

cover "closing step keeps the coarser granularity"
  !running & step = S_CLOSE & stop_gran != G_BEAT & next_gran = G_BEAT & (w_open | pair_diff != 0);

cover "transaction step waits for quiescence"
  !running & step = S_OPEN & stop_gran = G_TXN & pick = P_WR & unit_cmd & unit_w & !quiescent();

cover "stopped with data ahead of its address"
  !running & step = S_NONE & stop_gran != G_BEAT & pair_diff < 0;

cover "reads of two IDs interleaved"
  rn = 2 & rq[0].rb > 0 & rq[1].rb > 0;

-- master

ruleset id: id_t; len: len_t do
  rule "master opens a write with AW"
    !aw_up & aw_head() = MAX_WRITES & wn < MAX_WRITES
  ==>
  begin
    new_write(id, len);
    aw_up := true;
  end;

  rule "master opens a write with W"
    !w_up & w_head() = MAX_WRITES & wn < MAX_WRITES
  ==>
  begin
    new_write(id, len);
    w_up := true;
  end;
endruleset;

rule "master raises AW"
  !aw_up & aw_head() < MAX_WRITES
==>
begin
  aw_up := true;
end;

rule "master raises W"
  !w_up & w_head() < MAX_WRITES
==>
begin
  w_up := true;
end;

ruleset id: id_t; len: read_len_t do
  rule "master opens a read"
    !ar_up & ar_head() = MAX_READS & rn < MAX_READS
  ==>
  begin
    rq[rn].id := id;
    rq[rn].len := len;
    rq[rn].ar := false;
    rq[rn].rb := 0;
    rn := rn + 1;
    ar_up := true;
  end;
endruleset;

rule "master raises AR"
  !ar_up & ar_head() < MAX_READS
==>
begin
  ar_up := true;
end;

-- downstream VALID seen by a slave that is not ready

rule "AW waits downstream"
  aw_up & !aw_shown & pass_aw()
==>
begin
  aw_shown := true;
end;

rule "W waits downstream"
  w_up & !w_shown & pass_w()
==>
begin
  w_shown := true;
end;

rule "AR waits downstream"
  ar_up & !ar_shown & pass_ar()
==>
begin
  ar_shown := true;
end;

-- slave handshakes

-- only while the partner is still to come, or a legal master could hang it

rule "slave holds AW for WVALID"
  slave = SL_MIXED & aw_shown & !aw_hold & wq[aw_head()].wb = 0
==>
begin
  aw_hold := true;
end;

rule "slave holds W for AWVALID"
  slave = SL_MIXED & w_shown & !w_hold & !wq[w_head()].aw
==>
begin
  w_hold := true;
end;

rule "AW handshake"
  aw_up & pass_aw()
  & (slave = SL_PAIRED -> wq[aw_head()].wb > 0)
  & !aw_hold & !w_hold
==>
begin
  ob_handshake(C_AW, aw_head());
  aw_handshake();
  shell_update();
end;

rule "W handshake"
  w_up & pass_w()
  & (slave = SL_PAIRED -> (wq[w_head()].wb > 0 | wq[w_head()].aw))
  & !aw_hold & !w_hold
==>
begin
  ob_handshake(C_W, w_head());
  w_handshake();
  shell_update();
end;

rule "AW and W handshake together"
  aw_up & w_up & pass_aw() & pass_w()
  & (slave = SL_PAIRED -> (aw_head() = w_head() & wq[w_head()].wb = 0))
==>
begin
  ob_handshake(C_AW, aw_head());
  ob_handshake(C_W, w_head());
  aw_handshake();
  w_handshake();
  shell_update();
end;

rule "AR handshake"
  ar_up & pass_ar()
==>
var k: rcount_t;
begin
  k := ar_head();
  ob_handshake(C_AR, 0);
  rq[k].ar := true;
  ar_up := false;
  ar_shown := false;
  rd_out := rd_out + 1;
  if !running & step = S_OPEN then
    if pick = P_AR then
      unit_cmd := true;
    else
      error "AR handshake outside the step unit";
    endif;
  endif;
  shell_update();
end;

-- responses, never blocked; same ID in order, IDs interleaved

ruleset k: wslot_t do
  rule "B handshake"
    k < wn & wq[k].aw & wq[k].wb = wq[k].len
    & !(exists j: wslot_t do j < k & wq[j].id = wq[k].id endexists)
  ==>
  begin
    if wr_out = 0 then error "B with no outstanding write"; endif;
    wr_out := wr_out - 1;
    remove_write(k);
    shell_update();
  end;
endruleset;

ruleset k: rslot_t do
  rule "R handshake"
    k < rn & rq[k].ar
    & !(exists j: rslot_t do j < k & rq[j].id = rq[k].id endexists)
  ==>
  begin
    rq[k].rb := rq[k].rb + 1;
    if rq[k].rb = rq[k].len then
      if rd_out = 0 then error "last R with no outstanding read"; endif;
      rd_out := rd_out - 1;
      remove_read(k);
    endif;
    shell_update();
  end;
endruleset;

-- shell picks the unit of a step among the raised upstream VALIDs

rule "step picks a unit"
  !running & step = S_OPEN & pick = P_NONE & step_pick() != P_NONE
==>
begin
  pick := step_pick();
  read_turn := pick != P_AR;
end;

-- debugger, through the stop network

rule "stop"
  !hold & running
==>
begin
  running := false;
  stop_gran := cfg_gran;
  step := S_NONE;
  read_turn := false;
  mark_old();
end;

rule "continue"
  !hold & !running
==>
begin
  running := true;
  undefine stop_gran;
  undefine next_gran;
  undefine read_turn;
  if step != S_NONE then end_step(); endif;
  clear_marks();
end;

rule "step"
  !hold & !running & step = S_NONE
==>
begin
  mark_old();
  if cfg_gran = stop_gran & settled(stop_gran) then
    step := S_OPEN;
    pick := P_NONE;
    unit_cmd := false;
    unit_w := false;
    ob_units := 0;
  else
    -- After a change the step only closes what is open, under the coarser
    -- of the two granularities, and the new one applies when it ends.
    step := S_CLOSE;
    next_gran := cfg_gran;
    stop_gran := coarser(stop_gran, cfg_gran);
  endif;
  shell_update();
end;

ruleset g: gran_t do
  rule "change granularity"
    !hold & g != cfg_gran
  ==>
  begin
    cfg_gran := g;
  end;
endruleset;

rule "debugger leaves the port alone"
  !hold
==>
begin
  hold := true;
end;

ruleset mode: slave_t do
  startstate "reset"
  begin
    undefine wq;
    undefine rq;
    wn := 0;
    rn := 0;
    aw_up := false;
    w_up := false;
    ar_up := false;
    aw_shown := false;
    w_shown := false;
    ar_shown := false;
    slave := mode;
    aw_hold := false;
    w_hold := false;
    running := true;
    cfg_gran := G_BEAT;
    undefine stop_gran;
    undefine next_gran;
    step := S_NONE;
    undefine pick;
    undefine unit_cmd;
    undefine unit_w;
    undefine read_turn;
    pair_diff := 0;
    w_open := false;
    wr_out := 0;
    rd_out := 0;
    undefine ob_units;
    hold := false;
  end;
endruleset;
