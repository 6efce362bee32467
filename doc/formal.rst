Formal verification
===================

The commit gate (``cw_gate``) is proved with SymbiYosys. A formal bench,
``dv/formal/cw_gate_formal.sv``, instantiates the gate with its environment
left free apart from the assumptions below, and keeps a small model of each
device access beside it: the cycle of its first presentation, its age, the
alarms seen before and after its compare point, the checkpoint validation, the
bus transaction issued for it and the response owed to the core. The
properties compare the gate's ports with that model. They are written as
immediate assertions of one expression, which is what the Yosys flow accepts,
and the same properties are written as concurrent SVA in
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
     - 1
     - The record tag only reaches the gate record, which is not proved.
   * - ``cfg_split``
     - 0
     - Split mode is not built.
   * - ``gate_replay_arm``
     - 0
     - As at the top level, where no rollback controller drives it yet.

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
   * - ``u_timeout_small``
     - ``BUS_TIMEOUT`` is at most 5.

The alarm, ``gate_drop`` (the safe-state halt), ``cmp_armed`` and every data
and address field are free. The progress task adds four assumptions that make
the environment responsive. The comparators are armed (``u_armed``), the
checkpoint is validated at most four cycles after the access is presented
(``u_ckpt_bound``), the register block takes a request after at most one wait
cycle (``u_reg_ready_bound``), and it answers in the cycle after it takes the
request (``u_reg_rsp_next``). The AXI side stays free, because the bus timeout
bounds it.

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
     - An AXI or register request leaves the gate only if, in cycle c, the
       core still presents it, c is at least t+4, and the alarm was low in
       every cycle from t+4 to c.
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
     - A request that is not accepted stays valid and unchanged.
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
       time, is an error with zero data. A late AXI response is therefore
       never delivered to a later access.
   * - ``a_rsp_data``
     - A response taken from the bus carries that bus response's data (on
       the byte lanes of the address for the register block) and error flag.
   * - ``a_rsp_kept``
     - When its own transaction answers on time and the access is still
       presented, the core gets the response in the next cycle, whatever the
       alarm does after commitment.
   * - ``a_timeout_answer``
     - If the AXI transaction issued in cycle c+1 has no response by cycle
       c+1+``BUS_TIMEOUT`` (the value in cycle c) and the access is still
       presented, the core gets an error response in the next cycle. When
       the AXI master accepts the request at once, this is the timing of the
       specification's Bus timeout section.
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
       max(T, 4) + 2 cycles of its presentation.
   * - ``a_answer_bound``
     - With a responsive environment, an access that was issued, or saw no
       alarm, is answered within max(T, 4) + max(T, 2) + 3 cycles of its
       presentation.

Cover statements show that each case is reachable: an AXI and a register
issue, data responses from both, an AXI error response, a register size error, an access
dropped by an alarm, an alarm after commitment with the response still
delivered, a timeout, a late response discarded, an AXI access refused while
a timed-out transaction drains, a register access beside it, a request
withdrawn after issue, back-to-back accesses and a reset in mid-transaction.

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
     - ``abc pdr``
     - Unbounded.
   * - ``no_rollback``
     - Safety properties, ``CW_NO_ROLLBACK`` build, without
       ``u_core_holds``.
     - ``abc pdr``
     - Unbounded.
   * - ``progress``
     - ``a_issue_bound`` and ``a_answer_bound`` with the responsive
       environment.
     - ``abc pdr``
     - Unbounded.
   * - ``report``
     - ``a_timeout_report``.
     - ``abc pdr``
     - Unbounded.
   * - ``cover``
     - Cover statements.
     - ``smtbmc yices``
     - 24 cycles.
   * - ``cover_progress``
     - Cover statements with the responsive environment, which shows that
       its assumptions leave every case reachable.
     - ``smtbmc yices``
     - 24 cycles.

The report property is a task of its own because the two 32-bit address
registers it adds kept the safety proofs from finishing within four minutes
when they shared a task.

Running
-------

.. code-block:: sh

   make formal
   bash dv/formal/run.sh build/formal

The script runs every task of every ``.sby`` file in ``dv/formal`` and prints
one line per property and one per task. It exits with 1 when a tool is
missing, when a property fails or is left undecided, when a cover point is not
reached, and when the run exceeds ``FORMAL_TIME_LIMIT`` seconds (900 by
default). It needs SymbiYosys, Yosys with ``read_slang``, ``yosys-abc`` and
Yices. The logs and traces are written under the build directory.

In simulation, the bound checker treats the bus-side environment rules as
assumptions, so a testbench that breaks them fails. It does not assume that
the core holds its request, because fault injection breaks that rule on
purpose. It skips the compare properties in split mode and the response
properties of an access that may be answered from the gate record, and it
checks the two bounds only while the environment has been responsive since the
reset.

Not covered
-----------

* Replay from the gate record, the record contents and their SECDED, and
  ``gate_replay_mismatch``.
* Split mode.
* The rollback sequencing, which is proved separately once it exists.
* The cycle at which ``axi_arvalid`` or ``axi_awvalid`` rises, which belongs
  to the AXI master. The proofs stop at the gate's own ports.
* ``BUS_TIMEOUT`` values above 5.

Results
-------

Measured with ``dv/formal/run.sh``, all tasks running in parallel on a loaded
eight-core machine, where wall times vary by about a factor of two between
runs. The proofs are unbounded, and a cover step is a cycle
count from the start of the functional reset.

.. list-table::
   :header-rows: 1
   :widths: 18 14 44 12

   * - Task
     - Properties
     - Result
     - Wall time
   * - ``prove``
     - 18
     - All proved.
     - 110 s
   * - ``no_rollback``
     - 18
     - All proved.
     - 95 s
   * - ``progress``
     - 3
     - All proved.
     - 70 s
   * - ``report``
     - 2
     - Both proved.
     - 36 s
   * - ``cover``
     - 16
     - All reached, at steps 6 to 13.
     - 42 s
   * - ``cover_progress``
     - 16
     - All reached, at steps 6 to 13.
     - 44 s

The safe-state exception in ``a_timeout_report`` follows the Bus timeout
section of the specification: an access that the quiesced master never
accepted completes with an error but raises no timeout report.
