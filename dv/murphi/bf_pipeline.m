-- Agreement registers and jitter-buffer slots, cycle by cycle.

-- SIZES
const
  EPOCHS: 8;                                  -- 2-bit counter and side bit
  HALF_EPOCHS: 4;
  COUNTERS: 4;
  SELF: 1;                                    -- this instance is the left one
  SLOTS: 8;                                   -- jitter buffer, 256 in the design
  TICKS: 16;                                  -- remote tick index, twice the buffer
  FRAME_SLOTS: 2;                             -- 32 in the design
  FRAMES: 8;
  TAPS: 2;                                    -- resampler window, 8 in the design
  MAX_ADVANCE: 2;                             -- read position step per tick
  NONE: 2*EPOCHS;

type
  Epoch: 0..EPOCHS-1;
  Setting: 0..1;
  Slot: 0..SLOTS-1;
  Tick: 0..TICKS-1;
  Frame: 0..FRAMES-1;

  Hold: record
    epoch: Epoch;
    setting: Setting;
  end;

  Agreement: record
    active: Hold;
    has_pending: boolean;
    pending: Hold;
  end;

  PeerFields: record
    fresh: boolean;
    active: Hold;
    has_pending: boolean;
    pending: Hold;
  end;

var
  part: 0..1;                                 -- 0 checks the agreement, 1 the buffer
  agree: Agreement;

  valid: array [Slot] of boolean;
  tag: array [Slot] of Tick;                  -- ghost, remote tick held by the slot
  read_position: Tick;                        -- oldest tick the next pass reads
  pass_step: 0..TAPS;                         -- 0 when no pass runs
  commit_busy: boolean;
  commit_step: 0..2*FRAME_SLOTS-1;
  commit_frame: Frame;
  commit_main: boolean;                       -- main payload passed its checks
  commit_copy: boolean;                       -- packet carries the previous frame

-- EPOCH ARITHMETIC
function newer(a: Epoch; b: Epoch): boolean;
var d: 0..EPOCHS-1;
begin
  d := (a + EPOCHS - b) % EPOCHS;
  return (d > 0 & d < HALF_EPOCHS) | (d = HALF_EPOCHS & a >= HALF_EPOCHS);
end;

function counter(e: Epoch): 0..COUNTERS-1;
begin
  return e / 2;
end;

function owner(e: Epoch): 0..1;
begin
  return e % 2;
end;

function next_epoch(e: Epoch): Epoch;
begin
  return ((counter(e) + 1) % COUNTERS) * 2 + SELF;
end;

-- SEQUENTIAL REFERENCE
-- One event at a time, as the messages model takes them.
procedure ref_apply(var a: Agreement);
begin
  if a.has_pending then
    a.active := a.pending;
    a.has_pending := false;
    undefine a.pending;
  endif;
end;

procedure ref_adopt(var a: Agreement; p: PeerFields);
begin
  if !p.fresh then
    if p.active.epoch = a.active.epoch then
      if p.active.setting != a.active.setting & owner(p.active.epoch) != SELF then
        a.active.setting := p.active.setting;
      endif;
    elsif newer(p.active.epoch, a.active.epoch) &
          (!a.has_pending | newer(p.active.epoch, a.pending.epoch)) then
      a.active := p.active;
      a.has_pending := false;
      undefine a.pending;
    elsif a.has_pending & p.active.epoch = a.pending.epoch then
      if p.active.setting != a.pending.setting & owner(p.active.epoch) != SELF then
        a.pending.setting := p.active.setting;
      endif;
    endif;
  endif;

  if p.has_pending then
    if newer(p.pending.epoch, a.active.epoch) &
       (!a.has_pending | newer(p.pending.epoch, a.pending.epoch)) then
      if a.has_pending & counter(p.pending.epoch) != counter(a.pending.epoch) then
        a.active := a.pending;
      endif;
      a.has_pending := true;
      a.pending := p.pending;
    elsif a.has_pending & p.pending.epoch = a.pending.epoch then
      if p.pending.setting != a.pending.setting & owner(p.pending.epoch) != SELF then
        a.pending.setting := p.pending.setting;
      endif;
    endif;
  endif;
end;

procedure ref_propose(var a: Agreement; setting: Setting; var refused: boolean);
begin
  refused := a.has_pending;
  if !refused then
    a.has_pending := true;
    a.pending.epoch := next_epoch(a.active.epoch);
    a.pending.setting := setting;
  endif;
end;

-- SINGLE-CYCLE UPDATE
-- Every comparison is made against the registers as they stand at the start of
-- the cycle. The apply only decides which of them is used, so the compares do
-- not wait for the apply mux.
procedure cycle_update(apply: boolean; adopt: boolean; p: PeerFields;
                       propose: boolean; setting: Setting;
                       var refused: boolean; var lost: boolean);
