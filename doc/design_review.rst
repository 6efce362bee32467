Design review
=============

The architecture was reviewed before design work started by reviewers who had
only the requirements and the plan. Each finding is a concrete case that fails
under the plan as it stood. The plan was changed for every finding before the
units were designed, except where the table gives the reason for no change. A
second review of the plan found six more cases, listed after the first.
Serious findings lose data, issue an I/O access twice, break a stated target or
turn a recoverable fault into a fatal one. Minor findings break a corner case
or a budget and have a local fix.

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
     - none yet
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
     - none yet
   * - DR-3
     - The main core's store data flips and the main core loads the word back
       before the alarm. Both cores then retire the same wrong value, which
       passes its own compare after the alarm and enters the register shadow
       and the replay log.
     - serious
     - The alarm stops the verified stream. Nothing retired after the first
       failed compare is written, and the restore sets the shadow's current
       view back to the checkpoint view.
     - none yet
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
     - none yet
   * - DR-5
     - Exporting the CSRs in six slices made each forced checkpoint cost about
       11 cycles, so a control loop with 14 device accesses per 1,024
       instructions spent about 6% of its cycles in checkpoints, twice the
       target.
     - serious
     - The CSRs are copied through a one-cycle state tap and verified through
       the state signature. The freeze is the drain plus one cycle, and the
       overhead counter counts each held cycle once.
     - none yet
   * - DR-6
     - A flipped GPR or CSR that is never read again and not overwritten
       before the end leaves a wrong final state without any alarm, an
       estimated 3 to 5% of flips.
     - serious
     - Each core drives a 64-bit signature of all architectural state on a
       compared output every cycle.
     - none yet
   * - DR-7
     - An alarm while a committed device access waits for a slow device makes
       the rollback wait for the device, and the rollback cycle limit then
       escalates a recoverable fault.
     - serious
     - The rollback does not wait for the outstanding access. Its
       re-execution waits at the gate for the record, and the rollback limit
       does not count that wait. A bus timeout completes the access with a
       recorded error.
     - none yet
   * - DR-8
     - The TCMs are never initialized. The first partial window write, scrub
       read or store reads a word whose address-folded check bits are
       uncorrectable, and the island goes fatal while booting.
     - serious
     - After power-on reset the controller writes a zero codeword to every
       word. The window, the scrubbers and the release from boot hold wait
       for it.
     - none yet
   * - DR-9
     - A real mismatch during a comparator self-test step is flagged by the
       covering comparator but not by the one under test. The dual-rail pair
       is invalid and the island goes fatal instead of rolling back.
     - serious
     - During the checked cycle of a step the alarm comes from the covering
       comparator alone and the pair check is suspended.
     - none yet
   * - DR-10
     - ``rst_n`` in the middle of a rollback clears the alarm and the half
       unwound undo log. The DTCM keeps uncompared stores and nothing records
       it.
     - serious
     - Alarms are reported to the power-on domain fault status at detection,
       and a functional reset during a rollback leaves a sticky
       rollback-interrupted fault.
     - none yet
   * - DR-11
     - A periodic boundary falls just before a device access, whose forced
       checkpoint arrives while the periodic one is still unvalidated, and
       there is no free buffer.
     - minor
     - A new boundary waits for the previous validation. A forced checkpoint
       with no step since the last validated one reuses it.
     - none yet
   * - DR-12
     - ``minstret`` does not count ``ecall`` and can be inhibited, so an
       interrupt taken after a trap entry is replayed before the trap.
     - minor
     - A private step count of retirements plus trap entries drives the
       replay, the horizon and the retire port.
     - none yet
   * - DR-13
     - ``mcycle`` restored to its checkpoint value makes cycle reads go
       backwards after the horizon.
     - minor
     - Cycle reads are replayed input reads, and each replayed read also
       loads ``mcycle`` with the recorded value, so the counter counts on from
       the last replayed read and never goes backwards. The first plan, which
       added the elapsed cycles at restore, was replaced after DR-26.
     - none yet
   * - DR-14
     - The recorder keeps appending during replay, doubling the log occupancy,
       and a high-water checkpoint frees entries not yet replayed.
     - minor
     - The recorder is off during replay and resumes after the last replayed
       entry.
     - none yet
   * - DR-15
     - A freeze waits behind a memory-stage WFI, a store waiting for an undo
       entry or a committed access awaiting its response. The 8-cycle freeze
       is broken, and with a full undo log the freeze deadlocks.
     - minor
     - The boundary is placed before any memory-stage instruction that waits
       on an outside event.
     - none yet
   * - DR-16
     - An alarm before the first checkpoint has no valid target.
     - minor
     - After reset one checkpoint buffer holds the reset image and is valid.
     - none yet
   * - DR-17
     - The watchdog expires during a functional reset followed by a long TCM
       reload.
     - minor
     - The first watchdog window opens when the cores leave boot hold.
     - none yet
   * - DR-18
     - Gate record and restore data reach both cores through one decoded
       path, so a flip after decoding goes undetected.
     - minor
     - SECDED on the record, and restore data decoded separately for each
       core.
     - none yet
   * - DR-19
     - Load-use through SECDED correction (about 3.45 ns), PMP on the
       execute-stage address (about 3.05 ns) and the store merge from read to
       write (about 2.7 ns) do not fit the 2,600 ps clock.
     - minor
     - Correction before the bypass, PMP in the memory stage, and the merge
       write two cycles after the read.
     - none yet
   * - DR-20
     - A program that stores absolute time values ends with a different final
       state after any rollback, whatever the design does.
     - minor
     - None in the design. The fault campaign compares the final state only
       for programs whose results do not depend on absolute time, and its
       report says so.
     - none yet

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
     - none yet
   * - DR-22
     - A device access times out and the next AXI access is issued. The late
       response of the first transaction arrives and is taken as the
       response to the second.
     - serious
     - After a timeout the AXI transaction stays open and its late response
       is discarded. Until it drains, new AXI accesses complete with an error
       without being issued.
     - none yet
   * - DR-23
     - ``rst_n`` asserted asynchronously in the cycle of a TCM write leaves a
       retained word, or a power-on domain flop, half written.
     - serious
     - The assertion of ``rst_n`` is synchronized in the power-on domain. The
       TCM macros are disabled for one quiesce cycle before the functional
       reset asserts from a flop. ``por_n`` stays asynchronous, because the
       TCMs are initialized again after it.
     - none yet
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
     - none yet
   * - DR-25
     - A functional reset during the TCM initialization sweep clears the
       controller, and the init-done flag was never set, so the remaining
       words stay uninitialized and read as uncorrectable.
     - serious
     - The init-done flag is in the power-on domain, and the sweep restarts
       from row zero whenever the functional reset is released with the flag
       clear.
     - none yet
   * - DR-26
     - Software stops ``mcycle`` with ``mcountinhibit.CY``, and a rollback
       restores ``mcycle`` to its checkpoint value plus the elapsed cycles, so
       the stopped counter moves.
     - minor
     - ``mcycle`` is restored exactly to its checkpoint value and otherwise
       moves only by counting or by replayed reads, so it stays still while
       ``mcountinhibit.CY`` is set.
     - none yet
