Formal verification
===================

The commit gate (``cw_gate``) is proved with SymbiYosys. A formal bench,
``dv/formal/cw_gate_formal.sv``, instantiates the gate with its record
(``cw_gate_rec``), leaves its environment free apart from the assumptions
below, and keeps a small model of each device access beside it: the cycle of
its first presentation, its age, the alarms seen before and after its compare
point, the checkpoint validation, the bus transaction issued for it and the
response owed to the core. A second model holds the record that the
specification's Gate record section describes: the request and tag written at
each commit that is not answered from the record, the response of that
commit's own transaction, the retirement at a validation, and the arming and
outcome of the first access after a resume. The commit cycle is taken from the
gate's own decision (``gate_commit``), whose conditions the safety properties
check through the issued request and the response. The properties compare the
gate's ports with these models. They are written as immediate assertions
of one expression, which is what the Yosys flow accepts, and the same
properties are written as concurrent SVA in
``dv/sva/cw_gate_formal_chk.sv``, a checker bound to every ``cw_gate``
instance in Verilator.

Sizes
-----

The gate is proved at its full datapath widths (64-bit data, 32-bit address,
32-bit timer). The following are reduced.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Value in the proof
     - Reason
   * - ``BUS_TIMEOUT``
     - 0 to 5 cycles, free to change in any cycle
     - Keeps the timer and the progress bounds small. Every timer value in
       that range, including zero, is covered.
   * - ``TAG_W``
     - 2
     - A record tag can then equal the arm tag or differ from it, and the
       tag counter can wrap.
   * - ``cfg_split``
     - Free, changed only while the gate is idle
     - Both modes are proved. The island's second gate (core 1 in split
       mode) has its comparator inputs tied low, its checkpoint hook
       answered in the request cycle and its rollback inputs tied low,
       which is one setting of the free inputs, so the proofs cover it
       too. The sharing of the register block and the AXI master by the two
       gates is not part of ``cw_gate``. The other gate's timed-out transfer
       reaches the proof only as the master's refusal
       (``mst_req_blocked``), free within ``u_blocked_waiting``.
   * - ``gate_replay_arm``, ``gate_replay_tag``, ``gate_rec_retire``
     - Free within ``u_arm_halted`` and ``u_retire_after``
     - The rollback controller and the checkpoint engine are left out.
   * - Record faults
     - One flipped bit of the stored record words, in any cycle
     - Only in ``cover_record``. The proofs reach the same result through
       the stored-word lemmas and the code proof (see `Tasks`_).

Environment
-----------

The core and the bus side are constrained only as far as the specification
binds them. The core may withdraw a request in any cycle, which is broader
than the specification (a flush or a reset), so the proofs also hold for a
withdrawal at the worst moment. The safety tasks also drop ``u_core_holds``,
so they hold for a main core that changes a presented request, as a faulty
one can. The gate must then issue the request as first presented, because
that is the value its compare covers.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assumption
     - Rule
   * - ``u_start_in_reset``
     - The functional reset is asserted in the first cycle. It may be asserted
       again in any later cycle.
   * - ``u_core_holds``
     - A presented request keeps all its fields until its response, or until
       the core withdraws it.
   * - ``u_ckpt_answers``
     - ``gate_ckpt_done`` is raised only for the checkpoint requested for the
       access still presented, from the cycle of ``gate_ckpt_req`` on.
   * - ``u_mst_rsp_open``
     - The AXI master returns a response only for a transaction it has
       accepted and not yet answered. Ready and response latency are free,
       so responses can arrive after the bus timeout.
   * - ``u_reg_rsp_open``
     - The register block returns a response only for a request it has
       accepted and not yet answered.
   * - ``u_blocked_waiting``
     - ``mst_req_blocked`` is raised only in split mode and only while the
       gate's AXI request is valid and the master does not take it in that
       cycle. The master raises it while the other core's timed-out transfer
       holds the channel that the request needs.
   * - ``u_timeout_small``
     - ``BUS_TIMEOUT`` is at most 5.
   * - ``u_split_fixed``
     - ``cfg_split`` changes only while no device access is presented and no
       transaction is open. ``MODE.SPLIT`` can be written only while the
       cores are in boot hold.
   * - ``u_arm_halted``
     - ``gate_replay_arm`` is raised only when the core presents no device
       access in that cycle or the one before, and never in split mode. The
       record is armed while both cores are flushed and halted.
   * - ``u_retire_after``
     - ``gate_rec_retire`` is never raised while a committed access is
       still presented, in the arm cycle, while the record is armed, or in
       split mode. A presented access blocks every later retirement, a
       rollback drops the validation in progress, and with an armed record
       the first instruction after the resume is the recorded access.
   * - ``u_one_fault``
     - ``fault_sel`` selects a stored record bit to flip in at most one
       cycle of the trace in ``cover_record``, and is zero in the other
       sequential tasks. In ``secded`` it is the free index of the flipped
       codeword bit.

The alarm, ``gate_drop`` (the safe-state halt), ``cmp_armed``, the arm tag,
and every data and address field are free. The progress task keeps the
record unarmed (``u_no_arm``) and adds five assumptions that make the
environment responsive. The comparators are armed or the gate is in split
mode (``u_armed``), the checkpoint is validated at most four cycles after the
access is presented (``u_ckpt_bound``), the register block takes a request
after at most one wait cycle (``u_reg_ready_bound``), and it answers in the
cycle after it takes the request (``u_reg_rsp_next``). The AXI master takes a
request after at most one wait cycle, or ``gate_drop`` is high
(``u_mst_ready_bound``), because the bus timer does not run while the
request waits. The AXI response latency stays free, because the bus timeout
bounds it. The ``record_progress`` task takes the same five assumptions with
the arm free.

Properties
----------

