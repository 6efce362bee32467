-- one rule is one clock cycle of the main core, and a checker-only fault
-- appears as a divergence of the main output it is compared against

const
  UNDO_SIZE: 3;
  UNDO_MARK: 1;
  COMPARE_LATENCY: 4;
  FREEZE_LIMIT: 8;

  -- rule choices, false gives the rejected rule and its counterexample
  STOP_STREAM_ON_ALARM: true;
  UNDO_POSITION_AT_BOUNDARY: true;
  REPLAY_POSITION_AT_VALIDATION: true;
  BOUNDARY_BEFORE_WAIT: true;
  NEW_BOUNDARY_WAITS: true;
  HOLD_IRQ_FOR_DEVICE: true;

type
  kind_t: enum {I_EMPTY, I_ALU, I_LOAD, I_STORE, I_DEVICE, I_READ, I_WFI,
                I_TRAP};
  fetch_t: enum {F_ALU, F_LOAD, F_STORE, F_DEVICE, F_READ, F_WFI};
  device_t: enum {D_NONE, D_PRESENTED, D_COMMITTED, D_RESPONDED};
  freeze_t: enum {Z_RUN, Z_HOLD};
  undo_t: 0..UNDO_SIZE;
  delay_t: 1..COMPARE_LATENCY;

  token_t: record
    valid: boolean;
    retire: boolean;
    entry: boolean;
    tap: boolean;
    request: boolean;
    epoch: boolean;
    tainted: boolean;
  end;

var
  -- pipeline
  stage_e: kind_t;
  stage_m: kind_t;
  stage_w: kind_t;
  m_extra: boolean;
  m_performed: boolean;
  device: device_t;

  -- checkpoint engine and freeze
  freeze: freeze_t;
  freeze_cycles: 0..FREEZE_LIMIT;
  request: boolean;
  tapped: boolean;
  tap_covers_device: boolean;
  epoch: boolean;
  retired_since: boolean;

  -- undo log occupancy
  undo_used: undo_t;
  undo_after_tap: undo_t;
  undo_latched: undo_t;

  -- commit gate
  gate_compared: boolean;
  gate_checkpointed: boolean;

  -- comparator pipeline, index k holds the outputs of cycle t-k: at 2 the
  -- checker output lines up, at 3 the lane mismatch is registered, at 4
  -- the alarm
  line: array [delay_t] of token_t;
  diverged_line: array [delay_t] of boolean;
  alarm: boolean;
  drain: 0..COMPARE_LATENCY;

  -- fault
  fault_left: boolean;
  diverged: boolean;

procedure clear_pipeline();
begin
  stage_e := I_EMPTY;
  stage_m := I_EMPTY;
  stage_w := I_EMPTY;
  undefine m_extra;
  m_performed := false;
  device := D_NONE;
  gate_compared := false;
  gate_checkpointed := false;
end;

procedure reset_island(fault: boolean);
begin
  clear_pipeline();
  freeze := Z_RUN;
  freeze_cycles := 0;
  request := false;
  tapped := false;
  tap_covers_device := false;
  epoch := false;
  retired_since := false;
  undo_used := 0;
  undo_after_tap := 0;
  undo_latched := 0;
  for k: delay_t do
    undefine line[k];
    line[k].valid := false;
    diverged_line[k] := false;
  endfor;
  alarm := false;
  drain := 0;
  fault_left := fault;
  diverged := false;
end;

-- stage movement, shared by guards and the cycle body

function waits_outside(irq: boolean): boolean;
begin
  switch stage_m
  case I_DEVICE:
    return device != D_RESPONDED;
  case I_WFI:
    return !irq;
  case I_STORE:
    return !m_performed & undo_used = UNDO_SIZE;
  else
    return false;
  endswitch;
end;

function m_leaves(irq: boolean; response: boolean): boolean;
begin
  switch stage_m
  case I_EMPTY:
    return false;
  case I_LOAD:
    return !m_extra;
  case I_STORE:
    return m_performed | undo_used < UNDO_SIZE;
  case I_DEVICE:
    return device = D_RESPONDED | (device = D_COMMITTED & response);
  case I_WFI:
    return irq;
  else
    return true;
  endswitch;
end;

function m_free(irq: boolean; response: boolean): boolean;
begin
  return stage_m = I_EMPTY | m_leaves(irq, response);
end;

function at_boundary(irq: boolean): boolean;
begin
  if BOUNDARY_BEFORE_WAIT then
    return stage_w = I_EMPTY & (stage_m = I_EMPTY | waits_outside(irq));
  else
    return stage_w = I_EMPTY & stage_m = I_EMPTY;
  endif;
end;

function device_presented(): boolean;
begin
  return stage_m = I_DEVICE & device != D_NONE;
end;

function trap_allowed(irq: boolean; response: boolean): boolean;
begin
  return irq & !alarm & freeze = Z_RUN & stage_e != I_EMPTY
         & ((HOLD_IRQ_FOR_DEVICE & !device_presented() & m_free(irq, response))
            | (!HOLD_IRQ_FOR_DEVICE
               & (stage_m = I_DEVICE | m_free(irq, response))));
