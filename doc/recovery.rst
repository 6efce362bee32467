Checkpoints
-----------

A checkpoint is the architectural state of the lockstep pair at an instruction
boundary, taken only from compared values. The general-purpose registers come
from the register shadow, which is written from the main core's retire port
four cycles after each event, when the comparator has passed the cycle of that
event. The PC, the CSRs, the step count and the LR reservation come from the
state tap, which the core presents for one cycle at the boundary and which is
verified through the state signature of that cycle. A checkpoint is identified
by its step count (retirements plus trap entries, see `Step count`_), which is
the ``ret_step`` of the first event after the boundary.

Two things are latched for each checkpoint, at different times. The undo log
position is latched at the boundary, while the core is frozen, so that every
store performed after the boundary can be unwound. The replay log position is
latched at validation, because the recorder trails retirement by four cycles
and reaches the boundary only then. The undo position latched in the boundary
cycle includes an entry appended in that same cycle, because such an entry
belongs to a store performed before the boundary.

Checkpoint boundary
~~~~~~~~~~~~~~~~~~~

The checkpoint engine sends the core a request pulse. The core then freezes
decode and execute at the next instruction boundary and lets the memory and
writeback stages drain. An instruction in the memory stage that waits on an
outside event is not drained. The boundary is placed before it, and it stays
in the memory stage through the tap. Those instructions are a device access
at the gate, ``wfi`` and a store that finds no free undo entry.

.. list-table:: Boundary timing
   :header-rows: 1
   :widths: 8 14 78

   * - Rule
     - Cycle
     - Event
   * - 1
     - c
     - A checkpoint cause arises (see `Checkpoint requests`_).
   * - 2
     - c+1
     - First held cycle, or the cycle after the validation when a tapped
       checkpoint still awaits it. No instruction enters the memory stage and
       no trap is entered from here until the release.
   * - 3
     - b
     - The first held cycle in which the writeback stage is empty and the
       memory stage is empty or holds a waiting instruction. The core drives
       the state tap, the engine copies it into the inactive CSR buffer and
       latches the undo log position. ``ret_valid`` is low in this cycle.
   * - 4
     - b+1
     - The core is released.
   * - 5
     - b+4
     - Validation, when the alarm is low in this cycle (see `Validation`_).

The freeze lasts from the first held cycle to cycle b and must not exceed 8
cycles. It
is normally the drain plus the tap cycle. ``CKPT_HOLD`` counts these cycles,
and also the cycles in which a device access waits for validation beyond its
own compare.

Validation
~~~~~~~~~~

A checkpoint tapped in cycle b is validated in cycle b+4 exactly when the
alarm is low in cycle b+4, that is, when no output of cycle b or of an
earlier cycle has failed comparison. The outputs of cycle b include the state
signature and the fold of the state tap. In that cycle the engine:

* makes the buffer the newest checkpoint and the rollback target,
* latches the replay log position,
* switches the register shadow's checkpoint view to its current view,
* frees the undo entries older than the undo position latched at the boundary
  and the replay entries older than the replay position,
* resets the interval counter and increments ``CKPT_COUNT``,
* retires the gate record if it is tagged with an older checkpoint (see
  `Gate record`_).

No event after the boundary has been written to the shadow or the recorder by
cycle b+4, because the first such event retires in cycle b+1 at the earliest
and is written in cycle b+5 at the earliest. An alarm in cycle b+4 or earlier
leaves the buffer invalid, and the older buffer stays the target.

Checkpoint buffers
~~~~~~~~~~~~~~~~~~

There are two CSR buffers. One of them holds the newest validated checkpoint,
and every tap is copied into the other one. After a functional reset buffer 0
holds the reset image of the architectural state with step count zero and is
valid and newest, so an alarm before the first validated checkpoint rolls back
to the start of the program. Each buffer carries a checkpoint serial number
that advances with every tap, and SECDED on every word.

A new boundary is not taken while a tapped checkpoint awaits validation. A
request that arrives in that time is held, and its pulse is sent in the
validation cycle at the earliest, so the buffer freed by a validation is
written in a later cycle and the next tap can never land in the buffer that is
being validated.

Checkpoint requests
~~~~~~~~~~~~~~~~~~~

.. list-table:: Checkpoint causes
   :header-rows: 1
   :widths: 8 30 62

   * - Cause
     - Name
     - Raised when
   * - 1
     - interval
     - The instructions retired since the last validation reach
       ``CKPT_INTERVAL`` (256 to 4,096). Trap entries are not counted.
   * - 2
     - device access
     - The core presents a device access to the commit gate.
   * - 3
     - undo high-water
     - A store leaves 254 or more entries in the undo log.
   * - 4
     - replay high-water
     - An event leaves the replay log's reserved count at 62 or more (see
       `Recording`_).
   * - 5
     - past the horizon
     - Replay ends after a rollback, or the core resumes with no replay
       because the target is already at the horizon.

Causes that meet are merged. Every cause pending when the boundary is reached
is served by that one boundary, and a cause that arrives while a checkpoint
awaits validation is served by the next boundary.

A request whose boundary falls at the step count of the newest validated
checkpoint reuses that checkpoint. The core still presents its state tap,
which the engine discards, so nothing is copied or validated and
``CKPT_COUNT`` does not change.
The core is released in the cycle after the boundary, and a device access that
waits for its checkpoint may then be committed. Because a trap entry advances
the step count, a device access that follows a faulted device access or an
interrupt entry always gets a checkpoint of its own.

A device access that has been presented to the gate blocks every later
retirement until it retires or faults. A checkpoint request that arrives
while an access is pending, committed or not, therefore reaches its boundary
at the step count of the access's own checkpoint. If that checkpoint has been
validated, the request is served by reuse. If it still awaits validation, the
request is held until the validation and then reuses it.

Gate record
-----------

When the gate commits a device access, it records the request (address, size,
direction, write data and privilege) and tags the record with the serial
number of the newest validated checkpoint, which is the checkpoint forced at
the access's boundary. The response is added to the record when it arrives.
An AXI error response and a bus timeout are recorded like data. The record
carries SECDED. There is one record, and a new commit overwrites it. A new
access is not committed while the response of an earlier access, committed
before a rollback, is still outstanding, so a late response always lands in
the record of its own access.

The record is retired when a later checkpoint is validated. Such a checkpoint
lies after the recorded access, because the access blocks retirement, so a
rollback can never need the record again. Retiring it also keeps a wrapped
serial number from ever matching a stale tag.

The record's presence is the valid bit of its request word and is covered by
the same SECDED as the rest of that word. A commit writes the request word
with the bit set, the retirement writes it back with the bit clear and fresh
check bits, and the functional reset loads a correctly coded empty word. A
single-bit error anywhere in the request word, the valid bit included, is
therefore corrected and reported as ``LOG_CORR``, and the record neither
disappears nor comes back. The other record words are checked only while the
record exists.

