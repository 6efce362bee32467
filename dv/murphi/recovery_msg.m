-- the lockstep pair is one core here, and a flip either sends a mismatching
-- signature (core state) or corrupts only the main core's TCM write, which
-- later loads return to both cores unflagged

const
  UNDO_SIZE: 2;
  REPLAY_SIZE: 2;
  COMPARE_DEPTH: 3;
  POSITIONS: 8;

  -- rule choices, false gives the rejected rule and its counterexample
  HOLD_IRQ_FOR_RECORD: true;
  REUSE_ON_EQUAL_STEP: true;
  UNDO_POSITION_AT_BOUNDARY: true;
  STOP_STREAM_ON_ALARM: true;
  TAGGED_RECORD: true;
  RETIRE_RECORD_AT_VALIDATION: true;
  RECORDER_SKIPS_REPLAY: true;
  MCYCLE_EXACT_RESTORE: true;

  -- program: three counter AMOs, a device load and an input read, and a
  -- handler whose only instruction is a device store that clears the irq,
  -- with mcountinhibit.CY set, so mcycle must stay at zero
  PC_STORE_FIRST: 0;
  PC_STORE_SECOND: 1;
  PC_STORE_THIRD: 2;
  PC_DEVICE_LOAD: 3;
  PC_READ: 4;
  PC_END: 5;
  PC_HANDLER: 6;
  STORES_IN_PROGRAM: 3;

type
  pc_t: 0..6;
  step_t: 0..15;
  value_t: 0..3;
  pos_t: 0..7;
  serial_t: 0..3;
  buffer_t: 0..1;
  count_t: 0..3;

  data_t: record
    value: value_t;
    bad: boolean;
  end;

  record_kind_t: enum {R_STORE, R_READ, R_IRQ, R_TRAP, R_REQUEST, R_DEVICE,
                       R_TAP, R_SIGNATURE};

  compare_entry_t: record
    kind: record_kind_t;
    step: step_t;
    data: data_t;
    mismatch: boolean;
  end;

  core_mode_t: enum {C_RUN, C_WAIT_DEVICE, C_HALTED, C_DONE};
  access_t: enum {ACCESS_LOAD, ACCESS_STORE};

  checkpoint_t: record
    valid: boolean;
    serial: serial_t;
    step: step_t;
    pc: pc_t;
    return_pc: pc_t;
    in_handler: boolean;
    undo_pos: pos_t;
    replay_pos: pos_t;
    loads: count_t;
    stores: count_t;
    mcycle: value_t;
    reference_reg: data_t;
    reference_mem: data_t;
  end;

  replay_kind_t: enum {E_IRQ, E_READ};

  replay_entry_t: record
    kind: replay_kind_t;
    step: step_t;
    value: value_t;
  end;

  gate_state_t: enum {G_IDLE, G_HELD, G_ISSUED, G_RECORD_WAIT};
  engine_state_t: enum {K_IDLE, K_TAPPED};
  rollback_state_t: enum {B_IDLE, B_UNWIND};

