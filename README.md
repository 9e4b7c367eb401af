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

Beside it, jf_lsc is a lockstep comparator for one core pair, with delayed
checking and checkpoint restore. It meets Jackfish-FCU only through fault
lines and one pair's rollback handshake.

This is release 1.1 of Jackfish-FCU. It adds two-chain synchronizers on
every fault line and acknowledge and rules for every parity live time and the
unused pair state code, and its min build passes `make pnr-fcu`. jf_lsc is
not part of the release. It is tested at its own top level and end to end
with Jackfish-FCU, counted by `make coverage`, proved in `make formal`, and
its default build is synthesized and laid out at 800 MHz. The open items are
in `doc/known_issues.rst`.

```
 fault_i ──► jf_input ──► jf_policy ──┬─────────────────► jf_core ──► err_out_n_o
 (async)    2 chains,     severity,   │ fatal, interrupt  2 x reaction   rst_req_o
            filter,       escalation  │                   2 x error-out
            occurrence                │ recoverable       compare, vote
                                      ├──► jf_rollback ──► rb_req_o, pair_isolate_o
                                      │    per-pair sequencers
                                      └──► jf_log ──────► timestamped log, overflow,
                                           voted timestamp  first fault
 APB4 ◄──────────────────────────────► jf_regs ────────► irq_o
                                       policy, config with parity, lock, events

 core M ──► jf_lsc_lag ──► jf_lsc_cmp ──► jf_lsc_ckpt ──► restore to M and C
        (delay LAG)  ▲     2-stage compare   SECDED safe state, scrub
 core C ─────────────┘           │
                                 ▼
 M's bus ──► jf_lsc_bus ──► system bus     jf_lsc_ctrl ──► mismatch_o, fatal_o,
            request buffer, store queue,   recovery states  rb_ack_o
            device reads, replay           ◄── rb_req_i, pair_isolate_i
 APB4 ◄──► jf_lsc_regs ──► irq_o
```

## Features

Jackfish-FCU:

- 16 to 512 fault lines (a multiple of 16), 1 to 8 lockstep pairs, log depth
  8 to 64. The default build is 256 lines, 8 pairs and 32 entries.
- Per fault: two synchronizer chains, a glitch filter of 0 to 15 cycles on
  both edges that counts a sample only when both chains show it, level or
  pulse capture, sticky write-1-to-clear status, software injection ahead of
  the synchronizers for start-up self-test.
- Four severities (ignore, interrupt, recoverable, fatal), a target pair and
  one of four leaky-bucket escalation profiles per fault.
- Alarm timer with a pending flag, so no interrupt goes unguarded, and a
  four-phase reset request to the reset controller.
- One rollback sequencer per pair with a retry limit of 1 to 7, a retry
  window, acknowledge timeout, spare budget, isolation and safe failure.
- Error-out pin in static or toggling mode, minimum assertion time, release
  only after a software request, a fresh monitor acknowledge and no fatal
  condition.
- Every acknowledge through two synchronizer chains and two held copies, so
  an upset is never read as an acknowledge.
- Duplicated reaction and error-out state compared every cycle, parity on
  configuration, per-fault state, escalation timers, pair state, the log
  queue and store, and a triplicated timestamp counter, with a checker
  self-test register. Every detected upset is a logged internal fatal fault.
- APB4 register file with a configuration lock and a two-word key unlock.

jf_lsc:

- LAG of 1 to 4 cycles, 16 to 64 state words, 8 to 128 compared outputs, 1
  to 32 other inputs, a store queue of 4 to 16 entries and up to 8
  outstanding reads.
- Two-stage compare in 32-bit groups, detection on edge t+LAG+2, first
  mismatch syndrome with its cycle, and a 33-pattern comparator self-test.
- Commit of clean retires only: a SECDED safe state with scrub, writes and
  device reads that reach the system only after a clean check, exactly once.
- Replay of a device read across a rollback, so a read with side effects
  reaches the device once.
- Recovery states with parity, the four-phase rollback handshake with
  Jackfish-FCU through two-chain synchronizers, isolation and fatal causes.

## Documents

- `doc/interface.rst`: Jackfish-FCU's ports, registers and timing, to the
  cycle.