After a rollback the record is armed exactly when it exists and its tag is
the serial number of the rollback target, whether or not replay is active.
An uncorrectable request word at that point escalates by rule 5 in cycle A+2,
where A is the arm cycle (see `Rollback`_), because neither the presence nor
the tag can be trusted and an access answered wrongly, or issued a second
time, cannot be undone. The other words are read at the arm only when the
record is armed. A record that exists but is not armed has its request word
checked and nothing else, so an error in one of its other words is neither
reported nor escalated, and the first device access goes through the gate as
a new one.
The target then lies immediately before the recorded access, so that access is
the first instruction after the resume.

.. list-table:: First device access after a rollback
   :header-rows: 1
   :widths: 8 22 70

   * - Rule
     - Record
     - Outcome
   * - 1
     - armed, request equal
     - Answered from the record without a bus transaction. If the response is
       still outstanding, the access waits at the gate until it arrives. A
       recorded error gives the same access fault as the first time.
   * - 2
     - armed, request different
     - Escalation.
   * - 3
     - not armed
     - A new access, which goes through the gate normally.

An armed record is read in every cycle from the arm until the re-executed
access is answered. This includes the cycles after the access has been
matched against the record, while it waits at the gate for a response that is
still outstanding, and the cycle in which the gate takes its answer, whose
words are the ones it answers from. An error found in a record word in that
time is treated like one found at the arm. The check result of a read in
cycle c is reported in cycle c+2, so an error present at the arm in cycle A
is reported in cycle A+2, and a word that goes bad in a later cycle c, while
the record is read, is reported in cycle c+2. An uncorrectable word escalates
by rule 5 in that cycle and the access is not answered, also when the word
goes bad in the answer cycle. A corrected word is reported as ``LOG_CORR`` in
that cycle, and not again while it stays in error, and the access is answered
with the corrected data. Each of the four words (request, write data,
response data and response flags) is checked and reported on its own, so a
word that is corrected while another one is already in error is reported too.
The reading ends early when the rollback controller stops after an
escalation, so no record error is reported after the escalation cycle.

While the record is armed, the core takes no live interrupt and no debug
entry. The hold-off ends when the re-executed access is matched against the
record, and the core takes no interrupt while it presents a device access, so
no interrupt is taken before the recorded access retires or faults. A live
interrupt that became pending while the access waited before the alarm is
therefore taken after the access, as it was the first time, and the
interrupt handler's own device access can never meet the record of the
interrupted one.

Undo log
--------

Every DTCM store or AMO reads the old word for its SECDED merge. That read
provides the undo entry, the DTCM word address and the old data with its own
SECDED, which is appended in program order when the store is performed,
before comparison. The log holds 256 entries.

A store that leaves the log at or above its high-water mark raises a checkpoint
request (see `Checkpoint requests`_). A store that finds no free entry waits in
writeback with its TCM request presented, and a checkpoint boundary is placed
before it, so the wait
ends at the next validation. With the boundary timing above, at most one more
store is performed after the high-water cause before the core is held, so a
store waits only while a checkpoint is already under way.

A rollback unwinds the log newest entry first, one entry per cycle, down to
the target's undo position. Each old word is written back to the DTCM with
fresh check bits. A single-bit error in an entry is corrected and reported as
``LOG_CORR``. An uncorrectable entry escalates by rule 3 and is not written
back, because its address cannot be trusted. The newest entry is read five
cycles after the flush, and each entry's check result is reported four cycles
after its read. When the DTCM holds off no unwind write, the entry of age k
(0 for the newest) is presented to the DTCM in cycle flush + 8 + k, and an
uncorrectable one escalates in cycle flush + 9 + k.

Replay log
----------

The replay log holds the asynchronous events of the program since the newest
validated checkpoint, each with the step count at which it happened, so that
re-execution after a rollback sees them at the same step counts. It holds 64
entries.

.. list-table:: Replay entries
   :header-rows: 1
   :widths: 18 34 48

   * - Kind
     - Recorded from
     - Fields
   * - interrupt
     - A trap entry with ``ret_trap_kind`` 2.
     - Step count, cause.
   * - debug entry
     - A trap entry with ``ret_trap_kind`` 3 and cause 3 (halt request).
     - Step count.
   * - input read
     - A retirement with ``ret_input_read`` set.
     - Step count, value.

The step count of an entry is the ``ret_step`` of its event. Exceptions,
``ebreak`` and every other synchronous event follow from the program and are
not recorded. This includes a debug entry made by ``ebreak``, which is
executed again on re-execution.

Recording
~~~~~~~~~

The recorder taps the verified retire stream. An event is written four cycles
after its retirement when the comparator has passed its cycle, so an entry
exists only for a compared event. The first failed compare stops the stream.
No event that retired in the cycle of the failing output or later is written,
even if its own compare passes. This matters when the main core's TCM write
data is flipped and both cores then load and retire the same wrong value.

The log's occupancy is counted when an event retires, not when it is written.
These reserved entries are released again if an alarm discards the event. The
high-water cause is taken from this reserved count. When it reaches 63, an
input read waits as the oldest instruction, and interrupts and debug requests
are not taken, until the next validation frees entries. The count can pass
the high-water mark before that validation, for example when an input read is
already in writeback as the high-water checkpoint freezes the core, because
that read still retires in the drain. The hold starts one entry short of the
depth because an input read that has sampled its value in writeback and an
interrupt already taken in the memory stage can still retire, one after the
other, after the count was read. The hold does not apply while replay is active, because the
recorder is then off and a replayed event takes no new entry. It applies again
in the cycle in which the last event before the horizon appears on the retire
port, because the input read behind that event can already be in writeback
and would otherwise retire into a full log. An event that retires after the
alarm reserves no entry.

Replay
~~~~~~

After a rollback the replayer presents the oldest unconsumed interrupt or
debug entry (its step count, kind and cause) and, at the same time, the value
of the oldest unconsumed input read to the main core, and two cycles later
through the skew to the checker. While replay is active:

* an interrupt or debug entry is taken exactly when the core's step count
  equals the recorded one,
* an input read returns the recorded value,
* live interrupts and debug requests are ignored, and ``wfi`` retires without
  waiting,
* the recorder writes nothing, and the log's verified position advances as
  the replayed events pass the verified stream, so a checkpoint validated
  during replay latches the right replay position.

The replayer must present the value of the next input read within 2 cycles of
the previous input read appearing on the main core's retire port. The core
holds an input read in writeback until 2 cycles after the previous one has
retired, so it never takes a value before the replayer has presented it.