var
  -- core pair
  core_mode: core_mode_t;
  core_pc: pc_t;
  core_return_pc: pc_t;
  core_in_handler: boolean;
  core_step: step_t;
  core_reg: data_t;
  core_bad: boolean;
  core_retired_since: boolean;
  core_loads: count_t;
  core_stores: count_t;
  core_access: access_t;
  core_mcycle: value_t;
  mem: data_t;

  -- environment
  fault_left: boolean;
  irq_left: boolean;
  irq_line: boolean;
  irq_verified_step: step_t;
  axi_outstanding: boolean;
  issued_loads: count_t;
  issued_stores: count_t;

  -- comparator and verified stream
  compare_queue: array [0..COMPARE_DEPTH - 1] of compare_entry_t;
  compare_count: 0..COMPARE_DEPTH;
  verified_step: step_t;
  shadow_current: data_t;
  shadow_checkpoint: data_t;

  -- checkpoint engine
  engine_state: engine_state_t;
  engine_request: boolean;
  engine_pending: buffer_t;
  engine_gate_covered: boolean;
  newest: buffer_t;
  serial_next: serial_t;
  buffers: array [buffer_t] of checkpoint_t;

  -- undo log
  undo_log: array [0..UNDO_SIZE - 1] of data_t;
  undo_head: pos_t;
  undo_tail: pos_t;

  -- replay log
  replay_log: array [0..REPLAY_SIZE - 1] of replay_entry_t;
  replay_head: pos_t;
  replay_tail: pos_t;
  replay_verified: pos_t;
  replay_read: pos_t;
  replay_reserved: 0..REPLAY_SIZE;
  replay_active: boolean;
  horizon: step_t;

  -- commit gate
  gate_state: gate_state_t;
  gate_access: access_t;
  gate_compared: boolean;
  gate_data_bad: boolean;
  gate_checkpointed: boolean;
  gate_hold_irq: boolean;
  record_valid: boolean;
  record_tag: serial_t;
  record_access: access_t;
  record_has_response: boolean;
  record_error: boolean;
  record_data: value_t;
  record_armed: boolean;

  -- rollback controller
  rollback_state: rollback_state_t;
  rollback_target: buffer_t;
  window: boolean;
  finished: boolean;

function distance(from: pos_t; upto: pos_t): pos_t;
begin
  return (upto + POSITIONS - from) % POSITIONS;
end;

function next_pos(pos: pos_t): pos_t;
begin
  return (pos + 1) % POSITIONS;
end;

function at_boundary(): boolean;
begin
  return rollback_state = B_IDLE
         & (core_mode = C_RUN | core_mode = C_WAIT_DEVICE);
end;

function frozen(): boolean;
begin
  return engine_request & engine_state = K_IDLE;
end;

function compare_room(): boolean;
begin
  return compare_count < COMPARE_DEPTH;
end;

function reusable(): boolean;
begin
  if REUSE_ON_EQUAL_STEP then
    return buffers[newest].step = core_step;
  else
    return !core_retired_since;
  endif;
end;

function replay_due(): boolean;
begin
  return replay_active & replay_read != replay_tail
         & replay_log[replay_read % REPLAY_SIZE].step = core_step;
end;

function device_access_at(pc: pc_t): access_t;
begin
  if pc = PC_HANDLER then
    return ACCESS_STORE;
  else
    return ACCESS_LOAD;
  endif;
end;

procedure push_record(kind: record_kind_t; step: step_t; data: data_t;
                      mismatch: boolean);
begin
  assert compare_count < COMPARE_DEPTH "compare queue overflow";
  compare_queue[compare_count].kind := kind;
  compare_queue[compare_count].step := step;
  compare_queue[compare_count].data := data;
  compare_queue[compare_count].mismatch := mismatch | core_bad;
  compare_count := compare_count + 1;
end;

procedure request_checkpoint();
begin
  engine_request := true;
end;

-- step accounting and replay end
procedure advance_step();
begin
  core_step := core_step + 1;
  if replay_active & core_step = horizon then
    replay_active := false;
    if replay_read != replay_tail then
      error "escalation: replay ended with entries left";
    endif;
    request_checkpoint();
  endif;
end;

procedure reserve_replay_entry();
begin
  replay_reserved := replay_reserved + 1;
  if replay_reserved = REPLAY_SIZE then
    request_checkpoint();
  endif;
end;

procedure take_trap(return_pc: pc_t; kind: record_kind_t);
var data: data_t;
begin
  data.value := 0;
  data.bad := false;
  push_record(kind, core_step, data, false);
  core_return_pc := return_pc;
  core_pc := PC_HANDLER;
  core_in_handler := true;
  advance_step();
end;

