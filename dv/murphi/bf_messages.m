-- Settings agreement between the left and right instances over a lossy link.

-- SIZES
const
  RUN: 0;                                     -- configuration, set by run_models.sh
  COUNTER_BITS: 3;                            -- epoch counter width, 15 in the design
  COUNTERS: 8;                                -- 2^COUNTER_BITS
  EPOCHS: 16;                                 -- counter and side bit
  HALF_EPOCHS: 8;
  FRAMES: 8;                                  -- 3-bit sequence numbers and apply frames
  HALF_FRAMES: 4;
  LEAD: 5;                                    -- frames from PROPOSE to the apply frame
  DUE_WINDOW: 3;                              -- an apply frame up to 2 frames past is due
  LEAD_LIMIT: 2;                              -- counters a side may run ahead of the peer, a quarter
  LINK_DEPTH: 1;                              -- packets in flight each way
  RESET_LIMIT: 1;                             -- resets in one trace
  PROPOSE_LIMIT: 1;                           -- PROPOSE writes of each host in one trace
  RUNNING_EPOCH: 15;                          -- agreed epoch of the running start, next to the wrap
  RESET_SHIFT: 4;                             -- frame count jump at a reset, when there is one
  BASE: RUN < 12 ? RUN : (RUN < 14 ? 3 : (RUN < 16 ? 7 : 8));  -- RUN 12 to 17 split RUN 3, 7 and 8
  RUNNING_START: BASE < 3;                    -- both sides agreed, else both out of reset
  RESET_SIDE: BASE < 3 ? BASE : (BASE < 11 ? (BASE - 3) / 4 : 2);  -- side that may reset, 2 for none
  RESET_JUMP: BASE < 3 | BASE = 11 ? 2 : ((BASE - 3) / 2) % 2;    -- 0 lined up, 1 jump, 2 either
  FIRST_PROPOSER: BASE < 3 | BASE = 11 ? 2 : (BASE - 3) % 2;      -- the other host proposes only after it, 2 for either
  RESET_AFTER: RUN = 3 | RUN = 7 | RUN = 8 ? 0 : (RUN < 12 ? 3 : (RUN - 12) % 2 + 1);  -- PROPOSE writes before the reset, 3 for any
  RIGHT: 0;
  LEFT: 1;

type
  Side: 0..1;
  Epoch: 0..EPOCHS-1;
  Frame: 0..FRAMES-1;
  Setting: 0..1;
  Slot: 0..LINK_DEPTH-1;

  Hold: record
    epoch: Epoch;
    setting: Setting;
  end;

  Pending: record
    epoch: Epoch;
    setting: Setting;
    apply_frame: Frame;                       -- in the owner's frames
  end;

  Agreement: record
    active: Hold;
    has_pending: boolean;
    pending: Pending;
    fresh: boolean;                           -- active is still the reset value
    newest: boolean;                          -- newest packet taken is in the peer's TX table
    echo: boolean;                            -- so was the newest before it
    confirmed: boolean;                       -- took a packet that echoes this side's current life
    held: boolean;                            -- PROPOSE waiting for confirmation
    held_setting: Setting;
    peer_counter: 0..COUNTERS-1;              -- newest counter the peer last reported
    synced: boolean;                          -- offset to the peer known
    offset: Frame;                            -- peer frame minus own frame
    last_sequence: Frame;
    nonfresh_seen: boolean;
    suspect: boolean;                         -- one restart packet dropped
  end;

  Packet: record
    sequence: Frame;                          -- in the sender's frames
    fresh: boolean;
    echo: boolean;                            -- echoes a packet the receiver sent since its reset
    active: Hold;
    has_pending: boolean;
    pending: Pending;
    after_event: boolean;                     -- ghost, sent with no pending after the last proposal or reset
    recorded: boolean;                        -- still in the sender's TX table
  end;

  Link: record
    count: 0..LINK_DEPTH;
    packets: array [Slot] of Packet;
  end;