The replayer reads the entries to replay in log order, at most one a cycle,
into a queue of two entries. The first entry is read in the rewind cycle A
(see `Rollback`_) and the second in cycle A+1. After that, an entry is read in
every cycle that starts with at most one entry in the queue, counting the
entry read in the cycle before. An entry read in cycle c enters the queue in
cycle c+2. The presented input read and the presented interrupt or debug
entry each have a slot. In every cycle the oldest queued entry moves to the
slot of its kind when that slot is empty or its entry is consumed in that
cycle, and the second queued entry does the same when it is of the other kind
than the oldest. A moved entry is presented from the next cycle. An entry is
consumed in the cycle in which its event appears on the main core's retire
port. The reading stops when replay ends or the rollback controller stops.

The check result of an entry read in cycle c is reported in cycle c+3. An
uncorrectable entry escalates by rule 4 in that cycle, and a corrected one is
reported as ``LOG_CORR`` then. With input reads only, for example, entries 0,
1 and 2 of a replay are read in cycles A, A+1 and A+3, and entry j of 3 or
more in the cycle after entry j-3 is consumed.

The horizon is the step count after the last event that passed comparison
before the alarm. Replay ends when the core's step count reaches the horizon,
and every entry must have been consumed by then. Recording resumes with the
first event whose step count is at the horizon or beyond, after the last
replayed entry. Live interrupts are then taken again, subject to the hold-off
of an armed gate record.

Cycle counter after a rollback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rollback restores ``mcycle`` exactly to its checkpoint value, like every
other register. During replay, each replayed read of ``cycle`` or ``mcycle``
also loads ``mcycle`` with the recorded value, and the counter counts on from
there unless ``mcountinhibit.CY`` is set. A replayed read with ``rd`` =
``x0`` reports zero and does not load the counter, and a CSR write to
``mcycle`` by the replayed instruction itself takes precedence over the load.
Every read before the horizon returns
its recorded value, and a later read sees a counter that has counted on from
the last of them, so reads never go backwards. When ``mcountinhibit.CY`` is
set, the counter does not move at all across a rollback. After a rollback
``mcycle`` runs behind the clock by the cycles of the discarded stretch and of
the rollback itself. ``time`` follows ``mtime`` and is not affected.
``minstret`` is restored and counts the re-executed instructions again.

Rollback
--------

An alarm in a build with the rollback path starts a rollback to the newest
validated checkpoint.

.. list-table:: Rollback sequence
   :header-rows: 1
   :widths: 8 14 78

   * - Step
     - Cycle
     - Action
   * - 1
     - T
     - The alarm is high. The gate drops every access that has not been
       committed, and every access presented until the resume, because the
       halted core still drains into the gate. The shadow and the recorder
       stop. A tapped checkpoint that
       awaits validation becomes invalid, and reserved replay entries of
       unverified events are released. The main core is halted, and the
       controller pulses its flush (``ctl_flush``) once the core reports
       idle (``stat_idle``, see `Pipeline timing`_), or after four halted
       cycles while the core presents a device access that the gate will not
       answer before the flush (one dropped by the alarm, or a committed one
       whose response is still outstanding) or a data access that is not
       accepted (a store that waits for an undo entry, for example), and
       after seven halted cycles
       in any case, because a flipped pipeline flop can keep the core from
       ever reporting idle. The horizon and the target are latched.
   * - 2
     - T+1
     - ``FAULT_STATUS.ALARM`` and ``STATUS.ROLLBACK`` are set.
   * - 3
     - T+2
     - The checker core is flushed and halted, through the skew.
   * - 4
     - from flush + 5
     - The undo log is unwound down to the target's position (see
       `Undo log`_). It starts when the TCM has delivered the old data of
       every store accepted before the flush, which takes four cycles. In
       parallel the restore port writes the 58 restore words into both
       cores, one a cycle, with the data decoded separately for each core
       (see `Restore`_). The shadow's current view is set back to the
       checkpoint view.
   * - 5
     - A
     - The replay log is rewound to the target's replay position. Replay is
       set with the horizon when the target's step count is below it, and the
       past-horizon cause is raised otherwise. The gate record is armed when
       its tag is the target. Cycle A is the later of flush + 69 and
       flush + 12 + n for an unwind of n entries, that is, four cycles after
       the last restore word has reached the checker core and five cycles
       after the DTCM has taken the last unwind write.
   * - 6
     - R
     - Both cores resume from the restored PC. The comparators are masked
       until both flushed cores have filled the output delay, and are armed
       again as described in `Arming`_.
   * - 7
     - F
     - The first retirement after the resume completes the rollback.
       ``STATUS.ROLLBACK`` clears in cycle F+1, and the controller reports
       the recovered fault in cycle F+1, so ``FAULT_STATUS.RECOVERED`` is set,
       ``ROLLBACK_COUNT`` increments and ``LAST_RECOVERY`` is loaded in cycle
       F+2. ``STATUS.REPLAY`` is set while replay is active.

A committed device access whose response is still outstanding at the alarm is
not waited for. It completes into the record, and its re-execution waits at
the gate for that record (see `Gate record`_).

Restore
~~~~~~~

The restore order is the PC, ``x1`` to ``x31``, and then the other 26 words of
the state tap in their tap order, from the mode word to ``dscratch0`` (see the
interface specification, State tap fold). The GPRs come from the shadow's
checkpoint view and the other words from the target's CSR buffer. Word i of
this order is read in cycle flush + 5 + i, written to the main core in the
next cycle and to the checker core two cycles later. Its check result is
reported in cycle flush + 7 + i, so an uncorrectable word escalates by rule 6
in that cycle and a corrected one is reported as ``LOG_CORR`` then. The
restore does not wait for the unwind, so this cycle does not depend on the
number of entries to unwind or on the DTCM.

Recovery time
~~~~~~~~~~~~~

The recovery time is the number of cycles from the alarm cycle T to the first
retirement after the resume F, not counting the cycles in which the main core
waits after the resume for a device response or an interrupt. These are the
cycles in which

* a device access waits for its response, from the first cycle in which its
  compare and checkpoint wait are over (the cycle in which it is committed or
  answered from the record, or its first cycle held because the bus is still
  busy with an access committed before the alarm) to the cycle before the
  response is returned to the core, and
