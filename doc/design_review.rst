Design review
=============

The architecture was reviewed before design work started by reviewers who had
only the requirements and the plan. Each finding is a concrete case that fails
under the plan as it stood. The plan was changed for every finding before the
units were designed, except where the table gives the reason for no change. A
second review of the plan found six more cases, listed after the first. A
review of the RTL against the specification found eleven more, which were fixed
in the RTL and are listed next, followed by nine from later readings of the
gate record, the rollback controller and the lockstep pair. Triple-core mode changed the
architecture after release 1.0 and had a review of its own before its design
work, listed last. Serious findings lose data, let an uncompared access out,
issue an I/O access twice, break a stated target or turn a recoverable fault
into a fatal one. Minor findings break a corner case or a budget and have a
local fix.

Unit tests run under ``make unit``, top-level tests under ``make top``,
safety tests under ``make safety`` and the campaign sample and measured
targets under ``make measure``. Formal properties are proved by ``make
formal``. All of these are part of ``make ci``. ``make model``, ``make
campaign`` and ``make synth`` run outside it. The bound checkers of ``dv/sva/cw_sva.f``, which hold the named
assertions, are compiled into the top-level, safety, split-mode and lockstep
smoke runs.

Review of the architecture
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 37 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An interrupt becomes pending while a device load (a FIFO pop) is
       committed at the gate. The core takes the interrupt, squashes the load
       and runs it again after ``mret``, so the device is read twice.
     - serious
     - After presenting a device access the core takes no interrupt or debug
       entry until the access retires or faults, and no trap is entered
       during a checkpoint freeze. The gate commits only a request that the
       core still presents.
     - Top-level tests ``dev_irq_window`` (an external interrupt high for
       20 cycles in every 97 and a debug request every 211 cycles while 24
       sensor loads wait 20 to 60 cycles, each access seen once on AXI) and
       ``gate_irq_during_access`` (interrupt and debug request raised in the
       cycle after a slow device load is presented and held through its
       wait).
   * - DR-2
     - With the undo position latched at validation, stores performed after
       the boundary are freed as older than the checkpoint, so a DTCM counter
       incremented just after it is incremented twice after a rollback. A
       replay position latched at the boundary fails the other way, because
       recording trails retirement by four cycles.
     - serious
     - The undo position is latched at the boundary while the core is frozen.
       The replay position is latched at validation, when the verified stream
       has reached the boundary.
     - ``make model``, and the top-level test ``rb_undo_after_boundary``.
   * - DR-3
     - The main core's store data flips and the main core loads the word back
       before the alarm. Both cores then retire the same wrong value, which
       passes its own compare after the alarm and enters the register shadow
       and the replay log.
     - serious
     - The alarm stops the verified stream. Nothing retired after the first
       failed compare is written, and the restore sets the shadow's current
       view back to the checkpoint view.
     - ``make model``, and the top-level test ``rb_stream_stop``.
   * - DR-4
     - A single untagged gate record is matched against the first device
       access after any rollback. When the target checkpoint's interval has
       no device access, the next access is compared with a stale record and
       escalates or gets stale data. When the alarm comes while a committed
       store awaits its response, the store is issued a second time.
     - serious
     - The record is tagged with the checkpoint it was committed under and is
       retired when a later checkpoint is validated. After a rollback the
       first device access is answered from the record exactly when its tag
       is the rollback target, whether or not replay is active.
     - ``make model``, and the top-level tests ``rb_store_outstanding``,
       ``rb_untagged_record`` and ``rb_stale_record``.
   * - DR-5
     - Exporting the CSRs in six slices made each forced checkpoint cost about
       11 cycles, so a control loop with 14 device accesses per 1,024
       instructions spent about 6% of its cycles in checkpoints, twice the
       target.
     - serious
     - The CSRs are copied through a one-cycle state tap and verified through
       the state signature. The freeze is the drain plus one cycle, and the
       overhead counter counts each held cycle once.
     - The checkpoint overhead step of ``make measure``, also run alone as
       ``make ckpt-overhead`` (``CKPT_HOLD`` over ``RUN_CYCLES`` at a
       1,024-instruction interval on the team's programs).
   * - DR-6
     - A flipped GPR or CSR that is never read again and not overwritten
       before the end leaves a wrong final state without any alarm, an
       estimated 3 to 5% of flips.
     - serious
     - Each core drives a 64-bit signature of all architectural state on a
       compared output every cycle.
     - The ``alu +flip`` run of the core unit tests (every architectural
       state bit must move the signature), the top-level tests
       ``rb_unused_reg_main`` and ``rb_unused_reg_checker`` (a register
       that the program's loop never touches, flipped in each core and
       rolled back), and
       the 200-flip campaign sample of ``make measure``.
   * - DR-7
     - An alarm while a committed device access waits for a slow device makes
       the rollback wait for the device, and the rollback cycle limit then
       escalates a recoverable fault.
     - serious
     - The rollback does not wait for the outstanding access. Its
       re-execution waits at the gate for the record, and the rollback limit
       does not count that wait. A bus timeout completes the access with a
       recorded error.
     - Top-level tests ``rb_record_irq_holdoff``, ``rb_store_outstanding``
       and ``rb_bus_timeout``, the safety test
       ``rb_unarmed_behind_response``, and the ``record_armed_wait`` and
       ``limit_not_counting_wait`` cases of ``tb_rb`` in the rollback unit
       tests.
   * - DR-8
     - The TCMs are never initialized. The first partial window write, scrub
       read or store reads a word whose address-folded check bits are
       uncorrectable, and the island goes fatal while booting.
     - serious
     - After power-on reset the controller writes a zero codeword to every
       word. The window, the scrubbers and the release from boot hold wait
       for it.
     - TCM unit tests ``init`` and ``init_reset``, the top-level test
       ``reset_power_on_traffic``, and the safety tests ``reg_reset_values``
       and ``reset_during_init``.
   * - DR-9
     - A real mismatch during a comparator self-test step is flagged by the
       covering comparator but not by the one under test. The dual-rail pair
       is invalid and the island goes fatal instead of rolling back.
     - serious
     - During the checked cycle of a step the alarm comes from the covering
       comparator alone and the pair check is suspended.
     - The ``test_periodic`` case of the lockstep unit test ``cmp`` (real
       mismatches in the checked cycle of a step), and the top-level tests
       ``rb_during_selftest_4`` and ``rb_during_selftest_5`` (a fault in
       either core with a step every 4 or 5 cycles ends in a rollback).
   * - DR-10
     - ``rst_n`` in the middle of a rollback clears the alarm and the half
       unwound undo log. The DTCM keeps uncompared stores and nothing records
       it.
     - serious
     - Alarms are reported to the power-on domain fault status at detection,
       and a functional reset during a rollback leaves a sticky
       rollback-interrupted fault.
     - The top-level test ``rb_reset_interrupted``, and the safety test
       ``rb_rst_interrupted``.
   * - DR-11
     - A periodic boundary falls just before a device access, whose forced
       checkpoint arrives while the periodic one is still unvalidated, and
       there is no free buffer.
     - minor
     - A new boundary waits for the previous validation. A forced checkpoint
       with no step since the last validated one reuses it.
     - ``make model``, and the top-level test ``ckpt_request_while_tapped``.
   * - DR-12
     - ``minstret`` does not count ``ecall`` and can be inhibited, so an
       interrupt taken after a trap entry is replayed before the trap.
     - minor
     - A private step count of retirements plus trap entries drives the
       replay, the horizon and the retire port.
     - Top-level test ``rb_ecall_irq_inhibit``.
   * - DR-13
     - ``mcycle`` restored to its checkpoint value makes cycle reads go
       backwards after the horizon.
     - minor
     - ``mcycle`` is restored exactly from the checkpoint. Cycle reads are
       replayed input reads, and each replayed read of ``cycle`` or
       ``mcycle`` loads the counter with the recorded value, so it counts on
       from the last replayed read and never goes backwards.
     - ``make model``, and the top-level tests ``rb_cycle_monotonic`` and
       ``rb_mcycle_inhibit``.
   * - DR-14
     - The recorder keeps appending during replay, doubling the log occupancy,
       and a high-water checkpoint frees entries not yet replayed.
     - minor
     - The recorder is off during replay and resumes after the last replayed
       entry.
     - ``make model``, and the top-level test ``rb_replay_high_water``.
   * - DR-15
     - A freeze waits behind a memory-stage WFI, a store waiting for an undo
       entry or a committed access awaiting its response. The 8-cycle freeze
       is broken, and with a full undo log the freeze deadlocks.
     - minor
     - The boundary is placed before any memory-stage instruction that waits
       on an outside event.
     - ``make model``, and the top-level tests ``ckpt_freeze_wfi``,
       ``ckpt_freeze_undo`` and ``ckpt_freeze_device`` (no freeze over 8
       cycles).
   * - DR-16
     - An alarm before the first checkpoint has no valid target.
     - minor
     - After reset one checkpoint buffer holds the reset image and is valid.
     - Top-level test ``fault_early``.
   * - DR-17
     - The watchdog expires during a functional reset followed by a long TCM
       reload.
     - minor
     - The first watchdog window opens when the cores leave boot hold.
     - Top-level test ``wdg_reset_reload``.
   * - DR-18
     - Gate record and restore data reach both cores through one decoded
       path, so a flip after decoding goes undetected.
     - minor
     - SECDED on the record, and restore data decoded separately for each
       core.
     - Gate record SECDED: ``record_secded`` of ``tb_gate`` in the bus unit
       tests. Restore data: the rollback unit test ``tb_recovery`` checks
       that every restore word leaves the recovery unit as a codeword, the
       safety test ``rb_buffer_uncorrectable`` that an uncorrectable buffer
       word escalates, and the safety tests ``rb_restore_flip_main`` and
       ``rb_restore_flip_checker`` that a bit flipped in one core's register
       right after its restore write raises the alarm after the resume and
       escalates by rule 1.
   * - DR-19
     - Load-use through SECDED correction (about 3.45 ns), PMP on the
       execute-stage address (about 3.05 ns) and the store merge from read to
       write (about 2.7 ns) do not fit the 2,600 ps clock.
     - minor
     - Correction before the bypass, PMP in the memory stage, and the merge
       write two cycles after the read.
     - ``make synth TOP=cw_core`` and ``make synth`` on the island (figures in
       the README), outside ``make ci``.
   * - DR-20
     - A program that stores absolute time values ends with a different final
       state after any rollback, whatever the design does.
     - minor
     - None in the design. The fault campaign compares the final state only
       for programs whose results do not depend on absolute time, and its
       report says so.
     - ``make campaign`` and the campaign sample of ``make measure`` take
       their programs from ``dv/campaign/programs.txt``, which leaves out
       those whose results depend on absolute time. The campaign README
       lists them.

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 37 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - The rollback target was forced by a device access that was committed
       but had not retired at the alarm, so the horizon lies before it and
       replay ends at once. A live interrupt is then taken before the access
       is re-executed, and the handler's own device access meets the record
       meant for the interrupted one.
     - serious
     - While the gate record is armed after a rollback, the core takes no
       live interrupt and no debug entry. The hold-off ends when the recorded
       access retires or faults, so it is re-executed first and answered from
       the record.
     - ``make model``, and the top-level test ``rb_record_irq_holdoff``.
   * - DR-22
     - A device access times out and the next AXI access is issued. The late
       response of the first transaction arrives and is taken as the
       response to the second.
     - serious
     - After a timeout the AXI transaction stays open and its late response
       is discarded. Until it drains, new AXI accesses complete with an error
       without being issued.
     - ``timeout_late_response`` of ``tb_gate`` in the bus unit tests, and
       the properties ``a_rsp_source`` and ``a_mst_single`` of the commit
       gate proof (``cw_gate``).
   * - DR-23
     - ``rst_n`` asserted asynchronously in the cycle of a TCM write leaves a
       retained word, or a power-on domain flop, half written.
     - serious
     - The assertion of ``rst_n`` is synchronized in the power-on domain. The
       TCM macros are disabled for one quiesce cycle before the functional
       reset asserts from a flop. ``por_n`` stays asynchronous, because the
       TCMs are initialized again after it.
     - ``reset_traffic`` in the TCM unit tests, and the reset synchronizer
       test ``rst`` in the lockstep unit tests.
   * - DR-24
     - A device access at a forced checkpoint gets an error response and
       traps. The handler's first instruction is another device access, and
       since no instruction has retired in between, its forced checkpoint
       reuses the first one. One interval then holds two I/O accesses and a
       rollback replays the wrong one from the record.
     - serious
     - A checkpoint is reused only when the step count is unchanged. A trap
       entry advances the step count, so the second access gets its own
       checkpoint.
     - ``make model``, and the top-level test ``rb_error_then_store``.
   * - DR-25
     - A functional reset during the TCM initialization sweep clears the
       controller, and the init-done flag was never set, so the remaining
       words stay uninitialized and read as uncorrectable.
     - serious
     - The init-done flag is in the power-on domain, and the sweep restarts
       from row zero whenever the functional reset is released with the flag
       clear.
     - ``init_reset`` in the TCM unit tests.
   * - DR-26
     - Software stops ``mcycle`` with ``mcountinhibit.CY``, and a rollback
       restores ``mcycle`` to its checkpoint value plus the elapsed cycles, so
       the stopped counter moves.
     - minor
     - ``mcycle`` is restored exactly to its checkpoint value and otherwise
       moves only by counting or by replayed reads, so it stays still while
       ``mcountinhibit.CY`` is set.
     - ``make model``, and the top-level test ``rb_mcycle_inhibit``.

Review of the RTL
-----------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 37 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-27
     - The gate issued the live request payload rather than the copy
       compared at presentation, so a payload flipped after presentation
       left the island uncompared.
     - serious
     - The gate latches the request in its presentation cycle and issues,
       records and matches that copy.
     - ``payload_latched_at_presentation`` of ``tb_gate`` in the bus unit
       tests, and the properties ``a_mst_request`` and ``a_reg_request`` of
       the commit gate proof (``cw_gate``).
   * - DR-28
     - In lockstep mode an AXI response with an id other than 0 was lost,
       although the response id is not to be checked there.
     - serious
     - The response id is ignored in lockstep mode.
     - ``lockstep_response_id_ignored`` of the AXI master bench ``tb_axi``
       in the bus unit tests.
   * - DR-29
     - A ``FAULT_STATUS`` clear took effect one cycle after its write.
     - minor
     - The clear takes effect in the write cycle and is visible from the
       next.
     - ``w1c_takes_effect_in_write_cycle`` of ``tb_regs`` in the bus unit
       tests.
   * - DR-30
     - The fault class masks were computed in a procedural block that an
       event-driven simulator never evaluates, so the fault classes were
       wrong in such a simulator.
     - minor
     - The masks are continuous assignments.
     - The Icarus bench ``iv_fault`` of the bus unit tests.
   * - DR-31
     - A timeout was reported for a committed access that the quiesced
       AXI master never issued.
     - minor
     - Such an access completes with an error in the timeout cycle,
       without a fault report or a change of ``BUS_ERR_ADDR``.
     - ``quiesced_access_no_timeout`` of ``tb_gate`` in the bus unit tests,
       and the property ``a_timeout_report`` of the commit gate proof
       (``cw_gate``).
   * - DR-32
     - With ``WDG_MAX`` at zero the watchdog timed out one cycle late.
     - minor
     - The timeout falls in the first cycle of the window.
     - ``watchdog_small_max`` of ``tb_fault`` in the bus unit tests.
   * - DR-33
     - A safe state raised by the watchdog left the cores running, and
       the gate committing, for one more cycle.
     - serious
     - The core halt and the gate take the safe state of either path from
       its first cycle.
     - ``watchdog_safe_state`` in the lockstep unit tests ``smoke_default``,
       ``smoke_no_split``, ``smoke_no_rollback`` and
       ``smoke_no_periodic_selftest``, and the assertion
       ``a_safe_state_no_issue``.
   * - DR-34
     - Periodic self-test steps came one cycle later than
       ``SELFTEST_PERIOD``.
     - minor
     - Steps are exactly one period apart.
     - The ``test_period`` case of the lockstep unit test ``cmp``.
   * - DR-35
     - The flipped self-test bit walked past the top of the shorter lanes
       and stayed there, so their upper bits were never tested again.
     - minor
     - The bit is the number of completed rounds modulo the lane width.
     - The ``test_walk`` case of the lockstep unit test ``cmp``.
   * - DR-36
     - The alarm was combined from the two rails in a single gate, so one
       stuck net could let an uncompared access be committed.
     - serious
     - The pass condition is derived twice from both rails, and the alarm
       reaction takes either copy.
     - ``stuck_compare_nets`` in the lockstep unit tests ``smoke_default``,
       ``smoke_no_split``, ``smoke_no_rollback`` and
       ``smoke_no_periodic_selftest``.
   * - DR-37
     - ``apb_prdata`` was not zero in the access phase of a write.
     - minor
     - ``apb_prdata`` is zero for every write and every error.
     - Top-level test ``apb_prdata``.
   * - DR-38
     - The gate record's presence was a flop outside the record's code. A
       flip from 1 to 0 lost the record, so the first device access after a
       resume was issued to the device a second time. A flip from 0 to 1
       brought a retired record back.
     - serious
     - Presence is the valid bit of the coded request word. The retirement
       writes an empty coded word, and an uncorrectable request word at the
       arm escalates.
     - Safety tests ``rb_record_presence_load``,
       ``rb_record_presence_store``, ``rb_record_presence_register``,
       ``rb_record_presence_retired_load``,
       ``rb_record_presence_retired_store`` and
       ``rb_record_request_double``, the ``request_word_single`` and
       ``request_word_double`` cases of ``tb_gate`` in the bus unit tests,
       and the gate record proof (``cw_gate_record``).
   * - DR-39
     - After an escalation in mid-unwind the undo log went on writing old
       data into the DTCM, and a replay start in the escalation cycle still
       set the replay log active.
     - serious
     - The unwind stops at an entry boundary, and replay never starts in or
       after the escalation cycle.
     - Safety tests ``rb_esc_undo_mid``, ``rb_esc_window``,
       ``rb_esc_limit`` and ``rb_esc_reset_status``, the ``stop`` test of
       ``tb_undo`` and the ``stop_start`` test of ``tb_replay`` in the log
       unit tests, and the properties ``a_unwind_stopped`` (task ``unwind``)
       and ``a_replay_stopped`` (tasks ``replay`` and ``replay_log``) of the
       rollback sequencing proof (``cw_recovery``).
   * - DR-40
     - After a rollback the re-executed device access was matched against
       the armed record and then waited at the gate for the response of
       its first issue. An uncorrectable record word found in that wait
       escalated as a record mismatch (``RB_MISMATCH``) instead of by rule
       5 (``LOG_UNCORR``), and a corrected word was not reported, because
       the controller took the record as read only while the gate showed it
       armed.
     - minor
     - The controller takes the record as read from the arm until the
       access is answered, and reports a corrected word when it is first
       read.
     - Safety tests ``rb_record_uncorr_after_commit`` and
       ``rb_record_corr_after_commit``, the
       ``escalation_record_uncorrectable_after_commit`` and
       ``escalation_record_corrected_after_commit`` cases of ``tb_rb``, the
       model test ``tlm_rb_record_uncorr_after_commit`` of the safety suite,
       and the ``escalate`` task of the rollback sequencing proof
       (``cw_recovery``).
   * - DR-41
     - With the record armed after a rollback, a second alarm escalated by
       rule 1, and a record word then corrected was still reported as
       ``LOG_CORR`` after the escalation, because the controller kept reading
       the record while the gate held it armed.
     - minor
     - The controller stops reading the record in the cycle after the
       escalation, as it stops the logs.
     - Safety test ``rb_record_corr_after_escalation``.
   * - DR-42
     - A record word that goes bad in the cycle in which the gate takes the
       answer for the re-executed access reaches the gate's registered view
       of the record one cycle later, when the access has been answered, so
       it is not reported. A second record word corrected while the first
       is still in error is not counted, because the controller sees one
       corrected flag for the whole record.
     - minor
     - The gate decodes the record words in the cycle that uses them, so it
       arms, matches and answers from the words of that cycle, and an
       uncorrectable word in the answer cycle withholds the answer and
       escalates by rule 5. The gate passes one corrected and one
       uncorrectable flag per record word to the controller in the cycle
       after the read, and the controller reports each word when it is
       first read in error.
     - Safety tests ``rb_record_uncorr_at_answer``,
       ``rb_record_corr_at_answer`` and ``rb_record_two_corrected``, the
       ``answer_cycle_check`` test of ``tb_gate``, the
       ``escalation_record_uncorrectable_at_answer``,
       ``escalation_record_corrected_at_answer`` and
       ``escalation_record_two_corrected`` cases of ``tb_rb``, and the
       gate record proof (``cw_gate_record``).
   * - DR-43
     - An alarm in the quiesce cycle of a functional reset (the cycle
       before the reset is asserted) starts a rollback, which the reset
       cuts off at the next edge, and ``RB_INTERRUPTED`` is not set,
       because the quiesce clears the open-rollback flag ahead of the
       alarm that would set it. The ``ALARM`` report of that alarm is made
       in the quiesce cycle and is ignored by rule, so the DTCM can keep
       stores that were never compared and nothing records it. Conversely, a
       rollback whose first retirement after the resume falls in the
       quiesce cycle has completed before the reset is asserted, and
       ``RB_INTERRUPTED`` is still set, so a recovered fault becomes fatal.
     - serious
     - The controller reports an interrupted rollback in the quiesce cycle
       when a rollback is open or starts in that cycle, and does not
       complete in it.
     - Safety tests ``rb_alarm_in_quiesce`` and ``rb_complete_in_quiesce``.
   * - DR-44
     - A rollback finds the record present with a tag other than the
       target's and two bits in error in its write data word. The record is
       not armed and its data is never used, but the controller takes the
       record as read in the cycle after every arm, whatever the arm
       decision, and the gate's uncorrectable flag covers every word of a
       present record. The rollback escalates by rule 5 in cycle A+2
       (``LOG_UNCORR``, ``ESCALATED``) instead of recovering and issuing the
       access again. Reaching it needs a tag change that the record's code
       does not see.
     - minor
     - The controller counts only the request word in the cycle after the
       arm unless the gate shows the record armed, and the gate raises no
       mismatch at an arm that leaves the record unarmed.
     - Safety test ``rb_record_unarmed_data_double``, and
       ``rb_record_armed_data_double`` for the armed record, the
       ``escalation_unarmed_data_uncorrectable``,
       ``escalation_unarmed_data_corrected`` and
       ``escalation_record_data_uncorrectable_at_arm`` cases of ``tb_rb``,
       the ``record_secded`` test of ``tb_gate``, and the ``escalate`` task
       of the rollback sequencing proof (``cw_recovery``).
   * - DR-45
     - ``MODE.SPLIT`` written in boot hold with a nonzero
       ``SELFTEST_PERIOD``, then ``CTRL.RUN`` set. In cycle r, the first
       cycle out of boot hold, the pair still used the split flag it had
       registered in boot hold, so a self-test step could issue in r and
       ``SELFTEST_STATUS.PERIODIC`` read 1 for cycle r.
     - minor
     - Out of boot hold the pair takes ``MODE.SPLIT`` directly, so the
       period is zero from cycle r. In boot hold it keeps the mode the
       cores last ran in.
     - Safety test ``reset_pulse_split_periodic``, at each phase of the
       self-test step.
   * - DR-46
     - An alarm in cycle T and a main core that never reports idle and
       presents no parked access after it. The controller started its
       halted-cycle count in T+1, so the forced flush came in T+9 instead
       of T+8, and a parked access was flushed in T+6 instead of T+5.
     - minor
     - The count starts at one in the first cycle of the halt, so it reads
       k in cycle T+k and every bound that it serves is met.
     - Properties ``a_flush_early``, ``a_flush_idle``, ``a_flush_parked``
       and ``a_flush_forced`` of the rollback sequencing proof
       (``cw_recovery``, task ``sequence``), with the cover point
       ``c_flush_forced``, and the same assertions in the bound checker of
       the rollback controller, which the ``parked_device_access`` case of
       ``tb_rb`` runs into.

Review of the triple-core mode
------------------------------

One reviewer, who had only the requirements, the plan and the recovery
specification, worked cases through the triple-core section of the plan. Each
fix below is in the plan and in the interface specification. The triple-core
tests run in ``make top`` (the ``tri_`` tests of the list) and ``make
safety``, and the triple-core sample of the campaign in ``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 37 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TC-1
     - The first divergent output of the main core is its AMO merge write in
       cycle w. The merge lands after the AMO has retired, so the donor's
       recovery point includes the AMO. Unwinding only the stores past the
       recovery point leaves the wrong sum in the DTCM with valid check bits,
       and unwinding the merge as well loses a retired AMO. A step tag in
       each undo entry does not help, because the core that diverged writes
       it.
     - serious
     - When the main core is the minority, a DTCM write that it made in or
       after the divergent cycle for an instruction at or before the
       recovery point sends the island to a rollback
       (``FORWARD_STATUS.FALLBACK`` 5). The unwind position and this test are
       derived from the cycle of each append and the compared retire stream.
     - Safety tests ``tri_tc1_amo_result``, ``tri_tc1_merge_address`` and
       ``tri_tc1_merge_enable``. In this design the DTCM writes an AMO's
       merged word before the AMO retires, so a flipped AMO request is
       appended past the recovery point and unwound, and each test ends in
       a forward recovery with the main core outvoted, or in a rollback by
       fallback 5 when a neighbouring store's entry counts, with the DTCM of
       the fault-free run, as the reference model predicts (recovery
       specification, Undo position of P). The fallback itself is covered
       by the ``forward`` test of the log unit tests and the triple-core
       rollback figure of ``make recovery-time``.
   * - TC-2
     - The third core takes its inputs from the checker's skew. A flip in a
       shared stage that carries a device load's response gives the checker
       and the third core the same wrong value, they outvote the healthy main
       core, and all three resume with the wrong register.
     - serious
     - The third core has a four-stage delay of the main core's inputs of its
       own, sharing no flop with the checker's skew.
     - Safety test ``tri_tc2_delay_stages`` (each stage of both delays
       flipped while it carries load data, ending in a forward recovery from
       a correct core or a rollback with the final state of the fault-free
       run), and the lockstep unit test ``pair`` (every input reaches the
       third core exactly four cycles late, and a flip in each stage of
       either delay reaches only its own core).
   * - TC-3
     - After a third-core alarm the frozen checker meets the main core's next
       outputs in the unchanged main/checker compare, and the false alarm
       inside the recovery window escalates a fault of the spare core.
       Masking that compare at the alarm instead drops from the shadow a
       retirement that is verified only in the next cycle.
     - serious
     - The verified stream and the main/checker compare go on for the
       compares made up to the alarm cycle T, and the compare is masked from
       T+1.
     - Safety test ``tri_tc3_third_flips``, and the top-level tests
       ``tri_third_gpr``, ``tri_third_pc``, ``tri_third_csr``,
       ``tri_third_pipeline``, ``tri_third_retire`` and
       ``tri_third_unused``.
   * - TC-4
     - Validating the recovery point before the resume closed the recovery
       window, so a permanent fault hit once per loop iteration recovers
       forward in every iteration and never escalates.
     - serious
     - The window stays open until a checkpoint from an ordinary tap after
       the resume has been validated.
     - Safety test ``tri_tc4_repeated_fault``.
   * - TC-5
     - The third core drives the outputs of a program cycle four cycles after
       the main core, so its own alarm cannot come four cycles after the main
       core drove that cycle.
     - minor
     - The 4-cycle target holds for every divergent main or checker output in
       both modes. The third-core alarm comes exactly two cycles after the
       third core drives the divergent output, a separate figure of the
       interface specification that is measured on its own.
       No requirement is eased.
     - The triple-core sample of ``make campaign-ci`` (part of ``make
       measure``), which checks every alarm's latency by core. The
       20,000-flip triple-core campaign (``make campaign
       CAMPAIGN_MODE=triple``) has not been run.

Review of the triple-core RTL
-----------------------------

The triple-core units were built apart and then merged. A reviewer who had no
part in their design read the merged RTL against the specification and the
architecture, and the integration tests found the rest.

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 37 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - The signature check before the resume compared each restored core
       with the fold of the restored words only, which come from the same
       copy. A flip of the donor between the vote and its tap reached all
       three cores, which resumed with the wrong ``mscratch``.
     - serious
     - The fold of the restored words must also equal the signature that
       the core agreeing with the donor drove one cycle after the recovery
       cycle, held in the vote copies and latched in cycle T+1.
     - Safety test ``tri_donor_copy_flip`` (fallback 4, listed as a known
       issue for a reference-model rule after the fallback), and the
       copy-fault cases of ``tb_rb`` in the rollback unit tests.
   * - TR-2
     - ``MODE.TRIPLE`` set and a functional reset given, then ``MODE.SPLIT``
       written during the boot self-test: split mode took effect at once
       beside triple-core mode, and the boot self-test stalled on the masked
       vote lanes.
     - minor
     - A ``MODE`` write that sets ``SPLIT`` while triple-core mode is in
       effect is refused with PSLVERR.
     - Safety test ``tri_mode_writes`` and the register unit tests.
   * - TR-3
     - The donor select was decoded from the alarm in its own cycle and
       reached the state tap, the tap fold and the checkpoint buffer write
       through about 38 gate levels, a false path in function but a timed
       one.
     - minor
     - The donor select comes from the registered alarm kind, and the
       checkpoint reuse compare is registered.
     - ``make synth``, and the ``forward`` test of the checkpoint unit
       tests.
   * - TR-4
     - A third core released from reset after the cores left boot hold
       counts ``mcycle`` from a later cycle, so its signature never matches.
     - serious
     - ``MODE.TRIPLE`` takes effect at the release of the next functional
       reset, and the third core leaves reset exactly four cycles after the
       main core in triple-core mode only.
     - Lockstep unit test ``pair`` (``park``), and every triple-core top-level
       and safety test, which boot through that reset.
   * - TR-5
     - A flip of the main core's ``ctl_tap`` input, which is tied low,
       stuck in the simulator and looked like a state flip that made the
       main core tap during a rollback.
     - minor
     - None in the design, because an input tied low holds no state. The
       testbenches no longer flip core input ports.
     - Safety test ``alarm_campaign``.