var base_active: Hold;
var base_pending: boolean;
var peer_active_newer: boolean;
var peer_active_same: boolean;
var peer_active_is_pending: boolean;
var peer_pending_newer: boolean;
var peer_pending_same: boolean;
var crossing: boolean;
var next: Agreement;
begin
  -- Compares on the start-of-cycle registers
  if apply & agree.has_pending then
    base_active := agree.pending;
    base_pending := false;
  else
    base_active := agree.active;
    base_pending := agree.has_pending;
  endif;

  peer_active_same := p.active.epoch = base_active.epoch;
  peer_active_newer := newer(p.active.epoch, base_active.epoch) &
                       (!base_pending | newer(p.active.epoch, agree.pending.epoch));
  peer_active_is_pending := base_pending & p.active.epoch = agree.pending.epoch;

  next.active := base_active;
  next.has_pending := base_pending;
  if base_pending then
    next.pending := agree.pending;
  else
    undefine next.pending;
  endif;

  -- Peer active
  if adopt & !p.fresh then
    if peer_active_same then
      if p.active.setting != base_active.setting & owner(p.active.epoch) != SELF then
        next.active.setting := p.active.setting;
      endif;
    elsif peer_active_newer then
      next.active := p.active;
      next.has_pending := false;
      undefine next.pending;
    elsif peer_active_is_pending then
      if p.active.setting != agree.pending.setting & owner(p.active.epoch) != SELF then
        next.pending.setting := p.active.setting;
      endif;
    endif;
  endif;

  -- Peer pending, compared with what the peer active left
  lost := false;
  if adopt & p.has_pending then
    peer_pending_newer := newer(p.pending.epoch, next.active.epoch) &
                          (!next.has_pending | newer(p.pending.epoch, next.pending.epoch));
    peer_pending_same := next.has_pending & p.pending.epoch = next.pending.epoch;
    if peer_pending_newer then
      crossing := next.has_pending & counter(p.pending.epoch) = counter(next.pending.epoch);
      if next.has_pending & !crossing then
        next.active := next.pending;
      endif;
      if crossing & owner(next.pending.epoch) = SELF then
        lost := true;
      endif;
      next.has_pending := true;
      next.pending := p.pending;
    elsif peer_pending_same then
      if p.pending.setting != next.pending.setting & owner(p.pending.epoch) != SELF then
        next.pending.setting := p.pending.setting;
      endif;
    endif;
  endif;

  -- PROPOSE sees the pending that adoption left
  refused := false;
  if propose then
    refused := next.has_pending;
    if !refused then
      next.has_pending := true;
      next.pending.epoch := next_epoch(next.active.epoch);
      next.pending.setting := setting;
    endif;
  endif;

  agree := next;
end;

-- JITTER BUFFER
function ahead(t: Tick; base: Tick): boolean;
begin
  return (t + TICKS - base) % TICKS < SLOTS;
end;

function frame_tick(f: Frame; k: 0..FRAME_SLOTS-1): Tick;
begin
  return (f * FRAME_SLOTS + k) % TICKS;
end;

function main_accepted(f: Frame): boolean;
var ok: boolean;
begin
  ok := true;
  for k: 0..FRAME_SLOTS-1 do
    if !ahead(frame_tick(f, k), read_position) then ok := false; endif;
    if valid[frame_tick(f, k) % SLOTS] then ok := false; endif;
  endfor;
  return ok;
end;

-- START
-- The two parts share no register, so each is explored from its own start
-- state and their state counts add rather than multiply.
ruleset start_part: 0..1 do
startstate
begin
  part := start_part;
  agree.active.epoch := 0;
  agree.active.setting := 0;
  agree.has_pending := false;
  undefine agree.pending;
  for s: Slot do
    valid[s] := false;
    undefine tag[s];
  endfor;
  read_position := 0;
  pass_step := 0;
  commit_busy := false;
  commit_step := 0;
  undefine commit_frame;
  commit_main := false;
  commit_copy := false;
end;
endruleset;

