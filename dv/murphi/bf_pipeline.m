-- Pass schedule of one instance, cycle by cycle.

-- SIZES
const
  RUN: 0;                                     -- configuration, set by run_models.sh
  PAYLOAD: RUN = 1;                           -- packets carry a frame for the jitter buffer
  AGREEMENT: !PAYLOAD;                        -- packets carry agreement fields
  START_CONFIRMED: RUN = 2 | RUN = 3;         -- else PROPOSE writes stop once confirmed
  HOST_SETTING: RUN = 1 ? 2 : (RUN = 0 | RUN = 2 ? 0 : 1);  -- setting the host writes, 2 for either
  REFUSALS: RUN != 4;                         -- PROPOSE writes that get PSLVERR
  EPOCHS: 4;                                  -- 1-bit counter and side bit
  HALF_EPOCHS: 2;
  COUNTERS: 2;
  SELF: 1;                                    -- this instance is the left one
  SLOTS: 4;                                   -- jitter buffer, 256 in the design
  TICKS: 8;                                   -- remote tick index, twice the buffer
  FRAME_SLOTS: 2;                             -- 32 in the design
  FRAMES: 4;
  TAPS: 2;                                    -- resampler window, 8 in the design
  MAX_ADVANCE: 2;                             -- window base step per tick
  STAGES: 2;                                  -- RX staging buffers
  TICK_INPUTS: AGREEMENT ? 5 : 2;             -- none, or a transfer with apply and expiry
  ANSWERS: PAYLOAD ? MAX_ADVANCE + 2 : 2;     -- none, or done with the window step
  CONTENTS: AGREEMENT ? 2 * (EPOCHS + 1) : FRAMES * 2;
  WRITE_CYCLES: PAYLOAD ? FRAME_SLOTS : 1;    -- commit cycles of a frame
  READ_CYCLES: PAYLOAD ? TAPS : 1;            -- datapath read cycles

type
  Epoch: 0..EPOCHS-1;
  Setting: 0..1;
  Slot: 0..SLOTS-1;
  Tick: 0..TICKS-1;
  Frame: 0..FRAMES-1;
  Stage: 0..STAGES-1;
  Advance: 0..MAX_ADVANCE;

  Phase: enum { Idle, Step, Packets, Check, Agree, Read };
  RxStep: enum { RxIdle, RxClassify, RxAdopt, RxMain, RxCopy };

  Hold: record
    epoch: Epoch;
    setting: Setting;
  end;

  Agreement: record
    active: Hold;
    has_pending: boolean;
    pending: Hold;
    confirmed: boolean;
    held: boolean;                            -- PROPOSE waiting for confirmation
    held_setting: Setting;
    lost: boolean;                            -- PROPOSAL_LOST
  end;

  Packet: record
    frame: Frame;
    copy: boolean;                            -- carries the frame before as well
    has_pending: boolean;
    pending: Hold;
    confirms: boolean;                        -- echoes a packet sent since this side's reset
  end;

  Staged: record
    full: boolean;
    eligible: boolean;                        -- last word taken before the transfer of the running pass
    packet: Packet;
    committed: boolean;                       -- ghost, processed since it was taken
    earlier: boolean;                         -- ghost, taken before the other buffer's packet
  end;

var
  -- Pass sequencer
  phase: Phase;
  read_tap: 0..TAPS-1;
  tick_apply: boolean;                        -- apply point due in this tick
  tick_timeout: boolean;                      -- LINK_TIMEOUT frame start in this tick

  -- RX
  stage: array [Stage] of Staged;
  oldest: Stage;                              -- buffer holding the earlier packet
  rx_step: RxStep;
  rx_buffer: Stage;
  commit_slot: 0..FRAME_SLOTS-1;
  commit_main: boolean;                       -- main frame lies wholly in the write window

  -- Jitter buffer
  window: Tick;                               -- W, the window base
  valid: array [Slot] of boolean;
  tag: array [Slot] of Tick;                  -- ghost, remote tick held by the slot
  read: array [Slot] of boolean;              -- ghost, read by the running pass

  -- Agreement and APB
  agree: Agreement;
  propose_wait: boolean;                      -- PROPOSE write with PREADY low
  propose_setting: Setting;
  reference: Agreement;                       -- ghost, the sequential order
  reference_refused: boolean;                 -- ghost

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

