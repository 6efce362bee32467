Clearwater-DCLS interface specification
=======================================

Clearwater-DCLS is a safety island built around two identical RV64IMAC cores
that run the same program in delayed lockstep. The main core drives the
island's memories and bus. The checker core receives every input of the main
core two cycles later, and the outputs of both cores are compared every cycle
by two independent comparators. Stores to the tightly coupled memories are
performed before they are compared and can be undone. Accesses that leave the
island, on the AXI4 master or to the island registers, are held in the commit
gate until they have been compared. A mismatch raises an alarm exactly four
cycles after the main core drove the divergent output. In the full design the
alarm starts a rollback to the last verified checkpoint, and the island goes to
its safe state only when recovery fails. In triple-core mode a third core runs
the same program four cycles behind the main core, and after most single
faults the island recovers forward from the state that two cores agree on,
without re-executing verified work.

The island has 64 KiB of instruction TCM (ITCM) and 64 KiB of data TCM (DTCM),
both protected by SECDED with the word address folded into the check bits, a
64-bit AXI4 master for device accesses, and a 32-bit APB slave through which
the host configures the island and loads the TCMs.

Every constant quoted here is also defined in the include files under
``rtl/include`` and, for software, in ``include/cw_dcls_regs.h``.

Ports
-----

There is one clock, ``clk``. Every port other than ``por_n`` and ``rst_n`` is
synchronous to it, including the interrupt inputs, ``debug_req`` and
``mtime``, and every input is sampled on its rising edge. Every output is
driven from flops (``safe_state``, ``axi_bready`` and ``axi_rready`` through
one level of gates), and no input reaches an output without passing a flop.
Reset values in the tables are those driven while ``por_n`` is asserted. What
the ports do during a functional reset alone is given in `Ports during and
after reset`_.

The synchronous ports are timed against the rising edge of ``clk`` at the
island's clock pin, with the budget below, which the synthesis constraints
use. An input must not change before its minimum delay after an edge and must
be stable from its maximum delay. An output does not change before its
minimum delay and is stable from its maximum delay.

.. list-table:: Port timing at 2,600 ps
   :header-rows: 1
   :widths: 40 30 30

   * - Ports
     - Minimum delay after the edge
     - Maximum delay after the edge
   * - Inputs (arrival)
     - 100 ps
     - 1,300 ps
   * - Outputs (change and settling)
     - 100 ps
     - 1,300 ps

Each port group belongs to one reset domain (see `Clocks and resets`_).

.. list-table:: Port domains
   :header-rows: 1
   :widths: 30 16 54

   * - Ports
     - Domain
     - Notes
   * - ``por_n``, ``rst_n``
     -
     - Asynchronous, synchronized inside the island.
   * - ``irq_*``, ``debug_req``, ``mtime``
     - functional
     - Registered once at the island boundary (see `Skew`_).
   * - ``axi_*``
     - functional
     -
   * - ``apb_*``
     - power-on
     - The TCM window and the functional registers behind the slave are in
       the functional domain.
   * - ``fault_irq``, ``err_pin``, ``safe_state``
     - power-on
     -

Clock, resets and core inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 6 6 74

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Island clock, 2,600 ps nominal period.
   * - ``por_n``
     - in
     - 1
     - Power-on reset, active low. Asserts asynchronously, released
       synchronously.
   * - ``rst_n``
     - in
     - 1
     - Functional reset, active low. Assertion and release are both
       synchronized.
   * - ``irq_ext``
     - in
     - 2
     - Machine external interrupt (MEIP), one level per hart. Bit 0 goes to
       the lockstep pair, or to core 0 in split mode. Bit 1 is used only by
       core 1 in split mode and is ignored otherwise.
   * - ``irq_timer``
     - in
     - 2
     - Machine timer interrupt (MTIP), per hart as ``irq_ext``.
   * - ``irq_soft``
     - in
     - 2
     - Machine software interrupt (MSIP), per hart as ``irq_ext``.
   * - ``debug_req``
     - in
     - 2
     - Debug request, a level per hart as ``irq_ext``.
   * - ``mtime``
     - in
     - 64
     - Platform time, returned by reads of the ``time`` CSR.

Interrupt and debug inputs are levels. A source must hold its level until
software clears it at the source, because an interrupt that is taken and then
undone by a rollback is taken again only if its input is still asserted.

AXI4 master
~~~~~~~~~~~

The AXI4 master issues single-beat transactions only. Fields marked constant
hold the given value in every cycle, including reset.

.. list-table::
   :header-rows: 1
   :widths: 16 6 6 10 62

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``axi_awid``
     - out
     - 4
     - 0
     - 0 for the lockstep pair and core 0, 1 for core 1 in split mode.
   * - ``axi_awaddr``
     - out
     - 32
     - 0
     - Byte address, naturally aligned to the access size.
   * - ``axi_awlen``
     - out
     - 8
     - 0
     - Constant 0 (one beat).
   * - ``axi_awsize``
     - out
     - 3
     - 0
     - Access size, 0 to 3 for 1, 2, 4 or 8 bytes.
   * - ``axi_awburst``
     - out
     - 2
     - 01
     - Constant INCR.
   * - ``axi_awlock``
     - out
     - 1
     - 0
     - Constant 0.
   * - ``axi_awcache``
     - out
     - 4
     - 0
     - Constant 0.
   * - ``axi_awprot``
     - out
     - 3
     - 0
     - Bit 0 is set for a machine-mode access, taking ``mstatus.MPRV`` into
       account. Bits 1 (non-secure) and 2 (instruction) are 0.
   * - ``axi_awqos``
     - out
     - 4
     - 0
     - Constant 0.
   * - ``axi_awvalid``
     - out
     - 1
     - 0
     - Write address valid.
   * - ``axi_awready``
     - in
     - 1
     -
     - Write address ready.
   * - ``axi_wdata``
     - out
     - 64
     - 0
     - Store data on the byte lanes selected by ``axi_awaddr[2:0]``.
   * - ``axi_wstrb``
     - out
     - 8
     - 0
     - One bit per written byte lane.
   * - ``axi_wlast``
     - out
     - 1
     - 1
     - Constant 1.
   * - ``axi_wvalid``
     - out
     - 1
     - 0
     - Write data valid.
   * - ``axi_wready``
     - in
     - 1
     -
     - Write data ready.
   * - ``axi_bid``
     - in
     - 4
     -
     - Write response id. Used only in split mode.
   * - ``axi_bresp``
     - in
     - 2
     -
     - OKAY and EXOKAY complete the store, SLVERR and DECERR fail it.
   * - ``axi_bvalid``
     - in
     - 1
     -
     - Write response valid.
   * - ``axi_bready``
     - out
     - 1
     - 0
     - High while a write is outstanding.
   * - ``axi_arid``
     - out
     - 4
     - 0
     - As ``axi_awid``.
   * - ``axi_araddr``
     - out
     - 32
     - 0
     - Byte address, naturally aligned to the access size.
   * - ``axi_arlen``
     - out
     - 8
     - 0
     - Constant 0.
   * - ``axi_arsize``
     - out
     - 3
     - 0
     - Access size, 0 to 3.
   * - ``axi_arburst``
     - out
     - 2
     - 01
     - Constant INCR.
   * - ``axi_arlock``
     - out
     - 1
     - 0
     - Constant 0.
   * - ``axi_arcache``
     - out
     - 4
     - 0
     - Constant 0.
   * - ``axi_arprot``
     - out
     - 3
     - 0
     - As ``axi_awprot``.
   * - ``axi_arqos``
     - out
     - 4
     - 0
     - Constant 0.
   * - ``axi_arvalid``
     - out
     - 1
     - 0
     - Read address valid.
   * - ``axi_arready``
     - in
     - 1
     -
     - Read address ready.
   * - ``axi_rid``
     - in
     - 4
     -
     - Read response id. Used only in split mode.
   * - ``axi_rdata``
     - in
     - 64
     -
     - Read data. The core takes the lanes selected by ``axi_araddr[2:0]``.
   * - ``axi_rresp``
     - in
     - 2
     -
     - As ``axi_bresp``.
   * - ``axi_rlast``
     - in
     - 1
     -
     - Ignored.
   * - ``axi_rvalid``
     - in
     - 1
     -
     - Read data valid.
   * - ``axi_rready``
     - out
     - 1
     - 0
     - High while a read is outstanding.

APB slave
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 6 6 10 62

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``apb_psel``
     - in
     - 1
     -
     - Select.
   * - ``apb_penable``
     - in
     - 1
     -
     - Access phase.
   * - ``apb_pwrite``
     - in
     - 1
     -
     - Write when high.
   * - ``apb_paddr``
     - in
     - 18
     -
     - Byte address in the APB view. Register accesses must be 4-byte
       aligned, and the window ignores bits 1 and 0.
   * - ``apb_pwdata``
     - in
     - 32
     -
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     -
     - Byte strobes. Register writes need all four set. TCM window writes
       accept any pattern.
   * - ``apb_pprot``
     - in
     - 3
     -
     - Ignored.
   * - ``apb_pready``
     - out
     - 1
     - 0
     - Completes the access phase.
   * - ``apb_prdata``
     - out
     - 32
     - 0
     - Read data. Zero in the access phase of every write and of every
       error response, for registers and the TCM window alike.
   * - ``apb_pslverr``
     - out
     - 1
     - 0
     - Error, valid in the cycle in which ``apb_pready`` is high.

Safety outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 6 6 10 62

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``fault_irq``
     - out
     - 1
     - 0
     - Fault interrupt to the SoC, a level. See `Fault interrupt`_.
   * - ``err_pin``
     - out
     - 1
     - 0
     - Toggles at the programmed rate while the island is healthy and is held
       low in the safe state. See `Error pin`_.
   * - ``safe_state``
     - out
     - 1
     - 0
     - Asserted on the first fatal fault and held until ``por_n``.

Clocks and resets
-----------------

The island has one clock, ``clk``, and two reset inputs. ``por_n`` resets
everything. ``rst_n`` resets only the functional domain, and the power-on
domain keeps running through it. The functional domain is in reset whenever
either input is low, so the power-on domain is never reset alone.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Reset
     - Resets
     - Leaves alone
   * - ``por_n``
     - Every flop of both domains, including the TCM init-done flag, so the
       TCMs are initialized again after release.
     - TCM contents until the initialization sweep overwrites them.
   * - ``rst_n`` alone
     - Cores (the third core included), skew and the third core's input
       delay, comparators and self-test, commit gate, checkpoint
       engine, undo and replay logs, rollback controller, TCM controllers and
       scrubbers, AXI master, and the functional registers (``CTRL``,
       ``SCRUB_INTERVAL``, ``ECC_INJECT``, ``CKPT_COUNT``, ``CKPT_HOLD``,
       ``RUN_CYCLES`` and the comparator status shown in ``STATUS`` and
       ``SELFTEST_STATUS``).
     - Fault collection (``FAULT_STATUS``, ``FAULT_FIRST``, fault counters,
       ``ECC_ADDR``, ``BUS_ERR_ADDR``), reaction timer, watchdog, error pin
       level, ``safe_state``, ``fault_irq``, the configuration registers of
       the power-on domain (``MODE`` among them), ``LOCK``,
       ``LAST_RECOVERY``, ``FORWARD_STATUS`` and the ``FORWARD_COUNT``
       registers, the TCM init-done flag, and TCM contents.

The domain of each register is given in the `Register summary`_.

Power-on reset
~~~~~~~~~~~~~~

``por_n`` clears every flop asynchronously as soon as it falls. Its release is
synchronized by a two-flop synchronizer. The power-on domain leaves reset on
the second rising edge of ``clk`` after ``por_n`` rises, and the functional
domain on the third, provided ``rst_n`` is high. The TCM initialization sweep
then starts, because the init-done flag is clear.

Because ``por_n`` clears every valid and ready of the AXI master at once, the
SoC must reset the AXI interconnect path with it, as for ``rst_n`` below.

Functional reset
~~~~~~~~~~~~~~~~

The assertion of ``rst_n`` is synchronized in the power-on domain, so that the
asynchronous clear of the functional domain never cuts a TCM write short and
never lands while a functional source is reporting into a power-on flop. With
the edges of ``clk`` counted from the fall of ``rst_n``:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Edge
     - Event
   * - 1, 2
     - ``rst_n`` passes the two-flop synchronizer.
   * - 3
     - The quiesce cycle starts. The TCMs accept no new access and the
       initialization sweep pauses. Fault reports from the functional domain
       are ignored from here until the functional reset ends.
   * - 4
     - The functional reset is asserted from a flop.

Until edge 4 the island keeps running. The cores, the commit gate and the AXI
master work as before, and the APB slave serves every access whose setup phase
is sampled at edge 4 or earlier as it would without the reset, even when its
access phase falls after edge 4. A write to a functional register made in that
way is then cleared by the reset. A core register access takes effect if the
register block samples it at edge 4 or earlier, and is dropped with the rest of the
functional state otherwise.