An access is presented in cycle t and committed in cycle c, when the gate
decides to issue it. A register or AXI request leaves the gate in cycle c+1.
T is the largest ``BUS_TIMEOUT`` value since the reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_mst_compared``, ``a_reg_compared``
     - In lockstep, an AXI or register request leaves the gate only if, in
       cycle c, the core still presents it, c is at least t+4, and the alarm
       was low in every cycle from t+4 to c. In split mode the comparator
       alarm is ignored and no compare is awaited.
   * - ``a_dropped_not_issued``
     - An access that saw an alarm or ``gate_drop`` in any cycle from t to c
       is never issued.
   * - ``a_issue_validated``
     - With the rollback path, a request leaves the gate only after
       ``gate_ckpt_done`` for its own checkpoint.
   * - ``a_mst_request``, ``a_reg_request``
     - The issued request equals the request as presented in cycle t
       (address, size, write, write data and privilege for AXI, the offset,
       write and low word for the register block), and goes to the register
       block exactly when it is a naturally aligned word in the register
       space.
   * - ``a_mst_hold``, ``a_reg_hold``
     - A request that is not accepted stays valid and unchanged, unless the
       master refuses it outside the safe state.
   * - ``a_blocked_withdrawn``, ``a_blocked_answer``
     - An AXI request that the master refuses in a cycle without
       ``gate_drop`` is withdrawn in the next cycle, and if the access is
       still presented the core gets an error response with zero data in
       that cycle. No timeout is reported for it (``a_timeout_report``).
   * - ``a_stale_model``
     - The gate's stale output (``mst_stale``) is high exactly while a
       timed-out AXI transaction of the gate is open.
   * - ``a_mst_single``
     - No AXI transaction is issued while another AXI transaction or a
       register request is open. This includes a transaction that timed out
       and has not drained.
   * - ``a_reg_single``
     - No register request is issued while another one is open, or while an
       AXI transaction is open that has not timed out.
   * - ``a_rsp_presented``
     - The core gets a response only while an access is presented, and at
       most one per access.
   * - ``a_rsp_committed``
     - The core gets a response only for an access that could be committed,
       so an access dropped before its compare point is never answered.
   * - ``a_rsp_source``, ``a_rsp_error_data``
     - A response that does not come from the access's own transaction, on
       time, is an error with zero data, unless the access was presented
       while the record was armed (then ``a_replay_answer`` applies). A
       late AXI response is therefore never delivered to a later access.
   * - ``a_rsp_data``
     - A response taken from the bus carries that bus response's data (on
       the byte lanes of the address for the register block) and error flag.
   * - ``a_rsp_kept``
     - When its own transaction answers on time and the access is still
       presented, the core gets the response in the next cycle, whatever the
       alarm does after commitment.
   * - ``a_timeout_answer``
     - If the AXI master takes the request issued in cycle c+1 in cycle m,
       has no response by cycle m+``BUS_TIMEOUT`` (the value in cycle c) and
       the access is still presented, the core gets an error response in the
       next cycle. The cycles in which the request waits for the master are
       not counted, except while ``gate_drop`` is high. The master raises its
       valid in cycle m+1, so this is the timing of the specification's Bus
       timeout section.
   * - ``a_timeout_report``
     - ``gate_timeout`` is raised exactly in that cycle, for every timed-out
       transaction that the AXI master accepted or could still accept, with
       its address on ``gate_timeout_addr``. A request held back by the safe
       state (``gate_drop`` high and the master not ready) is not reported.
   * - ``a_reset_quiet``
     - While the functional reset is asserted, no request leaves the gate
       and no response reaches the core.
   * - ``a_issue_bound``
     - With a responsive environment, an access without an alarm is issued,
       or completed with an error where the gate must not issue it, within
       max(T + 1, 4) + 2 cycles of its presentation. The extra cycle is the
       wait of an earlier AXI transaction for the master.
   * - ``a_answer_bound``
     - With a responsive environment, an access that was issued, or saw no
       alarm, is answered within max(T + 1, 4) + max(T, 1) + 4 cycles of its
       presentation.
   * - ``a_record_bound``
     - With a responsive environment, an access presented while the record
       is armed that sees no alarm is answered within max(T, 3) + 3 cycles
       of its presentation, unless it is refused by a record mismatch. Its
       original transaction was issued before the presentation, so it has
       completed into the record by then, including a response that was
       still outstanding at the alarm.
   * - ``a_timer_model``
     - Helper of the safety properties. While an AXI transaction is open
       and has not timed out, the gate's bus target is the AXI master and its
       bus timer equals the model's.
   * - ``a_left_bound``, ``a_record_left``, ``a_record_open``,
       ``a_record_state``
     - Helpers of ``a_record_bound``. An open AXI transaction that has not
       timed out has at most T cycles left. For an access presented while
       the record is armed, the age plus the cycles left to the record's own
       AXI transaction is at most T. A record whose response is missing has
       its transaction open on the AXI or register port. An armed access
       without an alarm or a mismatch is in the gate's record state from
       cycle t+5 until it is answered.
   * - ``a_rec_view``, ``a_rec_absent``, ``a_rec_done_valid``
     - The gate's decoded record (``rec_*``) shows exactly the record of
       the model in the same cycle, because the gate decodes the stored
       words in the cycle that uses them: the request as first presented, the
       tag of the checkpoint validated for that access, and the response of
       its own transaction once it has completed (data, or an error with
       zero data for a timeout, a size error, an AXI access refused while
       a timed-out transaction drains or one refused by the master). A retired record is not valid, and
       the record shows a response only while it is valid.
   * - ``a_rec_double``, ``a_rec_single``
     - Without a flip no record word is flagged uncorrectable or corrected,
       neither by the decode that the gate uses nor on the flags that it
       passes to the rollback controller.
   * - ``a_rec_stored``, ``a_rec_stored_present``, ``a_rec_stored_empty``
     - Lemma on the stored words: while the model holds a record, the four
       stored words equal its request word (valid bit, tag, privilege,
       direction, size and address), write data, response data and response
       flags. The valid bit of the stored request word, which is the
       record's presence, follows the model, and without a record the
       request word is the empty word.
   * - ``a_rec_stored_code``
     - Lemma on the stored words: the check byte of the request word is
       always the code of that word and its index, with or without a
       record, and while a record is present every other check byte is the
       code of its word and index.
   * - ``a_code_corrected``
     - The record code corrects any one flipped bit of the 72 bits of a
       codeword, for every data value and every word index, and reports it
       as a single error and never as a double one. With the code lemma this
       covers a flip that lands on a stored word in any cycle, because the
       word keeps the flip until its next write, which stores a fresh
       codeword. Because the request word is a codeword also without a
       record, this includes a flip of its valid bit in both directions, so
       the record neither disappears nor comes back.
   * - ``a_replay_armed``
     - After an arm pulse the gate is armed exactly when the record decoded
       in the arm cycle is valid and carries the arm tag, whatever its other
       words hold, and it stays armed until the next commit. ``a_rec_view``
       and ``a_rec_absent`` tie the decoded record to the model's.
   * - ``a_replay_mismatch``
     - ``gate_replay_mismatch`` is raised, for one cycle, exactly in the
       cycle after an armed commit whose request differs from the record
       (address, size, direction and privilege, and the write data of a
       store), after an arm that finds the request word uncorrectable, or
       arms the record and finds any of its words uncorrectable, and after
       an uncorrectable word while the access waits, the cycle in which the
       answer would be taken included.
   * - ``a_replay_no_issue``
     - An access committed while the record is armed is never issued.
   * - ``a_replay_answer``, ``a_replay_kept``
     - An access committed against an equal record gets the recorded
       response and nothing else, in the cycle after the cycle in which the
       stored record first holds it, including when its original transaction
       was still outstanding at the commit. The answer is taken from the
       words of that cycle, and only when none of them is uncorrectable.
   * - ``a_replay_silent``
     - An access refused by a record mismatch is never answered.