var
  sides: array [Side] of Agreement;
  links: array [Side] of Link;                -- indexed by the receiving side
  passed: array [Side] of boolean;            -- ghost, a packet sent after the last event was taken
  blind: array [Epoch] of boolean;            -- ghost, epoch last issued without hearing the peer
  peer_reset: array [Side] of boolean;        -- ghost, the peer reset since this side synced
  heard: array [Side] of boolean;             -- ghost, took a peer packet since the last reset
  resets: 0..RESET_LIMIT;
  proposals: array [Side] of 0..PROPOSE_LIMIT;
  clean: boolean;                             -- ghost, no packet lost and no reset since the start

-- EPOCH ARITHMETIC
function newer(a: Epoch; b: Epoch): boolean;
var d: 0..EPOCHS-1;
begin
  d := (a + EPOCHS - b) % EPOCHS;
  return (d > 0 & d < HALF_EPOCHS) | (d = HALF_EPOCHS & a >= HALF_EPOCHS);
end;

function owner(e: Epoch): Side;
begin
  return e % 2;
end;

function counter(e: Epoch): 0..COUNTERS-1;
begin
  return e / 2;
end;

function newer_than_all(s: Side; e: Epoch): boolean;
begin
  return newer(e, sides[s].active.epoch) &
         (!sides[s].has_pending | newer(e, sides[s].pending.epoch));
end;

-- Counters by which this side's next proposal would lead what the peer reported.
function ahead_of_peer(s: Side): 0..COUNTERS-1;
begin
  return (counter(sides[s].active.epoch) + COUNTERS - sides[s].peer_counter) % COUNTERS;
end;

function newest(s: Side): Epoch;
begin
  if sides[s].has_pending then
    return sides[s].pending.epoch;
  endif;
  return sides[s].active.epoch;
end;

-- FRAME ARITHMETIC
function frame_add(a: Frame; b: 0..FRAMES): Frame;
begin
  return (a + b) % FRAMES;
end;

function frame_sub(a: Frame; b: Frame): Frame;
begin
  return (a + FRAMES - b) % FRAMES;
end;

-- Frame of the pending's owner, seen from side s.
function owner_frame(s: Side): Frame;
begin
  if owner(sides[s].pending.epoch) = s then
    return 0;
  endif;
  return sides[s].offset;
end;

function pending_due(s: Side): boolean;
begin
  if owner(sides[s].pending.epoch) != s & !sides[s].synced then
    return true;
  endif;
  return frame_sub(owner_frame(s), sides[s].pending.apply_frame) < DUE_WINDOW;
end;

-- Every side's own frame is kept at zero, so all frame values are relative and a
-- tick moves the frames of side s back by one.
procedure rebase(s: Side; k: Frame);
begin
  for r: Side do
    if sides[r].has_pending then
      if owner(sides[r].pending.epoch) = s then
        sides[r].pending.apply_frame := frame_sub(sides[r].pending.apply_frame, k);
      endif;
    endif;
    for i: Slot do
      if i < links[r].count then
        if links[r].packets[i].has_pending then
          if owner(links[r].packets[i].pending.epoch) = s then
            links[r].packets[i].pending.apply_frame :=
              frame_sub(links[r].packets[i].pending.apply_frame, k);
          endif;
        endif;
      endif;
    endfor;
  endfor;

  for i: Slot do
    if i < links[1 - s].count then
      links[1 - s].packets[i].sequence := frame_sub(links[1 - s].packets[i].sequence, k);
    endif;
  endfor;

  if sides[1 - s].synced then
    sides[1 - s].last_sequence := frame_sub(sides[1 - s].last_sequence, k);
    sides[1 - s].offset := frame_sub(sides[1 - s].offset, k);
  endif;
  if sides[s].synced then
    sides[s].offset := frame_add(sides[s].offset, k);
  endif;
end;

-- Nothing that the peer holds or sends can confirm side s any more.
procedure clear_echoes(s: Side);
begin
  sides[1 - s].newest := false;
  sides[1 - s].echo := false;
  for i: Slot do
    if i < links[s].count then
      links[s].packets[i].echo := false;
    endif;
  endfor;