end;

function e_moves(irq: boolean; response: boolean): boolean;
begin
  return stage_e != I_EMPTY & !alarm & freeze = Z_RUN & m_free(irq, response)
         & (stage_e != I_READ | (stage_m = I_EMPTY & stage_w = I_EMPTY));
end;

function fetches(irq: boolean; response: boolean): boolean;
begin
  return !alarm & freeze = Z_RUN & !trap_allowed(irq, response)
         & (stage_e = I_EMPTY | e_moves(irq, response));
end;

function kind_of(fetch: fetch_t): kind_t;
begin
  switch fetch
  case F_ALU: return I_ALU;
  case F_LOAD: return I_LOAD;
  case F_STORE: return I_STORE;
  case F_DEVICE: return I_DEVICE;
  case F_READ: return I_READ;
  else return I_WFI;
  endswitch;
end;

procedure check_unrecorded(before_epoch: boolean);
begin
  for k: 1..COMPARE_LATENCY - 1 do
    if line[k].valid & line[k].entry & line[k].epoch = before_epoch then
      error "replay position latched before an earlier entry was recorded";
    endif;
  endfor;
end;

procedure validate();
begin
  if !tapped then
    error "tap verified with no checkpoint pending";
  endif;
  tapped := false;
  if REPLAY_POSITION_AT_VALIDATION then
    check_unrecorded(!epoch);
  endif;
  if !UNDO_POSITION_AT_BOUNDARY then
    undo_latched := undo_used;
  endif;
  if undo_used - undo_latched < undo_after_tap then
    error "undo entries written after the boundary were freed";
  endif;
  undo_used := undo_used - undo_latched;
  undo_latched := 0;
  if tap_covers_device & stage_m = I_DEVICE & device = D_PRESENTED then
    gate_checkpointed := true;
  endif;
  tap_covers_device := false;
end;

-- the verified write of the retirement made COMPARE_LATENCY cycles ago
procedure verify_oldest();
var token: token_t;
begin
  token := line[COMPARE_LATENCY];
  if diverged_line[COMPARE_LATENCY] then
    if !alarm then
      alarm := true;
      drain := COMPARE_LATENCY;
      clear_pipeline();
      freeze := Z_RUN;
      freeze_cycles := 0;
      request := false;
    endif;
  elsif token.valid & (!alarm | !STOP_STREAM_ON_ALARM) then
    if token.tainted then
      error "value retired after a failed compare reached the shadow";
    endif;
    if tapped & token.retire & token.epoch = epoch then
      error "retirement after the boundary was written before validation";
    endif;
    if token.tap & !alarm then
      validate();
    endif;
    if token.request & !alarm & stage_m = I_DEVICE & device = D_PRESENTED then
      gate_compared := true;
    endif;
  endif;
end;

startstate
begin
  reset_island(true);
end;

ruleset fetch: fetch_t; irq: boolean; response: boolean; divergence: boolean;
        extra: boolean; interval: boolean do
rule "clock"
  (fetch = F_ALU | fetches(irq, response))
  & (!response | device = D_COMMITTED)
  & (!divergence | fault_left)
  & (!extra | (stage_e = I_LOAD & e_moves(irq, response)
               & !trap_allowed(irq, response)))
  & (!interval | (retired_since & !request & !alarm))
  & (!irq | !alarm)