* a ``wfi`` waits for an interrupt or debug request after replay has ended
  (the main core's WFI status ``stat_wfi`` is high).

A device wait is bounded by ``BUS_TIMEOUT``. A ``wfi`` wait lasts as long as
the program's own interrupt sources leave it, as it would without the fault,
and the watchdog covers a core that is never woken. ``LAST_RECOVERY`` holds
the recovery time of the most recent completed rollback or forward recovery,
counted the same way.

The recovery time is at most 400 cycles with a full undo log of 256 entries.
The unwind dominates at one entry per cycle, the restore of 58 words runs
in parallel, and the flush, resume and pipeline refill add about 35
cycles, so a full log takes about 290 cycles. The rollback controller counts
the same cycles and escalates when its count passes 400.

Recovery window
~~~~~~~~~~~~~~~

The recovery window opens with the alarm and closes when a checkpoint with a
step count at or beyond the horizon is validated. The past-horizon cause
requests that checkpoint as soon as replay ends. When the target is already at
the horizon, that request is served by reusing the target, nothing is
validated, and the window stays open until the next validated checkpoint, so a
fault that repeats at once after the resume escalates instead of rolling back
to the same checkpoint again. An alarm inside the window
escalates, whether it arrives during the rollback, during replay or after it.

Forward recovery
----------------

In triple-core mode (``MODE.TRIPLE`` set) a third core runs the program four
cycles behind the main core, and after most single faults the island recovers
forward from the state that two cores agree on. A core that agrees with a
second core is frozen at the alarm and becomes the donor. Its retired
architectural state in the freeze cycle is the recovery point P. P is copied
into a CSR buffer and the register shadow, all three cores are restored to it
and resume from it, so verified work is not executed again and nothing is
replayed. The sequence reuses the rollback's flush, unwind, restore and resume
with P as the target. When no donor can be trusted, the island rolls back as
in lockstep mode.

Two kinds of alarm start the sequence. The main/checker alarm (``cmp_alarm``)
is high in cycle T for a divergent main core output of cycle T-4, as in
lockstep mode. The third-core alarm (``cmp_third_alarm``) is high in cycle T
for a divergent output that the third core drove in cycle T-2, which belongs
to the main core's program cycle T-6.

.. list-table:: Donor and recovery point
   :header-rows: 1
   :widths: 22 26 26 26

   * - Alarm in cycle T
     - Donor candidate
     - Frozen holding
     - Recovery cycle C
   * - main/checker alarm only
     - third core
     - its outputs of program cycle T-4
     - T-4
   * - third-core alarm only
     - checker core
     - its outputs of program cycle T-2
     - T-2
   * - both in cycle T
     - none, rollback
     -
     -

The recovery cycle C is the main core's cycle whose outputs the donor drives
while frozen. A core frozen in a cycle holds every flop at the end of that
cycle and drives the same outputs until it is released. Its retire port then
shows the event that completed in the cycle before (the donor event), whose
register write and CSR effects are already in its flops. P is the state after
the donor event. Its step count is the step count word of the donor's state
tap, which is one more than the ``ret_step`` of the donor event.

Vote
~~~~

Each comparator compares every output of the third core with the main core's
output delayed four cycles and with the checker's output delayed two cycles.
The results of the compares of cycle c are presented in cycle c+2: the
third-core alarm, ``cmp_vote_main`` (every lane agreed with the main core),
``cmp_vote_check`` (every lane agreed with the checker) and ``cmp_vote_split``
(every lane agreed with one of the two, not all with the same one).
``cmp_third_mask`` masks these results as ``cmp_mask`` masks the
main/checker alarm, so a mask in cycle m suppresses every result presented
from cycle m+1 on. The third core's compares are always masked outside
triple-core mode.

After a main/checker alarm in T, the third core drives its outputs of the
divergent program cycle T-4 in cycle T, and the vote on them is presented in
cycle T+2. The controller samples the vote in T+2 and in no other cycle.

.. list-table:: Vote decision in cycle T+2
   :header-rows: 1
   :widths: 34 66

   * - Vote
     - Outcome
   * - ``cmp_vote_check`` only
     - The main core is the minority, unless the DTCM test below sends the
       island to rollback (fallback 5).
   * - ``cmp_vote_main`` only
     - The checker is the minority.
   * - ``cmp_vote_split``
     - Rollback, fallback 3.
   * - any other combination
     - Rollback, fallback 1.

After a third-core alarm in T the main core and the checker agree, and the
checker is the donor when the main/checker compares made up to cycle T pass.
The compares made in T-1 and T are the last ones that count, and their alarm
comes in T+1 and T+2. A main/checker alarm in T+1 or T+2 sends the island to
rollback in that cycle (fallback 1) and does not escalate. The third core is
the minority when neither comes.

Forward sequence
~~~~~~~~~~~~~~~~

The sequence starts in cycle T with an alarm of either kind in triple-core
mode while no rollback or forward recovery is in progress. Every cycle of
the rollback table keeps its meaning unless this table changes it.

.. list-table:: Forward recovery sequence
   :header-rows: 1
   :widths: 8 16 76

   * - Step
     - Cycle
     - Action
   * - 1
     - T
     - Rollback step 1 is taken: the main core is halted, the gate drops
       every access not committed, a tapped checkpoint awaiting validation
       becomes invalid, reserved replay entries are released, and the
       horizon and the target are latched. The verified stream stops for the
       recorder, the interval counter and the horizon, also after a
       third-core alarm. The donor candidate is frozen
       (``rb_freeze_third`` after a main/checker alarm, ``rb_freeze_check``
       after a third-core alarm), and ``rb_donor_sel`` names it from T+1 (0
       the third core, 1 the checker). Both are held through T+3. ``cmp_mask`` is high
       from T after a main/checker alarm and from T+2 after a third-core
       alarm. ``cmp_third_mask`` is high from T+2. When both alarms are high
       in T, nothing is frozen and the island rolls back (fallback 2).
   * - 2
     - T+1
     - ``FAULT_STATUS.ALARM`` (main/checker alarm) or ``ALARM_THIRD``
       (third-core alarm) is set, and ``STATUS.FORWARD`` is set.
   * - 3
     - T to T+2
     - After a third-core alarm the register shadow still takes each
       retirement whose compare passes, up to the compares made in cycle T,
       and stops at the first main/checker alarm. It then holds every
       retirement up to the checker's donor event. A main/checker alarm in
       T+1 or T+2 falls back (fallback 1) in that cycle.
   * - 4
     - T+2
     - Decision. After a main/checker alarm the vote decides as in the table
       above. When the main core is the minority, the DTCM test (see `Undo
       position of P`_) is made in this cycle and can fall back (fallback 5).
       After a third-core alarm the third core is the minority.
   * - 5
     - T+3
     - ``rb_tap_donor`` is high and the donor presents its state tap in the
       same cycle. When the tap's step count equals the step count of the
       newest validated checkpoint, nothing has retired since that
       checkpoint, and it is reused as P. In either case the tap is copied
       into the inactive CSR buffer, the donor event's register write
       (``donor_ret_rd``, ``donor_ret_rd_data`` when ``donor_ret_valid`` and
       ``donor_ret_rd_we`` are set) is written to the shadow's current view,
       and the undo position of P is latched. A reused P is restored from the
       newest checkpoint, so the copy is not read, and the current view is set
       back at the end of the restore as after a rollback.
   * - 6
     - T+4
     - The donor is released. It is halted and flushed through its own
       delay, as the other two cores are.
   * - 7
     - flush
     - The main core is flushed as in rollback step 1 (``ctl_flush`` between
       T+2 and T+8). The checker takes the flush two cycles later and the
       third core four cycles later.
   * - 8
     - from S
     - S is flush + 5. The undo log unwinds down to the undo position of P.
       The restore port writes P into the three cores, word i read in cycle
       S+i and taken by the main core in S+i+1, the checker in S+i+3 and the
       third core in S+i+5, each through its own decoder. P's words are the
       buffer that received the tap and the shadow's current view, or the
       reused checkpoint.
   * - 9
     - S+64
     - Signature check (see `Signature check`_). A failure falls back
       (fallback 4) in this cycle.
   * - 10
     - S+65
     - P is validated, unless it was reused: its buffer becomes the newest
       checkpoint, and the target's step count, serial number, undo position
       and replay position become P's. The shadow's checkpoint view switches
       to the current view, undo and replay entries before P are freed, the
       interval counter restarts and the gate record is retired. The horizon
       is set to P's step count. ``CKPT_COUNT`` does not count P.
   * - 11
     - A
     - A is the later of S+66 and S+7+n for an unwind of n entries. The
       replay log is rewound to P's replay position. P is at the horizon, so
       replay does not start and the past-horizon cause is raised. The gate
       record is armed when its tag is the target, which can only happen
       when P reused the newest checkpoint.
   * - 12
     - R
     - R is A+3. The three cores resume from P. The comparators, the vote
       compares included, are masked until the flushed cores have filled
       their output delays, and then armed.
   * - 13
     - F
     - The first retirement after the resume completes the forward recovery.
       ``STATUS.FORWARD`` clears in F+1, and the controller reports the
       forward recovery in F+1, so ``FAULT_STATUS.FORWARD`` is set,
       ``LAST_RECOVERY``, ``FORWARD_STATUS.MINORITY`` and the
       ``FORWARD_COUNT`` register of the minority core are loaded in F+2.

A forward recovery that falls back in cycle d becomes a rollback from that
cycle. ``STATUS.FORWARD`` clears and ``STATUS.ROLLBACK`` is set in d+1, and
``FORWARD_STATUS.FALLBACK`` is loaded with the reason in d+2. The rollback
keeps T as its alarm cycle, the horizon and the target latched in T and the
flush of step 7, so its remaining steps and cycles are those of the rollback
table. A fallback in T is a plain rollback with ``STATUS.FORWARD`` never set.
After a signature failure in S+64 the rollback unwinds from the position of P
down to the target's position and restores the target, the unwind starting
and word 0 being read in cycle S+65, which takes the place of S in the
rollback timing.

In triple-core mode the restore of a rollback also writes the third core,
through its four-cycle delay and its own decoder, so cycle A of the rollback
table becomes the later of flush + 71 and flush + 12 + n.

Undo position of P
~~~~~~~~~~~~~~~~~~

The DTCM writes a merged word two cycles after it accepted the store or AMO,
and the undo entry is appended in that cycle. A store or SC completes in the
cycle its request is accepted and appears on the retire port one cycle later,
an AMO three cycles later, and only the instruction in writeback presents a
store or AMO. An entry appended in cycle x therefore belongs to the event on
the main core's retire port in cycle x-1 when there is one, and otherwise to
an AMO that appears there in cycle x+1. Entries appended up to cycle C-1
belong to instructions at or before P, and entries appended in C+2 or later
to instructions past P.

The undo position of P is the log position after the entries appended up to
cycle C-1, plus one for an entry appended in cycle C when the main core's
retire port showed an event in C-1, plus one for an entry appended in cycle
C+1 when the donor's retire port shows the donor event. The main core's
output of cycle C-1 has passed comparison by the decision, and the donor event
has agreed with a second core. The log keeps its positions and append flags
of the last four cycles and the main core's retire flags of the last five
for this, and reads no entry. The unwind then covers
every entry appended from C (or C+1) until the flush has drained, at most
about 17. An entry holds the word that was actually overwritten, so a
write to a wrong address is unwound correctly. When P reuses the newest
checkpoint, its undo position equals that checkpoint's.

When the main core is the minority, its writes made in or after the
divergent cycle T-4 are suspect, and a suspect write that belongs to an
instruction at or before P cannot be undone without losing a retired store.
The DTCM test sends the island to rollback (fallback 5) when such a write
exists, that is, when one of the two conditional entries above is counted in
P's position. Because the test uses only the append cycles, the compared
retire port of cycle C-1 and the donor event, a wrong value written by the
main core cannot hide it.

Signature check
~~~~~~~~~~~~~~~

Each core's signature (``main_sig_value``, ``check_sig_value``,
``third_sig_value``) folds its architectural state of the cycle before. A
core's counters hold in every cycle in which it takes a restore word, so in
the second cycle after its last restore word its signature folds exactly the
restored state, ``mcycle`` included. The controller folds the 58 words read
for the restore in the same way. The check passes when the main core's
signature in cycle S+60, the checker's in S+62 and the third core's in S+64
all equal that fold. A difference falls back in cycle S+64 (fallback 4).