A store merge whose write falls in the quiesce cycle or earlier is completed,
and one whose write would fall later is dropped with the rest of the functional
state. The same holds for the write-back of a window write and of a scrub. A
window access is answered from its TCM response, which the APB slave samples
at a clock edge and returns with PREADY in the next cycle. A response sampled
at edge 4 or earlier completes the access normally, so PREADY can rise in the
cycle after edge 4 without PSLVERR, and such a write has been written. An
access whose response has not been sampled by edge 4 completes with PSLVERR,
and a write then leaves the addressed word with either its old or its new
value and valid check bits.

``rst_n`` must be low for at least two rising edges, because a pulse seen at
one edge only gives a one-cycle reset that the quiesce does not cover. The
release is synchronized in the same way: the functional domain leaves reset on
the third rising edge after ``rst_n`` rises, and the quiesce ends with it. A
pulse seen at exactly two edges therefore asserts the functional reset for one
cycle, from edge 4 to edge 5, and it resets the functional domain as fully as
a long one.

The SoC must reset or drain the AXI interconnect path together with
``rst_n``, so that no response to a transaction issued before the reset
arrives after its release. The island may complete AXI handshakes between the
fall of ``rst_n`` and edge 4, and it may also raise a valid in those cycles. At
edge 4 every valid and ready of the master falls, whether or not its handshake
has completed.

TCM initialization
~~~~~~~~~~~~~~~~~~

Because the check bits fold in the word address, a word that has never been
written reads as uncorrectable. After power-on reset the TCM controllers
therefore write a valid codeword of zero data to every word of both TCMs, one
row of all eight banks per cycle. Counting the first cycle after the release
of the functional reset as cycle 0, row r is written in cycle r + 1, and
``STATUS.INIT_DONE`` reads as set from cycle 2,049.

The init-done flag is in the power-on domain, and the row counter is in the
functional domain. When the functional reset is released while the flag is
clear, the sweep starts again from row zero. A functional reset during the
sweep therefore never leaves words uninitialized, and a functional reset
after the sweep does not repeat it.

Until ``STATUS.INIT_DONE`` is set, the TCM window answers PSLVERR, the
scrubbers wait, and ``CTRL.RUN`` cannot be set.

Ports during and after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No port accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Ports
     - While ``por_n`` is asserted
     - While the functional reset alone is asserted
     - First cycle after the functional reset is released
   * - AXI outputs
     - Reset values, no valid and no ready.
     - Reset values, no valid and no ready.
     - Unchanged. The cores are in boot hold, so nothing is issued.
   * - AXI inputs
     - Ignored.
     - Ignored. Responses to transactions from before the reset must not
       arrive.
     - Ignored until a transaction is issued.
   * - APB
     - ``apb_pready`` low. No transfer completes. An access phase whose setup
       phase fell into the reset is answered with PSLVERR after the release.
     - Power-on domain registers, ``ID`` and ``BUILD`` are served. The
       functional domain registers and the TCM window answer PSLVERR. A window
       transfer in flight when the reset arrives completes with PSLVERR.
     - Every register is served. A window access is served if
       ``STATUS.INIT_DONE`` is set, and otherwise answers PSLVERR.
   * - ``irq_*``, ``debug_req``, ``mtime``
     - Ignored.
     - Ignored.
     - Sampled, but the cores are in boot hold.
   * - ``fault_irq``, ``safe_state``
     - Low.
     - Keep their value and follow the fault status.
     - Unchanged by the release.
   * - ``err_pin``
     - Low.
     - Holds its level, or stays low in the safe state.
     - Holds its level until ``CTRL.RUN`` is set.

After ``por_n`` the power-on domain leaves reset one cycle before the
functional domain, and in that cycle the ports behave as in the middle column.
An APB access belongs to the cycle of its setup phase. The power-on reset ends
every transfer, so a transfer whose access phase is still open when ``por_n``
is released, with its setup phase before or during the reset, is answered with
PSLVERR and zero read data once the power-on domain has left reset.

Memory map
----------

Core view
~~~~~~~~~

Addresses are physical. The cores see the following map in lockstep mode. In
split mode each core owns half of each TCM (see `Split mode`_).

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 16 16 16

   * - Region
     - Addresses
     - Fetch
     - Load
     - Store
     - AMO, LR, SC
   * - ITCM
     - 0x8000_0000 to 0x8000_FFFF
     - yes
     - yes
     - store access fault
     - LR yes, SC and AMO store access fault
   * - DTCM
     - 0x8001_0000 to 0x8001_FFFF
     - instruction access fault
     - yes
     - yes
     - yes
   * - Island registers
     - 0x8002_0000 to 0x8002_0FFF
     - instruction access fault
     - 4 bytes only, through the gate
     - 4 bytes only, through the gate
     - access fault
   * - AXI
     - 0x0000_0000 to 0x7FFF_FFFF and 0x8002_1000 to 0xFFFF_FFFF
     - instruction access fault
     - through the gate
     - through the gate
     - access fault
   * - Above 4 GiB
     - 0x1_0000_0000 and up
     - instruction access fault
     - load access fault
     - store access fault
     - access fault

An access fault on LR is a load access fault (cause 5), and on SC or an AMO a
store/AMO access fault (cause 7). The faulting address goes to ``mtval``. The
TCMs are private to the island and cannot be reached over AXI.

TCM loads and stores are served in the core's memory stage. Every data access
to the island registers or to AXI is a device access and goes through the
commit gate (see `Commit gate`_).

APB view
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Region
     - APB addresses
     - Notes
   * - ITCM window
     - 0x0_0000 to 0x0_FFFF
     - Byte offset into the ITCM.
   * - DTCM window
     - 0x1_0000 to 0x1_FFFF
     - Byte offset into the DTCM.
   * - Island registers
     - 0x2_0000 to 0x2_0FFF
     - Same offsets as in the core view.
   * - Unmapped
     - 0x2_1000 to 0x3_FFFF
     - PSLVERR.

Registers
---------

Every register is 32 bits wide and sits at the same offset in both views. The
register base is 0x8002_0000 for the cores and 0x2_0000 on APB. Offsets,
reset values and keys are defined in ``rtl/include/cw_regmap.vh``, fault bit
positions in ``rtl/include/cw_fault.vh``.

Register summary
~~~~~~~~~~~~~~~~

The domain is the reset that clears the register. A register marked locked
cannot be written while ``STATUS.LOCKED`` is set. Access types are RO (read
only), RW (read and write), WO (write only, reads return zero), W1S (write one
to set) and W1C (write one to clear). No read has a side effect.

.. list-table::
   :header-rows: 1
   :widths: 9 19 12 8 24 14

   * - Offset
     - Name
     - Domain
     - Lock
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - constant
     - no
     - RO
     - 0x4357_0100
   * - 0x004
     - ``BUILD``
     - constant
     - no
     - RO
     - 0x0000_000F
   * - 0x008
     - ``LOCK``
     - power-on
     - no
     - RW, keys
     - 0x0000_0000
   * - 0x00C
     - ``CTRL``
     - functional
     - no
     - RW, RUN is W1S
     - 0x0000_0000
   * - 0x010
     - ``STATUS``
     - functional
     - no
     - RO
     - 0x0000_0040
   * - 0x014
     - ``MODE``
     - power-on
     - yes
     - RW while ``CTRL.RUN`` is clear
     - 0x0000_0000
   * - 0x018
     - ``BOOT_ADDR``
     - power-on
     - yes
     - RW
     - 0x8000_0000
   * - 0x01C
     - ``BOOT_ADDR1``
     - power-on
     - yes
     - RW
     - 0x8000_8000
   * - 0x020
     - ``DEBUG_ADDR``
     - power-on
     - yes
     - RW
     - 0x8000_0800
   * - 0x024
     - ``CKPT_INTERVAL``
     - power-on
     - yes
     - RW, range checked
     - 0x0000_0400
   * - 0x028
     - ``BUS_TIMEOUT``
     - power-on
     - yes
     - RW, range checked
     - 0x0000_1000
   * - 0x02C
     - ``SCRUB_INTERVAL``
     - functional
     - no
     - RW
     - 0x0000_0400
   * - 0x030
     - ``WDG_CTRL``
     - power-on
     - yes
     - RW
     - 0x0000_0000
   * - 0x034
     - ``WDG_MIN``
     - power-on
     - yes
     - RW
     - 0x0000_0000
   * - 0x038
     - ``WDG_MAX``
     - power-on
     - yes
     - RW
     - 0x00FF_FFFF
   * - 0x03C
     - ``WDG_KICK``
     - power-on
     - no
     - WO, key
     - 0x0000_0000
   * - 0x040
     - ``REACT_TIMEOUT``
     - power-on
     - yes
     - RW
     - 0x0001_0000
   * - 0x044
     - ``ERRPIN_PERIOD``
     - power-on
     - yes
     - RW
     - 0x0000_0400
   * - 0x048
     - ``FAULT_IRQ_EN``
     - power-on
     - yes
     - RW
     - 0x0000_0000
   * - 0x04C
     - ``FAULT_STATUS``
     - power-on
     - no
     - W1C
     - 0x0000_0000
   * - 0x050
     - ``FAULT_ACK``
     - power-on
     - no
     - WO
     - 0x0000_0000
   * - 0x054
     - ``FAULT_FIRST``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x058
     - ``ALARM_COUNT``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x05C
     - ``ROLLBACK_COUNT``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x060
     - ``CORR_COUNT``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x064
     - ``ECC_ADDR``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x068
     - ``BUS_ERR_ADDR``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x06C
     - ``CKPT_COUNT``
     - functional
     - no
     - RO
     - 0x0000_0000
   * - 0x070
     - ``CKPT_HOLD``
     - functional
     - no
     - RO
     - 0x0000_0000
   * - 0x074
     - ``RUN_CYCLES``
     - functional
     - no
     - RO
     - 0x0000_0000
   * - 0x078
     - ``LAST_RECOVERY``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x07C
     - ``SELFTEST_STATUS``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x080
     - ``SELFTEST_PERIOD``
     - power-on
     - yes
     - RW
     - 0x0001_0000
   * - 0x084
     - ``ECC_INJECT``
     - functional
     - yes
     - RW
     - 0x0000_0000
   * - 0x088
     - ``SAFE_REQ``
     - power-on
     - no
     - WO, key
     - 0x0000_0000
   * - 0x08C
     - ``FORWARD_STATUS``
     - power-on
     - no
     - RO
     - 0x0000_0003
   * - 0x090
     - ``FORWARD_COUNT_MAIN``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x094
     - ``FORWARD_COUNT_CHECK``
     - power-on
     - no
     - RO
     - 0x0000_0000
   * - 0x098
     - ``FORWARD_COUNT_THIRD``
     - power-on
     - no
     - RO
     - 0x0000_0000

Offsets from 0x09C to 0xFFF hold no register. ``BUILD`` reads 0xF in the
default build and has the bit of each omitted option cleared (see `Build
options`_). ``STATUS.SELFTEST_BUSY`` follows the comparators, whose boot
self-test is pending from reset until it completes, so it is part of the reset
value of ``STATUS``. ``SELFTEST_STATUS`` is a copy of the comparator status
taken every cycle in the power-on domain. It reads zero in the first cycle
after the power-on reset and then follows the comparators. While the boot
self-test is pending it reads 0x0000_0004 except for ``NEXT_LANE``,
``NEXT_SIDE`` and ``NEXT_SET``, which advance with every step, and from the
second cycle of a functional reset it reads 0x0000_0004.

Register fields
~~~~~~~~~~~~~~~

Bits not listed read as zero and ignore writes. A register without a field
table holds one 32-bit value.

``ID`` is a constant that names the block and its version. It reads
0x4357_0100 in this release, which is version 1.0.

.. list-table:: ``ID``
   :header-rows: 1
   :widths: 10 14 76

   * - Bits
     - Field
     - Description
   * - 31:16
     - ``PART``
     - 0x4357, the letters ``CW`` in ASCII.
   * - 15:8
     - ``MAJOR``
     - Major version, 1 in this release.
   * - 7:0
     - ``MINOR``
     - Minor version, 0 in this release.

.. list-table:: ``BUILD``
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Field
     - Meaning when set
   * - 0
     - ``SPLIT``
     - Split mode is built.
   * - 1
     - ``ROLLBACK``
     - The rollback path is built.
   * - 2
     - ``PERIODIC_SELFTEST``
     - The periodic comparator self-test is built.
   * - 3
     - ``TRIPLE``
     - Triple-core mode is built.

.. list-table:: ``LOCK``
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Field
     - Description
   * - 0
     - ``LOCKED``
     - The safety registers are locked (see `Lock`_). Reads as zero until the
       key sequence completes. Writes carry the keys.