end;

-- Forget what nothing reads any more, so that such states are not told apart.
-- Once a side has made its last PROPOSE and holds none, nothing reads its
-- confirmation or peer counter, and while a side is confirmed nothing reads the
-- echo flags that point at it. A side stays confirmed until its own reset, which clears those flags.
procedure tidy();
var used: boolean;
begin
  for s: Side do
    if proposals[s] = PROPOSE_LIMIT & !sides[s].held then
      sides[s].confirmed := true;
      sides[s].peer_counter := 0;
    endif;
    if sides[s].confirmed then
      clear_echoes(s);
      for i: Slot do
        if i < links[1 - s].count then
          links[1 - s].packets[i].recorded := true;
        endif;
      endfor;
    endif;
  endfor;

  for e: Epoch do
    if blind[e] then
      used := false;
      for s: Side do
        if sides[s].active.epoch = e then used := true; endif;
        if sides[s].has_pending then
          if sides[s].pending.epoch = e then used := true; endif;
        endif;
        for i: Slot do
          if i < links[s].count then
            if links[s].packets[i].active.epoch = e then used := true; endif;
            if links[s].packets[i].has_pending then
              if links[s].packets[i].pending.epoch = e then used := true; endif;
            endif;
          endif;
        endfor;
      endfor;
      if !used then blind[e] := false; endif;
    endif;
  endfor;
  if !clean then
    heard[RIGHT] := false;
    heard[LEFT] := false;
  endif;
end;

-- GHOST EVENTS
procedure new_event();
begin
  for r: Side do
    passed[r] := false;
    for i: Slot do
      if i < links[r].count then
        links[r].packets[i].after_event := false;
      endif;
    endfor;
  endfor;
end;

-- STATE UPDATES
-- Serial order is not transitive, so each step is checked on its own.
procedure step_forward(s: Side; e: Epoch);
begin
  if !sides[s].fresh then
    assert newer(e, newest(s)) "epoch went back";
  endif;
end;

procedure clear_pending(s: Side);
begin
  sides[s].has_pending := false;
  undefine sides[s].pending;
end;

procedure apply_pending(s: Side);
begin
  assert newer(sides[s].pending.epoch, sides[s].active.epoch) "apply goes back";
  sides[s].active.epoch := sides[s].pending.epoch;
  sides[s].active.setting := sides[s].pending.setting;
  sides[s].fresh := false;
  clear_pending(s);
end;

procedure issue(s: Side; setting: Setting; is_blind: boolean);
var e: Epoch;
begin
  e := ((counter(sides[s].active.epoch) + 1) % COUNTERS) * 2 + s;
  assert newer(e, sides[s].active.epoch) "proposal epoch not newer";
  sides[s].has_pending := true;
  sides[s].pending.epoch := e;
  sides[s].pending.setting := setting;
  sides[s].pending.apply_frame := LEAD;
  blind[e] := is_blind;
  new_event();
end;

procedure release_held(s: Side; is_blind: boolean);
begin
  if !sides[s].has_pending then
    issue(s, sides[s].held_setting, is_blind);
  endif;
  sides[s].held := false;
  undefine sides[s].held_setting;
end;