The fold is also compared with a signature that does not pass through the
copy from the donor. The core that agreed with the donor holds P in the
recovery cycle C, ``mcycle`` included, so its signature one program cycle
later folds P. The controller takes it in cycle T+1 from the compare copies
of the lockstep pair: the checker's signature delayed two cycles when the main
core is the minority, the main core's delayed four cycles when the checker is
the minority, and the main core's delayed two cycles after a third-core alarm.
When the fold differs from it, the island also falls back in cycle S+64
(fallback 4). This catches a fault in the frozen donor, in its tap or in the
copy into the CSR buffer and the shadow, which the three restored cores would
otherwise share. When P reuses the newest checkpoint nothing is copied and the
restored ``mcycle`` is the checkpoint's, so this comparison is left out.

The donor's own signature in the freeze cycle folds its state before the
donor event, so it equals the fold of P only when no donor event is shown.
It is therefore not used by the check.

Recovery window after a forward recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The recovery window opens in T. The validation of P does not close it. It
closes when a checkpoint tapped after the resume is validated, and the
past-horizon request served by reusing P does not count, so a fault that
repeats once per loop iteration escalates at its second alarm. An alarm of
either kind from R on, while the window is open, escalates by rule 1. The
third-core alarms in T+1 and T+2 after a main/checker alarm, and the
main/checker alarms in T+1 and T+2 after a third-core alarm, belong to the
decision and never escalate.

Recovery time
~~~~~~~~~~~~~

The recovery time of a forward recovery is counted from T to F as for a
rollback, with the same exclusions and the same limit of 400 counted cycles
(rule 2). With the flush in T+2, R is T+76 and the first retirement follows
after the pipeline refill, about 82 cycles after the alarm. A flush that waits
the full seven halted cycles adds 6, and an unwind of more than 59 entries,
which the flush drain cannot produce, would move A. After a signature failure
the rollback that follows takes its own unwind and restore from S+65, so with
a full undo log the total is about 345 cycles.