- `doc/lsc_interface.rst`: jf_lsc's ports, core contract, registers and
  timing.
- `doc/microarchitecture.rst`: units, pipelines and protection of both.
- `doc/verification.rst`: testbenches, tests, proofs, coverage, mutants and
  the upset campaign.
- `doc/design_review.rst`: cases found in review and the tests that cover
  them.
- `doc/known_issues.rst`: open items and unmet targets.
- `sw/jf_fcu_regs.h`, `sw/jf_lsc_regs.h`: C register headers.

## Build and test

The test command is `bash .ci/run`, which installs what is missing and runs
`make ci` (lint, elab, test, coverage, formal and mutants). The tools are
Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys with yices,
eqy with bitwuzla, and a C compiler. The CI wall time is recorded in
`doc/verification.rst`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the min, default and max builds of both blocks |
| `make elab` | Yosys elaboration of both blocks, no latch, loop, undriven or multiply driven net |
| `make test` | top-level tests of both blocks on three builds each, jf_lsc with Jackfish-FCU end to end, the log, rollback and jf_lsc bus unit testbenches, the register header checks |
| `make coverage` | line, branch and cover point coverage of each block in the runs of `make test` |
| `make formal` | SymbiYosys proofs of Jackfish-FCU's core, rollback, log, input and policy units and of jf_lsc's bus unit, recovery control and safe state at small sizes |
| `make mutants` | the 30 deliberate one-line bugs of each block (`dv/mutants/mutants.tsv`, `dv/mutants/lsc_mutants.tsv`), each against its test or eqy proof |
| `make synth` | `synth-fcu` and `synth-lsc`: ASAP7 synthesis of each block's default build, area per unit and worst paths (outside CI) |
| `make pnr` | `pnr-fcu`, layout of Jackfish-FCU at 32 lines, 8 pairs and log depth 32, or at the min build with `PARAMS_pnr="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"`, and `pnr-lsc`, layout of jf_lsc's default build (outside CI) |
| `make gl-test`, `make gl-reset` | `fatal_latency_l0` on the synthesized netlist of the layout build, and that netlist leaving reset from X in Icarus (outside CI) |
| `make campaign`, `make campaign-long` | 2,000 area-weighted single upsets on the default build, upset durations Weibull with shape 0.8 and a scale of one and four clock periods (outside CI) |

Jackfish-FCU's builds are min (16 lines, 1 pair, log 8), default (256, 8,
32) and max (512, 8, 64). jf_lsc's are min (LAG 1, 16 words, 8 outputs, 1
input, 4 queue entries, 1 read), default (2, 40, 64, 16, 8, 4) and max (4,
64, 128, 32, 16, 8).

## Measured results

Jackfish-FCU:

| target | required | measured | source |
| --- | --- | --- | --- |
| fatal fault to pin, filter 0 and 15 | 6 and 21 cycles | 6 and 21 on every build, with every line rising, back-to-back APB and all pairs rolling back | `make test`, `fatal_latency_l0`, `fatal_latency_l15` |
| fatal fault to pin on the netlist | 6 cycles | 6 at each of the test's four measurements, on the synthesized netlist of the routed min build | `make gl-test` |
| alarm timeout deviation | 0 | 0 at 1 and 0xFFFFFF cycles | `make test`, `timers_min`, `timers_max` |
| toggle period deviation | 0 | 0 at 2 and 0xFFFFFE cycles, and with settings written around the release | `make test`, `timers_min`, `timers_max`, `err_cfg_write_release` |
| occurrences logged or counted as overflow | all | all, audited in every test | `make test` |
| upsets masked or reported | 99% of 2,000 | 99.95% (1 unsafe miss, in the reset synchronizer), upset durations Weibull with shape 0.8 and a scale of one clock period | `make campaign` |
| upsets masked or reported, durations four times longer | | 99.95% (the same miss), scale of four clock periods, as a sensitivity figure | `make campaign-long` |
| line and branch coverage of Jackfish-FCU's `rtl/` | 90% each | 100.0% of lines, 100.0% of branches (1 point excluded), 42 of 42 cover points | `make coverage` |
| mutants killed or proved equivalent | 30 | 30 of 30: 27 killed by their tests, 3 proved equivalent with eqy, none waived | `make mutants` |
| proofs | | 21 of 21 of Jackfish-FCU's tasks pass | `make formal` |
| clock, default build, slow corner | 480 MHz | worst setup slack +234.7 ps at WC and hold slack +30.8 ps at BC, ideal clock, before placement | `make synth-fcu` |
| size, default build | | 140,194 cells, 16,036 flops, 18,291 um2 (synthesized with `-noabc`) | `make synth-fcu` |
| layout, min build (16 lines, 1 pair, log 8) | every net routed, no DRC, no negative slack at WC and BC | every net routed, 0 router DRC violations, worst setup slack +539.1 ps at WC, worst hold slack +29.9 ps at BC (and +61.5 ps at WC), 25,635 cells (without fill), 3,281 um2, 43% utilization | `make pnr-fcu PARAMS_pnr="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"` |
| layout, 32 lines, 8 pairs, log 32 | the same | not completed: detailed routing ran out of memory. Best figures: 47,506 cells, no global-route overflow, +185.6 ps worst setup slack at WC after global routing, see `doc/known_issues.rst` | `make pnr-fcu` |
| reset from X on the netlist | every control output known | every one known in reset and for 64 cycles after it, starting from X, on the routed min build's netlist | `make gl-reset` |