-- AGREEMENT FIELDS OF AN ACCEPTED PACKET
procedure adopt(s: Side; p: Packet);
begin
  -- Active
  if !p.fresh then
    if sides[s].fresh then
      sides[s].active := p.active;
      sides[s].fresh := false;
      if sides[s].has_pending then
        if !newer(sides[s].pending.epoch, sides[s].active.epoch) then
          clear_pending(s);
        endif;
      endif;
    endif;

    if p.active.epoch = sides[s].active.epoch then
      if p.active.setting != sides[s].active.setting & owner(p.active.epoch) != s then
        assert blind[p.active.epoch] "epoch reused with other settings";
        sides[s].active.setting := p.active.setting;
      endif;
    elsif newer_than_all(s, p.active.epoch) then
      step_forward(s, p.active.epoch);
      sides[s].active := p.active;
      clear_pending(s);
    elsif sides[s].has_pending & p.active.epoch = sides[s].pending.epoch then
      if p.active.setting != sides[s].pending.setting & owner(p.active.epoch) != s then
        assert blind[p.active.epoch] "epoch reused with other settings";
        sides[s].pending.setting := p.active.setting;
      endif;
    endif;
  endif;

  -- Pending
  if p.has_pending then
    if newer_than_all(s, p.pending.epoch) then
      -- A higher counter applies the held pending first, a crossing replaces it.
      step_forward(s, p.pending.epoch);
      if sides[s].has_pending &
         counter(p.pending.epoch) != counter(sides[s].pending.epoch) then
        apply_pending(s);
      endif;
      sides[s].has_pending := true;
      sides[s].pending := p.pending;
    elsif sides[s].has_pending & p.pending.epoch = sides[s].pending.epoch then
      if p.pending.setting != sides[s].pending.setting & owner(p.pending.epoch) != s then
        assert blind[p.pending.epoch] "epoch reused with other settings";
        sides[s].pending.setting := p.pending.setting;
      endif;
    endif;
  endif;


  -- Only a packet sent after the peer heard this side's current life proves that
  -- the peer holds nothing newer of this side's earlier life.
  if !p.fresh then
    if p.has_pending then
      sides[s].peer_counter := counter(p.pending.epoch);
    else
      sides[s].peer_counter := counter(p.active.epoch);
    endif;
  endif;
  if p.echo then
    sides[s].confirmed := true;
    if sides[s].held then
      release_held(s, false);
    endif;
  endif;
end;

-- RECEIVE
-- A header echoes the packet that was newest before the newest, so the peer is
-- echoed from the second newer packet that its TX table still holds.
procedure take_newer(s: Side; p: Packet);
begin
  sides[s].echo := sides[s].newest;
  sides[s].newest := p.recorded;
end;

procedure receive(s: Side; p: Packet);
var expected: Frame;
var in_window: boolean;
var last_in_window: boolean;
var is_newer: boolean;
var restart: boolean;
begin
  if p.has_pending & !newer(p.pending.epoch, p.active.epoch) then
    error "packet pending not newer than its active";
  endif;

  if !sides[s].synced then
    sides[s].synced := true;
    sides[s].offset := 0;
    sides[s].last_sequence := p.sequence;
    sides[s].nonfresh_seen := !p.fresh;
    sides[s].suspect := false;
    peer_reset[s] := false;
    heard[s] := true;
    take_newer(s, p);
    if p.after_event then passed[s] := true; endif;
    adopt(s, p);
    return;
  endif;

  expected := sides[s].offset;
  in_window := p.sequence = frame_sub(expected, 1) | p.sequence = frame_sub(expected, 2);
  last_in_window := sides[s].last_sequence = frame_sub(expected, 1) |
                    sides[s].last_sequence = frame_sub(expected, 2);
  is_newer := !last_in_window |
              (p.sequence = frame_sub(expected, 1) & sides[s].last_sequence = frame_sub(expected, 2));

  -- A fresh packet overtaken by a later one is reordered, not a restart.
  restart := !in_window | (p.fresh & sides[s].nonfresh_seen & is_newer);

  if restart then
    assert peer_reset[s] "fade or reorder taken for a restart";
    if sides[s].suspect then
      sides[s].synced := false;
      undefine sides[s].offset;
      undefine sides[s].last_sequence;
      sides[s].nonfresh_seen := false;
      sides[s].suspect := false;
      sides[s].newest := false;
      sides[s].echo := false;

      -- LOST clears the TX table, so no echo of an earlier packet matches.
      clear_echoes(s);
      for i: Slot do
        if i < links[1 - s].count then
          links[1 - s].packets[i].recorded := false;
        endif;
      endfor;
    else
      sides[s].suspect := true;
    endif;
    return;
  endif;

  sides[s].suspect := false;
  if is_newer then
    sides[s].last_sequence := p.sequence;
    if !p.fresh then sides[s].nonfresh_seen := true; endif;
    heard[s] := true;
    take_newer(s, p);
    if p.after_event then passed[s] := true; endif;
    adopt(s, p);
  endif;