Fallbacks, status and faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Fallbacks to rollback
   :header-rows: 1
   :widths: 10 44 16 30

   * - Reason
     - Condition
     - Cycle d
     - Checked after
   * - 1
     - No majority: the vote agrees with neither core, or with both, or a
       main/checker alarm follows a third-core alarm.
     - T+2 after a main/checker alarm, T+1 or T+2 after a third-core alarm
     - either
   * - 2
     - Both alarms in one cycle.
     - T
     - either
   * - 3
     - Lanes split between the two compares.
     - T+2
     - main/checker alarm
   * - 4
     - Signature check failed.
     - S+64
     - either
   * - 5
     - A main-core DTCM write in or after cycle T-4 for an instruction at or
       before P.
     - T+2
     - main/checker alarm, main core minority

.. list-table:: Registers and fault bits
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Behaviour
   * - ``STATUS.FORWARD``
     - Set in T+1 when the sequence starts as a forward recovery, clear in
       F+1, in d+1 after a fallback, or in e+1 after an escalation in e.
   * - ``FAULT_STATUS.ALARM_THIRD``
     - Set in T+1 for a third-core alarm in T that starts the sequence, comes
       with a main/checker alarm, or escalates inside the recovery window.
       ``ALARM_COUNT`` counts it like ``ALARM``.
   * - ``FAULT_STATUS.FORWARD``
     - Set in F+2 of a forward recovery, in the recovered class.
       ``FAULT_STATUS.RECOVERED`` and ``ROLLBACK_COUNT`` are left to
       rollbacks, fallbacks included.
   * - ``LAST_RECOVERY``
     - Loaded in F+2 with the recovery time of a rollback or a forward
       recovery, whichever completed last.
   * - ``FORWARD_STATUS.MINORITY``
     - Loaded in F+2 with the minority core (0 main, 1 checker, 2 third
       core). 3 until the first forward recovery after power-on.
   * - ``FORWARD_STATUS.FALLBACK``
     - Loaded in d+2 with the reason of the newest fallback. 0 until the
       first fallback after power-on. A forward recovery leaves it unchanged.
   * - ``FORWARD_COUNT_MAIN``, ``_CHECK``, ``_THIRD``
     - The counter of the minority core increments in F+2, saturating.

Escalation during a forward recovery follows the rollback's rules. Rule 1
applies as given above, rule 6 also covers the third core's decoder, whose
report of word i comes four cycles after the main core's (flush + 11 + i),
and rules 4, 7, 8 and 9 cannot apply because nothing is replayed.

Interface to the lockstep pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Dir
     - Timing
   * - ``cfg_triple``
     - in
     - ``MODE.TRIPLE``.
   * - ``cmp_third_alarm``
     - in
     - Cycle c+2 for a divergent third-core output of cycle c.
   * - ``cmp_vote_main``, ``cmp_vote_check``, ``cmp_vote_split``
     - in
     - Cycle c+2 for the vote compares of cycle c.
   * - ``cmp_third_mask``
     - out
     - Masks the third-core alarm and the vote from the next cycle on. High
       outside triple-core mode.
   * - ``rb_freeze_third``, ``rb_freeze_check``
     - out
     - The core holds every flop at the end of each cycle in which its
       freeze is high. Applied directly, not through a delay.
   * - ``rb_donor_sel``
     - out
     - Selects the donor for the tap and retire port, 0 third core, 1
       checker.
   * - ``rb_tap_donor``
     - out
     - The donor's ``ctl_tap``. ``donor_tap_valid`` and ``donor_tap_data``
       answer in the same cycle.
   * - ``donor_ret_valid``, ``donor_ret_step``, ``donor_ret_rd``,
       ``donor_ret_rd_we``, ``donor_ret_rd_data``
     - in
     - The selected donor's retire port as it drives it, so while frozen the
       donor event.
   * - ``main_sig_value``, ``check_sig_value``, ``third_sig_value``
     - in
     - Each core's signature as it drives it, not delayed.
   * - ``main_sig_d2``, ``main_sig_d4``, ``check_sig_d2``
     - in
     - The main core's signature delayed two and four cycles and the
       checker's delayed two cycles, as the compares see them.
   * - ``restore_uncorr_third``
     - in
     - High in the cycle in which the third core takes an uncorrectable
       restore word.

Escalation
----------

Escalation sets ``FAULT_STATUS.ESCALATED``, which is fatal, so ``safe_state``
is asserted. Each rule also sets the fault bit of its cause in the same cycle,
as given in the table. An escalation in cycle e reports ``ESCALATED`` and the
fault bit of its cause in cycle e, so both are set, and ``safe_state`` is
asserted, in cycle e+1 (see the interface specification, Fault collection).
The cycle of each storage rule is given with the read that finds the error:
rule 3 in `Undo log`_, rule 4 in `Replay`_, rule 5 in `Gate record`_ and
rule 6 in `Restore`_. When two reads find errors, the earlier escalation
cycle decides the rule.

.. list-table:: Escalation conditions
   :header-rows: 1
   :widths: 8 64 28

   * - Rule
     - Condition
     - Fault bits
   * - 1
     - An alarm inside the recovery window, including during the rollback.
       In triple-core mode a third-core alarm counts as well (see `Recovery
       window after a forward recovery`_).
     - ``RB_WINDOW``, ``ESCALATED``
   * - 2
     - The rollback has not reached its first retirement after 400 counted
       cycles (see `Recovery time`_). Test ``rb_limit``.
     - ``RB_LIMIT``, ``ESCALATED``
   * - 3
     - An uncorrectable undo entry read by the unwind.
     - ``LOG_UNCORR``, ``ESCALATED``
   * - 4
     - An uncorrectable replay entry read by the replayer.
     - ``LOG_UNCORR``, ``ESCALATED``
   * - 5
     - An uncorrectable request word when a rollback arms the record, or an
       uncorrectable word of an armed record read to answer an access, from
       the arm through the wait of the matched access for an outstanding
       response to the cycle in which the answer is taken (see
       `Gate record`_). Tests ``rb_record_uncorrectable``,
       ``rb_record_uncorr_after_commit`` and ``rb_record_uncorr_at_answer``.
       A record that is not armed does not escalate on its other words (test
       ``rb_record_unarmed_data_double``).
     - ``LOG_UNCORR``, ``ESCALATED``
   * - 6
     - An uncorrectable word of the target CSR buffer or of the shadow's
       checkpoint view read by the restore, or of P's words in a forward
       recovery, including the third core's decoder in triple-core mode.
     - ``LOG_UNCORR``, ``ESCALATED``
   * - 7
     - During replay, an input read whose next entry is not an input read of
       the same step count, or an input read with no entry left.
     - ``RB_MISMATCH``, ``ESCALATED``
   * - 8
     - During replay, a recorded interrupt or debug entry that the core does
       not take at its step count, because it reaches a later step count first
       or cannot take the entry there.
     - ``RB_MISMATCH``, ``ESCALATED``
   * - 9
     - Replay reaches the horizon with entries not consumed. Test
       ``rb_replay_short``.
     - ``RB_MISMATCH``, ``ESCALATED``
   * - 10
     - While the gate record is armed, the first event after the resume is
       not a device access, or is a device access that differs from the
       record.
     - ``RB_MISMATCH``, ``ESCALATED``