Cover statements show that each case is reachable: an AXI and a register
issue, both also in split mode, data responses from both, an AXI error
response, a register size error, an access dropped by an alarm, an alarm
after commitment with the response still delivered, a timeout, a timeout
of a request that waited for the master, a late response discarded, an AXI
access refused while a timed-out transaction drains, a register access beside
it, an AXI request refused by the master in its first cycle and after waiting,
an issue after such a refusal, a request withdrawn after issue, back-to-back accesses and a reset in
mid-transaction. The record task adds
an answer from the record with data and with an error, an armed access
waiting for its original transaction, a record mismatch, an arm that finds a
different tag, an answer from a record corrected after a flip, an answer
from a present record whose valid bit was flipped (``c_presence_kept``), and
an arm that finds no record but a flipped valid bit
(``c_presence_not_revived``).

Tasks
-----

.. list-table::
   :header-rows: 1
   :widths: 16 34 20 30

   * - Task
     - Contents
     - Engine
     - Depth
   * - ``prove``
     - Safety properties, default build, without ``u_core_holds``.
     - ``abc pdr -l``
     - Unbounded.
   * - ``no_rollback``
     - Safety properties, ``CW_NO_ROLLBACK`` build, without
       ``u_core_holds``.
     - ``abc pdr -l``
     - Unbounded.
   * - ``progress``
     - ``a_issue_bound`` and ``a_answer_bound`` with the responsive
       environment and the record never armed.
     - ``abc pdr -l``
     - Unbounded.
   * - ``report``
     - ``a_timeout_report``.
     - ``abc pdr -l``
     - Unbounded.
   * - ``cover``
     - Cover statements.
     - ``smtbmc yices``
     - 24 cycles.
   * - ``cover_progress``
     - Cover statements with the responsive environment, which shows that
       its assumptions leave every case reachable. A refusal of a request
       that has waited is left out, because ``u_mst_ready_bound`` has the
       master take it after one wait cycle.
     - ``smtbmc yices``
     - 24 cycles.
   * - ``record_stored``
     - ``a_rec_stored`` and ``a_rec_stored_present``, default build,
       without ``u_core_holds``.
     - ``abc pdr -l``
     - Unbounded.
   * - ``record_code``
     - ``a_rec_stored_code``.
     - ``smtbmc yices``, k-induction
     - Unbounded, inductive at depth 2.
   * - ``record``
     - The other record and replay properties, with the four lemmas
       assumed, without ``u_core_holds``.
     - ``abc pdr -l``
     - Unbounded.
   * - ``record_progress``
     - ``a_record_bound`` and its four helpers with the responsive
       environment and the arm free. The record's stored words are cut out,
       and ``a_rec_view``, ``a_rec_absent``, ``a_rec_done_valid``,
       ``a_rec_double`` and ``a_replay_armed`` are assumed in their place.
     - ``abc pdr -l``
     - Unbounded.
   * - ``secded``
     - ``a_code_corrected``, combinational.
     - ``abc pdr -l``
     - Unbounded.
   * - ``cover_record``
     - Cover statements, with the record ones and one flipped record bit.
     - ``smtbmc yices``
     - 30 cycles.

The first six tasks are in ``dv/formal/cw_gate.sby`` and the record tasks
in ``dv/formal/cw_gate_record.sby``, so that each file stays within the
script's time limit. The rollback sequencing tasks of
``dv/formal/cw_recovery.sby`` have their own table (see `Rollback
sequencing`_). The report property is a task of its own because the
two 32-bit address registers it adds kept the safety proofs from finishing
within four minutes when they shared a task. The record properties are split for a similar
reason. A check byte is the parity of its word, which ``abc pdr`` cannot
learn as clauses, and it did not finish the record properties within twenty
minutes. The code lemma is therefore proved by k-induction on its own, and
the record task assumes it together with the three stored-word lemmas,
which ``abc pdr`` proves in their own task. A bounded check with a flipped
stored bit (``abc bmc3``) reached only 5 cycles in two minutes, so a flip is
proved through the lemmas and ``a_code_corrected`` instead, and shown end to
end by ``cover_record``. There a flip is placed by
``dv/formal/cw_gate_faults.tcl``, which puts an inverter selected by
``fault_sel`` on the input of every stored record bit (201 bits, the four
words and their check bytes). With the record and the lemmas in place,
``abc pdr`` had not decided ``a_record_bound`` after nine minutes, so
``record_progress`` replaces the record's stored words with free values
(``cutpoint``) and constrains their decoded view by the record task's
results. This is
sound because those results were proved for a freer environment than the
responsive one of the bound.

SymbiYosys starts ``abc pdr`` with its anytime schedule (``pdr -l``). The
schedule gives each property a slice of wall-clock time, 200 ms in the first
pass and twice as long in each later pass, and when every open property has
used its slice it rebuilds the frames with the clauses found so far. The
clauses found within a slice therefore depend on the processor time that the
process got in it, so the number of passes, the search and its length change
from run to run and grow with the load. This is the likely reason that
``progress`` once ran past the 900 s limit on a loaded machine. Every ``abc
pdr`` task therefore runs ``abc pdr -l``, where the second ``-l`` cancels the
schedule. Its search is then the same in every run, and its wall time grows
only with the share of a processor it gets. Two runs of ``make formal`` on
the loaded machine of `Results`_ made the same number of SAT calls in each
task (70,764 in ``progress``).