-- device completion, from the bus or from the record
procedure complete_access(error_response: boolean; data: value_t);
var result: data_t;
begin
  result.value := data;
  result.bad := false;
  gate_state := G_IDLE;
  gate_hold_irq := false;
  core_mode := C_RUN;
  undefine core_access;
  if core_pc = PC_DEVICE_LOAD then
    core_loads := core_loads + 1;
    if error_response then
      take_trap(PC_DEVICE_LOAD + 1, R_TRAP);
    else
      core_reg := result;
      push_record(R_DEVICE, core_step, result, false);
      core_retired_since := true;
      core_pc := core_pc + 1;
      advance_step();
    endif;
  else
    push_record(R_DEVICE, core_step, core_reg, false);
    core_stores := core_stores + 1;
    core_retired_since := true;
    core_pc := core_return_pc;
    core_in_handler := false;
    undefine core_return_pc;
    advance_step();
  endif;
end;

-- alarm: stop the stream, halt, drop uncommitted traffic
procedure start_rollback();
begin
  -- one fault is injected, so every escalation is a protocol error
  if window then
    error "escalation: second alarm in the recovery window";
  endif;
  rollback_state := B_UNWIND;
  rollback_target := newest;
  horizon := verified_step;
  core_mode := C_HALTED;
  undefine core_access;

  if STOP_STREAM_ON_ALARM then
    compare_count := 0;
    undefine compare_queue;
  endif;

  if engine_state = K_TAPPED then
    buffers[engine_pending].valid := false;
  endif;
  engine_state := K_IDLE;
  engine_request := false;
  undefine engine_pending;
  engine_gate_covered := false;

  gate_state := G_IDLE;
  gate_compared := false;
  gate_checkpointed := false;
  undefine gate_access;
  undefine gate_data_bad;
  gate_hold_irq := false;
  record_armed := false;

  replay_reserved := distance(replay_head, replay_tail);
  replay_active := false;
end;

procedure validate();
var pending: buffer_t;
begin
  if engine_state != K_TAPPED then
    error "tap verified with no checkpoint pending";
  endif;
  pending := engine_pending;
  buffers[pending].valid := true;
  buffers[pending].replay_pos := replay_verified;
  if !UNDO_POSITION_AT_BOUNDARY then
    buffers[pending].undo_pos := undo_tail;
  endif;
  undo_head := buffers[pending].undo_pos;
  replay_reserved := replay_reserved - distance(replay_head, replay_verified);
  replay_head := replay_verified;
  shadow_checkpoint := shadow_current;
  newest := pending;
  if TAGGED_RECORD & RETIRE_RECORD_AT_VALIDATION & record_valid
     & record_tag != buffers[pending].serial then
    record_valid := false;
    undefine record_tag;
    undefine record_access;
    undefine record_error;
    undefine record_data;
    record_has_response := false;
  endif;
  if engine_gate_covered & gate_state = G_HELD then
    gate_checkpointed := true;
  endif;
  if window & buffers[pending].step >= horizon then
    window := false;
  endif;
  engine_state := K_IDLE;
  undefine engine_pending;
  engine_gate_covered := false;
end;

procedure record_entry(kind: replay_kind_t; step: step_t; value: value_t);
begin
  if RECORDER_SKIPS_REPLAY & step < horizon then
    replay_verified := next_pos(replay_verified);
  else
    if distance(replay_head, replay_tail) = REPLAY_SIZE then
      error "replay log overflow";
    endif;
    replay_log[replay_tail % REPLAY_SIZE].kind := kind;
    replay_log[replay_tail % REPLAY_SIZE].step := step;
    replay_log[replay_tail % REPLAY_SIZE].value := value;
    replay_tail := next_pos(replay_tail);
    replay_verified := replay_tail;
  endif;
end;