==>
var out: token_t;
var next_e: kind_t;
var next_m: kind_t;
var next_w: kind_t;
var m_goes: boolean;
var e_goes: boolean;
var trap: boolean;
var fetching: boolean;
var tap_now: boolean;
var release: boolean;
var tapped_before: boolean;
begin
  out.valid := false;
  out.retire := false;
  out.entry := false;
  out.tap := false;
  out.request := false;
  out.epoch := epoch;
  out.tainted := diverged | divergence;

  if divergence then
    fault_left := false;
    diverged := true;
  endif;

  -- comparator output and verified stream
  tapped_before := tapped;
  verify_oldest();

  if alarm & drain = 0 then
    reset_island(false);
  else
    if alarm then
      -- flushed cores, stream drains into a stopped shadow and recorder
      drain := drain - 1;
    else
      -- retire port
      if stage_w != I_EMPTY then
        out.valid := true;
        out.retire := true;
        out.entry := stage_w = I_READ | stage_w = I_TRAP;
        retired_since := true;
      endif;

      -- commit gate
      if stage_m = I_DEVICE & device = D_NONE then
        device := D_PRESENTED;
        request := true;
        out.valid := true;
        out.request := true;
      elsif stage_m = I_DEVICE & device = D_PRESENTED & gate_compared
            & gate_checkpointed then
        device := D_COMMITTED;
        gate_compared := false;
        gate_checkpointed := false;
      endif;

      -- store performed in the memory stage
      if stage_m = I_STORE & !m_performed & undo_used = UNDO_SIZE
         & !tapped & freeze = Z_RUN & !request then
        error "store waits for an undo entry with no checkpoint under way";
      endif;
      if stage_m = I_STORE & !m_performed & undo_used < UNDO_SIZE then
        m_performed := true;
        undo_used := undo_used + 1;
        undo_after_tap := undo_after_tap + 1;
        if undo_used >= UNDO_MARK then
          request := true;
        endif;
      endif;

      -- boundary, with reuse when the step count is unchanged
      tap_now := false;
      release := false;
      if freeze = Z_HOLD then
        if freeze_cycles = FREEZE_LIMIT then
          error "checkpoint freeze longer than 8 cycles";
        endif;
        freeze_cycles := freeze_cycles + 1;
        if at_boundary(irq) then
          release := true;
          request := false;
          -- the buffer freed by a validation is usable from the next cycle
          if retired_since then
            if tapped_before then
              error "no free checkpoint buffer for the tap";
            endif;
            tap_now := true;
          elsif tapped then
            error "checkpoint reused before its validation";
          elsif device_presented() & device = D_PRESENTED then
            gate_checkpointed := true;
          endif;
        endif;
      endif;

      if tap_now then
        if out.retire then
          error "tap in a cycle with a retirement";
        endif;
        if stage_m = I_STORE & m_performed then
          error "store performed after the boundary";
        endif;
        if !REPLAY_POSITION_AT_VALIDATION then
          check_unrecorded(epoch);
        endif;
        epoch := !epoch;
        out.valid := true;
        out.tap := true;
        out.epoch := epoch;
        tapped := true;
        tap_covers_device := device_presented() & device = D_PRESENTED;
        retired_since := false;
        undo_latched := undo_used;
        undo_after_tap := 0;
      endif;

      -- bus response
      if response then
        device := D_RESPONDED;
      endif;

      -- next pipeline state
      trap := trap_allowed(irq, response);
      m_goes := m_leaves(irq, response);
      e_goes := e_moves(irq, response) & !trap;
      fetching := fetches(irq, response);

      next_w := I_EMPTY;
      if m_goes then
        next_w := stage_m;
      endif;

      next_m := stage_m;
      if m_goes then
        next_m := I_EMPTY;
      endif;
      if trap then
        if stage_m = I_DEVICE & !m_goes then
          if device = D_COMMITTED | device = D_RESPONDED then
            error "committed device access squashed by an interrupt";
          endif;
          gate_compared := false;
          gate_checkpointed := false;
        endif;
        next_m := I_TRAP;
      elsif e_goes then
        next_m := stage_e;
      endif;

      next_e := stage_e;
      if trap | e_goes then
        next_e := I_EMPTY;
      endif;
      if fetching then
        next_e := kind_of(fetch);
      endif;

      if m_goes | trap then
        if stage_m = I_DEVICE then
          device := D_NONE;
        endif;
        m_performed := false;
        undefine m_extra;
      elsif stage_m = I_LOAD then
        m_extra := false;
      endif;
      if e_goes & stage_e = I_LOAD then
        m_extra := extra;
      endif;

      stage_w := next_w;
      stage_m := next_m;
      stage_e := next_e;

      -- request pulse, held off while a tap awaits validation
      if release then
        freeze := Z_RUN;
        freeze_cycles := 0;
      elsif freeze = Z_RUN & request & (!tapped | !NEW_BOUNDARY_WAITS) then
        freeze := Z_HOLD;
        request := false;
      endif;

      if interval then
        request := true;
      endif;
    endif;

    if !out.valid then
      undefine out;
      out.valid := false;
    endif;

    -- shift the comparator pipeline
    for k: 1 .. COMPARE_LATENCY - 1 do
      line[COMPARE_LATENCY + 1 - k] := line[COMPARE_LATENCY - k];
      diverged_line[COMPARE_LATENCY + 1 - k] :=
        diverged_line[COMPARE_LATENCY - k];
    endfor;
    line[1] := out;
    diverged_line[1] := divergence;
  endif;
end;
endruleset;

liveness "instructions keep retiring"
  stage_w != I_EMPTY & !alarm;

-- collisions the run must reach

cover "boundary before a device access"
  freeze = Z_HOLD & stage_w = I_EMPTY & stage_m = I_DEVICE;

cover "boundary before a waiting wfi"
  freeze = Z_HOLD & stage_w = I_EMPTY & stage_m = I_WFI;

cover "store waits for an undo entry"
  stage_m = I_STORE & !m_performed & undo_used = UNDO_SIZE;

cover "request held while a tap awaits validation"
  tapped & request & freeze = Z_RUN;

cover "alarm before validation"
  alarm & tapped;

cover "trap entry in flight at the alarm"
  diverged_line[COMPARE_LATENCY] & !alarm
  & (stage_m = I_TRAP | stage_w = I_TRAP);

cover "committed device access at the alarm"
  diverged_line[COMPARE_LATENCY] & !alarm & device = D_COMMITTED;
