-- Agreement registers, one clock cycle against the sequential order.

-- SIZES
const
  EPOCHS: 8;                                  -- 2-bit counter and side bit
  HALF_EPOCHS: 4;
  COUNTERS: 4;
  SELF: 1;                                    -- this instance is the left one
  NONE: 2*EPOCHS;

type
  Epoch: 0..EPOCHS-1;
  Setting: 0..1;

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
  agree: Agreement;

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

-- START
startstate
begin
  agree.active.epoch := 0;
  agree.active.setting := 0;
  agree.has_pending := false;
  undefine agree.pending;
end;

-- AGREEMENT CYCLE
-- Peer holds are numbered epoch * 2 + setting, and NONE stands for no packet
-- or no pending.
ruleset apply_point: boolean; propose: 0..2; peer_fresh: boolean;
        peer_active: 0..2*EPOCHS; peer_pending: 0..2*EPOCHS do
  rule "agreement cycle"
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