-- verified stream: shadow, recorder, gate compare, validation
procedure verify(entry: compare_entry_t);
begin
  switch entry.kind
  case R_STORE, R_READ, R_DEVICE:
    shadow_current := entry.data;
    verified_step := entry.step + 1;
  case R_IRQ, R_TRAP:
    verified_step := entry.step + 1;
  else
  endswitch;

  switch entry.kind
  case R_READ:
    record_entry(E_READ, entry.step, entry.data.value);
  case R_IRQ:
    if !isundefined(irq_verified_step) & irq_verified_step != entry.step then
      error "interrupt re-executed at a different step count";
    endif;
    irq_verified_step := entry.step;
    record_entry(E_IRQ, entry.step, 0);
  case R_REQUEST:
    if gate_state != G_HELD then
      error "request compare with no request held";
    endif;
    gate_compared := true;
  case R_TAP:
    validate();
  case R_SIGNATURE:
    error "signature record compared equal";
  else
  endswitch;
end;

startstate
begin
  core_mode := C_RUN;
  core_pc := PC_STORE_FIRST;
  undefine core_return_pc;
  core_in_handler := false;
  core_step := 0;
  core_reg.value := 0;
  core_reg.bad := false;
  core_bad := false;
  core_retired_since := false;
  core_loads := 0;
  core_stores := 0;
  undefine core_access;
  core_mcycle := 0;
  mem.value := 0;
  mem.bad := false;

  fault_left := true;
  irq_left := true;
  irq_line := false;
  undefine irq_verified_step;
  axi_outstanding := false;
  issued_loads := 0;
  issued_stores := 0;

  undefine compare_queue;
  compare_count := 0;
  verified_step := 0;
  shadow_current := core_reg;
  shadow_checkpoint := core_reg;

  -- reset image is a valid checkpoint
  engine_state := K_IDLE;
  engine_request := false;
  undefine engine_pending;
  engine_gate_covered := false;
  undefine buffers;
  newest := 0;
  serial_next := 1;
  buffers[0].valid := true;
  buffers[0].serial := 0;
  buffers[0].step := 0;
  buffers[0].pc := PC_STORE_FIRST;
  buffers[0].in_handler := false;
  buffers[0].undo_pos := 0;
  buffers[0].replay_pos := 0;
  buffers[0].loads := 0;
  buffers[0].stores := 0;
  buffers[0].mcycle := 0;
  buffers[0].reference_reg := core_reg;
  buffers[0].reference_mem := mem;
  buffers[1].valid := false;

  undefine undo_log;
  undo_head := 0;
  undo_tail := 0;

  undefine replay_log;
  replay_head := 0;
  replay_tail := 0;
  replay_verified := 0;
  replay_read := 0;
  replay_reserved := 0;
  replay_active := false;
  horizon := 0;

  gate_state := G_IDLE;
  undefine gate_access;
  undefine gate_data_bad;
  gate_compared := false;
  gate_checkpointed := false;
  gate_hold_irq := false;
  record_valid := false;
  undefine record_tag;
  undefine record_access;
  record_has_response := false;
  undefine record_error;
  undefine record_data;
  record_armed := false;

  rollback_state := B_IDLE;
  undefine rollback_target;
  window := false;
  finished := false;
end;

-- faults

rule "flip core state"
  fault_left & at_boundary() & compare_room()
==>
var data: data_t;
begin
  fault_left := false;
  core_bad := true;
  data.value := 0;
  data.bad := true;
  push_record(R_SIGNATURE, core_step, data, true);
end;

rule "raise interrupt"
  irq_left & rollback_state = B_IDLE & !finished
==>
begin
  irq_left := false;
  irq_line := true;
end;

-- core execution

rule "replay entry missed"
  core_mode = C_RUN & at_boundary() & replay_active & replay_read != replay_tail
  & (replay_log[replay_read % REPLAY_SIZE].step < core_step
     | (replay_due() & replay_log[replay_read % REPLAY_SIZE].kind = E_READ
        & core_pc != PC_READ)
     | (replay_due() & replay_log[replay_read % REPLAY_SIZE].kind = E_IRQ
        & core_in_handler))
==>
begin
  error "escalation: replayed event not at its step count";
end;