-- AGREEMENT RULES
procedure issue(var a: Agreement; setting: Setting);
begin
  a.has_pending := true;
  a.pending.epoch := ((counter(a.active.epoch) + 1) % COUNTERS) * 2 + SELF;
  a.pending.setting := setting;
end;

procedure clear_pending(var a: Agreement);
begin
  a.has_pending := false;
  undefine a.pending;
end;

procedure adopt(var a: Agreement; p: Packet);
begin
  -- Peer pending
  if p.has_pending then
    if newer(p.pending.epoch, a.active.epoch) &
       (!a.has_pending | newer(p.pending.epoch, a.pending.epoch)) then
      if a.has_pending & counter(p.pending.epoch) != counter(a.pending.epoch) then
        a.active := a.pending;
      elsif a.has_pending & owner(a.pending.epoch) = SELF then
        a.lost := true;
      endif;
      a.has_pending := true;
      a.pending := p.pending;
    elsif a.has_pending & p.pending.epoch = a.pending.epoch then
      if p.pending.setting != a.pending.setting & owner(p.pending.epoch) != SELF then
        a.pending.setting := p.pending.setting;
      endif;
    endif;
  endif;

  -- Confirmation releases a held PROPOSE
  if p.confirms then
    a.confirmed := true;
    if a.held then
      if a.has_pending then
        a.lost := true;
      else
        issue(a, a.held_setting);
      endif;
      a.held := false;
      undefine a.held_setting;
    endif;
  endif;
end;

procedure agree_tick(var a: Agreement; timeout: boolean; apply: boolean);
begin
  if a.held & timeout then
    if !a.has_pending then
      issue(a, a.held_setting);
    endif;
    a.held := false;
    undefine a.held_setting;
  endif;
  if a.has_pending & apply then
    a.active := a.pending;
    clear_pending(a);
  endif;
end;

procedure propose(var a: Agreement; setting: Setting; var refused: boolean);
begin
  refused := a.has_pending | a.held;
  if !refused then
    if a.confirmed then
      issue(a, setting);
    else
      a.held := true;
      a.held_setting := setting;
    endif;
  endif;
end;

-- JITTER BUFFER
function in_window(t: Tick): boolean;
begin
  return (t + TICKS - window) % TICKS < SLOTS;
end;

function frame_tick(f: Frame; k: 0..FRAME_SLOTS-1): Tick;
begin
  return (f * FRAME_SLOTS + k) % TICKS;
end;

procedure write_slot(t: Tick);
begin
  assert !valid[t % SLOTS] "valid slot overwritten";
  assert !read[t % SLOTS] "slot written after the pass read it";
  valid[t % SLOTS] := true;
  tag[t % SLOTS] := t;
end;

-- PACKET CONTENTS
-- An agreement packet is numbered by the peer pending (none last), whose
-- settings word is the reset value, and the echo. A payload packet is numbered
-- by frame and copy.
function decode(n: 0..CONTENTS-1): Packet;
var p: Packet;
var code: 0..EPOCHS;
begin
  p.frame := 0;
  p.copy := false;
  p.has_pending := false;
  undefine p.pending;
  p.confirms := false;
  if PAYLOAD then
    p.frame := n / 2;
    p.copy := n % 2 = 1;
  else
    p.confirms := n % 2 = 1;
    code := n / 2;
    if code < EPOCHS then
      p.has_pending := true;
      p.pending.epoch := code;
      p.pending.setting := 0;
    endif;
  endif;
  return p;
end;