The schedule was first removed from ``progress``, and the measurements behind
that change were taken on one processor, which other work on the machine
shared, and again with two busy loops pinned to that processor as added
load. The first four rows run ``yosys-abc`` on the
task's model, the others the whole task through ``dv/formal/run.sh``. A time
in parentheses is processor time.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Run
     - Added load
     - Results
   * - ``pdr -l`` (before)
     - None
     - 5.9 s, 7.4 s and 11.3 s, in 4, 4 and 5 passes, with a different
       clause count in each run.
   * - ``pdr -l`` (before)
     - Two busy loops
     - 28.8 s, 37.1 s and 84.9 s, in 6, 6 and 8 passes.
   * - ``pdr``
     - None
     - 44.0 s, 45.2 s and 52.4 s, the same search each time.
   * - ``pdr``
     - Two busy loops
     - 202 s, the same search.
   * - Task, before
     - Two busy loops
     - 28.8 s (7.7 s), in 15 passes.
   * - Task, after
     - None
     - 27.0 s (23.8 s), 41.8 s (23.9 s) and 94.5 s (33.5 s), the same
       search each time.
   * - Task, after
     - Two busy loops
     - 107.9 s (35.1 s), the same search.

The change makes the task slower on an idle machine, from about 8 s to
about 25 s of processor time, in exchange for a run time that depends only
on the processor time it gets. For the other eight ``abc pdr`` tasks the
cost is smaller. Run once with the schedule on the machine of `Results`_,
they took 100 s of processor time together, against 120 s without it, and most of the
difference is in ``record`` (21 s against 29 s) and the replay log's
``prove`` (11 s against 20 s). Other settings of the plain search were
tried and were no faster or not stable: ``-n`` took
77 s and ``-r`` 47 s of processor time, ``scorr`` before ``pdr`` took 5 s
with the default seed but had not finished after 128 s with another, and
``a_answer_bound`` alone took 35 s (``a_issue_bound`` alone 3 s to 4 s).
Helper assertions that tie the gate's wait counter, checkpoint flag and bus
timer to the bench model made the plain search stall at frame 7 for more than
590 s, so they were not kept. The safety tasks keep one helper on the bus
timer alone, ``a_timer_model``. Once the timer held while the request waited for
the master, ``prove`` had not finished after more than 400 s without it, and
``pdr -a`` on its model proved every property but ``a_rsp_kept`` within
78 s.

Running
-------

.. code-block:: sh

   make formal
   bash dv/formal/run.sh build/formal

The script runs every task of every ``.sby`` file in ``dv/formal`` and prints
one line per property and one per task. It exits with 1 when a tool is
missing, when a property fails or is left undecided, when a cover point is not
reached, and when the run exceeds ``FORMAL_TIME_LIMIT`` seconds (900 by
default). A property listed in ``dv/formal/known_issues.txt`` (proof, task,
property and reason) is reported when it fails and does not fail the run,
and fails the run when it passes, so that the list is kept current. It
needs SymbiYosys, Yosys with ``read_slang``, ``yosys-abc`` and Yices. The logs and traces are written under the build directory.

In simulation, the bound checker treats the bus-side environment rules and
``u_split_fixed``, ``u_arm_halted`` and ``u_retire_after`` as assumptions, so
a testbench or a rollback controller that breaks them fails. It does not
assume that the core holds its request, because fault injection breaks that
rule on purpose. It skips the compare properties in split mode and the
response-source properties of an access that may be answered from the gate
record. It checks ``a_issue_bound`` and ``a_answer_bound`` only while the
environment has been responsive and the record unarmed since the reset, and
``a_record_bound`` and ``a_record_state`` only while the environment has
been responsive since the reset. It has no ``a_rec_double``, ``a_rec_single``
and stored-word lemmas, because the tests flip record bits without telling
it, and no ``a_code_corrected``, which is combinational. Instead its
``a_rec_view`` accepts a record that differs from the model only when the
gate flags it uncorrectable, and it is checked only in the arm cycle and
while an armed access waits, because a test rewrites the record storage as
an injected fault some cycles before the flip that starts its rollback. For
the same reason the arm decision of ``a_replay_armed`` and
``a_replay_mismatch`` is stated on the decoded request word, which
``a_rec_view`` ties to the model in the arm cycle: a test rewrites the tag
with valid check bits to reach a record that exists and is not armed.

The gate checkers compare with no ``$past``, ``$stable`` or ``|=>``. Every
value of an earlier cycle is held in a checker register that the functional
reset clears, as in the formal bench. ``disable iff`` masks only the clock
edges that sample the reset low, and a reset pulse between two edges clears
the gate without either edge seeing it.

The stored request word has a checker of its own,
``dv/sva/cw_gate_rec_code_chk.sv``, bound to every ``cw_gate_rec``. It checks
that the reset and the retirement load the coded empty word, that a commit
sets the valid bit, that the stored word is a codeword, and that
``rec_valid`` follows the commits and retirements whenever the record is not
flagged uncorrectable. A test changes the stored word to inject a fault, so
the codeword check is suspended from a change that no write made until the
next write.

Not covered
-----------

* Two or more flipped record bits.
* The arbitration between the two gates of split mode, which belongs to the
  register block and the AXI master.
* The rollback sequencing, which has its own bench (see `Rollback sequencing`_).
* The cycle at which ``axi_arvalid`` or ``axi_awvalid`` rises, which belongs
  to the AXI master. The proofs stop at the gate's own ports.
* Progress while the AXI master keeps a request waiting for more than one
  cycle. The safety tasks leave the master's ready free.
* ``BUS_TIMEOUT`` values above 5.

Results
-------

Measured in one run of ``make -j2 formal``, which runs two tasks at a time
through the make jobserver, on an eight-core machine that other work kept at
a load average of 6 to 15. The run took 221 s and 344 s of processor time.
The processor time of a task is the user and system time of the Yosys,
``yosys-abc`` and ``yosys-smtbmc`` processes that SymbiYosys started for it,
with the solvers they started, taken by ``/usr/bin/time`` around each tool
(through the ``YOSYS``, ``ABC`` and ``SMTBMC`` variables of SymbiYosys). It
leaves out about 8 s spent in SymbiYosys itself. Wall times are not given
per task, because SymbiYosys starts the clock of a task while it still waits
for a job slot. The proofs are unbounded, and a cover step is a cycle count
from the start of the functional reset.