.. list-table:: ``CTRL``
   :header-rows: 1
   :widths: 10 14 10 66

   * - Bit
     - Field
     - Access
     - Description
   * - 0
     - ``RUN``
     - W1S
     - Releases the cores from boot hold (see `Boot hold and RUN`_). Writing
       0 has no effect. Cleared only by the functional reset.
   * - 1
     - ``SCRUB_EN``
     - RW
     - Enables the scrubbers of both TCMs.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning when set
   * - 0
     - ``INIT_DONE``
     - TCM initialization is complete. Kept through a functional reset.
   * - 1
     - ``RUN``
     - Equals ``CTRL.RUN``.
   * - 2
     - ``SPLIT``
     - ``MODE.SPLIT`` is set.
   * - 3
     - ``ROLLBACK``
     - A rollback is in progress, including one that a triple-core alarm
       fell back to.
   * - 4
     - ``REPLAY``
     - Replay is active after a rollback.
   * - 5
     - ``SAFE_STATE``
     - Equals the ``safe_state`` output.
   * - 6
     - ``SELFTEST_BUSY``
     - Equals ``SELFTEST_STATUS.BUSY``.
   * - 7
     - ``LOCKED``
     - Equals ``LOCK.LOCKED``.
   * - 8
     - ``TRIPLE``
     - Triple-core mode is in effect (see `Triple-core mode`_). Follows
       ``MODE.TRIPLE`` at the release of every functional reset.
   * - 9
     - ``FORWARD``
     - A forward recovery is in progress.

.. list-table:: ``MODE``
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Field
     - Description
   * - 0
     - ``SPLIT``
     - Selects split mode. Read-only zero in a build without split mode.
   * - 1
     - ``TRIPLE``
     - Selects triple-core mode. Read-only zero in a build without
       triple-core mode.

A write to ``MODE`` with both ``SPLIT`` and ``TRIPLE`` set fails in every
build and leaves ``MODE`` unchanged. So does a write that sets ``SPLIT``
while triple-core mode is in effect (``STATUS.TRIPLE``).

``BOOT_ADDR`` is the first PC of the lockstep pair, or of core 0 in split
mode, and ``BOOT_ADDR1`` that of core 1 in split mode. ``DEBUG_ADDR`` is the
debug entry address. Bit 0 of all three reads as zero. ``CKPT_INTERVAL`` is
the periodic checkpoint interval in retired instructions, ``BUS_TIMEOUT`` the
bus timeout in cycles (see `Bus timeout`_) and ``SCRUB_INTERVAL`` the number
of cycles between two scrub reads of the same TCM, where zero acts as one.

.. list-table:: ``WDG_CTRL``
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Field
     - Description
   * - 0
     - ``EN``
     - Enables the watchdog (see `Watchdog`_).

``WDG_MIN`` and ``WDG_MAX`` bound the watchdog window in cycles, and a write of
``CW_WDG_KICK_KEY`` to ``WDG_KICK`` kicks it. ``REACT_TIMEOUT`` is the reaction
time in cycles. ``ERRPIN_PERIOD`` is the number of cycles between two level
changes of ``err_pin``, where zero acts as one.

.. list-table:: ``FAULT_IRQ_EN``
   :header-rows: 1
   :widths: 10 16 74

   * - Bit
     - Field
     - Description
   * - 0
     - ``CORRECTED``
     - Corrected-class faults raise ``fault_irq``.
   * - 1
     - ``RECOVERED``
     - Recovered-class faults raise ``fault_irq``.

``FAULT_STATUS`` has one sticky bit per fault source, cleared by writing a one
at its position. The sources are listed in `Fault sources`_. Any write to
``FAULT_ACK`` acknowledges a recovered fault and stops the reaction timer.
``FAULT_FIRST`` has the same layout as ``FAULT_STATUS`` and holds the fatal
sources recorded in the cycle in which the safe state was entered.

``ALARM_COUNT``, ``ROLLBACK_COUNT``, ``CORR_COUNT``, ``CKPT_COUNT``,
``CKPT_HOLD``, ``RUN_CYCLES``, ``LAST_RECOVERY`` and the three
``FORWARD_COUNT`` registers are counters (see `Counters`_). ``ECC_ADDR`` holds
the core-view byte address of the TCM word of the most recent TCM ECC report,
with bits 2 to 0 zero. ``BUS_ERR_ADDR`` holds the address of the most recent
device access that ended in an AXI error response or a bus timeout.

.. list-table:: ``SELFTEST_STATUS``
   :header-rows: 1
   :widths: 10 16 74

   * - Bit
     - Field
     - Description
   * - 0
     - ``BOOT_DONE``
     - The boot self-test has completed.
   * - 1
     - ``FAIL``
     - A lane failed to fire. ``FAIL_LANE`` and ``FAIL_SIDE`` name the first.
       Stays set until the functional reset.
   * - 2
     - ``BUSY``
     - High in every cycle until the boot self-test has completed, and while
       a step is in flight.
   * - 3
     - ``PERIODIC``
     - The periodic self-test is running (built, boot self-test done and
       ``SELFTEST_PERIOD`` not zero).
   * - 6:4
     - ``FAIL_LANE``
     - Lane of the first failed step (see `Comparator lanes`_).
   * - 7
     - ``FAIL_SIDE``
     - Comparator of the first failed step, 0 for A and 1 for B.
   * - 10:8
     - ``NEXT_LANE``
     - Lane of the next step.
   * - 11
     - ``NEXT_SIDE``
     - Comparator of the next step.
   * - 13:12
     - ``FAIL_SET``
     - Compare set of the first failed step (see `Comparator lanes`_).
   * - 15:14
     - ``NEXT_SET``
     - Compare set of the next step.
   * - 31:16
     - ``PASS``
     - Completed rounds (see `Self-test`_). The boot round counts as 1.
       Stops at 0xFFFF.

``SELFTEST_PERIOD`` is the number of cycles between two periodic self-test
steps (see `Self-test`_).

.. list-table:: ``ECC_INJECT``
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Field
     - Description
   * - 0
     - ``SINGLE``
     - The next TCM window write stores its word with one data bit flipped.
   * - 1
     - ``DOUBLE``
     - The next TCM window write stores its word with two data bits
       flipped. Takes precedence over ``SINGLE``.

A write of ``CW_SAFE_REQ_KEY`` to ``SAFE_REQ`` records the software safe-state
request fault. Other values are ignored.

.. list-table:: ``FORWARD_STATUS``
   :header-rows: 1
   :widths: 10 14 76

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``MINORITY``
     - Core that disagreed in the most recent completed forward recovery:
       0 the main core, 1 the checker, 2 the third core, 3 none since the
       power-on reset.
   * - 6:4
     - ``FALLBACK``
     - Why the most recent triple-core alarm that did not recover forward
       rolled back instead: 0 none since the power-on reset, 1 no majority
       (the third core agrees with neither core), 2 a main/checker alarm and
       a third-core alarm in the same cycle, 3 the lanes split between the
       two cores, 4 the signature check after the restore failed, 5 a DTCM
       write of the main core for an instruction at or before the recovery
       point. Values 6 and 7 are not used.

``MINORITY`` is loaded in the cycle in which ``FAULT_STATUS.FORWARD`` is set,
and ``FALLBACK`` when the rollback that a triple-core alarm fell back to
starts (see the recovery specification, Forward recovery). The two fields
change independently, so ``MINORITY`` keeps the minority of an earlier forward
recovery after a fallback. ``FORWARD_COUNT_MAIN``, ``FORWARD_COUNT_CHECK`` and
``FORWARD_COUNT_THIRD`` count completed forward recoveries with that core as
the minority. A build without triple-core mode keeps all four at their reset
values.

Keys
~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Name
     - Value
     - Use
   * - ``CW_LOCK_KEY1``
     - 0x4C4F_434B
     - First write of the lock sequence.
   * - ``CW_LOCK_KEY2``
     - 0xB3B0_BCB4
     - Second write of the lock sequence, the complement of the first.
   * - ``CW_WDG_KICK_KEY``
     - 0x4B49_434B
     - Watchdog kick.
   * - ``CW_SAFE_REQ_KEY``
     - 0x5341_4645
     - Software safe-state request.

Access rules
~~~~~~~~~~~~

The register block serves one access per cycle. An APB access is decoded in
its setup cycle, takes effect at the end of that cycle, and completes in the
first cycle of its access phase with no wait states. A core access is a
naturally aligned 4-byte load or store that reaches the register block through
the commit gate. When an APB access and a core access arrive in the same
cycle, the APB access is served first and the core access in the next cycle,
so a core access sees the effect of the APB write. The register value is
returned on the byte lanes of the address, and a load sign-extends it as
usual. Byte, halfword and doubleword accesses to the register space complete
with an error and no effect.

The following accesses fail. A failing APB access returns PSLVERR with zero
read data. A failing core access completes with an error response, which the
core takes as a load or store access fault. A failing write has no effect.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Fails
   * - Offset with no register (0x09C to 0xFFF), offset not a multiple of
       four, or APB address 0x2_1000 and above
     - Read and write.
   * - Register write with ``apb_pstrb`` other than 0xF
     - Write.
   * - Write to a read-only register (``ID``, ``BUILD``, ``STATUS``,
       ``FAULT_FIRST``, the counters, ``ECC_ADDR``, ``BUS_ERR_ADDR``,
       ``SELFTEST_STATUS``, ``FORWARD_STATUS``)
     - Write.
   * - Write to a locked register while ``STATUS.LOCKED`` is set
     - Write.
   * - Write to ``MODE`` while ``CTRL.RUN`` is set, or with both ``SPLIT``
       and ``TRIPLE`` set
     - Write.
   * - Write of ``CTRL`` with ``RUN`` set while ``STATUS.INIT_DONE`` is clear
     - Write.
   * - Write to ``CKPT_INTERVAL`` below 256 or above 4,096, or to
       ``BUS_TIMEOUT`` below 16
     - Write.
   * - Any access to ``CTRL``, ``STATUS``, ``SCRUB_INTERVAL``,
       ``ECC_INJECT``, ``CKPT_COUNT``, ``CKPT_HOLD``, ``RUN_CYCLES`` or the
       TCM window while the functional reset is asserted
     - Read and write.
   * - TCM window access while ``STATUS.INIT_DONE`` is clear
     - Read and write.
   * - TCM window write while ``CTRL.RUN`` is set
     - Write.
   * - TCM window access to an uncorrectable word
     - Read and write (see `TCM window`_).

Writes to ``LOCK``, ``WDG_KICK``, ``FAULT_STATUS``, ``FAULT_ACK`` and
``SAFE_REQ`` with all four strobes set never fail, whatever the value. Reads
of the write-only registers return zero without error.

A new ``CKPT_INTERVAL`` applies from the next comparison of the interval
counter, a new ``BUS_TIMEOUT`` to accesses that a commit gate issues after
the write takes effect (whenever the AXI master takes them), and a new
``REACT_TIMEOUT`` from the next start of the reaction timer. ``WDG_MIN``,
``WDG_MAX``, ``SCRUB_INTERVAL``, ``SELFTEST_PERIOD`` and ``ERRPIN_PERIOD`` are
compared with their running counts in every cycle, so a new value applies to
the interval in progress. A value at or below the count already reached
makes the event due in the cycle after the write takes effect. For a write
set up in cycle w, ``err_pin`` then changes level in cycle w + 2, the
periodic self-test step is issued in cycle w + 1, the scrubber presents its
request in cycle w + 2, and the watchdog times out in cycle w + 1, with
``safe_state`` in cycle w + 2.

Lock
~~~~

The lock protects ``MODE``, ``BOOT_ADDR``, ``BOOT_ADDR1``, ``DEBUG_ADDR``,
``CKPT_INTERVAL``, ``BUS_TIMEOUT``, ``WDG_CTRL``, ``WDG_MIN``, ``WDG_MAX``,
``REACT_TIMEOUT``, ``ERRPIN_PERIOD``, ``FAULT_IRQ_EN``, ``SELFTEST_PERIOD``
and ``ECC_INJECT``. All of them except ``ECC_INJECT`` are in the power-on
domain, so they keep their values and stay locked through a functional reset.
``ECC_INJECT`` resets to zero, which is its safe value.

The lock is set by two register writes in a row, from either port:

1. A write of ``CW_LOCK_KEY1`` to ``LOCK`` arms the sequence.
2. If the next register write, to any register, is ``CW_LOCK_KEY2`` to
   ``LOCK``, ``LOCK.LOCKED`` is set. Any other register write, including
   one that fails, disarms the sequence. TCM window writes, APB writes
   to the unmapped range 0x2_1000 and above, and core stores to the register
   space that are not 4 bytes wide do not reach the register block and leave
   the sequence armed.

Once set, ``LOCK.LOCKED`` is cleared only by ``por_n``, and further writes to
``LOCK`` are ignored. The armed sequence is held in the power-on domain, so a
functional reset between the two writes does not disarm it, but a write refused
during the reset does.