ruleset flip: boolean do
rule "counter store"
  core_mode = C_RUN & at_boundary() & !frozen() & compare_room() & !replay_due()
  & (core_pc = PC_STORE_FIRST | core_pc = PC_STORE_SECOND
     | core_pc = PC_STORE_THIRD)
  & distance(undo_head, undo_tail) < UNDO_SIZE
  & (!flip | fault_left)
==>
var old: data_t;
begin
  old := mem;
  undo_log[undo_tail % UNDO_SIZE] := old;
  undo_tail := next_pos(undo_tail);
  if distance(undo_head, undo_tail) = UNDO_SIZE then
    request_checkpoint();
  endif;

  mem.value := (mem.value + 1) % 4;
  if flip then
    fault_left := false;
    mem.bad := true;
  endif;
  core_reg := old;
  push_record(R_STORE, core_step, old, flip);
  core_retired_since := true;
  core_pc := core_pc + 1;
  advance_step();
end;
endruleset;

ruleset value: 0..1 do
rule "input read"
  core_mode = C_RUN & at_boundary() & !frozen() & compare_room()
  & core_pc = PC_READ
  & (!replay_due() | replay_log[replay_read % REPLAY_SIZE].kind = E_READ)
  & (replay_active | replay_reserved < REPLAY_SIZE)
==>
var data: data_t;
begin
  if replay_active then
    if !replay_due() | replay_log[replay_read % REPLAY_SIZE].kind != E_READ then
      error "escalation: input read does not match the replay log";
    endif;
    data.value := replay_log[replay_read % REPLAY_SIZE].value;
    replay_read := next_pos(replay_read);
  else
    data.value := value;
    reserve_replay_entry();
  endif;
  data.bad := false;
  core_reg := data;
  push_record(R_READ, core_step, data, false);
  core_retired_since := true;
  core_pc := core_pc + 1;
  advance_step();
end;
endruleset;

rule "take interrupt"
  core_mode = C_RUN & at_boundary() & !frozen() & compare_room()
  & !core_in_handler
  & ((replay_due() & replay_log[replay_read % REPLAY_SIZE].kind = E_IRQ)
     | (!replay_active & irq_line & !gate_hold_irq
        & replay_reserved < REPLAY_SIZE))
==>
begin
  if replay_active then
    replay_read := next_pos(replay_read);
  else
    reserve_replay_entry();
  endif;
  take_trap(core_pc, R_IRQ);
end;

rule "present device access"
  core_mode = C_RUN & at_boundary() & !frozen() & compare_room() & !replay_due()
  & (core_pc = PC_DEVICE_LOAD | core_pc = PC_HANDLER)
==>
var data: data_t;
begin
  if gate_state != G_IDLE then
    error "device access presented to a busy gate";
  endif;
  core_mode := C_WAIT_DEVICE;
  core_access := device_access_at(core_pc);
  if record_armed then
    record_armed := false;
    if record_access != core_access then
      error "escalation: device access does not match the gate record";
    endif;
    gate_state := G_RECORD_WAIT;
  else
    gate_state := G_HELD;
    gate_access := core_access;
    gate_compared := false;
    gate_checkpointed := false;
    data.value := 0;
    data.bad := core_reg.bad;
    gate_data_bad := core_reg.bad;
    push_record(R_REQUEST, core_step, data, false);
    request_checkpoint();
  endif;
end;

-- checkpoint engine

rule "interval expires"
  !engine_request & at_boundary() & core_retired_since & !finished
==>
begin
  request_checkpoint();
end;

rule "checkpoint boundary"
  engine_request & engine_state = K_IDLE & at_boundary() & compare_room()