The rows below were measured again in the same way after the bus timer
began to wait for the AXI master's take. That run had only the two gate
proof files (``dv/formal/run.sh`` for each, under ``make -j2``), at a load
average of about 8, and took 164 s and 256 s of processor time. The property
counts and cover steps are those of a later run, one task at a time, after
the AXI master's refusal was added, in which every task passed. Its processor
times were not measured.

.. list-table::
   :header-rows: 1
   :widths: 18 14 44 12

   * - Task
     - Properties
     - Result
     - Processor time
   * - ``prove``
     - 22
     - All proved.
     - 31 s
   * - ``no_rollback``
     - 22
     - All proved.
     - 16 s
   * - ``progress``
     - 3
     - All proved.
     - 17 s
   * - ``report``
     - 2
     - Both proved.
     - 8 s
   * - ``cover``
     - 23
     - All reached, at steps 3 to 7.
     - 10 s
   * - ``cover_progress``
     - 22
     - All reached, at steps 3 to 7.
     - 10 s
   * - ``record_stored``
     - 4
     - All proved.
     - 13 s
   * - ``record_code``
     - 2
     - Both proved.
     - 5 s
   * - ``record``
     - 12
     - All proved.
     - 33 s
   * - ``record_progress``
     - 6
     - All proved.
     - 80 s
   * - ``secded``
     - 2
     - Both proved.
     - 7 s
   * - ``cover_record``
     - 31
     - All reached, at steps 2 to 13.
     - 21 s

Every proof task also proves ``a_reset_quiet``, which the counts include.

The safe-state exception in ``a_timeout_report`` follows the Bus timeout
section of the specification: an access that the quiesced master never
accepted completes with an error but raises no timeout report.

Replay log hold level
---------------------

The replay log (``cw_replay_log``) holds at 63 reserved entries, one short of
its depth, and raises its high-water cause at 62. A second bench,
``dv/formal/cw_replay_formal.sv``, shows that the hold level is reached and
proves that no event is then lost. It instantiates the log at a depth of 8,
with the high-water mark at 6 and the hold level at 7, which keeps the same
distances to the depth. The verified stream is the retire port delayed by
four cycles with no alarm, replay is never started, and every event carries
step count zero, because step counts matter only during replay.

The checkpoint engine is modelled as the specification's Checkpoint requests
and Checkpoint boundary sections state it. The rising edge of ``high``, or
a free other cause, requests a boundary, and the request pulse is sent at
once unless a tapped checkpoint awaits validation, in which case it is sent
in the validation cycle. The core is frozen from the next cycle, the tap
comes at a free cycle at most 8 cycles after the first held cycle, the core
is released in the cycle after it, and the validation four cycles after the
tap frees the log through its verified position.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assumption
     - Rule
   * - ``u_start_in_reset``
     - The functional reset is asserted in the first cycle.
   * - ``u_read_spacing``
     - An input read retires at most once in three cycles, because the core
       holds an input read in writeback until two cycles after the previous
       one has retired.
   * - ``u_read_held``
     - An input read does not retire in the cycle after ``full`` was high,
       because it samples in writeback while ``full`` is low.
   * - ``u_trap_held``
     - An interrupt or debug entry shows on the retire port two cycles after
       the core took it in the memory stage, which it does only while
       ``full`` is low and no checkpoint request or freeze is under way.
   * - ``u_trap_refill``
     - No event retires in the three cycles after a trap entry, while the
       pipeline refills from the trap vector.
   * - ``u_tap_quiet``
     - Nothing retires in the tap cycle.
   * - ``u_boundary_bound``
     - The tap comes within 8 cycles of the first held cycle.

The two-cycle lag of a trap entry and the refill after it are the core's
pipeline timing, which the specification gives as not architectural, and
the refill is shorter than the core's own. Any other event may retire in any
cycle, including the drain of a freeze.