jf_lsc:

| target | required | measured | source |
| --- | --- | --- | --- |
| detection | check on edge t+LAG+2, `mismatch_o` on t+LAG+3, at every LAG | exact for 16 single-cycle output faults each at LAG 1, 2 and 4, under random bus traffic | `make test`, `lsc_detection` |
| commit | no unchecked, early or repeated write or device read at the system port | none in any test, checked on every request by the system-port checker | `make test` |
| recovery | final registers and memory of a fault-free run after any single fault | equal after every injected register, output and retire fault, and through every retry to isolation with Jackfish-FCU | `make test`, `lsc_recovery_*`, `lsc_e2e_*` |
| write rate, system always ready | min(1, STORE_DEPTH / (RETIRE_DIST+LAG+3)): 0.667 at min, 1 at default and max | 0.750 at min, 1.000 at default and max | `make test`, `lsc_throughput_writes` |
| request rate, no same-word hold | one per cycle | 1.000 for read bursts and for alternating reads and writes at default and max. At min, `MAX_READS` 1 bounds reads to one per read latency plus one cycle: 0.333 for read bursts and 0.667 alternating, at latency 2 | `make test`, `lsc_throughput_reads` |
| restore time, idle bus | D + STATE_WORDS + 3 from FROZEN, D = 1 | 20, 44 and 68 cycles at 16, 40 and 64 words, exact | `make test`, `lsc_restore_time` |
| mutants killed or proved equivalent | 30 | 30 of 30: 27 killed by their tests, 3 proved equivalent with eqy, none waived | `make mutants` |
| clock, default build, slow corner | 800 MHz | worst setup slack +180.2 ps at WC and hold slack +15.0 ps at BC, ideal clock, before placement, both compare input registers kept (224 flops each) | `make synth` (`synth-lsc`) |
| size, default build | | 21,618 cells, 4,336 flops, 3,240 um2 (synthesized with `-noabc`) | `make synth` (`synth-lsc`) |
| layout, default build | every net routed, no DRC, no negative slack at WC and BC | every net routed, 0 router DRC violations, worst setup slack +48.8 ps at WC and +371.4 ps at BC, worst hold slack +10.6 ps at BC and +6.9 ps at WC, 25,667 cells (without fill), 3,524 um2, 44% utilization | `make pnr` (`pnr-lsc`) |
| line and branch coverage of jf_lsc's `rtl/` | 90% each | 100.0% of lines (108 of 108), 98.4% of branches (187 of 190, 3 points excluded with reasons), 44 of 44 cover points | `make coverage` |
| proofs | | 14 of 14 of jf_lsc's tasks pass: store queue order, once-only and check-before-issue, safe state changed only by clean commits, exact restore time and bounded recovery, final states left only by reset, at small sizes | `make formal` |