After an escalation
~~~~~~~~~~~~~~~~~~~

Escalation stops the rollback where it stands. The unwind stops at an entry
boundary. An entry whose DTCM write has been issued completes with fresh check
bits, and no later entry is written, so no word is torn. A write counts as
issued from the cycle in which the undo log presents it to the DTCM, and the
writes presented before the escalation cycle are the issued ones, so a write
that the DTCM holds off then stays presented until the DTCM accepts it. When
the DTCM holds off no write, an escalation in cycle e during the unwind of n
entries therefore leaves the newest min(n, e - flush - 8) entries written
back. The DTCM then holds the result of the entries written back before the
escalation, applied newest first, and every other word keeps
its value from before the rollback. An uncorrectable entry is never written
back, so after rule 3 exactly the entries newer than it have been applied. The
restore, the replay log and the record arm stop in the same cycle. Replay
never starts in or after the escalation cycle. The cores stay halted until
``por_n``, as in every safe state (see the interface specification, Safe
state), and no unwind write follows a functional reset.

Recovery corner cases
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - An alarm and an interrupt in the same cycle
     - The alarm wins. A trap entry whose cycle is at or after the first
       failed compare is never recorded and is discarded by the flush.
       Because interrupt inputs are levels, the interrupt is taken again after
       replay ends if its input is still asserted, at a step count at or
       beyond the horizon. It was never verified, so no step count has to be
       kept for it.
   * - A mismatch during a checkpoint copy
     - An alarm in cycles b to b+4 of a tap leaves that buffer invalid, and
       the rollback goes to the newest validated checkpoint in the other
       buffer. Nothing was
       freed for the invalid checkpoint, so the undo and replay logs still
       reach back to the target. A device access that waited for the invalid
       checkpoint was not committed and is dropped. It runs again as a new
       access, unless the record is armed because it belongs to the target.
   * - A fault in the checker core only
     - The alarm comes four cycles after the main core drove the compared
       output, two cycles after the checker's divergence, and the outcome is
       the same as for a fault in the main core.
   * - An LR/SC reservation spanning a rollback
     - The reservation (valid bit and address) is part of the state tap and
       is restored with the checkpoint. A reservation set after the
       checkpoint is lost with the rest of the discarded state. While the
       cores run, nothing but the core changes DTCM data, so a re-executed SC
       succeeds or fails as it did the first time.
   * - An AXI error response on a device load at a forced checkpoint
     - The error is recorded like data, and the load takes a load access
       fault. The trap entry advances the step count, so a device access at
       the start of the handler forces a checkpoint of its own. A rollback to
       the load's checkpoint answers the re-executed load from the record
       with the same access fault, and no bus transaction is issued.
   * - A bus timeout on a committed access during a rollback
     - The timeout completes the access with a recorded error, which the
       re-executed access receives from the record.
   * - A ``wfi`` as the first instruction after the resume, with its
       interrupt more than 400 cycles after the alarm
     - The target was tapped before the waiting ``wfi``, so there is no
       replay and the ``wfi`` waits again. Its wait is not counted, the
       rollback completes when the ``wfi`` retires, and the interrupt is taken
       at the same step count as without the fault. Test
       ``rb_first_wfi_wait``.
   * - A new device access to a slow device as the first instruction after
       the resume
     - The access follows a periodic boundary and reuses its checkpoint. An
       alarm after the validation and no later than the commit decision drops
       the access, which is issued once after the resume. Its wait from the
       commit to the response is not counted. Test ``rb_first_access_slow``.
   * - The first device access after the resume is not armed, and an access
       committed before the alarm has timed out with its transaction still
       open
     - The access goes through the gate as a new access. The timeout has
       completed the earlier access, so a register access is not held behind
       the open transaction, and an AXI access completes at once with an error
       (see `Bus timeout`_). Its wait for its own response is not counted.
       Test ``rb_unarmed_behind_response``.
   * - ``rst_n`` during a rollback
     - The functional reset goes ahead. A functional reset asserted between
       T and F sets ``FAULT_STATUS.RB_INTERRUPTED`` in the power-on domain,
       which is fatal. The DTCM can hold stores that were not unwound. An
       escalation between T and F does not end this interval, because F never
       comes, so the functional reset that follows such an escalation also
       sets ``RB_INTERRUPTED``.
   * - A build without the rollback path
     - An alarm is fatal. ``FAULT_STATUS.ALARM``, ``ALARM_FATAL`` and
       ``safe_state`` are set in cycle t+5, the cores are halted and the AXI
       master is quiesced. There are no checkpoints, forced checkpoints or
       gate records, and the gate commits a device access when its compare
       has passed.

Recovery protocol models
------------------------

The ordering and replay rules above were model-checked in Murphi before the
RTL was written, with two models in ``dv/murphi``. ``make model`` runs both
through ``dv/murphi/run_models.sh``, which fails if either model reports an
error or a deadlock, or runs past five minutes. A model runs with every
recovery rule of this section in force. Each rule that a review or a model
rejected is kept as a constant that selects it, so setting that constant to
false reproduces the counterexample. The collisions that each model must
reach are written as cover properties, and a cover that is never reached fails
the run as well. The run times were measured on an eight-thread machine shared
with other jobs.

.. list-table:: Models
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Model
     - Size
     - States
     - Rules fired
     - Run time
   * - ``recovery_msg.m``
     - Three AMOs on one DTCM word, then one device load and one input read,
       one interrupt whose handler makes one device store, undo log of 2,
       replay log of 2, two checkpoint buffers with a 2-bit serial number, up
       to three events between retirement and comparison, one fault
     - 89,130
     - 145,003
     - 2 s
   * - ``recovery_pipe.m``
     - Execute, memory and writeback stages with the four-cycle compare
       pipeline, loads with an optional extra memory cycle, stores, device
       accesses, input reads, ``wfi`` and trap entries, undo log of 3 with its
       high-water mark at 1, one fault
     - 365,737
     - 2,155,209
     - 94 s

The message model treats the units as processes that exchange messages
(retirements, requests, taps, commits, bus responses and the rollback steps),
and a message that arrives in a state that does not expect it is an error. It
checks that nothing uncompared is issued, that the device load and the
handler's store are each issued exactly once over any rollback, that the DTCM
word and the register equal the target checkpoint when the cores resume, that
the shadow never holds an uncompared value, that an interrupt is re-executed
at its original step count, that a single fault never escalates, and that the
program always completes. The program sets ``mcountinhibit.CY``, and the model
checks that ``mcycle`` stays at zero.