end;

-- LINK
procedure remove_packet(r: Side; i: Slot);
begin
  if i = 0 & links[r].count = 2 then
    links[r].packets[0] := links[r].packets[1];
  endif;
  links[r].count := links[r].count - 1;
  undefine links[r].packets[links[r].count];
end;

procedure send(s: Side);
var r: Side;
var p: Packet;
begin
  r := 1 - s;
  if links[r].count < LINK_DEPTH then
    p.sequence := 0;
    p.fresh := sides[s].fresh;
    p.echo := sides[s].echo;
    p.active := sides[s].active;
    p.has_pending := sides[s].has_pending;
    if sides[s].has_pending then
      p.pending := sides[s].pending;
    else
      undefine p.pending;
    endif;
    p.after_event := !sides[s].has_pending;
    p.recorded := true;
    links[r].packets[links[r].count] := p;
    links[r].count := links[r].count + 1;
  else
    clean := false;
  endif;
end;

procedure reset_side(s: Side);
begin
  sides[s].active.epoch := 0;
  sides[s].active.setting := 0;
  sides[s].has_pending := false;
  undefine sides[s].pending;
  sides[s].fresh := true;
  sides[s].newest := false;
  sides[s].echo := false;
  sides[s].confirmed := false;
  sides[s].held := false;
  undefine sides[s].held_setting;
  sides[s].peer_counter := 0;
  sides[s].synced := false;
  undefine sides[s].offset;
  undefine sides[s].last_sequence;
  sides[s].nonfresh_seen := false;
  sides[s].suspect := false;
end;

-- START
-- Either both sides come out of reset, or the link runs and both sides agree
-- on an epoch next to the wrap.
startstate
var running: boolean;
begin
  running := RUNNING_START;
  for s: Side do
    reset_side(s);
    if running then
      sides[s].active.epoch := RUNNING_EPOCH;
      sides[s].fresh := false;
      sides[s].newest := true;
      sides[s].echo := true;
      sides[s].confirmed := true;
      sides[s].synced := true;
      sides[s].offset := 0;
      sides[s].last_sequence := FRAMES - 1;
      sides[s].nonfresh_seen := true;
      sides[s].peer_counter := counter(RUNNING_EPOCH);
    endif;
    links[s].count := 0;
    undefine links[s].packets;
    passed[s] := false;
    peer_reset[s] := false;
    heard[s] := running;
  endfor;
  for e: Epoch do
    blind[e] := false;
  endfor;
  clean := true;
  resets := 0;
  for s: Side do
    proposals[s] := 0;
  endfor;
  tidy();
end;

-- FRAME TICK
rule "tick"
  true
==>
begin
  for r: Side do
    for k: Slot do
      -- A packet two frames old is lost. Walk down so that removal skips none.
      if LINK_DEPTH - 1 - k < links[r].count then
        if links[r].packets[LINK_DEPTH - 1 - k].sequence = FRAMES - 2 then
          remove_packet(r, LINK_DEPTH - 1 - k);
          clean := false;
        endif;
      endif;
    endfor;
  endfor;

  for s: Side do
    send(s);
  endfor;
  for s: Side do
    rebase(s, 1);
  endfor;

  for s: Side do
    if sides[s].has_pending then
      if pending_due(s) then
        apply_pending(s);
      endif;
    endif;
  endfor;

  if clean & heard[RIGHT] & heard[LEFT] & sides[RIGHT].synced & sides[LEFT].synced then
    assert sides[RIGHT].active = sides[LEFT].active "ears switched on different frames without loss";
  endif;
  tidy();
end;