In simulation the bound core checker (``dv/sva/cw_core_chk.sv``) asserts
every one of these rules on both cores, against the core's own checkpoint
request (``ckpt_req``), input hold (``ctl_input_hold``, which equals ``full``
outside replay) and freeze (``ckpt_hold``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assumption
     - Assertion
   * - ``u_read_spacing``
     - ``read_spacing_a``, for live and replayed input reads alike.
   * - ``u_read_held``
     - ``input_hold_read_a``
   * - ``u_trap_held``
     - ``input_hold_trap_a`` checks the input hold two cycles before the
       entry shows, and ``trap_outside_freeze_a`` the checkpoint request and
       the freeze in that same cycle, the tap cycle included.
   * - ``u_trap_refill``
     - ``trap_refill_a``
   * - ``u_tap_quiet``
     - ``tap_quiet_a``
   * - ``u_boundary_bound``
     - ``freeze_limit_a``

``freeze_limit_a`` checks the limit of the specification's Checkpoint
boundary section, at most 8 cycles from the first held cycle to the tap with
the tap included. It fails in the eighth held cycle without a tap, so a
freeze that never reaches its tap is caught too. ``u_boundary_bound`` allows
the tap one cycle later, in the ninth held cycle, so the assertion is the
stricter rule. A request in the tap cycle starts a new freeze in the next
cycle, as in the bench, and a flush ends the count. The top-level testbench
also checks the limit at every tap.

The cover point ``c_read_spacing_least`` shows that the tests retire input
reads three cycles apart, the closest spacing that ``read_spacing_a``
allows. The earliest trap entry that ``trap_outside_freeze_a`` allows after a
tap, in the release cycle, is counted by ``c_trap_after_tap``. The top-level
test ``ckpt_release_irq`` reaches it with a ``wfi`` that waits in the memory
stage through the tap and an external interrupt that becomes pending during
the freeze.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_no_loss``
     - No verified event finds the log full, so no event is dropped.
   * - ``c_hold``, ``c_hold_reads``
     - The log reaches its hold level, also with input reads alone.
   * - ``c_hold_in_freeze``
     - The hold level is reached by an input read that drains while the
       core is frozen for the high-water checkpoint.
   * - ``c_hold_traps``
     - The hold level is reached by a trap entry.
   * - ``c_high``
     - The log reaches its high-water mark.

The trace of ``c_hold_in_freeze`` is the case that the safety suite's
``rb_replay_hold`` runs at the top level: two back-to-back time reads, of
which the first takes the count to 62 and the second waits in writeback for
the spacing of input reads, then retires in the drain of the high-water
checkpoint. The freeze in that trace is requested by the high-water mark
alone.

The tasks are in ``dv/formal/cw_replay.sby``. In the run of `Results`_,
``prove`` (``abc pdr -l``) proved ``a_no_loss`` unbounded in 20 s of
processor time, and
``cover`` (``smtbmc yices``, 32 cycles) reached ``c_high`` at step 13,
``c_hold`` at step 16, ``c_hold_traps`` at step 17, and ``c_hold_reads`` and
``c_hold_in_freeze`` at step 20, in 7 s. The proof holds at the bench's
depth of 8 and is not run at the log's depth of 64.

Rollback sequencing
-------------------

The checkpoint engine, the undo log, the replay log and the rollback
controller are proved together through ``cw_recovery``. The bench,
``dv/formal/cw_recovery_formal.sv``, instantiates ``cw_recovery`` at reduced
sizes and drives the comparator's retire port from the main core's retire
port two cycles later, as the skew does. The core, the DTCM old-data tap and
the unwind port, the alarm, the gate and the restore decode errors are free
apart from the assumptions below. Beside the design the bench keeps its own
model of the rollback phases, the verified stream and the horizon, the
checkpoint taps and their validation, the undo head, one undo entry at a
freely chosen position and one architectural word at a freely chosen index.
The same properties are written as concurrent SVA in
``dv/sva/cw_recovery_formal_chk.sv``, which is bound to every ``cw_recovery``
in Verilator. There the model holds every undo entry and every restored word,
so each unwind write and each restore word is checked. An uncorrectable undo
entry, which the unwind drops, is allowed for there. The proofs build the
subsystem without the forward path, and in triple-core mode the simulation
checker also follows the forward recovery: the start on a third-core alarm,
the decision cycles after it, the copy of the recovery point into the other
buffer and the current view of the shadow, its restore, unwind and
validation, and the third-core alarm as an escalation cause. The undo
position of the recovery point is taken from the design there, because the
unit and top-level tests check it.

The recovery units take the number of restored words and the restore data
width as parameters (``RESTORE_WORDS`` and ``RESTORE_DATA_W`` of
``cw_recovery``), with the full values as defaults. At a smaller width the
checkpoint buffers and the register shadow keep the low bits of each word,
and every restore codeword carries the check bits of that zero-extended
value, so the restore passes through the same logic with fewer state bits.
With the defaults, ``yosys stat`` of ``cw_recovery`` differs from the
version without these parameters by one AND cell, the word range check of
the restore read, and Yosys (``equiv_simple`` and ``equiv_induct``) proves
``cw_ckpt`` with its buffers and shadow, and ``cw_rb_ctl``, equivalent to
their versions without the parameters.

The log RAMs are replaced in the proof by ``dv/formal/cw_ram_sp_flip.sv``,
the read-old-data model of ``cw_ram_sp`` with a flip mask on the read data
that the proof flow leaves free in every cycle. ``CW_FORMAL_FREE_RAM`` drops
the stored entries of both logs and makes every read free, and
``CW_FORMAL_FREE_DEPTH`` does so for the log of that depth only. The control
tasks use free reads, because their properties hold whatever a log returns.
The ``unwind`` task keeps the undo log's entries with the mask at zero, and
``cover_replay`` keeps the replay log's. Without log errors the bench also
assumes that neither log decoder reports an error. The ``escalate``, ``cover``
and ``cover_limit`` tasks drop that assumption, so any read can be corrupted,
and ``cover_replay`` drops it for the replay log.

Flops with an asynchronous reset start at their reset value (``dffinit`` in
the script), which is sound because both resets are asserted in the first
cycle. It lets Yosys remove the upper bits of the step registers, which the
narrow step counts hold at zero.

Sizes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Value in the proof
     - Reason
   * - ``UNDO_DEPTH``, ``UNDO_HIGH``
     - 8 and 6
     - Positions are 4 bits wide and wrap after 16 appends, so a wrap of
       the position and of the RAM index are both reached.
   * - ``REPLAY_DEPTH``, ``REPLAY_HIGH``
     - 4 and 2
     - The hold level is then 3.
   * - ``RESTORE_WORDS``, ``RESTORE_DATA_W``
     - 4 words of 8 bits
     - The PC from the CSR buffers and x1 to x3 from the register shadow,
       so both sources and the reset image are restored. The check bits stay
       8 bits wide.
   * - undo entries
     - 4 address bits and 8 data bits, zero-extended
     - The unwind copies an entry without looking at its value.
   * - ``CKPT_INTERVAL``
     - 1 to 4, free in every cycle
     - Keeps periodic checkpoints within a few cycles.
   * - step counts
     - 5 bits, zero-extended
     - Each run holds at most 31 retire events between resets. A reset may
       come in any cycle after the first.
   * - ``RB_LIMIT``
     - 400, and 24 in ``limit`` and ``cover_limit``
     - The small limit lets a cover reach the limit escalation.

Environment
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assumption
     - Rule
   * - ``u_held``, ``u_word_range``
     - The chosen undo position and architectural word (inputs
       ``sym_pos`` and ``sym_word``) are free in the first cycle and held
       after it, and the word index is below 4.
   * - ``u_start_in_reset``, ``u_por_resets``
     - Both resets are asserted in the first cycle, and a power-on reset
       asserts the functional reset.
   * - ``u_alarm_unmasked``
     - The alarm is low in a cycle after ``cmp_mask`` was high, as the
       comparator clears its rails while masked.
   * - ``u_steps_count``, ``u_tap_step``
     - Each retire event carries the next step count, and a state tap
       carries the step count of the next event. After the resume the count
       continues from the target's step count.
   * - ``u_tap_requested``
     - The core presents a state tap only after a checkpoint request and
       before the flush, one per request, with ``ret_valid`` low.
   * - ``u_flushed_quiet``
     - From the cycle after the flush to the resume, the core retires
       nothing and presents no tap.
   * - ``u_undo_accepted``
     - A DTCM store is accepted only while the undo log is ready and not
       after the flush. Its old-data tap arrives two cycles later, from the
       bench's own delay line.
   * - ``u_replay_hold``
     - While ``rb_input_hold`` is high, at most one more event retires, in
       its first cycle.
   * - ``u_restore_main``, ``u_restore_check``
     - A decode error of a restore word comes with that word, in the same
       cycle for the main core and two cycles later for the checker.
   * - ``u_undo_decodes``, ``u_replay_decodes``
     - Neither log decoder reports an error, except in the ``escalate``,
       ``cover`` and ``cover_limit`` tasks.
   * - ``u_undo_clean``
     - Where the undo log keeps its entries, the read mask is zero.

``safe_state``, ``main_stat_idle``, ``core_parked``, ``gate_rsp_wait``,
``gate_replay_armed``, ``gate_replay_mismatch``, ``gate_rec_double``,
``unwind_ready`` and every data field are free. In particular the TCM may
hold off the unwind for any number of cycles. The record mismatch is not tied
to the armed flag, because the gate raises it in the cycle after the armed
commit, when ``gate_replay_armed`` has already dropped, and in the cycle after
an arm or a wait that finds an uncorrectable record. The gate's flags
(``gate_rec_double``, one bit per record word) report the words read in the
cycle before, so the bench counts an uncorrectable word after the arm, in
the armed cycles and in the wait of the matched access up to the answer
cycle, each one cycle later, and a word other than the request word in the
cycle after the arm only when ``gate_replay_armed`` shows the record armed.

Properties
~~~~~~~~~~

T is the alarm cycle that starts a rollback and R the resume, the first cycle
with ``rb_halt`` low again.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - ``a_start_on_alarm``, ``a_alarm_taken``
     - A rollback starts exactly in a cycle with the alarm high, outside a
       rollback and its recovery window and outside the safe state.
   * - ``a_stream_stops``
     - The verified stream passes an event only four cycles after its
       retirement, with the alarm low, outside T to the end of the restore
       and never after an escalation. The horizon and the replay count in the
       model follow this stream.
   * - ``a_halt_masked``, ``a_halt_held``
     - From T to R both cores are halted and the comparators masked, and R
       comes only after the unwind has ended, the restore has ended and the
       replay log has been rewound.
   * - ``a_flush_once``, ``a_unwind_after_flush``, ``a_restore_after_flush``
     - The flush goes out once per rollback, before the unwind starts and
       before the first restore word.
   * - ``a_flush_early``, ``a_flush_idle``, ``a_flush_parked``,
       ``a_flush_forced``
     - The flush comes in T+2 at the earliest and in T+8 at the latest. When
       ``main_stat_idle`` is high in a cycle T+k (k at least 1) before the
       flush, or ``core_parked`` is high in such a cycle with k at least 4,
       the flush follows in T+k+1. The rule ends with an escalation or the
       safe state before the cycle that decides the flush.
   * - ``a_restore_order``, ``a_restore_all``
     - The restore presents words 0 to 3 in order, one a cycle, and all of
       them before ``restore_done``.
   * - ``a_replay_after_restore``, ``a_unwind_done_once``
     - The replay log is rewound after the unwind and the restore have
       ended, and the unwind ends once per rollback.
   * - ``a_halt_bound``
     - Unless it escalates, a rollback reaches R within ``RB_LIMIT`` cycles
       of T.
   * - ``a_validate``
     - A tap is validated exactly when it was taken for a request, is not at
       the step count of the target, and no alarm came in the tap cycle or
       the four cycles after it. An alarm in that time leaves the older
       buffer as the target.
   * - ``a_target_step``, ``a_target_undo``, ``a_target_buffer``
     - The target's step count, undo position and CSR buffer are those of
       the newest validated tap, or of the reset image before the first.
   * - ``a_tap_other_buffer``
     - A tap never writes the buffer of the target, so a validated buffer is
       kept until another checkpoint is validated.
   * - ``a_unwind_to_target``, ``a_undo_head``, ``a_undo_taken``
     - The unwind goes down to the target's undo position, the undo head
       follows every old-data tap, and no tap is dropped.
   * - ``a_unwind_only``, ``a_unwind_bound``, ``a_unwind_all``
     - The unwind writes only between its start and its end, never below
       the target's position, and every entry down to it.
   * - ``a_unwind_entry``
     - Each unwind write is the entry of the next lower position, newest
       first, with the address and old data recorded for it.
   * - ``a_unwind_stopped``
     - After an escalation or the safe state the unwind presents no entry
       except the one it presented, and the TCM had not taken, in the cycle
       before, so only an issued write completes.
   * - ``a_unwind_steady``
     - After a write, the next entry is presented in the next cycle, so the
       unwind writes one entry a cycle while the TCM takes them, until an
       escalation or the safe state stops it.
   * - ``a_restore_word``
     - Each restore word carries the checkpoint value with the check bits of
       its index: the register's value at the target's validation, the
       target buffer's tapped word, or the reset image.
   * - ``a_horizon``, ``a_replay_from``
     - The horizon is one step past the last event verified before T, and
       replay presents exactly the events verified between the target's
       validation and T.
   * - ``a_replay_end_at_horizon``, ``a_replay_before_horizon``,
       ``a_replay_in_window``
     - Replay ends only when the event before the horizon retires, or at
       once when the target is at the horizon, and no event at or past the
       horizon retires while it is active.
   * - ``a_replay_stopped``
     - After an escalation or the safe state the replay log is not active,
       so replay never starts in or after the escalation cycle.
   * - ``a_replay_kept``
     - No event is dropped by a full replay log, also when a replay of a
       full log ends and the hold rises again.
   * - ``a_window_bit``, ``a_uncorr_bit``, ``a_mismatch_bit``
     - An alarm in the recovery window, an uncorrectable undo entry, replay
       entry, restore word or record word read by the gate (the request word
       at every arm, the other words of an armed record), and a replay or
       record mismatch each set ``ESCALATED`` and their own fault bit in the
       next cycle.
   * - ``a_escalation_cause``, ``a_limit_cause``
     - No escalation and no limit fault without a cause in the cycle
       before.
   * - ``a_stopped_halted``, ``a_stopped_quiet``
     - After an escalation the cores stay halted and masked, and no flush,
       restore word or replay start follows.

Cover statements show an unwind that starts with a full undo log of 8
entries, an alarm during a checkpoint copy (the fall back to the older buffer
is then the statement of ``a_validate`` and ``a_target_buffer``), a completed
rollback, a replayed interrupt, the end of replay at the horizon, the replay
log at its hold level, each escalation cause, and a flush forced in T+8
with neither ``main_stat_idle`` nor ``core_parked`` raised since T
(``c_flush_forced``). A record mismatch raised
in the cycle after ``gate_replay_armed`` dropped, as the gate raises it after
an armed commit, is covered on its own (``c_esc_commit_mismatch``).

The flush bounds are also written as concurrent SVA in
``dv/sva/cw_rb_ctl_chk.sv``, the checker bound to every ``cw_rb_ctl``, which
states them from the controller's ports alone.

Induction
~~~~~~~~~

Every property task is proved unbounded by
k-induction (``smtbmc yices``) at depth 4. A property of the list above is rarely inductive alone, so each
task asserts lemmas (``l_*``) beside its properties, and the induction
assumes all of them in the steps before the one it checks. Every lemma is
proved together with the properties. The lemmas tie the design's state to the
bench model:

* the controller state to the model's phases (halted, flushed, resumed,
  recovery window, stopped), the halt counter, the halted cycles counted
  before the flush (``delay_q`` reads k in cycle T+k), the drain after the
  flush and the order of unwind, restore and replay start;