A write to ``LOCK`` never fails, so a sequence broken by another write goes
unnoticed. Software should read ``LOCK`` back after the second key. A core
register write can fall between two APB keys while the cores run, so the host
is best placed to lock while the cores are in boot hold.

Boot hold and RUN
~~~~~~~~~~~~~~~~~

After every functional reset the cores are in boot hold, with their PC
following ``BOOT_ADDR`` and nothing issued. ``CTRL.RUN`` can be set once
``STATUS.INIT_DONE`` is set, and the cores leave boot hold in the next cycle
unless the island is in the safe state. The boot self-test does not have to be
complete, because its injections never reach the alarm (see `Self-test`_).
``CTRL.RUN`` and ``STATUS.RUN`` are cleared only by the functional reset.
While ``safe_state`` is asserted the cores stay halted, even after a
functional reset.

Start-up
~~~~~~~~

After ``por_n`` the host brings the island up in this order:

1. Program the power-on registers that the application needs (``MODE``, the
   boot and debug addresses, ``CKPT_INTERVAL``, ``BUS_TIMEOUT``, the
   watchdog registers, ``REACT_TIMEOUT``, ``ERRPIN_PERIOD``, ``FAULT_IRQ_EN`` and
   ``SELFTEST_PERIOD``). They can be written as soon as the power-on domain
   has left reset.
2. Wait until ``STATUS.INIT_DONE`` is set, and load the ITCM and DTCM through
   the TCM window.
3. Write the two lock keys to ``LOCK`` and read it back.
4. Write ``CTRL`` with ``RUN`` set, and with ``SCRUB_EN`` set if the
   scrubbers are to run.

The first watchdog window opens with step 4. After a functional reset alone
the power-on registers, the lock, the init-done flag and the TCM contents are
kept, so only the TCM reload that the application needs and step 4 are
repeated. Triple-core mode needs a functional reset between the write of
``MODE.TRIPLE`` and step 4 (see `Triple-core mode`_).

TCM window
~~~~~~~~~~

The host loads and reads both TCMs through the APB window. Each 32-bit access
addresses one half of a 64-bit TCM word (``apb_paddr[2]`` selects the upper
half, and ``apb_paddr[1:0]`` are ignored). Every window access reads the whole
codeword and corrects it, and a write then merges the strobed bytes into the
addressed half and writes the word back with fresh check bits. Any strobe
pattern is accepted, and a write with no strobe set rewrites the word
unchanged. The access phase lasts until the TCM has answered, which depends
on the other traffic on the bank (see `Bank arbitration`_). With the bank
free, the access phase has three wait states and PREADY is high in its fourth
cycle.

Window writes are accepted only while ``CTRL.RUN`` is clear and
``STATUS.INIT_DONE`` is set. Window reads are accepted whenever
``STATUS.INIT_DONE`` is set and the functional reset is released, also while
the cores run. Such a read returns the word with every core store whose TCM
read was granted before its own, including stores that have not yet been
compared and that a rollback can still undo.

A word with a single-bit error is corrected and reported as ``TCM_CORR``. A
read of an uncorrectable word returns PSLVERR. A write over an uncorrectable
word returns PSLVERR and is performed only when all four strobes are set.
The other half is then written back as it was read, uncorrected and with
fresh check bits, so any bit in error there is kept without a trace. The host
repairs such a word by writing both halves.
Both report ``TCM_UNCORR``, which is fatal like any other uncorrectable TCM
error.

When ``ECC_INJECT`` is not zero, the next window write flips bit 0
(``SINGLE``) or bits 0 and 1 (``DOUBLE``) of the addressed half after
encoding, so the stored word carries a single or double error. ``ECC_INJECT``
is cleared when that write is passed to the TCM.

Core
----

Both cores, and the third core of triple-core mode, are the same RV64IMAC
design with Zicsr and Zifencei, machine and user modes, eight PMP entries and a
minimal debug entry. Each is an in-order
five-stage pipeline. The core is not visible at the island ports, but its
architectural behaviour and its retire port are observed by the testbench and
must match the reference simulator (Spike with ``--isa=rv64imac_zicsr_zifencei
--priv=MU --pmpregions=8``), except for the input reads named below. Spike
opens PMP entry 0 at reset, whereas the core resets with every entry off, so a
program that is compared with Spike programs the PMP itself.

Architectural state
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 22 44

   * - State
     - Address
     - Reset value
     - Notes
   * - ``x1`` to ``x31``
     -
     - 0
     -
   * - PC
     -
     - ``BOOT_ADDR``
     - ``BOOT_ADDR1`` for core 1 in split mode.
   * - privilege
     -
     - M
     -
   * - ``mstatus``
     - 0x300
     - 0x0000_0002_0000_0000
     - UXL = 2. MIE, MPIE, MPP, MPRV and TW are writable.
   * - ``misa``
     - 0x301
     - 0x8000_0000_0010_1105
     - MXL = 2 with A, C, I, M and U. Writes are ignored.
   * - ``mie``, ``mip``
     - 0x304, 0x344
     - 0
     - MEIE/MEIP, MTIE/MTIP and MSIE/MSIP only. ``mip`` follows the inputs
       and ignores writes.
   * - ``mtvec``
     - 0x305
     - 0
     - Direct and vectored modes.
   * - ``mcounteren``
     - 0x306
     - 0
     - CY, TM and IR.
   * - ``mcountinhibit``
     - 0x320
     - 0
     - CY and IR.
   * - ``mscratch``, ``mepc``, ``mcause``, ``mtval``
     - 0x340 to 0x343
     - 0
     -
   * - ``pmpcfg0``, ``pmpaddr0`` to ``pmpaddr7``
     - 0x3A0, 0x3B0 to 0x3B7
     - 0
     - All entries OFF. The even ``pmpcfg2`` to ``pmpcfg14`` and
       ``pmpaddr8`` to ``pmpaddr63`` read as zero and ignore writes.
   * - ``mcycle``, ``minstret``
     - 0xB00, 0xB02
     - 0
     - Read-only aliases ``cycle`` and ``instret``.
   * - ``time``
     - 0xC01
     -
     - Reads ``mtime``.
   * - ``mvendorid``, ``marchid``, ``mimpid``
     - 0xF11 to 0xF13
     - 0
     - Read-only.
   * - ``mhartid``
     - 0xF14
     - 0
     - 1 for core 1 in split mode.
   * - ``dcsr``, ``dpc``, ``dscratch0``
     - 0x7B0 to 0x7B2
     - 0x4000_0003, 0, 0
     - Accessible only in debug mode.

A CSR instruction that names a CSR not in this table, or writes a read-only
CSR, raises an illegal-instruction exception. ``mcycle`` counts every clock
cycle after the functional reset unless ``mcountinhibit.CY`` is set.
``minstret`` counts retired instructions unless ``mcountinhibit.IR`` is set.

PMP
~~~

Eight entries with OFF, TOR, NA4 and NAPOT matching and the L bit, with a
granularity of four bytes. Entries are checked for every fetch, load, store
and AMO in user mode, and in machine mode for locked entries. A PMP failure
raises the access fault of the access type with ``mtval`` set to the address.
A store or AMO that fails its PMP check is never sent to memory.

Interrupts and debug entry
~~~~~~~~~~~~~~~~~~~~~~~~~~

Machine external, timer and software interrupts are taken at an instruction
boundary when enabled, in the standard priority order (external, software,
timer). A debug request is taken at an instruction boundary like an interrupt
of higher priority than any other, and is not masked by ``mstatus.MIE``. On
debug entry the core saves the next PC in ``dpc``, sets ``dcsr.cause`` to 3
and ``dcsr.prv`` to the current privilege, enters debug mode in machine
privilege and jumps to ``DEBUG_ADDR``. ``ebreak`` enters debug mode with
``dcsr.cause`` 1 when ``dcsr.ebreakm`` (in machine mode) or ``dcsr.ebreaku``
(in user mode) is set, and otherwise raises a breakpoint exception. ``ebreak``
in debug mode jumps to ``DEBUG_ADDR`` again. ``dret`` returns to ``dpc`` in
the privilege of ``dcsr.prv``. In debug mode interrupts and debug requests
are not taken, and ``dret`` outside debug mode is an illegal instruction.

Debug mode is minimal. Any exception in debug mode jumps to ``DEBUG_ADDR``
without updating a CSR. ``dcsr.step`` and ``dcsr.mprven`` are not
supported.

Once a device access has been presented to the commit gate, the core takes no
interrupt or debug entry until that access retires or faults. No trap is
entered while the core is frozen for a checkpoint. ``wfi`` waits until an
interrupt enabled in ``mie`` is pending or a debug request arrives, whatever
``mstatus.MIE``.

Step count
~~~~~~~~~~

Each core keeps a private 64-bit step count, the number of retirements plus
trap entries since the functional reset. Software cannot read, write or
inhibit it. It is restored by a rollback with the rest of the architectural
state. The retire port, the replay log and the replay horizon use it, because
``minstret`` does not count trap entries and can be written or inhibited.

Retire port
~~~~~~~~~~~

The retire port reports one event per cycle at most, either a retired
instruction or a trap entry. The testbench observes the main core's port. It
is a compared output, so the checker's port carries the same events two
cycles later. All fields are zero in a cycle in which ``ret_valid`` is low.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Meaning
   * - ``ret_valid``
     - 1
     - An event is reported.
   * - ``ret_pc``
     - 64
     - PC of the retired instruction, or of the trapping instruction, or of
       the instruction that an interrupt or debug request preceded.
   * - ``ret_insn``
     - 32
     - Instruction bits. A compressed instruction is in bits 15 to 0 with
       bits 31 to 16 zero. Zero for an interrupt and for every debug entry,
       including one made by ``ebreak``.
   * - ``ret_step``
     - 64
     - Step count before this event. The first event after reset has step 0.
   * - ``ret_rd``
     - 5
     - Destination register, zero when ``ret_rd_we`` is low.
   * - ``ret_rd_we``
     - 1
     - The instruction wrote a destination other than ``x0``.
   * - ``ret_rd_data``
     - 64
     - Value written, zero when ``ret_rd_we`` is low.
   * - ``ret_input_read``
     - 1
     - The instruction is an input read.
   * - ``ret_trap_kind``
     - 2
     - 0 retirement, 1 exception, 2 interrupt, 3 debug entry.
   * - ``ret_trap_cause``
     - 4
     - Exception or interrupt cause, or ``dcsr.cause`` for a debug entry.
   * - ``ret_trap_tval``
     - 64
     - Value written to ``mtval``, zero for interrupts and debug entries.

An instruction that traps does not retire. Its only event is the trap entry,
which carries its PC, its instruction bits and ``ret_rd_we`` low. Removing
trap entries from the event stream leaves the retired stream that the
reference simulator logs with ``--log-commits``.

Input reads
~~~~~~~~~~~

A CSR instruction that reads ``time``, ``cycle``, ``mcycle`` or ``mip`` is an
input read. ``csrrw`` and ``csrrwi`` with ``rd`` = ``x0`` do not read and are
not input reads. An input read executes only when it is the oldest instruction
in the pipeline, so it is never squashed after sampling. In normal operation it
returns ``mtime``, the core's own ``mcycle`` or the live interrupt inputs.
During replay after a rollback it returns the recorded value. It retires with
``ret_input_read`` set and the value read in ``ret_rd_data``. An input read
with ``rd`` = ``x0`` reports zero there. Because these values depend on
timing, a comparison with a stand-alone reference run must take them from the
retire port.

While the replay log is full (see `Recording`_), an input read waits in
writeback before it samples its value. It then counts as an instruction that
waits on an outside event, so a checkpoint boundary is placed before it, and no
live interrupt or debug request is taken. Replayed trap entries are not
affected.

Pipeline timing
~~~~~~~~~~~~~~~

The timing below is not architectural, but it sets the cycle at which every
compared output changes and is needed to predict the core's traffic.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Cost
   * - Load followed by a use of its result
     - 2 bubbles when the TCM answers two cycles after accepting the
       request. The corrected load data is forwarded from the response into
       execute in the cycle it arrives, and a later response holds the use
       in execute. The results of ``lr``, ``sc``, AMOs and CSR reads reach
       a use in the same way.
   * - ``jal`` and backward conditional branches
     - Predicted taken in decode, 4 bubbles.
   * - Mispredicted branch, and every ``jalr``
     - 5 bubbles.
   * - Divide and remainder
     - Iterative, up to about 66 cycles.

The core drives a registered idle status (``stat_idle``), which is compared
in the status lane. It is high when no memory access is in flight and no
instruction past decode can still complete. A ``wfi`` that is waiting, an
input read held by the replay log, and a trap held back by a halt or a
checkpoint freeze, count as idle.
The WFI status (``stat_wfi``) is high in every cycle in which a ``wfi`` is
in the memory stage, which is where it waits.

State signature
~~~~~~~~~~~~~~~

