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

Release 1.0 of Jackfish-FCU has been followed by two-chain synchronizers on
every fault line and acknowledge, rules for every parity live time and the
unused pair state code, and the first version of jf_lsc. No layout has
passed `make pnr` yet, so no new release is named. The open items are in
`doc/known_issues.rst`.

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
| `make coverage` | line, branch and cover point coverage of Jackfish-FCU in the runs of `make test` |
| `make formal` | SymbiYosys proofs of Jackfish-FCU's core, rollback, log, input and policy units at small sizes |
| `make mutants` | the 30 deliberate one-line bugs of each block (`dv/mutants/mutants.tsv`, `dv/mutants/lsc_mutants.tsv`), each against its test or eqy proof |
| `make synth` | ASAP7 synthesis of Jackfish-FCU's default build, area per unit and worst paths (outside CI) |
| `make pnr` | layout of Jackfish-FCU at 32 lines, 8 pairs and log depth 32, or at the min build with `PARAMS_pnr="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"` (outside CI) |
| `make gl-test`, `make gl-reset` | `fatal_latency_l0` on the synthesized netlist of the layout build, and that netlist leaving reset from X in Icarus (outside CI) |
| `make campaign`, `make campaign-long` | 2,000 area-weighted single upsets on the default build, upset durations Weibull with shape 0.8 and a scale of one and four clock periods (outside CI) |

Jackfish-FCU's builds are min (16 lines, 1 pair, log 8), default (256, 8,
32) and max (512, 8, 64). jf_lsc's are min (LAG 1, 16 words, 8 outputs, 1
input, 4 queue entries, 1 read), default (2, 40, 64, 16, 8, 4) and max (4,
64, 128, 32, 16, 8).

## Measured results

RESULTS_TABLE
