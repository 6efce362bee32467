# Clearwater-DCLS

Clearwater-DCLS is a dual-core lockstep safety island for automotive SoCs. Two
RV64IMAC cores run in 2-cycle delayed lockstep, and every core output is
compared in every cycle by two independent comparators with a dual-rail alarm.
Nothing leaves the island on AXI or reaches its registers until it has been
compared. The island has 128 KiB of SECDED tightly coupled memory, a 64-bit
AXI4 master, a 32-bit APB configuration slave and a fault collection unit with
a safe-state output and an independent watchdog.

The checkpoint-and-rollback recovery path (checkpoint engine, undo log, replay
log, rollback controller) and split mode are specified in
`doc/interface.rst` but not built yet. In every build an alarm is therefore a
fatal fault that enters the safe state. See [Known issues](#known-issues).

## Block diagram

```
   irq_*, debug_req, mtime          apb_*
          |                           |
          v                           v
   +-------------+   +-----------+  +------------------------+
   | input regs  |-->| main core |  | APB slave, registers,  |
   +-------------+   +-----------+  | TCM window, lock       |
          |            |  |   |     +------------------------+
          v            |  |   +--- outputs ---+      |
   +-------------+     |  |                   v      |
   | skew 2 cyc  |---> checker core ---> comparators A and B ---> dual-rail alarm
   +-------------+     |  |    main outputs delayed 2 ---^              |
                       |  |                                             v
                       |  +--> commit gate --> AXI4 master      fault collection,
                       |         (record)  --> register block   error pin, safe state,
                       v                                         watchdog
              +--------------------+
              | ITCM 64 KiB        |<-- scrubber, init sweep
              | DTCM 64 KiB        |
              | SECDED, 4 banks    |
              +--------------------+
```

## Features

- Two identical five-stage in-order RV64IMAC cores (Zicsr, Zifencei), M and U
  modes, 8 PMP entries, interrupts, minimal debug entry, retire port, 64-bit
  state signature compared every cycle, checkpoint state tap, flush and
  restore ports, replay inputs.
- 2-cycle skew of every checker input, including reset release, and of every
  main output.
- Two comparators in 7 lanes each, alarm exactly 4 cycles after the main core
  drives a divergent output, comparator pair check, boot and periodic
  self-test of every lane.
- Commit gate: a device access is issued only after its compare passed, with
  the payload latched at presentation, one access outstanding, a bus timeout,
  and a SECDED record prepared for the rollback path.
- ITCM and DTCM: 4 banks of 2,048 x 72 bits each on a RAM wrapper for the
  ASAP7 fakeram macros, SECDED with the word address folded into the check
  bits, store and AMO merge, scrubber, initialization sweep after power-on
  reset, APB window.
- Fault collection with corrected, recovered and fatal classes, reaction timer,
  toggling error pin, safe state, windowed watchdog, lock on the safety
  configuration.
- Reset wrapper with synchronized assertion of the functional reset, so a
  retained TCM word is never cut by an asynchronous clear.
- Build options `CW_NO_SPLIT`, `CW_NO_ROLLBACK` and `CW_NO_PERIODIC_SELFTEST`
  (file lists `rtl/cw_*.f`), all with the same ports.

The register header for software is `include/cw_dcls_regs.h`.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, memory map, registers and behaviour (specification) |
| `doc/recovery.rst` | checkpoint, undo, replay and rollback rules, included in the specification |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/formal.rst` | formal proofs of the commit gate |
| `dv/tests/README.rst` | top-level tests and how programs are compared with Spike |

## Building and testing

The test command is `make ci`. It needs Verilator 5, slang, Yosys with
`read_slang`, SymbiYosys, Icarus Verilog, `gcc-riscv64-unknown-elf`,
`device-tree-compiler` and the PyPI package `spike` in `build/venv`;
`.ci/run` installs the packages and runs it.

| target | what it runs |
|---|---|
| `make lint` | register header check, Verilator `-Wall` and slang on each of the four builds |
| `make elab` | Yosys elaboration of each build, failing on any latch, loop, undriven or multiply driven net |
| `make test` | unit tests (`dv/unit/*`), top-level programs against Spike (`dv/tb/run_tests.py`) and the safety suite with its reference model (`dv/tb/safety`) |
| `make formal` | SymbiYosys proofs of the commit gate |
| `make mutants` | the 29 rows of the mutant table `dv/mutants/mutants.tsv`, each applied to a copy of the tree |
| `make model` | Murphi models of the recovery protocol (outside CI) |
| `make synth` | ASAP7 synthesis and timing at 2,600 ps (outside CI); `make synth TOP=cw_core` for the core alone |

## Measured results

| result | figure | measured by |
|---|---|---|
| detection latency | 117 of 240 random single-bit flips in either core reached an output; every one raised the alarm exactly 4 cycles after the main core drove the divergent value (123 masked) | `make test` (safety suite, `alarm_campaign`) |
| core timing | `cw_core` after synthesis, before placement: worst setup slack +247 ps at the slow corner, worst hold slack +32.6 ps at the fast corner, 86,920 cells | `make synth TOP=cw_core` |
| core CPI, no port stalls | kernel 2.14, alu 1.25, memory 1.83, branch 2.39, muldiv 11.4 | `make test` (core unit tests) |
| retired stream against Spike | every program of `dv/tests/tests.txt` that completes matches Spike, including trap and interrupt points (co-simulation for programs with asynchronous events) | `make test` |
| commit gate proofs | 41 property results in four proof tasks, all proved unbounded (abc pdr); 32 cover points reached | `make formal` |
| recovery protocol models | message model 89,130 states, pipeline model 365,737 states, no error or deadlock | `make model` |

The recovery-time target (at most 400 cycles from alarm to first
re-executed instruction with a full undo log), the checkpoint-overhead target
(at most 3% of cycles at a 1,024-instruction interval) and the fault-outcome
target (at least 99% of 20,000 flips masked or rolled back to the fault-free
final state) need the rollback path and have not been measured.

## Known issues

| item | reason |
|---|---|
| rollback path not built | checkpoint engine, undo log, replay log and rollback controller are specified and model-checked but have no RTL; every alarm is fatal, `BUILD.ROLLBACK` still reads 1 |
| recovery time, checkpoint overhead, fault outcome not measured | they need the rollback path |
| directed recovery tests not written | the twelve cases derived from the model counterexamples (table at the end of `doc/recovery.rst`) need the rollback path |
| split mode not built | `MODE.SPLIT` can be written and reads back, but the island stays in lockstep |
| top-level tests `fault_checker_gpr`, `fault_main_gpr`, `fault_early` fail | they expect a rollback in the default build (listed in `dv/tests/known_issues.txt`) |
| load-use penalty is three bubbles | the architecture budgets two; load data reaches the next instruction only through the writeback register |
| `rtl/core/cw_core.v` and `rtl/cw_dcls_top.v` are over 1,400 lines | not yet split into smaller modules |
| full island not synthesized or placed | the core alone meets 2,600 ps after synthesis only; the worst core path (PMP NAPOT decode into fetch) has little margin for placement |
| TCM address folding misses some address errors | 255 of the 32,767 possible word-address differences give a valid codeword |
| mutants M08 and M16 waived | both change a reset value that is never observed (`dv/mutants/waivers.tsv`) |
| coverage not measured | the 90% line and branch target has no make target yet |
| the comparator checks the checkpoint tap through a 64-bit fold | some multi-bit differences of the tap can cancel |