Each core drives a 64-bit state signature on a compared output every cycle.
It is a registered fold of every architectural word in the restore index
space (PC, ``x1`` to ``x31``, the mode word, the step count and every CSR
listed above that holds state), taken in the previous cycle. The fold is
chosen so that any single flipped bit of that state changes the signature,
so a flip in either core raises the alarm even if the bit is never read. The
exact fold is not part of the interface.

Freeze and state tap
~~~~~~~~~~~~~~~~~~~~

Triple-core recovery freezes a core and reads its retired state in an
arbitrary cycle. Two core inputs serve it, and both are held low in lockstep
and split mode.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Input
     - Effect
   * - ``ctl_freeze``
     - While high in cycle c, no flop of the core changes at the end of cycle
       c. The core drives its outputs of cycle c through every frozen cycle
       and the first cycle after the freeze, takes in no input while frozen,
       and then continues as if the frozen cycles had not occurred
       (``mcycle`` does not count them). The freeze is not a checkpoint
       drain and needs no boundary. A functional reset clears a frozen core.
       The input is sampled on the falling edge of ``clk``, so it is decoded
       from flops through a few gates and must settle within the first half
       of the cycle.
   * - ``ctl_tap``
     - While high, ``ckpt_tap_valid`` is high and ``ckpt_tap_data`` carries
       the retired state in the same cycle, frozen or not. The input has no
       other effect.

The tapped words are those of the checkpoint tap, in the order given in
`State tap fold`_, and are read from the architectural flops without a
pipeline stage. They include the event on the retire port in the same cycle,
so while ``ret_valid`` is high the step count is ``ret_step`` + 1, and the PC
word is always the PC of the next event the retire port will report, an
instruction or a trap entry. Instructions in flight are not part of the
state, because CSRs, the reservation, ``minstret`` and the trap CSRs change
only when an event completes in writeback. ``mcycle`` is the one word that
moves without an event. During a restore the words change one a cycle. Until
the core first leaves the boot hold, the PC word is ``BOOT_ADDR``. With
``ctl_tap`` low the checkpoint tap is unchanged.

Lockstep and comparison
-----------------------

Skew
~~~~

Every input of the checker core is the main core's input delayed by two
cycles. That includes the memory and device responses, interrupts, debug
request, ``mtime``, configuration, and the control inputs from the checkpoint
engine, replay log and rollback controller. The checker's own requests are
never served, and its outputs go only to the comparators. Every output of the
main core is delayed by two cycles as well and compared with the checker's
output of the same cycle. The delay registers are reset to zero.

The interrupt inputs, ``debug_req`` and ``mtime`` are registered once at the
island boundary, so the main core sees them one cycle after they are sampled
and both cores see the same sampled value.

In triple-core mode every input of the third core is the main core's input
delayed by four cycles, the reset release included, through a four-stage
delay of its own that shares no flop with the checker's skew. A flip in a
shared stage would give the checker and the third core the same wrong value,
and the two would outvote a healthy main core. The third core's requests are
never served, and its outputs go only to the comparators and to the recovery.
For the vote compares the main core's outputs are delayed by four cycles and
the checker's by two. The freeze and state tap controls of the checker and of
the third core act in the cycle they are driven and never pass through a
delay. In lockstep and split mode the third core is held in reset.

Every core input in cycle c depends only on main-core outputs of cycles
before c, because the memories, the commit gate and the register block answer
one cycle or more after a request. A core that has executed up to cycle c has
therefore consumed nothing derived from the main core's output of cycle c.
Forward recovery relies on this rule.

Comparator lanes
~~~~~~~~~~~~~~~~

Two comparators, A and B, compare the same signals independently. Each is
split into seven lanes. The lane numbers are used by the self-test and in
``SELFTEST_STATUS``. In triple-core mode each comparator compares the same
seven lanes in two more compare sets, so it holds three sets:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Set
     - Name
     - Compares
   * - 0
     - main/checker
     - The checker's outputs with the main core's outputs delayed by two
       cycles. Raises the alarm.
   * - 1
     - third/checker
     - The third core's outputs with the checker's outputs delayed by two
       cycles. Triple-core mode only.
   * - 2
     - third/main
     - The third core's outputs with the main core's outputs delayed by four
       cycles. Triple-core mode only.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 68

   * - Lane
     - Name
     - Width
     - Core outputs compared
   * - 0
     - fetch
     - 33
     - Instruction fetch request (valid and address).
   * - 1
     - data
     - 104
     - TCM data request (valid, address, size, write, AMO operation, write
       data).
   * - 2
     - device
     - 101
     - Device request (valid, address, size, write, write data, privilege).
   * - 3
     - retire
     - 302
     - Every retire port field.
   * - 4
     - signature
     - 64
     - State signature.
   * - 5
     - checkpoint
     - 66
     - Checkpoint hold, state tap valid, and the 64-bit fold of the state
       tap data (see `State tap fold`_).
   * - 6
     - status
     - 5
     - Privilege, debug mode, WFI and idle status (``stat_idle``, see
       `Pipeline timing`_).

The state tap is compared as a fold rather than bit by bit, and the state
signature of the tap cycle covers the same words. The checker core leaves
reset two cycles after the main core, like every other checker input, and the
third core four cycles after it.

From sets 1 and 2 each comparator derives three vote results for each
compared cycle: the third core agrees with the main core on every lane, it
agrees with the checker on every lane, and the lanes are split (every lane
agrees with one of the two cores, but not every lane with the same one). The
third-core alarm is raised when either of the first two results is false,
that is when the third core's output differs from the main core's or the
checker's on any lane.

The compare above is set 0. In triple-core mode each comparator has two more
compare sets over the same seven lanes, so that the three values compared
belong to one program cycle. Set 1 compares the third core's outputs with the
checker's outputs delayed by two cycles, and set 2 compares them with the main
core's outputs delayed by four cycles. A lane is named by its set and its lane
number in the table, and ``SELFTEST_STATUS`` reports both. The main outputs
for set 2 pass the two-cycle output delay of set 0 and then two more
registers. A flipped bit in a shared register makes the main core look
divergent to both compares. No core has consumed the wrong value, so a
recovery that restores the main core from a donor is still correct.

State tap fold
~~~~~~~~~~~~~~

The state tap holds 27 words of 64 bits. Word 0 is the PC, word 1 the mode
word, word 2 the step count, and words 3 to 26 hold, in this order,
``mstatus``, ``mtvec``, ``mepc``, ``mcause``, ``mtval``, ``mscratch``,
``mie``, ``mcounteren``, ``mcountinhibit``, ``pmpcfg0``, ``pmpaddr0`` to
``pmpaddr7``, ``mcycle``, ``minstret``, the reservation address, ``dcsr``,
``dpc`` and ``dscratch0``. The mode word carries the privilege in bits 1:0,
debug mode in bit 2 and the reservation valid bit in bit 3. Every word is
zero in a cycle without a tap.

Each word w is rotated left by w bit positions and the 27 rotated words are
combined by XOR. Bit i of the fold is therefore the XOR of bit
(i - w) mod 64 of every word w. Because the rotations differ, no difference
in one tap bit, in the same bit of two neighbouring words or in two
neighbouring bits of one word can leave the fold unchanged. Other multi-bit
differences can cancel.

Detection timing
~~~~~~~~~~~~~~~~

A divergent output raises the alarm exactly four cycles after the main core
drives it, for every output and every lane, whether the fault is in the main
core or in the checker.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Event
   * - t
     - The main core drives an output value.
   * - t+2
     - The main value leaves the output delay. The checker drives its value
       for the same output.
   * - t+3
     - Each lane registers its mismatch, in comparator A and in
       comparator B.
   * - t+4
     - Each comparator registers its rail and the dual-rail alarm is high.
       The commit gate drops every request that has not been committed.
   * - t+5
     - ``FAULT_STATUS.ALARM`` is set. Without the rollback path
       ``FAULT_STATUS.ALARM_FATAL`` and ``safe_state`` are set in the same
       cycle.

A fault in the checker core shows first on the checker's output, two cycles
after the main core drove the matching value, so the alarm follows two cycles
after the checker's divergence. The alarm and its timing are the same in
triple-core mode.

In triple-core mode the third core drives its value for the same output in
cycle t+4, and a divergent output of the third core alone raises the
third-core alarm exactly two cycles after the third core drives it, six
cycles after the main core drove the matching value.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Event
   * - t+4
     - The third core drives its value. The main value leaves its four-cycle
       delay and the checker value its two-cycle delay.
   * - t+5
     - Each lane of sets 1 and 2 registers its mismatch, in comparator A and
       in comparator B.
   * - t+6
     - Each comparator registers its vote results, and the third-core alarm
       is high.
   * - t+7
     - ``FAULT_STATUS.ALARM_THIRD`` is set.

When the main core or the checker diverges, the main/checker alarm in cycle
t+4 starts the recovery, and the vote results registered in cycle t+6 for the
same cycle t decide whether it recovers forward. The third-core alarm that
these results carry is not reported (see the recovery specification, Forward
recovery).

In triple-core mode the vote compares add the following events for the same
output value. The main/checker alarm keeps its cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Event
   * - t+4
     - The third core drives its value for the same output. The checker's
       value leaves its two-cycle vote delay and the main value its four-cycle
       vote delay.
   * - t+5
     - Each lane of sets 1 and 2 registers its mismatch, in comparator A and
       in comparator B.
   * - t+6
     - The third-core alarm (``cmp_third_alarm``) is high if the third core's
       value differs from the checker's or from the main core's in any lane.
       The vote results of the same compare are valid.

A divergent output of the third core therefore raises the third-core alarm
exactly two cycles after the third core drives it. The vote results come two
cycles after the main/checker alarm of the same program cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Vote result
     - High in cycle t+6 when
   * - ``cmp_vote_main``
     - The third core agreed with the main core on every lane.
   * - ``cmp_vote_check``
     - The third core agreed with the checker on every lane.
   * - ``cmp_vote_split``
     - Every lane agreed with the main core or with the checker, but not every
       lane with the same one.

When the three cores agree, ``cmp_vote_main`` and ``cmp_vote_check`` are both
high. The third-core alarm and the three results are low for a compare that
is not armed.

Dual-rail alarm
~~~~~~~~~~~~~~~

Comparator A drives the true rail (high on a mismatch) and comparator B the
inverted rail (low on a mismatch). The pair (0, 1) means no mismatch and
(1, 0) an alarm. In cycle t+4 the alarm is raised if either rail shows a
mismatch. An invalid pair, (0, 0) or (1, 1), means the comparators disagree.
It is registered in cycle t+5 and reported as a comparator pair fault, which
is fatal, so ``FAULT_STATUS.CMP_PAIR`` and ``safe_state`` are set in cycle
t+6.

The third-core alarm and the vote results are dual-rail in the same way. Each
comparator registers all four, B inverted. The third-core alarm is high if
either comparator shows a mismatch, and a vote result is high only when both
comparators report it. A disagreement between A and B on any of the four is
registered one cycle later (t+7) and reported as a comparator pair fault like
an invalid alarm pair.

A compare has passed only when both rails read no mismatch, the true rail low
and the inverted rail high. During the checked cycle of a self-test step the
covering rail alone decides (see `Self-test`_). The pass condition is derived
twice at the top level, each copy from both rails, and the alarm reaction acts
on either copy. A single stuck net therefore cannot let an uncompared access
out.

Arming
~~~~~~

Counting the first cycle after the release of the functional reset as cycle
0, the comparators compare the outputs from cycle 2 on. The delayed main
outputs of cycles 0 and 1 are still the reset values of the delay registers,
so those cycles are not compared. In the same way the comparators re-arm two
cycles after the end of every masked period of a rollback. They stay
disarmed in split mode, where a device access does not wait for a compare. In
lockstep mode the commit gate waits while they are disarmed (see
`Commit gate`_).

The vote compares of sets 1 and 2 are armed only in triple-core mode. They
compare the outputs from cycle 4 on, because the third core leaves reset four
cycles after the main core. The third mask (``cmp_third_mask``) disarms them
together with the third-core alarm, and with the first cycle after the masked
period counted as cycle 0 they compare again from cycle 4. The third mask does
not affect set 0, and the mask of set 0 does not affect the vote compares. In
lockstep and split mode they stay disarmed, so the third-core alarm and the
pair check of the vote results never fire there. Device accesses commit on the
main/checker compare alone in every mode, so the third core adds no wait to
them. The masking during a recovery is given in the recovery specification,
Forward recovery.

Self-test
~~~~~~~~~

The self-test proves that every lane of both comparators can still fire. A
step injects a one-bit difference into one lane of one comparator, on the
comparator's own copy of the checker value, and takes four cycles. The step
passes when the lane and the comparator's rail both fire. A lane that fails to
fire records ``FAULT_STATUS.SELFTEST``, which is fatal, and
``SELFTEST_STATUS.FAIL_LANE`` and ``FAIL_SIDE``.