-- LINK FAULTS AND DELIVERY
ruleset r: Side; i: Slot do
  rule "deliver"
    i < links[r].count
  ==>
  var p: Packet;
  begin
    p := links[r].packets[i];
    remove_packet(r, i);
    receive(r, p);
    tidy();
  end;

  rule "drop"
    i < links[r].count
  ==>
  begin
    remove_packet(r, i);
    clean := false;
    tidy();
  end;

  rule "duplicate"
    i < links[r].count & links[r].count < LINK_DEPTH
  ==>
  begin
    links[r].packets[links[r].count] := links[r].packets[i];
    links[r].count := links[r].count + 1;
  end;
endruleset;

-- HOST
ruleset s: Side; setting: Setting do
  rule "propose"
    !sides[s].has_pending & !sides[s].held & ahead_of_peer(s) < LEAD_LIMIT &
    proposals[s] < PROPOSE_LIMIT &
    (FIRST_PROPOSER = 2 | s = FIRST_PROPOSER | proposals[1 - s] > 0)
  ==>
  begin
    proposals[s] := proposals[s] + 1;
    if !sides[s].confirmed then
      sides[s].held := true;
      sides[s].held_setting := setting;
    else
      issue(s, setting, false);
    endif;
    tidy();
  end;
endruleset;

ruleset s: Side do
  -- LINK_TIMEOUT frames without a peer packet release a held PROPOSE.
  rule "timeout releases held propose"
    sides[s].held & links[s].count = 0
  ==>
  begin
    release_held(s, true);
    tidy();
  end;

endruleset;

-- Packets in flight from a side are lost with its reset. The new frame count
-- either lines up with the old one or jumps by half the sequence space.
ruleset s: Side; jump: boolean do
  rule "reset"
    resets < RESET_LIMIT & s = RESET_SIDE & (RESET_JUMP = 2 | jump = (RESET_JUMP = 1)) &
    (RESET_AFTER = 3 | proposals[RIGHT] + proposals[LEFT] = RESET_AFTER)
  ==>
  begin
    resets := resets + 1;
    reset_side(s);
    clear_echoes(s);
    links[1 - s].count := 0;
    undefine links[1 - s].packets;
    peer_reset[1 - s] := true;
    heard[RIGHT] := false;
    heard[LEFT] := false;
    rebase(s, jump ? RESET_SHIFT : 0);
    clean := false;
    new_event();
    tidy();
  end;
endruleset;

-- PROPERTIES
-- tidy() relies on this when it forgets echo flags.
invariant "held only while unconfirmed"
  forall s: Side do
    sides[s].held -> !sides[s].confirmed
  end;

invariant "pending newer than active"
  forall s: Side do
    sides[s].has_pending -> newer(sides[s].pending.epoch, sides[s].active.epoch)
  end;

function consistent(e: Epoch; st: Setting; s: Side): boolean;
begin
  if blind[e] then
    return true;
  endif;
  if !sides[s].fresh & sides[s].active.epoch = e & sides[s].active.setting != st then
    return false;
  endif;
  if sides[s].has_pending then
    if sides[s].pending.epoch = e & sides[s].pending.setting != st then
      return false;
    endif;
  endif;
  return true;
end;

invariant "one setting per epoch"
  forall a: Side do forall b: Side do
    (!sides[a].fresh -> consistent(sides[a].active.epoch, sides[a].active.setting, b)) &
    (sides[a].has_pending -> consistent(sides[a].pending.epoch, sides[a].pending.setting, b))
  end end;

-- A blind epoch can stand half the space from the peer's, where one packet
-- each way is not enough, so this holds only with no blind epoch held.
invariant "ears agree after a packet each way"
  (passed[RIGHT] & passed[LEFT] &
   !sides[RIGHT].has_pending & !sides[LEFT].has_pending &
   !sides[RIGHT].held & !sides[LEFT].held &
   !blind[sides[RIGHT].active.epoch] & !blind[sides[LEFT].active.epoch])
  -> sides[RIGHT].active = sides[LEFT].active;