The pipeline model runs cycle by cycle with the boundary timing, the
validation rule and the lockstep detection timing of this specification. It
checks that nothing retired at or after the first failed compare is written
to the shadow or the recorder, that no event after a boundary is written
before its validation, that the replay position at validation covers every
entry before the boundary, that no undo entry after the boundary is freed, that
the freeze never exceeds 8 cycles, that a tap never needs a third buffer, that
a presented device access is never squashed, that a store waits for an undo
entry only while a checkpoint is already under way, and that instructions keep
retiring. Its longest freeze is 4 cycles.

Neither model covers split mode, a second alarm, the bus timeout as a
separate event from an error response, the LR/SC reservation, SECDED errors
in the logs, the record or the buffers, or the recovery time. Debug entries
follow the same rules as interrupts and are not modelled apart. The message
model checks the cycle counter rule only with ``mcountinhibit.CY`` set. The
pipeline model stops at the alarm and lets the compare pipeline drain, so the
rollback and replay themselves are covered by the message model alone. It
has no fetch or decode stage and no multiply or divide timing.

.. list-table:: Rules settled by the models
   :header-rows: 1
   :widths: 22 12 40 26

   * - Rejected rule
     - Model
     - Counterexample
     - Rule adopted
   * - Live interrupts enabled as soon as replay ends
     - message
     - Device load committed under the target, interrupt pending during its
       wait, fault before its retirement is verified. The horizon equals the
       target, the interrupt is taken first and the handler's store meets
       the load's record.
     - Hold-off while the record is armed
   * - Reuse when nothing has retired
     - message
     - Device load at a forced checkpoint gets an error response, the handler
       store reuses the checkpoint and overwrites the record, a later fault
       re-executes the load against the store's record.
     - Reuse only at an equal step count
   * - Record tag compared without retiring the record
     - message
     - Handler store committed, four periodic checkpoints wrap the 2-bit
       serial, a fault rolls back to a checkpoint whose serial equals the
       stale tag, and the next load is compared with the store's record.
     - Record retired at the next validation
   * - ``mcycle`` restored with the elapsed cycles added
     - message
     - Any rollback with ``mcountinhibit.CY`` set moves ``mcycle``.
     - Exact restore, loaded by replayed reads
   * - Undo position latched at validation
     - both
     - A counter AMO right after the boundary is freed at validation and
       stays applied after the rollback.
     - Latched at the boundary
   * - Replay position latched at the boundary
     - pipeline
     - An interrupt entry retiring within three cycles before the tap is not
       yet recorded when the position is latched.
     - Latched at validation
   * - Verified stream continues after the alarm
     - both
     - Flipped AMO data. A later AMO to the same word, or a trap entry,
       passes its own compare after the alarm and reaches the shadow or the
       recorder.
     - Stream stops at the first failed compare
   * - Single untagged record
     - message
     - A periodic checkpoint after a committed access is the target, and the
       stale record is armed. The next device access is compared with it and
       escalates, or with no further access the hold-off keeps a pending
       interrupt out for good.
     - Tagged record
   * - Recorder on during replay
     - message
     - Replayed interrupt is recorded again and the log overflows.
     - Recorder off until the horizon
   * - Boundary only after the memory stage drains
     - pipeline
     - ``wfi`` in the memory stage with no interrupt holds the freeze past
       8 cycles.
     - Boundary before a waiting instruction
   * - New boundary while a tap awaits validation
     - pipeline
     - An undo high-water tap, then an interval request with nothing
       retired, which reuses a checkpoint that is not yet valid.
     - Request held until validation
   * - Interrupt taken while a device access is presented
     - pipeline
     - The interrupt squashes a committed access, which runs again after
       the handler.
     - No trap while an access is presented

Directed tests
~~~~~~~~~~~~~~

Each counterexample above is a directed top-level test of the same name in
the top-level test list.

.. list-table::
   :header-rows: 1
   :widths: 18 28 28 26

   * - Test
     - Setup
     - Stimulus
     - Expected outcome
   * - ``rb_record_irq_holdoff``
     - Periodic checkpoint validated, then a device load from a slow AXI
       device.
     - Timer interrupt asserted while the load waits, state flip in the main
       core after the commit and before the load's retirement is compared.
     - One AXI read. The load is answered from the record before the
       interrupt is taken. The handler's device store is issued once. No
       escalation.
   * - ``rb_error_then_store``
     - Device load at a forced checkpoint whose AXI response is SLVERR. The
       handler's first instruction is a device store.
     - State flip after the store's commit.
     - The store gets its own checkpoint. One AXI read and one AXI write in
       total. The retired stream matches the reference. No escalation.
   * - ``rb_stale_record``
     - Interrupt handler with a device store, then at least four periodic
       checkpoints with no device access.
     - State flip, then a device load after the resume.
     - The load is a new access, issued once. No escalation.
   * - ``rb_mcycle_inhibit``
     - ``mcountinhibit.CY`` set, ``mcycle`` read before and after a flip.
     - State flip in the middle of an interval.
     - Every ``mcycle`` read returns the same value, before and after the
       rollback.
   * - ``rb_undo_after_boundary``
     - DTCM counter AMO in the first instructions after a checkpoint.
     - State flip later in the same interval.
     - Final DTCM equals the fault-free run.
   * - ``rb_replay_position``
     - Interrupt taken within three cycles of a checkpoint tap.
     - State flip after that checkpoint is validated.
     - The interrupt is replayed at its original step count. No escalation.
   * - ``rb_stream_stop``
     - AMO on a DTCM word followed within three cycles by a load of the same
       word.
     - Flip of the main core's store data, then a second flip later.
     - Registers after each rollback match the reference.
   * - ``rb_untagged_record``
     - Device store, then a periodic checkpoint.
     - State flip in the periodic checkpoint's interval, then a device load.
     - The load is issued as a new access. Each access is seen once on AXI.
   * - ``rb_replay_high_water``
     - Replay log near its high-water mark with interrupts in the interval.
     - State flip late in the interval.
     - The log does not grow during replay. No escalation.
   * - ``ckpt_freeze_wfi``
     - ``wfi`` in the memory stage with no interrupt pending.
     - Interval request, then an interrupt tens of cycles later.
     - The tap is taken before the ``wfi``. The freeze is at most 8 cycles.
   * - ``ckpt_request_while_tapped``
     - Periodic checkpoint boundary placed one instruction before a device
       access.
     - The device access is presented while the periodic tap awaits
       validation.
     - No second tap. The access reuses the periodic checkpoint after its
       validation and is committed then. ``CKPT_COUNT`` increments once.
   * - ``gate_irq_during_access``
     - Device load from a slow AXI device.
     - Interrupt and debug request asserted in every cycle of the wait.
     - One AXI read. The trap is taken after the load retires.