A round is 14 steps, lanes 0 to 6 of comparator A and then of comparator B.
In triple-core mode a round is 42 steps: lanes 0 to 6 of sets 0, 1 and 2 of
comparator A, and then the same of comparator B. The bit flipped in a lane is
the number of completed rounds, the boot round included, modulo the width of
that lane given in `Comparator lanes`_. The boot round therefore flips bit 0
of every lane, and the count starts again from bit 0 after every functional
reset.

A step of a vote lane flips the bit in the comparator's own copy of the third
core's value. It passes when the lane and the comparator's third-core alarm
rail fire and the comparator's vote result of that set drops
(``cmp_vote_check`` for set 1, ``cmp_vote_main`` for set 2). In its checked
cycle the third-core alarm and the vote results are taken from the other
comparator and their pair check is suspended, and the main/checker alarm is
not affected. A vote step is issued only while the vote compares are armed.

* The boot self-test runs one round as soon as the comparators are armed
  after every functional reset. Counting the first cycle after the release as
  cycle 0, ``STATUS.SELFTEST_BUSY`` clears in cycle 58, or in cycle 170 in
  triple-core mode, unless a step was void, and ``SELFTEST_STATUS``, which is
  a registered copy, shows ``BOOT_DONE`` one cycle later. The mode is
  fixed between functional resets, so every boot round after a reset has the
  length of the mode in effect.
* The periodic self-test, when built and ``SELFTEST_PERIOD`` is not zero,
  runs in lockstep and triple-core mode with its steps exactly
  ``SELFTEST_PERIOD`` cycles apart, so a full round takes 14 periods, or 42 in
  triple-core mode. Values 1 to 3 act as 4, because a step takes four cycles.
  Zero stops the periodic steps.

In the cycle in which the rail under test is checked, the alarm, or for a step
in set 1 or 2 the vote results and the third-core alarm, are taken from the
other comparator alone and the pair check of those results is suspended. A
real mismatch in that cycle is therefore still flagged by the covering
comparator, and the alarm comes exactly four cycles after the main core drove
the divergent output, or the third-core alarm two cycles after the third core
drove it, as always. A step whose compare is masked, or whose covering
comparator fires in the same cycle, is void. A void step is issued again as
soon as possible, and the next periodic step follows one period after that
reissue.

TCM
---

Organization and ECC
~~~~~~~~~~~~~~~~~~~~

Each TCM is 64 KiB in four banks of 2,048 words of 72 bits, 64 data bits and
8 check bits. The bank is selected by bits 15 and 14 of the byte offset, so
each bank holds a contiguous 16 KiB and split mode can give each core two
whole banks. The code is a (72,64) SECDED code whose check bits also cover
the 13-bit word address and a TCM select bit (0 for the ITCM, 1 for the
DTCM). The address columns of the code have even weight, so a word read at
the wrong address is never taken for a single-bit error, and an address wrong
in one to three bits is always reported as uncorrectable. Of the 16,383
nonzero differences between two 14-bit fold addresses, 127 give a zero
syndrome, so a word read at such an address is taken as correct. Each of them
changes four or more address bits. The TCM unit test checks every difference
and prints the 127.

Core accesses
~~~~~~~~~~~~~

A fetch reads an aligned 64-bit word from the ITCM. A load reads the aligned
64-bit word from either TCM and the core extracts the bytes it needs. Both
return their data, already corrected, exactly two cycles after the request is
accepted. A request waits only when its bank is taken by a higher-priority
requester or, for a DTCM store, when the undo log has no free entry.

Every store or AMO to the DTCM reads the old word, corrects it, merges the new
bytes and writes the word back with fresh check bits two cycles after the
read. The old word also provides the undo log entry. A load accepted while an
older store or AMO to the same word is still merging returns the merged data.
A store or AMO is sent to the TCM only when it is certain to retire.

Error correction and reporting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A single-bit error is corrected on every read path and the corrected data is
used. Only the scrubber writes a corrected word back.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Reader
     - Single-bit error
     - Uncorrectable error
   * - Fetch
     - Corrected, ``TCM_CORR``.
     - Instruction access fault, ``TCM_UNCORR``.
   * - Load
     - Corrected, ``TCM_CORR``.
     - Load access fault, ``TCM_UNCORR``.
   * - Store merge
     - Merged into the corrected word, ``TCM_CORR``.
     - Word not written, ``TCM_UNCORR``.
   * - AMO
     - Corrected, ``TCM_CORR``.
     - Word not written, store/AMO access fault, ``TCM_UNCORR``.
   * - TCM window
     - Corrected, ``TCM_CORR``.
     - PSLVERR, ``TCM_UNCORR`` (see `TCM window`_).
   * - Scrubber
     - Corrected word written back, ``TCM_CORR``.
     - Word left as it is, ``TCM_UNCORR``.

``TCM_CORR`` is in the corrected class and ``TCM_UNCORR`` is fatal, so after
an uncorrectable read the island enters the safe state whatever the core does
with its access fault. Every report updates ``ECC_ADDR``. When several reports
arrive in the same cycle, ``ECC_ADDR`` takes the ITCM's before the DTCM's, and
within one TCM an uncorrectable report before a corrected one, each in the
order fetch, data (load, store or AMO), window, scrubber.

Scrubber
~~~~~~~~

Each TCM has a scrubber. While ``CTRL.SCRUB_EN`` is set, it requests one word
every ``SCRUB_INTERVAL`` cycles, walking the TCM in ascending address order
(bank 0 first) and wrapping at the end. Its requests wait for the
initialization sweep. A request that has not been served when the next one is
due is not duplicated. A corrected word is written back with fresh check bits
in the merge slot two cycles after the read. Clearing ``SCRUB_EN`` drops a
pending request and keeps the walk position, and every functional reset
starts the walk again from the first word.

Bank arbitration
~~~~~~~~~~~~~~~~

Each bank serves one access per cycle. The write half of every
read-modify-write (a store or AMO merge, a window write, a scrub write-back)
is placed two cycles after its read and owns the bank in that cycle. A read in
the cycle between sees the pending write, so no write-back ever overwrites a
newer value. The remaining requesters take the bank in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Order
     - Requester
     - Wait
   * - 1
     - Undo unwind write
     - Waits only for a read-modify-write in flight on the same bank. Runs
       only while the cores are halted.
   * - 2
     - TCM window, aged
     - A window request refused in 15 consecutive cycles is placed here.
   * - 3
     - Scrubber, aged
     - A scrub request refused in 15 consecutive cycles is placed here.
   * - 4
     - Core data
     - A DTCM store or AMO also waits while the undo log has no free entry.
   * - 5
     - Core fetch
     - Waits for the requesters above. Data requests to the ITCM stop when the
       pipeline runs dry, so fetch does not starve.
   * - 6
     - TCM window
     - Ages to order 2 after 15 refused cycles.
   * - 7
     - Scrubber
     - Ages to order 3 after 15 refused cycles.

The initialization sweep owns every bank until it completes. No requester
starves: merge writes and unwinds are bounded, and the window and the
scrubbers wait at most 15 cycles for core traffic. An aged request delays a
core access by one cycle, and the checker sees the same delay two cycles
later.

Commit gate
-----------

The commit gate holds every device access of the main core until it has been
compared, then issues it to the island registers or the AXI master and returns
the response to the main core, and two cycles later through the skew to the
checker. The checker's device requests are never served. The gate handles one
access at a time.

The gate latches a device access in the cycle t in which the main core
presents it, and it issues and records that latched copy. A later change of
the presented fields is never issued. A change caused by a fault raises the
alarm four cycles after it, so a change in cycle t+1 gives an alarm in cycle
t+5. The copy committed in cycle t+4 has been compared and is not cancelled.

The access is committed in cycle t+4 at the earliest. It is committed only
when, in that cycle, the comparators are armed, both alarm rails read no
mismatch (see `Dual-rail alarm`_), the core still holds the request valid
and, in builds with the rollback path, the checkpoint forced at its boundary
has been validated. A register request reaches the register block in cycle t+5
at the earliest, and ``axi_arvalid`` or ``axi_awvalid`` rises in cycle t+6 at
the earliest. An alarm drops every access that has not been committed. An
access that has been committed is not cancelled by a later alarm.
Re-execution after a rollback is answered from the response record, and the
replayed access is matched against the record using the latched copy (see
`Gate record`_).

Routing
~~~~~~~

Addresses 0x8002_0000 to 0x8002_0FFF go to the register block, which accepts
naturally aligned 4-byte accesses only and answers any other size with an
error. All other device addresses go to the AXI master. In split mode the two
cores have a gate each, and their AXI requests are arbitrated round robin.

Bus timeout
~~~~~~~~~~~

An AXI access that gets no response in time completes with an error response
to the core, records ``FAULT_STATUS.BUS_TIMEOUT`` and sets ``BUS_ERR_ADDR``.
The timer starts one cycle before the access's own ``axi_arvalid`` or
``axi_awvalid`` rises in cycle a, so in split mode a wait for the other core's
use of the channel does not count. A response whose
handshake is in cycle a + ``BUS_TIMEOUT`` − 2 or earlier completes the access
normally. Otherwise the core receives the error response in cycle
a + ``BUS_TIMEOUT`` and ``FAULT_STATUS.BUS_TIMEOUT`` is set in the cycle after.
Register accesses never time out.

After a timeout the AXI transaction stays open. The master keeps its address
and data valid until they are accepted, keeps ``axi_bready`` or
``axi_rready`` high, and discards the late response when it arrives. A late
SLVERR or DECERR still records ``FAULT_STATUS.BUS_ERROR``. Until then every
new AXI access of that core completes at once with an error
response, without being issued and without a fault report, which the core
takes as an access fault. Accesses to the register block are not affected.
This keeps a late response from ever being taken as the response to a later
access.

Error responses
~~~~~~~~~~~~~~~

SLVERR or DECERR on ``axi_bresp`` or ``axi_rresp`` completes the access with
an error, records ``FAULT_STATUS.BUS_ERROR`` and sets ``BUS_ERR_ADDR``. The
core takes a load access fault (cause 5) or a store access fault (cause 7),
with ``mtval`` set to the access address. ``FAULT_STATUS.BUS_ERROR`` and
``BUS_ERR_ADDR`` are set two cycles after the response handshake. OKAY and
EXOKAY are both success.
An error from the register block gives the same access fault without a fault
report. With the rollback path, an error response is recorded like data and
gives the same access fault again on re-execution.

AXI master
----------

Every transaction is a single beat of 1, 2, 4 or 8 bytes, naturally aligned,
with ``len`` 0, ``burst`` INCR, ``lock`` 0, ``cache`` 0 and ``qos`` 0.
Instruction fetch never uses AXI. Write data is placed on the byte lanes of the
address (``axi_wdata`` is the right-aligned store value shifted left by eight
times ``axi_awaddr[2:0]``), and ``axi_wstrb`` marks exactly those lanes. Read
data is taken from the byte lanes of the address.

A write raises ``axi_awvalid`` and ``axi_wvalid`` in the same cycle, and each
stays high until its own handshake. ``axi_bready`` or ``axi_rready`` is high
from the cycle in which the valid rises until the response handshake.
Address and data fields keep their last values while their valid is low, and
are zero after reset.

A core issues its next transaction only after the response to the previous
one, so the transactions of one core are strictly ordered. In lockstep mode
there is at most one transaction outstanding, with id 0, and the response id
is not checked. In split mode each core has at most one
transaction outstanding, core 0 with id 0 and core 1 with id 1, and responses
are routed by id. When both cores want the same address channel in one cycle,
the grant alternates between them. A response with an id that has no
transaction outstanding is a protocol violation, and its outcome is not
specified.

In the safe state no new transaction is issued, and a transaction already
issued completes on the bus normally (see `Safe state`_ for the exact cycle).

.. include:: recovery.rst

Fault collection
----------------

Every fault source reports to one aggregator in the power-on domain. A fault
reported in cycle c sets its ``FAULT_STATUS`` bit in cycle c+1, and each bit
stays set until software clears it by writing a one to it. A clear that takes
effect in cycle w is visible from cycle w+1, unless the same source reports in
cycle w, in which case the new fault wins and the bit stays set. A core read
that meets an APB clear in the same cycle is served one cycle later (see
`Access rules`_) and sees the cleared value. Writes to ``FAULT_ACK``,
``SAFE_REQ`` and ``WDG_KICK`` act with the one-cycle delay given in their own
sections. Reports from the functional domain are ignored from the quiesce
cycle of a functional reset until its end (see `Functional reset`_).