-- START
startstate
begin
  phase := Idle;
  read_tap := 0;
  tick_apply := false;
  tick_timeout := false;
  for b: Stage do
    stage[b].full := false;
    stage[b].eligible := false;
    undefine stage[b].packet;
    stage[b].committed := false;
    stage[b].earlier := false;
  endfor;
  oldest := 0;
  rx_step := RxIdle;
  rx_buffer := 0;
  commit_slot := 0;
  commit_main := false;
  window := 0;
  for s: Slot do
    valid[s] := false;
    undefine tag[s];
    read[s] := false;
  endfor;
  agree.active.epoch := 0;
  agree.active.setting := 0;
  agree.has_pending := false;
  undefine agree.pending;
  agree.confirmed := START_CONFIRMED;
  agree.held := false;
  undefine agree.held_setting;
  agree.lost := false;
  propose_wait := false;
  undefine propose_setting;
  reference := agree;
  reference_refused := false;
end;

-- CLOCK CYCLE
-- The inputs of one cycle are the ruleset parameters: a microphone transfer with
-- the facts of its tick, the answer of the sync or agreement unit with the window
-- step, the last word of an RX packet, and a PROPOSE write.
ruleset tick: 0..TICK_INPUTS-1; answer: 0..ANSWERS-1; arrival: 0..CONTENTS; host: 0..2 do
  rule "cycle"
    (answer = 0 | phase = Step | phase = Agree) &
    (answer <= 1 | phase = Step) &
    (tick = 0 | (phase = Idle & !propose_wait)) &
    (arrival = CONTENTS | !stage[0].full | !stage[1].full) &
    (host = 0 | !propose_wait) &
    (host = 0 | HOST_SETTING = 2 | host - 1 = HOST_SETTING) &
    (host = 0 | START_CONFIRMED | !agree.confirmed | !reference.confirmed) &
    (host = 0 | REFUSALS | !(reference.has_pending | reference.held))
  ==>
  var mic: boolean;
  var due: boolean;
  var expiry: boolean;
  var done: boolean;
  var advance: Advance;
  var arrive: boolean;
  var write: boolean;
  var setting: Setting;
  var waiting: boolean;
  var start: boolean;
  var ready: boolean;
  var land: Stage;
  var p: Packet;
  var t: Tick;
  var refused: boolean;
  var next_phase: Phase;
  begin
    mic := tick != 0;
    due := tick = 2 | tick = 4;
    expiry := tick >= 3;
    done := answer != 0;
    advance := (answer = 0) ? 0 : answer - 1;
    arrive := arrival != CONTENTS;
    write := host != 0;
    setting := (host = 2) ? 1 : 0;
    waiting := propose_wait;

    -- Start-of-cycle handshakes
    start := mic & phase = Idle & !propose_wait;
    ready := !stage[0].full | !stage[1].full;
    land := stage[0].full ? 1 : 0;
    next_phase := phase;

    -- PROPOSE served between passes
    if propose_wait & phase = Idle then
      if AGREEMENT then
        propose(agree, propose_setting, refused);
        assert refused = reference_refused "PSLVERR differs from the sequential order";
      endif;
      propose_wait := false;
      undefine propose_setting;
    endif;

    -- PASS SEQUENCER
    switch phase
    case Idle:
      if start then
        for b: Stage do
          stage[b].eligible := stage[b].full;
        endfor;
        for s: Slot do
          read[s] := false;
        endfor;
        tick_apply := due;
        tick_timeout := expiry;
        next_phase := Step;

        -- The sequential order takes the whole pass at its transfer.
        if AGREEMENT then
          for k: Stage do
            for b: Stage do
              if stage[b].full & (k = 0) = (stage[b].earlier | !stage[1 - b].full) then
                adopt(reference, stage[b].packet);
              endif;
            endfor;
          endfor;
          agree_tick(reference, expiry, due);
        endif;
      endif;

    case Step:
      -- step_req is raised on entry, and the window moves with step_done.
      if done then
        for k: Advance do
          if k < advance then
            valid[(window + k) % SLOTS] := false;
          endif;
        endfor;
        window := (window + advance) % TICKS;
        next_phase := Packets;
      endif;

    case Packets:
      switch rx_step
      case RxIdle:
        if stage[oldest].eligible then
          rx_buffer := oldest;
          rx_step := RxClassify;
        elsif stage[1 - oldest].eligible then
          rx_buffer := 1 - oldest;
          rx_step := RxClassify;
        else
          next_phase := Check;
        endif;

      case RxClassify:
        assert !stage[rx_buffer].committed "payload committed twice";
        rx_step := RxAdopt;

      case RxAdopt:
        if AGREEMENT then
          adopt(agree, stage[rx_buffer].packet);
        endif;
        commit_main := PAYLOAD;
        for k: 0..FRAME_SLOTS-1 do
          if !in_window(frame_tick(stage[rx_buffer].packet.frame, k)) then
            commit_main := false;
          endif;
        endfor;
        commit_slot := 0;
        rx_step := RxMain;

      case RxMain:
        t := frame_tick(stage[rx_buffer].packet.frame, commit_slot);
        if PAYLOAD & commit_main & !valid[t % SLOTS] then
          write_slot(t);
        endif;
        if commit_slot < WRITE_CYCLES - 1 then
          commit_slot := commit_slot + 1;
        elsif stage[rx_buffer].packet.copy then
          commit_slot := 0;
          rx_step := RxCopy;
        else
          rx_step := RxIdle;
        endif;

      case RxCopy:
        t := frame_tick((stage[rx_buffer].packet.frame + FRAMES - 1) % FRAMES, commit_slot);
        if in_window(t) & !valid[t % SLOTS] then
          write_slot(t);
        endif;
        if commit_slot < WRITE_CYCLES - 1 then
          commit_slot := commit_slot + 1;
        else
          rx_step := RxIdle;
        endif;
      endswitch;

      -- Release the buffer with its last commit cycle
      if rx_step = RxIdle & next_phase = Packets then
        stage[rx_buffer].committed := true;
        stage[rx_buffer].full := false;
        stage[rx_buffer].eligible := false;
        stage[1 - rx_buffer].earlier := false;
        oldest := 1 - rx_buffer;
        commit_slot := 0;
        commit_main := false;
      endif;

    case Check:
      -- Silence count and LINK_TIMEOUT
      for b: Stage do
        assert !stage[b].eligible "staged packet left for a later pass";
      endfor;
      next_phase := Agree;

    case Agree:
      -- tick_req is raised on entry: release of a held PROPOSE, then the apply point.
      if done then
        if AGREEMENT then
          agree_tick(agree, tick_timeout, tick_apply);
        endif;
        tick_apply := false;
        tick_timeout := false;
        read_tap := 0;
        next_phase := Read;
      endif;

    case Read:
      t := (window + read_tap) % TICKS;
      if valid[t % SLOTS] then
        assert tag[t % SLOTS] = t "invalid slot read as valid";
      endif;
      read[t % SLOTS] := true;
      if read_tap = READ_CYCLES - 1 then
        read_tap := 0;
        for s: Slot do
          read[s] := false;
        endfor;
        next_phase := Idle;
      else
        read_tap := read_tap + 1;
      endif;
    endswitch;
    phase := next_phase;

    -- RX stream, TREADY low while both buffers are full
    if arrive & ready then
      p := decode(arrival);
      if !stage[1 - land].full then
        oldest := land;
      endif;
      stage[land].full := true;
      stage[land].eligible := false;
      stage[land].packet := p;
      stage[land].committed := false;
      stage[land].earlier := !stage[1 - land].full;
      stage[1 - land].earlier := stage[1 - land].full;
    endif;

    -- APB, one transfer at a time
    if write & !waiting then
      propose_wait := true;
      propose_setting := setting;
      if AGREEMENT then
        propose(reference, setting, reference_refused);
      endif;
    endif;

    -- Ghost tags of invalid slots carry no state
    for s: Slot do
      if !valid[s] then undefine tag[s]; endif;
    endfor;
    if !stage[0].full | !stage[1].full then
      stage[0].earlier := false;
      stage[1].earlier := false;
    endif;
    if rx_step = RxIdle then
      rx_buffer := 0;
    endif;
  end;
endruleset;

-- PROPERTIES
invariant "valid slots hold ticks of the write window"
  forall s: Slot do
    valid[s] -> (in_window(tag[s]) & tag[s] % SLOTS = s)
  end;

invariant "agreement registers as the sequential order gives"
  (phase = Idle & !propose_wait) -> agree = reference;