* the checkpoint engine's tap, validation, request and target to the model's
  pending and target checkpoint;
* the CSR buffer and the register shadow views of the chosen word to the
  model's checkpoint and current values, as codewords;
* the undo head, tail and count, the stores still in flight, the unwind read
  pipeline (read position, pending read, the two queued entries) and the RAM
  word of the chosen position to the model's undo entry;
* the replay log's reservations, verified position, end, tail, prefetch
  stream and remaining count to the model's event count since the
  validation, and the horizon of an active replay;
* the replay log's hold level to its stored and reserved entries, which
  never exceed the depth outside the stopped state, and which reach it only
  when the hold was already raised in the cycle before, while replay is
  active, while the log is halted, or in the cycle of a replay mismatch.

The bench asserts 84 lemmas. 33 of them, on the controller phases, the
drain after the flush, the restore count, the pending and target checkpoint,
the undo tail and count, the replay log's tail and stored count, the replay
start, the record arm and the cycles in which the record is read, are also
asserted in the bound checker, so
simulation checks them on every cycle at the full sizes. The others are
asserted in the bench only. Those on the retire pipeline, the stores in
flight and the replay reservations rest on the bench's assumptions about the
core, those on the CSR buffer, the register shadow and the RAM word follow
the bench's single chosen index, and those on the unwind read pipeline, the
replay prefetch and the halted count before the flush were not carried over
to the checker.