Fault sources
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 20 12 62

   * - Bit
     - Source
     - Class
     - Raised by
   * - 0
     - ``TCM_CORR``
     - corrected
     - A single-bit TCM error, corrected on any read path.
   * - 1
     - ``LOG_CORR``
     - corrected
     - A single-bit error in the undo log, replay log, gate record or a
       checkpoint buffer. Each word of the gate record is reported on its
       own (see `Gate record`_).
   * - 2
     - ``ALARM``
     - none
     - A lockstep alarm, recorded at detection before the outcome is known.
       An alarm that stays high for several cycles is one report.
   * - 3
     - ``RECOVERED``
     - recovered
     - A rollback that completed, including one that a triple-core alarm
       fell back to.
   * - 4
     - ``ESCALATED``
     - fatal
     - A recovery that failed (see `Escalation`_). It is set together with
       the bit of the rule that escalated.
   * - 5
     - ``CMP_PAIR``
     - fatal
     - An invalid dual-rail pair.
   * - 6
     - ``SELFTEST``
     - fatal
     - A comparator lane that failed to fire in a self-test step.
   * - 7
     - ``TCM_UNCORR``
     - fatal
     - An uncorrectable TCM word, on any read path.
   * - 8
     - ``LOG_UNCORR``
     - fatal
     - An uncorrectable word in either log, the gate record or a checkpoint
       buffer.
   * - 9
     - ``WATCHDOG``
     - fatal
     - A watchdog timeout or early kick.
   * - 10
     - ``REACTION``
     - fatal
     - Expiry of the reaction timer.
   * - 11
     - ``BUS_TIMEOUT``
     - corrected
     - A device access that timed out.
   * - 12
     - ``BUS_ERROR``
     - corrected
     - An AXI SLVERR or DECERR response.
   * - 13
     - ``RB_INTERRUPTED``
     - fatal
     - A functional reset that arrived during a rollback or a forward
       recovery.
   * - 14
     - ``ALARM_FATAL``
     - fatal
     - An alarm in a build without the rollback path.
   * - 15
     - ``SAFE_REQ``
     - fatal
     - A write of ``CW_SAFE_REQ_KEY`` to ``SAFE_REQ``. The bit is set two
       cycles after the cycle in which the register write takes effect.
   * - 16
     - ``RB_WINDOW``
     - fatal
     - An alarm of either kind inside the recovery window, escalation
       rule 1.
   * - 17
     - ``RB_LIMIT``
     - fatal
     - A rollback that passed its cycle limit, escalation rule 2.
   * - 18
     - ``RB_MISMATCH``
     - fatal
     - A replay or gate record mismatch, escalation rules 7 to 10.
   * - 19
     - ``ALARM_THIRD``
     - none
     - A third-core alarm, recorded at detection like ``ALARM``.
   * - 20
     - ``FORWARD``
     - recovered
     - A forward recovery that completed.

Fault interrupt
~~~~~~~~~~~~~~~

``fault_irq`` is high while a corrected-class bit of ``FAULT_STATUS`` is set
and ``FAULT_IRQ_EN.CORRECTED`` is set, or while ``FAULT_STATUS.RECOVERED`` or
``FAULT_STATUS.FORWARD`` is set and ``FAULT_IRQ_EN.RECOVERED`` is set. It
changes in the same cycle as the ``FAULT_STATUS`` bits it depends on. A change
of ``FAULT_IRQ_EN`` reaches ``fault_irq`` one cycle after the new value can be
read. The ``ALARM`` and ``ALARM_THIRD`` bits and the fatal bits do not raise
it, because a fatal fault is signalled by ``safe_state``.

Reaction timer
~~~~~~~~~~~~~~

A recovered fault (a completed rollback or forward recovery) starts the
reaction timer. A write to ``FAULT_ACK`` that takes effect in cycle w
acknowledges it in cycle w + 1 and stops the timer.
If a recovered fault is reported in cycle c and no acknowledge arrives in
cycles c + 1 to c + ``REACT_TIMEOUT``, ``FAULT_STATUS.REACTION`` is set in
cycle c + ``REACT_TIMEOUT`` + 2, which is fatal. A value of zero acts as one.
A further recovered fault while the timer runs does not restart it, except in
the cycle of an acknowledge, where it restarts the timer from the full time.
Clearing ``FAULT_STATUS.RECOVERED`` does not stop the timer, and the timer
runs through a functional reset.

Safe state
~~~~~~~~~~

The first fatal fault asserts ``safe_state`` in the same cycle as its
``FAULT_STATUS`` bit, and ``safe_state`` stays high until ``por_n``. The
watchdog drives ``safe_state`` on its own path as well (see `Watchdog`_).
Whichever path raises it, the following holds with s the first cycle in which
``safe_state`` is high:

* From cycle s both cores are halted and the commit gate commits nothing. It
  drops every access it has not committed. A halted core issues nothing from
  decode and enters no trap, and the instructions already in execute, memory
  and writeback still complete, so up to three events (a divide among them)
  can retire after cycle s.
* From cycle s+1 neither ``axi_arvalid`` nor ``axi_awvalid`` rises. A request
  that the AXI master accepted from the gate in cycle s−1 can still raise its
  valid in cycle s.
* An access committed before cycle s but not yet accepted by the AXI master is
  never issued. It completes with an error response to the core in cycle
  s + ``BUS_TIMEOUT`` + 1, with the value in effect when the gate issued it,
  without a ``FAULT_STATUS.BUS_TIMEOUT`` report and without changing
  ``BUS_ERR_ADDR``. The request stays pending at the master, and every later
  AXI access completes at once with an error, as after a timeout.
* ``err_pin`` is held low (see `Error pin`_).

The APB slave, the register block and TCM window reads keep working, so the
host can read the fault status and the TCMs. A functional reset does not leave
the safe state.

Error pin
~~~~~~~~~

``err_pin`` is low after ``por_n`` and holds its level while ``CTRL.RUN`` is
clear. From the cycle in which ``CTRL.RUN`` becomes set it changes level every
``ERRPIN_PERIOD`` cycles (every cycle for zero and one), so an external monitor
sees a square wave with a period of twice ``ERRPIN_PERIOD``. The count restarts
whenever ``CTRL.RUN`` is clear (see `Access rules`_ for a change of
``ERRPIN_PERIOD``). The first change is in cycle r + ``ERRPIN_PERIOD``
(r + 1 for zero and one), where r is the first cycle in which ``CTRL.RUN``
reads as set. From the cycle after ``safe_state`` is asserted by the fault
aggregator, ``err_pin`` is held low.

First fault
~~~~~~~~~~~

``FAULT_FIRST`` is written once, in the cycle in which the first fatal fault
asserts ``safe_state``, with the fatal sources reported in that cycle (several
bits if several arrived together). When the watchdog raises the safe state,
``FAULT_FIRST`` is written one cycle later, with ``FAULT_STATUS.WATCHDOG``,
and also holds any other fatal source reported in the cycle in which
``safe_state`` rose. When another fatal source raises ``safe_state`` in the
same cycle as the watchdog, ``FAULT_FIRST`` is written by the first rule and
does not hold ``WATCHDOG``. It is zero until then and is cleared only by
``por_n``.
Clearing ``FAULT_STATUS`` does not change it.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Counter
     - At the top
     - Counts
   * - ``ALARM_COUNT``
     - stops
     - Alarm reports of both kinds. A main/checker alarm and a third-core
       alarm reported in the same cycle count two.
   * - ``ROLLBACK_COUNT``
     - stops
     - Rollbacks that completed.
   * - ``FORWARD_COUNT_MAIN``, ``FORWARD_COUNT_CHECK``,
       ``FORWARD_COUNT_THIRD``
     - stops
     - Forward recoveries that completed with that core as the minority.
   * - ``CORR_COUNT``
     - stops
     - Cycles in which at least one ``TCM_CORR`` or ``LOG_CORR`` report is
       made.
   * - ``CKPT_COUNT``
     - wraps
     - Checkpoints validated.
   * - ``CKPT_HOLD``
     - wraps
     - Cycles in which the main core is held for a checkpoint, each counted
       once, including cycles in which a device access waits for validation
       beyond its own compare.
   * - ``RUN_CYCLES``
     - wraps
     - Cycles with ``CTRL.RUN`` set. A read in cycle c counts the cycles
       with ``CTRL.RUN`` set before cycle c.
   * - ``LAST_RECOVERY``
     -
     - Recovery time of the most recent completed rollback or forward
       recovery (see `Recovery time`_).

Checkpoint overhead is ``CKPT_HOLD`` divided by ``RUN_CYCLES``.

Watchdog
--------

The watchdog is windowed and sits in the power-on domain. It runs while
``WDG_CTRL.EN`` and ``CTRL.RUN`` are both set, so its first window opens when
the cores leave boot hold, and a functional reset followed by a long TCM
reload cannot expire it. Whenever either bit is clear its count is zero and
kicks are ignored. A write of ``CW_WDG_KICK_KEY`` to ``WDG_KICK``, from either
port, is a kick, and writes of other values are ignored.

Let s be the first cycle in which both bits are set, or the cycle after the
write of the last valid kick took effect. A kick whose write takes effect in
cycle w is valid when ``WDG_MIN`` ≤ w + 1 − s ≤ ``WDG_MAX``, and the count
restarts. A kick with w + 1 − s below ``WDG_MIN`` is early and is a watchdog
fault. Without a valid kick the watchdog times out in cycle s + ``WDG_MAX``,
which is also a watchdog fault. With ``WDG_MAX`` at zero the timeout falls in
cycle s itself. On a fault the watchdog asserts ``safe_state`` directly in the
next cycle, and ``FAULT_STATUS.WATCHDOG`` follows one cycle later. The
watchdog then stops. It keeps counting in a safe state caused by another
fault.

Split mode
----------

In split mode the two cores run independent programs. The mode is selected by
``MODE.SPLIT``, which is locked and can be written only while ``CTRL.RUN`` is
clear. It takes effect when the cores leave boot hold, so it changes only with
a functional reset. ``MODE`` is in the power-on domain and keeps its value
through a functional reset, and ``STATUS.SPLIT`` reads as ``MODE.SPLIT``.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * -
     - Core 0
     - Core 1
   * - First PC
     - ``BOOT_ADDR``
     - ``BOOT_ADDR1``
   * - ``mhartid``
     - 0
     - 1
   * - Debug entry
     - ``DEBUG_ADDR``
     - ``DEBUG_ADDR`` with bit 15 set
   * - ITCM
     - banks 0 and 1, 0x8000_0000 to 0x8000_7FFF
     - banks 2 and 3, 0x8000_8000 to 0x8000_FFFF
   * - DTCM
     - banks 0 and 1, 0x8001_0000 to 0x8001_7FFF
     - banks 2 and 3, 0x8001_8000 to 0x8001_FFFF
   * - Interrupt and debug inputs
     - bit 0
     - bit 1
   * - AXI id
     - 0
     - 1

Each core has its own fetch and data path into its half of each TCM, so the
two cores never wait for each other there. Each bank is reached by one core
only, and the order of `Bank arbitration`_ applies on every bank with that
core as the core requester. The TCM window and the scrubbers still reach every
bank. A fetch, load, store, AMO, LR or SC to the other core's half is not
performed and gives the access fault of its type: instruction access fault
(cause 1), load access fault (cause 5) for loads and LR, store/AMO access fault
(cause 7) for stores, AMOs and SC, with the address in ``mtval``. Such an
access reads no bank and makes no ECC report. When ECC reports of both cores
arrive in one cycle, ``ECC_ADDR`` takes core 0's before core 1's of the same
kind, so the order within one TCM is fetch of core 0, fetch of core 1, data of
core 0, data of core 1, window, scrubber.

Both cores read the same ``mtime``. Each core has its own commit gate, which
issues a device access without waiting for a compare and with no gate record.
The two gates share the register block and the AXI master:

* Register accesses of the two cores are served one per cycle. When both wait
  in the same cycle without an APB access, the grant alternates, and core 0
  wins the first such cycle after a functional reset. Both writes to one
  register take effect in that order, so the register ends with the value of
  the access served last.
* Each core has at most one AXI transaction outstanding, with its own id, and
  responses are routed by id. The two cores' responses may return in either
  order. Each address channel has its own round robin: when both cores want
  the same channel in one cycle, the core that lost the previous such cycle on
  that channel is granted, and core 0 wins the first one after a functional
  reset. The order in which the accesses of the two cores to one device
  address reach the device is free, and the accesses of one core stay in
  program order. Write data follow the order in which the write addresses
  were accepted, as AXI4 requires.
* Bus timeouts and error responses of either core are reported as in
  lockstep. When several are reported in the same cycle, ``BUS_ERR_ADDR``
  takes the address of a timeout before that of an error response, and core
  0's before core 1's of the same kind.
* While an AXI access of one core that has timed out still holds its channel,
  an AXI access of the other core that needs the same channel completes with
  an error response, without being issued and without a fault report, as the
  later accesses of the core that timed out do. A read holds the read address
  channel until ``axi_arvalid`` is accepted, and a write holds the write
  channels until both ``axi_awvalid`` and ``axi_wvalid`` are accepted. The
  other channel stays free for the other core. The access that timed out holds
  its channel in every cycle from a + ``BUS_TIMEOUT``, the cycle of its own
  error response, in which that valid is still high, the cycle of the
  handshake included. An access of the other core that already waits for the
  channel in cycle a + ``BUS_TIMEOUT`` gets its error response in cycle
  a + ``BUS_TIMEOUT`` + 1, the cycle in which ``FAULT_STATUS.BUS_TIMEOUT`` is
  set. An access presented in cycle t, while the gate of its core has nothing
  outstanding, gets it in cycle t+3 when the channel is held in cycle t+2.
  From the cycle after the handshake the channel is free and the other core's
  accesses are issued normally. The late response of the access that timed
  out is still discarded. In the safe state this rule gives way to that of
  `Safe state`_.

