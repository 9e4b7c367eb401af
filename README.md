# Jackfish-FCU

Jackfish-FCU is a fault collection and control unit for the safety island of
an automotive SoC. It takes up to 512 asynchronous fault lines, classifies
every occurrence by a per-fault policy and reacts in hardware. A fatal fault
pulls the active-low error-out pin low exactly six cycles after its first
synchronizer flop, plus the fault's filter length. Recoverable faults roll
back lockstep core pairs with bounded retries and isolation. Interrupt faults
raise an interrupt and start an alarm that turns fatal unless software
acknowledges it. Every occurrence is logged with a 64-bit timestamp or counted
as overflow.

```
 fault_i ──► jf_input ──► jf_policy ──┬─────────────────► jf_core ──► err_out_n_o
 (async)    sync, filter   severity,  │ fatal, interrupt  2 x reaction   rst_req_o
            occurrence,    escalation │                   2 x error-out
            status                    │ recoverable       compare, vote
                                      ├──► jf_rollback ──► rb_req_o, pair_isolate_o
                                      │    per-pair sequencers
                                      └──► jf_log ──────► timestamped log, overflow,
                                           voted timestamp  first fault
 APB4 ◄──────────────────────────────► jf_regs ────────► irq_o
                                       policy, config with parity, lock, events
```

## Features

- 16 to 512 fault lines (a multiple of 16), 1 to 8 lockstep pairs, log depth
  8 to 64. The default build is 256 lines, 8 pairs and 32 entries.
- Per fault: two-flop synchronizer, glitch filter of 0 to 15 cycles on both
  edges, level or pulse capture, sticky write-1-to-clear status, software
  injection ahead of the synchronizer for start-up self-test.
- Four severities (ignore, interrupt, recoverable, fatal), a target pair and
  one of four leaky-bucket escalation profiles per fault.
- Alarm timer with a pending flag, so no interrupt goes unguarded, and a
  four-phase reset request to the reset controller.
- One rollback sequencer per pair with a retry limit of 1 to 7, a retry
  window, acknowledge timeout, spare budget, isolation and safe failure.
- Error-out pin in static or toggling mode, minimum assertion time, release
  only after a software request, a fresh monitor acknowledge and no fatal
  condition.
- Duplicated reaction and error-out state compared every cycle, parity on
  configuration and per-fault state, a triplicated timestamp counter, and a
  checker self-test register.
- APB4 register file with a configuration lock and a two-word key unlock.

## Documents

- `doc/interface.rst`: ports, registers and timing, to the cycle.
- `doc/microarchitecture.rst`: units, pipeline and protection.
- `doc/verification.rst`: testbench, tests and measured results.
- `doc/design_review.rst`: cases found in review and the tests that cover
  them.
- `doc/known_issues.rst`: open issues and unmet targets.
- `sw/jf_fcu_regs.h`: C register header.

## Build and test

The test command is `bash .ci/run`, which installs what is missing and runs
`make ci` (lint, elab, test and formal). The tools are Verilator 5.052, slang, Yosys
0.69 with read_slang, and a C compiler.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the min, default and max builds |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | top-level tests on the three builds, the log and rollback unit testbenches, the register header check |
| `make formal` | SymbiYosys proofs of the core, rollback, log, input and policy units at small sizes (in CI) |
| `make synth` | ASAP7 synthesis of the default build through the OpenROAD flow, area per unit and worst paths (outside CI) |
| `make pnr` | layout at 32 lines, 8 pairs and log depth 16, because the default build is past 40,000 cells (outside CI, not yet completed) |

The builds are min (16 lines, 1 pair, log 8), default (256, 8, 32) and max
(512, 8, 64).

## Measured results

Figures from `make test` (tests named in `doc/verification.rst`) and from
`make synth` on the default build before placement.

| target | required | measured | source |
| --- | --- | --- | --- |
| fatal fault to pin, filter 0 and 15 | 6 and 21 cycles | 6 and 21 on every build, with every line rising, back-to-back APB and all pairs rolling back | `make test`, `fatal_latency_l0`, `fatal_latency_l15` |
| alarm timeout deviation | 0 | 0 at 1 and 0xFFFFFF cycles | `make test`, `timers_min`, `timers_max` |
| toggle period deviation | 0 | 0 at 2 and 0xFFFFFE cycles | `make test`, `timers_min`, `timers_max` |
| occurrences logged or counted as overflow | all | all, audited in every test | `make test` |
| upsets masked or reported | 99% of 2,000 | 96.10% comparing every flop (99.50% without unused log-store words), target counted as missed | manual run of `dv/campaign`, see `doc/known_issues.rst` |
| clock, ASAP7 slow corner | 480 MHz | worst setup slack +156 ps at 2,083 ps, ideal clock, before placement | `make synth` |
| size, default build | | 136,489 cells, 15,179 flops, 17,721 um2 (synthesized with `-noabc`) | `make synth` |

Layout has not been run. `doc/known_issues.rst` lists this and every other
open item.