==>
var pending: buffer_t;
begin
  engine_request := false;
  if reusable() then
    if gate_state = G_HELD then
      gate_checkpointed := true;
    endif;
  else
    pending := 1 - newest;
    engine_pending := pending;
    engine_state := K_TAPPED;
    engine_gate_covered := gate_state = G_HELD;
    buffers[pending].valid := false;
    buffers[pending].serial := serial_next;
    serial_next := (serial_next + 1) % 4;
    buffers[pending].step := core_step;
    buffers[pending].pc := core_pc;
    if isundefined(core_return_pc) then
      undefine buffers[pending].return_pc;
    else
      buffers[pending].return_pc := core_return_pc;
    endif;
    buffers[pending].in_handler := core_in_handler;
    buffers[pending].undo_pos := undo_tail;
    undefine buffers[pending].replay_pos;
    buffers[pending].loads := core_loads;
    buffers[pending].stores := core_stores;
    buffers[pending].mcycle := core_mcycle;
    buffers[pending].reference_reg := core_reg;
    buffers[pending].reference_mem := mem;
    core_retired_since := false;
    push_record(R_TAP, core_step, core_reg, false);
  endif;
end;

-- comparator

rule "compare"
  compare_count > 0 & (rollback_state = B_IDLE | !STOP_STREAM_ON_ALARM)
==>
var entry: compare_entry_t;
begin
  entry := compare_queue[0];
  for i: 0..COMPARE_DEPTH - 2 do
    compare_queue[i] := compare_queue[i + 1];
  endfor;
  compare_count := compare_count - 1;
  undefine compare_queue[compare_count];

  if entry.mismatch then
    if rollback_state = B_IDLE then
      start_rollback();
    endif;
  else
    verify(entry);
  endif;
end;

-- commit gate and bus

rule "commit device access"
  gate_state = G_HELD & gate_compared & gate_checkpointed
  & core_mode = C_WAIT_DEVICE & !axi_outstanding & rollback_state = B_IDLE
==>
begin
  if !buffers[newest].valid then
    error "commit without a valid checkpoint";
  endif;
  if gate_data_bad then
    error "uncompared data leaves the island";
  endif;
  record_valid := true;
  record_tag := buffers[newest].serial;
  record_access := gate_access;
  record_has_response := false;
  undefine record_error;
  undefine record_data;
  axi_outstanding := true;
  if gate_access = ACCESS_LOAD then
    issued_loads := issued_loads + 1;
  else
    issued_stores := issued_stores + 1;
    irq_line := false;
  endif;
  gate_state := G_ISSUED;
  undefine gate_access;
  undefine gate_data_bad;
  gate_compared := false;
  gate_checkpointed := false;
end;

ruleset error_response: boolean do
rule "bus response"
  axi_outstanding & compare_room()
  & (!error_response | record_access = ACCESS_LOAD)
==>
begin
  if !record_valid | record_has_response then
    error "bus response with no committed access";
  endif;
  axi_outstanding := false;
  record_has_response := true;
  record_error := error_response;
  record_data := issued_loads;
  if gate_state = G_ISSUED | gate_state = G_RECORD_WAIT then
    complete_access(record_error, record_data);
  endif;
end;
endruleset;

rule "answer from record"
  gate_state = G_RECORD_WAIT & record_has_response & compare_room()
  & rollback_state = B_IDLE
==>
begin
  complete_access(record_error, record_data);
end;

-- rollback controller

rule "unwind undo entry"
  rollback_state = B_UNWIND & undo_tail != buffers[rollback_target].undo_pos
==>
begin
  if undo_tail = undo_head then
    error "unwind reached a freed undo entry";
  endif;
  undo_tail := (undo_tail + POSITIONS - 1) % POSITIONS;
  mem := undo_log[undo_tail % UNDO_SIZE];
  undefine undo_log[undo_tail % UNDO_SIZE];
end;

rule "restore and resume"
  rollback_state = B_UNWIND & undo_tail = buffers[rollback_target].undo_pos
  & compare_count = 0