The comparators see core 0's outputs on both sides, so no alarm is raised and
``ALARM_COUNT`` stays zero. The boot self-test still runs after every
functional reset and completes as in lockstep. The periodic self-test does not
run and ``SELFTEST_STATUS.PERIODIC`` reads 0. Checkpoints, the logs and
rollback are inactive, so ``CKPT_COUNT`` and ``CKPT_HOLD`` stay zero and
``STATUS.ROLLBACK`` and ``STATUS.REPLAY`` stay clear. ECC, the scrubbers,
fault collection and the watchdog stay active, and the safe state halts both
cores.

Triple-core mode
----------------

In triple-core mode a third instance of the core runs the same program four
cycles behind the main core (see `Skew`_), and the comparators vote among the
three cores. The mode is selected by ``MODE.TRIPLE``, which is locked, can be
written only while ``CTRL.RUN`` is clear and cannot be set together with
``MODE.SPLIT``. Unlike split mode it takes effect at the release of the next
functional reset. The register block takes the mode from ``MODE.TRIPLE`` in
every cycle in which the functional reset is asserted and keeps it until the
next one, and ``STATUS.TRIPLE`` shows the mode in effect. This is because the
third core must leave reset exactly four cycles after the main core to match
it in every flop (``mcycle`` counts from the release), and a third core
released later would differ from it. After ``por_n`` the host therefore
writes ``MODE.TRIPLE``, asserts ``rst_n`` and then continues the start-up. A
functional reset keeps ``MODE``, so the mode stays in effect after every later
functional reset, and ``por_n`` returns the island to lockstep mode.

In lockstep and split mode the third core is held in reset and compare sets 1
and 2 stay disarmed, so the island behaves as it does without a third core.

In triple-core mode the island otherwise runs as in lockstep mode. The main
core drives the memories and the bus, device accesses commit on the
main/checker compare, and checkpoints are taken and validated as in lockstep
mode. After an alarm the island recovers forward from the state that two cores
agree on when there is a majority, and rolls back as in lockstep mode when
there is none.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 32

   * - Alarm and vote
     - Minority
     - Donor
     - Outcome
   * - Main/checker alarm, the third core agrees with the checker on every
       lane
     - main core
     - third core
     - Forward recovery.
   * - Main/checker alarm, the third core agrees with the main core on every
       lane
     - checker
     - third core
     - Forward recovery.
   * - Third-core alarm, the main/checker compare made in the alarm cycle
       passes
     - third core
     - checker
     - Forward recovery.
   * - Main/checker alarm, the third core agrees with neither core
     -
     -
     - Rollback, ``FALLBACK`` 1.
   * - A main/checker alarm and a third-core alarm in the same cycle
     -
     -
     - Rollback, ``FALLBACK`` 2.
   * - Main/checker alarm, every lane agrees with one of the two cores but
       not every lane with the same one
     -
     -
     - Rollback, ``FALLBACK`` 3.

The donor is frozen at the alarm, and its retired architectural state is the
recovery point. The three cores are restored to it and resume from it, so
verified work is not re-executed and nothing is replayed. A forward recovery
still falls back to a rollback when a restored core's signature, or the
signature of the core that agreed with the donor, differs from the fold of
the restored words (``FALLBACK`` 4) or when the main core is the
minority and wrote the DTCM for an instruction at or before the recovery point
(``FALLBACK`` 5). The sequence, its cycles and its fallbacks are given in the
recovery specification, Forward recovery.

``STATUS.FORWARD`` is set while a forward recovery is in progress. When it
completes, ``FAULT_STATUS.FORWARD`` is set, ``FORWARD_STATUS.MINORITY`` and
``LAST_RECOVERY`` are loaded, the ``FORWARD_COUNT`` register of the minority
increments and the reaction timer starts, all in the same cycle. A fallback
loads ``FORWARD_STATUS.FALLBACK`` and continues as a rollback, which sets
``STATUS.ROLLBACK``, and ``RECOVERED`` and ``ROLLBACK_COUNT`` record its
completion. The recovery window, the cycle limit and escalation apply to a
forward recovery as to a rollback, and an alarm of either kind inside the
window escalates.

A functional reset during a forward recovery sets
``FAULT_STATUS.RB_INTERRUPTED``, which is fatal, as during a rollback, and the
DTCM can hold stores that were not unwound. ``MODE`` and the mode in effect,
``FORWARD_STATUS`` and the ``FORWARD_COUNT`` registers are kept. A power-on
reset clears them all and returns the island to lockstep mode.

Build options
-------------

Each option is a Verilog define. Every build keeps the same top-level ports
and the same register map.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Define
     - ``BUILD`` bit
     - Removed when defined
   * - ``CW_NO_SPLIT``
     - 0 cleared
     - The second core's private paths, the bank split and the AXI arbiter.
       ``MODE.SPLIT`` reads zero and writes to it are ignored.
   * - ``CW_NO_ROLLBACK``
     - 1 and 3 cleared
     - The checkpoint engine, undo log, replay log, rollback controller and
       gate record. ``CKPT_INTERVAL`` has no effect and ``CKPT_COUNT``,
       ``CKPT_HOLD``, ``ROLLBACK_COUNT`` and ``LAST_RECOVERY`` stay zero.
       Triple-core mode is left out too, because it needs them.
   * - ``CW_NO_PERIODIC_SELFTEST``
     - 2 cleared
     - The periodic self-test. The boot self-test remains, and
       ``SELFTEST_PERIOD`` keeps its value but has no effect.
   * - ``CW_NO_TRIPLE``
     - 3 cleared
     - The third core, its input delay, compare sets 1 and 2 and the donor
       path. ``MODE.TRIPLE`` reads zero and writes to it are ignored, the
       self-test round is 14 steps, and ``FORWARD_STATUS`` and the
       ``FORWARD_COUNT`` registers keep their reset values.

.. list-table:: Outcome of an alarm
   :header-rows: 1
   :widths: 34 66

   * - Build
     - Outcome
   * - With the rollback path
     - Rollback. ``FAULT_STATUS.ALARM`` at detection, then ``RECOVERED``
       when the rollback completes or ``ESCALATED`` and the safe state when
       it fails.
   * - With the rollback path, in triple-core mode
     - Forward recovery, or a rollback when there is no majority (see
       `Triple-core mode`_). ``ALARM`` or ``ALARM_THIRD`` at detection, then
       ``FORWARD`` or ``RECOVERED`` when the recovery completes, or
       ``ESCALATED`` and the safe state when it fails.
   * - Without the rollback path
     - Fatal. ``FAULT_STATUS.ALARM`` and ``ALARM_FATAL`` are set in cycle t+5
       with ``safe_state``, the cores are halted and the AXI master is
       quiesced.

Concurrent requests
-------------------

Where two requests meet on one register, TCM bank or unit in the same cycle,
the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests in one cycle
     - Outcome
   * - APB access and core access to the register block
     - The APB access is served first and the core access in the next
       cycle. A core write to the register the APB just wrote therefore
       leaves the core's value, and a core read sees the APB write. An APB
       read never sees a core write of the same cycle.
   * - APB kick and core kick of the watchdog
     - The APB kick takes effect first and restarts the count, so the core's
       kick, one cycle later, is early when ``WDG_MIN`` is 2 or more.
   * - ``CW_LOCK_KEY1`` from APB and ``CW_LOCK_KEY2`` from a core
     - The two writes are consecutive, so the registers are locked.
   * - The second lock key and a write to a locked register
     - The APB access is served first, as above. A write to a locked
       register fails when it is served after the second key, and succeeds
       when it is served before it.
   * - A ``MODE`` write with both ``SPLIT`` and ``TRIPLE`` set
     - The write fails in every build and ``MODE`` keeps its value.
   * - A ``MODE`` write and the second lock key
     - As for any locked register, the APB access is served first. A
       ``MODE`` write served after the key fails. One served before it
       succeeds, and a new ``MODE.TRIPLE`` still takes effect only at the
       release of the next functional reset.
   * - A ``MODE`` write and a functional reset
     - ``MODE`` is in the power-on domain and the write succeeds. The mode in
       effect is taken from ``MODE.TRIPLE`` in the last cycle of the reset,
       so a write that takes effect in that cycle or later waits for the next
       functional reset.
   * - A main/checker alarm and a third-core alarm
     - Both are recorded, ``ALARM_COUNT`` counts two, and the island rolls
       back with ``FORWARD_STATUS.FALLBACK`` 2.
   * - A third-core alarm and a self-test step in set 1 or 2
     - The covering comparator raises the third-core alarm at the usual
       cycle, and the step is void and repeated (see `Self-test`_).
   * - A functional reset and a forward recovery
     - The reset goes ahead and sets ``FAULT_STATUS.RB_INTERRUPTED`` (see
       `Triple-core mode`_).
   * - A write clearing a ``FAULT_STATUS`` bit and a new fault of the same
       source
     - The fault wins and the bit stays set.
   * - Two or more new faults
     - All are recorded. If they are the first fatal faults, ``FAULT_FIRST``
       holds all of them.
   * - A ``FAULT_ACK`` acknowledge and a new recovered fault
     - The reaction timer restarts from the full time.
   * - A valid watchdog kick and the watchdog timeout
     - The kick wins. A kick with w + 1 − s equal to ``WDG_MAX`` is valid
       and restarts the count.
   * - Unwind, merge write, core data, core fetch, window and scrubber on one
       TCM bank
     - The bank goes to the first in the order of `Bank arbitration`_, and
       the others wait.
   * - A read-modify-write read (store, AMO, window write or scrub) and the
       pending write-back of another one to the same word in the next cycle
     - The read takes the written-back data, so the later write-back carries
       it. A window write and a scrub, or a core store and a scrub, of one
       word therefore leave the window's or the store's data with fresh check
       bits in either order.
   * - A TCM window write and a core access
     - They never meet, because window writes are refused while ``CTRL.RUN``
       is set.
   * - A TCM window read and a core store or AMO to the same word
     - The read returns the word with every store whose TCM read was granted
       before its own (see `TCM window`_).
   * - A core load and an older store or AMO merging into the same word
     - The load returns the merged data.
   * - An AXI response handshake and a bus timeout
     - A handshake up to cycle a + ``BUS_TIMEOUT`` − 2 completes the access.
       A later one is discarded (see `Bus timeout`_).
   * - In split mode, an AXI access of one core and the other core's timed
       out access that still holds the same channel
     - The access completes with an error response, without being issued
       and without a fault report. It is issued normally from the cycle after
       the held address or data is accepted (see `Split mode`_).
   * - An alarm and the commit decision of a device access
     - The access is dropped and not issued.
   * - An alarm and the validation of a checkpoint
     - A checkpoint tapped in cycle b is validated only when the alarm is low
       in cycle b+4. An alarm in that cycle or earlier leaves it invalid, and
       the rollback goes to the older buffer (see `Validation`_).
   * - An alarm and an interrupt
     - The alarm wins. A trap entry at or after the first failed compare is
       never recorded and is discarded. With the rollback path the interrupt
       is taken again after replay ends if its input is still asserted.
       Without it the island enters the safe state and the interrupt is not
       taken.
   * - An alarm and a comparator pair fault
     - Both are recorded. The pair fault is fatal, so the safe state wins over
       a rollback.
   * - A real mismatch and a self-test step
     - The covering comparator raises the alarm at the usual cycle, and the
       step is void and repeated (see `Self-test`_).
   * - A checkpoint request while a device access is pending
     - The request reaches its boundary at the step count of the access's own
       checkpoint. It reuses that checkpoint, after its validation if it
       still awaits it (see `Checkpoint requests`_).
   * - Two or more checkpoint causes
     - They are merged and served by one boundary. A cause that arrives
       while a checkpoint awaits validation is served by the next boundary.
   * - A functional reset and a window access in flight
     - The window access completes with PSLVERR unless its TCM response was
       sampled at edge 4 or earlier. A window write cut in this way leaves
       the word with its old or its new value (see `Functional reset`_).
   * - A functional reset and an APB register access set up by edge 4
     - The access is served as without the reset (see `Functional reset`_).
   * - A functional reset and a core register access
     - The access takes effect if the register block samples it at edge 4
       or earlier, and is dropped otherwise.
   * - A power-on reset and an APB transfer in flight
     - The transfer completes with PSLVERR after the release.
   * - A functional reset and a fault report from the functional domain
     - A report made in the quiesce cycle or later is ignored.