Tasks and results
~~~~~~~~~~~~~~~~~

The processor times were measured as in the commit gate's `Results`_, in
one run of this proof file alone (``dv/formal/run.sh`` under ``make -j2``)
at a load average of 2 to 8. The run took 132 s, and all recovery tasks
together took 241 s of processor time.

.. list-table::
   :header-rows: 1
   :widths: 16 36 14 20 14

   * - Task
     - Contents
     - Engine
     - Result
     - Processor time
   * - ``sequence``
     - Halt, mask, flush bounds, unwind and restore order (15 properties).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 8 s
   * - ``target``
     - Validation, target step, undo position and buffer, tap buffer (4).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 8 s
   * - ``restore``
     - ``a_restore_word`` (1).
     - ``smtbmc yices``, k-induction
     - Proved.
     - 15 s
   * - ``undo``
     - Undo head, taps taken, target undo position (4).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 8 s
   * - ``unwind``
     - Unwind writes against the undo log's stored entries,
       ``a_unwind_stopped`` and the undo properties (10).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 21 s
   * - ``replay``
     - Verified stream, horizon, end of replay, ``a_replay_stopped`` (6).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 8 s
   * - ``replay_log``
     - ``a_replay_from`` with the properties of ``replay`` (7).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 10 s
   * - ``replay_kept``
     - ``a_replay_kept`` with the properties of ``replay_log`` (8).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 10 s
   * - ``progress``
     - ``a_alarm_taken``, ``a_halt_bound`` (2).
     - ``smtbmc yices``, k-induction
     - Both proved.
     - 9 s
   * - ``escalate``
     - Escalation causes and bits, the stopped rollback, with any log read
       corrupted (7).
     - ``smtbmc yices``, k-induction
     - All proved.
     - 9 s
   * - ``limit``
     - ``a_alarm_taken`` and ``a_halt_bound`` with ``RB_LIMIT`` at 24 (2).
     - ``smtbmc yices``, k-induction
     - Both proved.
     - 9 s
   * - ``cover``
     - Alarm during a copy, full undo log, hold level, uncorrectable undo
       entry, restore word and record word, record mismatch, a record
       mismatch after the armed commit, and the forced flush (9), 40 cycles.
     - ``smtbmc yices``
     - All reached, at steps 3 to 14.
     - 29 s
   * - ``cover_limit``
     - The limit escalation with ``RB_LIMIT`` at 24 (1), 40 cycles.
     - ``smtbmc yices``
     - Reached at step 27.
     - 23 s
   * - ``cover_replay``
     - Completed rollback, replayed interrupt, end of replay, alarm in the
       recovery window, uncorrectable replay entry, replay mismatch (6), with
       the replay log's entries and a quiet environment, 32 cycles.
     - ``smtbmc yices``
     - All reached, at steps 23 to 28.
     - 76 s

``bash dv/formal/run.sh build/formal cw_recovery unwind`` runs one task of
this proof alone. A run stopped by ``FORMAL_TIME_LIMIT`` exits with 124
unless a property failed, so the mutant script reports it as a time-out and
not as a kill.

Not covered
~~~~~~~~~~~

* The core's own rules, which are assumptions here: boundary placement, the
  step count, the tap and the hold level of the replay log.
* Progress of a store that waits for an undo entry, which needs the core to
  tap its checkpoint.
* The gate record contents and the comparator.
* Split mode, which leaves the recovery units idle.
* Runs of more than 31 retire events between resets.
* Restored words 4 to 57 and data bits 8 to 63. They pass through the same
  generate loops and encoders as the proved ones, and the bound checker
  checks every word at full width in simulation.
* Undo entries wider than 4 address and 8 data bits, and log depths other
  than 8 and 4.
* The rule that no TCM access of either core is outstanding when the flush
  goes out (``a_flush_tcm_idle`` in ``dv/sva/cw_top_chk.sv``). It needs the
  core and the TCM, which this bench does not have, and is checked in
  simulation only.