-- AGREEMENT CYCLE
-- The agreement registers and the buffer share no state, so their cycles are
-- separate rules. An accepted packet drives both in the same clock cycle.
-- Peer holds are numbered epoch * 2 + setting, and NONE stands for no packet
-- or no pending.
ruleset apply_point: boolean; propose: 0..2; peer_fresh: boolean;
        peer_active: 0..2*EPOCHS; peer_pending: 0..2*EPOCHS do
  rule "agreement cycle"
    part = 0 &
    (!apply_point | agree.has_pending) &
    (peer_active != NONE | (!peer_fresh & peer_pending = NONE)) &
    (peer_pending = NONE | newer(peer_pending / 2, peer_active / 2)) &
    (apply_point | peer_active != NONE | propose != 0)
  ==>
  var p: PeerFields;
  var adopt: boolean;
  var setting: Setting;
  var reference: Agreement;
  var refused: boolean;
  var reference_refused: boolean;
  var lost: boolean;
  begin
    adopt := peer_active != NONE;
    p.fresh := peer_fresh;
    if adopt then
      p.active.epoch := peer_active / 2;
      p.active.setting := peer_active % 2;
    else
      p.active.epoch := 0;
      p.active.setting := 0;
    endif;
    p.has_pending := peer_pending != NONE;
    if p.has_pending then
      p.pending.epoch := peer_pending / 2;
      p.pending.setting := peer_pending % 2;
    else
      undefine p.pending;
    endif;
    setting := (propose = 2) ? 1 : 0;

    reference := agree;
    if apply_point then ref_apply(reference); endif;
    if adopt then ref_adopt(reference, p); endif;
    reference_refused := false;
    if propose != 0 then ref_propose(reference, setting, reference_refused); endif;

    cycle_update(apply_point, adopt, p, propose != 0, setting, refused, lost);
    assert agree = reference "single-cycle update differs from apply, adopt, propose";
    assert refused = reference_refused "PSLVERR differs from the sequential order";
    assert !agree.has_pending | newer(agree.pending.epoch, agree.active.epoch)
      "pending not newer than active";
  end;
endruleset;

-- BUFFER CYCLE
-- The inputs of one cycle: a microphone transfer (tick) with its read position
-- step and an accepted packet's payload.
ruleset tick_request: boolean; advance: 0..MAX_ADVANCE;
        packet: boolean; frame: Frame; copy: boolean do
  rule "buffer cycle"
    part = 1 &
    (advance = 0 | tick_request) &
    (frame = 0 | packet) & (!copy | packet)
  ==>
  var tick: boolean;
  var commit_start: boolean;
  var write: boolean;
  var write_tick: Tick;
  var read_tick: Tick;
  begin
    -- Admission: a tick waits for a running pass, and for a commit unless it is
    -- in its last write.
    tick := tick_request & pass_step = 0 &
            (!commit_busy | commit_step = (commit_copy ? 2*FRAME_SLOTS-1 : FRAME_SLOTS-1));

    -- A commit starts only with no pass running and no tick in the same cycle.
    commit_start := packet & !commit_busy & pass_step = 0 & !tick;
    if commit_start then
      commit_busy := true;
      commit_step := 0;
      commit_frame := frame;
      commit_main := main_accepted(frame);
      commit_copy := copy;
    endif;

    -- Pass read
    if pass_step > 0 then
      read_tick := (read_position + pass_step - 1) % TICKS;
      if valid[read_tick % SLOTS] then
        assert tag[read_tick % SLOTS] = read_tick "invalid slot read as valid";
      endif;
      assert !commit_busy "pass read meets a payload write";
      if pass_step = TAPS then
        pass_step := 0;
      else
        pass_step := pass_step + 1;
      endif;
    endif;

    -- Payload write. The main frame is written whole or not at all, the previous
    -- frame only into slots still invalid and ahead of the read window.
    write := false;
    if commit_busy then
      if commit_step < FRAME_SLOTS then
        write_tick := frame_tick(commit_frame, commit_step);
        write := commit_main;
      else
        write_tick := frame_tick((commit_frame + FRAMES - 1) % FRAMES, commit_step - FRAME_SLOTS);
        write := !valid[write_tick % SLOTS] & ahead(write_tick, read_position);
      endif;
      if write then
        assert !valid[write_tick % SLOTS] "unread slot overwritten";
        assert ahead(write_tick, read_position) "payload written behind the read window";
        valid[write_tick % SLOTS] := true;
        tag[write_tick % SLOTS] := write_tick;
      endif;
      if commit_step = (commit_copy ? 2*FRAME_SLOTS-1 : FRAME_SLOTS-1) then
        commit_busy := false;
        commit_step := 0;
        undefine commit_frame;
        commit_main := false;
        commit_copy := false;
      else
        commit_step := commit_step + 1;
      endif;
    endif;

    -- Slot free. A clear and a set of one slot in one cycle leave it clear.
    if tick then
      for k: 0..MAX_ADVANCE-1 do
        if k < advance then
          valid[(read_position + k) % SLOTS] := false;
        endif;
      endfor;
      read_position := (read_position + advance) % TICKS;
      pass_step := 1;
    endif;

    -- Ghost tags of the invalid slots carry no state
    for s: Slot do
      if !valid[s] then undefine tag[s]; endif;
    endfor;
  end;
endruleset;

-- PROPERTIES
invariant "valid slots hold ticks ahead of the read window"
  forall s: Slot do
    valid[s] -> (ahead(tag[s], read_position) & tag[s] % SLOTS = s)
  end;