==>
var target: checkpoint_t;
begin
  target := buffers[rollback_target];
  if !target.valid then
    error "rollback target not valid";
  endif;
  if mem.bad | mem.value != target.reference_mem.value then
    error "TCM differs from the checkpoint after unwind";
  endif;
  if shadow_checkpoint.bad
     | shadow_checkpoint.value != target.reference_reg.value then
    error "registers differ from the checkpoint after restore";
  endif;

  core_pc := target.pc;
  if isundefined(target.return_pc) then
    undefine core_return_pc;
  else
    core_return_pc := target.return_pc;
  endif;
  core_in_handler := target.in_handler;
  core_step := target.step;
  core_reg := shadow_checkpoint;
  shadow_current := shadow_checkpoint;
  core_bad := false;
  core_retired_since := false;
  core_loads := target.loads;
  core_stores := target.stores;
  if MCYCLE_EXACT_RESTORE then
    core_mcycle := target.mcycle;
  else
    core_mcycle := (core_mcycle + 1) % 4;
  endif;
  core_mode := C_RUN;
  verified_step := target.step;

  replay_read := target.replay_pos;
  replay_verified := target.replay_pos;
  replay_active := target.step < horizon;
  if !replay_active then
    request_checkpoint();
  endif;

  record_armed := record_valid & (!TAGGED_RECORD | record_tag = target.serial);
  gate_hold_irq := HOLD_IRQ_FOR_RECORD & record_armed;

  window := true;
  rollback_state := B_IDLE;
  undefine rollback_target;
end;

-- end of program

rule "program finished"
  !finished & core_mode = C_RUN & core_pc = PC_END & !core_in_handler
  & rollback_state = B_IDLE & compare_count = 0 & !axi_outstanding
  & gate_state = G_IDLE & engine_state = K_IDLE & !engine_request
  & !irq_line & !replay_active
==>
begin
  if issued_loads != core_loads | issued_stores != core_stores then
    error "device access lost or duplicated";
  endif;
  if core_mcycle != 0 then
    error "mcycle advanced while mcountinhibit.CY was set";
  endif;
  if core_loads != 1 then
    error "device load not performed exactly once";
  endif;
  if mem.bad | mem.value != STORES_IN_PROGRAM then
    error "final TCM differs from the fault-free run";
  endif;
  core_mode := C_DONE;
  finished := true;
end;

rule "idle after finish"
  finished
==>
begin
end;

invariant "nothing uncompared leaves the island"
  issued_loads <= core_loads + 1 & issued_stores <= core_stores + 1;

invariant "device load issued at most once"
  issued_loads <= 1;

invariant "shadow holds only compared values"
  !shadow_current.bad & !shadow_checkpoint.bad;

invariant "newest checkpoint is valid"
  buffers[newest].valid;

invariant "undo log within bounds"
  distance(undo_head, undo_tail) <= UNDO_SIZE;

invariant "replay log within bounds"
  distance(replay_head, replay_tail) <= REPLAY_SIZE
  & distance(replay_head, replay_tail) <= replay_reserved;

liveness "program always completes"
  finished;

-- collisions the run must reach

cover "alarm while a committed access is outstanding"
  rollback_state = B_UNWIND & axi_outstanding;

cover "re-execution waits for an outstanding record"
  gate_state = G_RECORD_WAIT & axi_outstanding;

cover "recorded error response answered"
  gate_state = G_RECORD_WAIT & record_has_response & record_error;

cover "live interrupt held off by an armed record"
  gate_hold_irq & irq_line & core_mode = C_RUN;

cover "alarm pending during a checkpoint copy"
  engine_state = K_TAPPED & compare_count > 0 & compare_queue[0].mismatch;

cover "request held behind a checkpoint awaiting validation"
  engine_state = K_TAPPED & engine_request;

cover "device access presented while a checkpoint awaits validation"
  engine_state = K_TAPPED & gate_state = G_HELD & !engine_gate_covered;

cover "store waits on a full undo log"
  distance(undo_head, undo_tail) = UNDO_SIZE & core_mode = C_RUN
  & core_pc = PC_STORE_THIRD;

cover "replay log full"
  replay_reserved = REPLAY_SIZE;

cover "interrupt replayed"
  replay_due() & replay_log[replay_read % REPLAY_SIZE].kind = E_IRQ;

cover "input read replayed"
  replay_due() & replay_log[replay_read % REPLAY_SIZE].kind = E_READ;
