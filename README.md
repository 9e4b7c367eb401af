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

Beside it sit two companion blocks, each a top level of its own that meets
Jackfish-FCU only through fault lines. jf_lsc is a lockstep comparator for one
core pair, with delayed checking and checkpoint restore, and also takes that
pair's rollback handshake. jf_lbist is a logic BIST controller for periodic
at-speed self-test of one core.

This is release 1.2 of Jackfish-FCU. The reset is released through two
synchronizer chains, the log's and the APB port's control words keep a second
copy, the specification gives a rule for every upset outcome, and its min
build passes `make pnr-fcu`, `make gl-test` and `make gl-reset` again. jf_lsc
now bounds the wait of a cleared write behind reads, puts every flop group in
a class (covered by the compare, checked, or masked by design), holds a
request back from the system in the cycle its port register fails its
parity, and has an upset campaign of its own. Its default build passes
`make pnr-lsc` at 800 MHz on this RTL. jf_lbist is in its first release, 1.0.
It is tested on three builds and end to end with Jackfish-FCU, counted by
`make coverage`, proved in `make formal`, and its default build passes
`make synth-lbist` and `make pnr-lbist` at 800 MHz. Each companion block is
released on its own. The open items are in `doc/known_issues.rst`.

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

 PRPG ──► phase shifter ──► cut_scan_in_o          cut_scan_out_i ──► jf_lbist_misr
 jf_lbist_prpg   3 taps a chain                     mask, MISR, compare with SIGNATURE
 jf_lbist_seq ──► jf_clock_gate ──► cut_clk_o       jf_lbist_ctrl ──► test_req_o, cut_iso_o,
 shift, capture,  cut_scan_en_o                     session states    cut_test_mode_o, cut_rst_n_o,
 settle phases                                      ◄── test_ack_i    fail_o, timeout_o, error_o
 APB4 ◄──► jf_lbist_regs ──► irq_o
```

## Features

Jackfish-FCU:

- 16 to 512 fault lines (a multiple of 16), 1 to 8 lockstep pairs, log depth
  8 to 64. The default build is 256 lines, 8 pairs and 32 entries.
- Per fault: two synchronizer chains, a glitch filter of 0 to 15 cycles on
  both edges that follows the later chain when one samples an edge a cycle
  late, level or pulse capture, sticky write-1-to-clear status, software
  injection ahead of the synchronizers for start-up self-test. Only the same
  chain difference on two consecutive cycles is reported as a fault.
- Four severities (ignore, interrupt, recoverable, fatal), a target pair and
  one of four leaky-bucket escalation profiles per fault.
- Alarm timer with a pending flag, so no interrupt goes unguarded, and a
  four-phase reset request to the reset controller.
- One rollback sequencer per pair with a retry limit of 1 to 7, a retry
  window, acknowledge timeout, spare budget, isolation and safe failure.
- Error-out pin in static or toggling mode, minimum assertion time, release
  only after a software request, a fresh monitor acknowledge and no fatal
  condition.
- Every acknowledge through two synchronizer chains and two held copies that
  follow the later chain, so an upset is never read as an acknowledge and a
  one-cycle acknowledge seen a cycle late by one chain is kept. The reset is
  released through two chains as well and held only while both hold it, so an
  upset of one chain resets nothing and is reported.
- Duplicated reaction and error-out state compared every cycle, parity on
  configuration, per-fault state, escalation timers, pair state, the log
  queue and store, a second copy of the log's and the APB port's control
  words, and a triplicated timestamp counter, with a checker self-test
  register. Every detected upset is a logged internal fatal fault.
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
- A cleared write that loses the system port to a read takes it at the
  next free edge, ahead of any read, so reads cannot hold back a write.
- Recovery states with parity, the four-phase rollback handshake with
  Jackfish-FCU through two-chain synchronizers, isolation and twelve fatal
  causes. Every flop group is covered by the compare, checked by parity or
  an inverted copy, or masked by design.

jf_lbist:

- 8 to 64 scan chains of up to 4,095 flops and up to 2^24 - 1 patterns. The
  default build has 32 chains, a 10-bit chain length and a 20-bit pattern
  count.
- A 32-bit PRPG with a phase shifter of three taps a chain, a chain mask for
  X sources and a 32-bit MISR, 64-bit at 64 chains.
- Shift at one pulse every `SHIFT_DIV` (2 to 16) cycles and 1 to 4 at-speed
  capture pulses on consecutive cycles. No CUT pulse comes within
  `SE_SETTLE` (1 to 15) cycles of a change of scan enable, test mode or
  isolation.
- Test time of exactly S + (P+1)LD + P(2S+C) + P + 3 cycles from SETUP to
  the outcome. Scan enable, test mode and isolation change only on a cycle
  with the CUT clock gated off.
- A four-phase request for the CUT through two-chain synchronizers, with a
  quiesce timeout over both waits, abort by software or by the acknowledge
  falling, and a hand-back that resets the CUT with its clock running and
  drops isolation before the reset. A reset of jf_lbist runs the same
  hand-back.
- Periodic sessions from a free-running timer, with refused starts counted,
  stopped by a write in any state unless the configuration is locked.
- Held fault levels `fail_o`, `timeout_o` and `error_o` for Jackfish-FCU, and
  internal faults from configuration parity, state parity and the
  acknowledge and reset synchronizers.
- Every CUT control flop (gate enable, test mode, isolation, CUT reset,
  scan enable and the hand-back and sequencer phases) is three copies kept
  apart in synthesis, each reloaded from a majority cell, so one upset never
  reaches the CUT.

## Documents

- `doc/interface.rst`: Jackfish-FCU's ports, registers and timing, to the
  cycle.
- `doc/lsc_interface.rst`: jf_lsc's ports, core contract, registers and
  timing.
- `doc/lbist_interface.rst`: jf_lbist's ports, CUT contract, registers and
  timing.
- `doc/microarchitecture.rst`: units, pipelines and protection of the three
  blocks.
- `doc/verification.rst`: testbenches, tests, proofs, coverage, mutants and
  the upset campaigns.
- `doc/design_review.rst`: cases found in review and the tests that cover
  them.
- `doc/known_issues.rst`: open items and unmet targets.
- `sw/jf_fcu_regs.h`, `sw/jf_lsc_regs.h`, `sw/jf_lbist_regs.h`: C register
  headers.

## Build and test

The test command is `bash .ci/run`, which installs what is missing and runs
`make ci` (lint, elab, test, coverage, formal and mutants). The tools are
Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys with yices,
eqy with bitwuzla, a C compiler and Python 3. The CI wall time is recorded in
`doc/verification.rst`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the min, default and max builds of the three blocks |
| `make elab` | Yosys elaboration of the three blocks, no latch (but the clock gate's in jf_lbist), loop, undriven or multiply driven net |
| `make test` | top-level tests of the three blocks on three builds each, jf_lsc and jf_lbist with Jackfish-FCU end to end, the log, rollback, jf_lsc bus and jf_lbist data unit testbenches, the register header checks and the phase table check |
| `make coverage` | line, branch and cover point coverage of each of the three blocks in the runs of `make test` (`make coverage-lbist` runs jf_lbist's alone) |
| `make formal` | SymbiYosys proofs of Jackfish-FCU's core, rollback, log, input, acknowledge synchronizer and policy units, of jf_lsc's bus unit, recovery control and safe state, and of jf_lbist's CUT timing, MISR step, CUT window and session bound, at small sizes (`make formal-lbist` runs jf_lbist's alone) |
| `make mutants` | the deliberate one-line bugs of each block (`dv/mutants/mutants.tsv`, `dv/mutants/lsc_mutants.tsv`, `dv/mutants/lbist_mutants.tsv`), each against its test or eqy proof |
| `make synth` | `synth-fcu`, `synth-lsc` and `synth-lbist`: ASAP7 synthesis of each block's default build, area per unit, worst paths and the checks that kept copies, voters and jf_lbist's clock gate cell survive (outside CI) |
| `make pnr` | `pnr-fcu`, layout of Jackfish-FCU at 32 lines, 8 pairs and log depth 32, or at the min build with `PARAMS_pnr="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"`, and `pnr-lsc` and `pnr-lbist`, layout of jf_lsc's and jf_lbist's default builds, each from its own configuration and SDC (outside CI) |
| `make gl-test`, `make gl-reset` | `fatal_latency_l0` on the synthesized netlist of the layout build, and that netlist leaving reset from X in Icarus (outside CI) |
| `make campaign`, `make campaign-long` | 2,000 area-weighted single upsets on Jackfish-FCU's default build, upset durations Weibull with shape 0.8 and a scale of one and four clock periods (outside CI) |
| `make campaign-lsc` | 2,000 area-weighted single upsets on jf_lsc's default build running a program, durations Weibull with shape 0.8 and a scale of one 800 MHz period (outside CI) |

Jackfish-FCU's builds are min (16 lines, 1 pair, log 8), default (256, 8,
32) and max (512, 8, 64). jf_lsc's are min (LAG 1, 16 words, 8 outputs, 1
input, 4 queue entries, 1 read), default (2, 40, 64, 16, 8, 4) and max (4,
64, 128, 32, 16, 8). jf_lbist's are min (8 chains, `CHAIN_LEN_W` 6,
`PATTERN_W` 8), default (32, 10, 20) and max (64, 12, 24).

## Measured results

Jackfish-FCU:

| target | required | measured | source |
| --- | --- | --- | --- |
| fatal fault to pin, filter 0 and 15 | 6 and 21 cycles | 6 and 21 on every build, with every line rising, back-to-back APB and all pairs rolling back | `make test`, `fatal_latency_l0`, `fatal_latency_l15` |
| fatal fault to pin on the netlist | 6 cycles | 6 at each of the test's four measurements, on the synthesized netlist of the routed min build | `make gl-test` |
| alarm timeout deviation | 0 | 0 at 1 and 0xFFFFFF cycles | `make test`, `timers_min`, `timers_max` |
| toggle period deviation | 0 | 0 at 2 and 0xFFFFFE cycles, and with settings written around the release | `make test`, `timers_min`, `timers_max`, `err_cfg_write_release` |
| occurrences logged or counted as overflow | all | all, audited in every test | `make test` |
| upsets masked or reported | 99% of 2,000 | 100.00%: 427 masked, 1,573 reported, no miss, upset durations Weibull with shape 0.8 and a scale of one clock period | `make campaign` |
| upsets masked or reported, durations four times longer | | 100.00%: 387 masked, 1,613 reported, no miss, scale of four clock periods, as a sensitivity figure | `make campaign-long` |
| line and branch coverage of Jackfish-FCU's `rtl/` | 90% each | 100.0% of lines (141 of 141), 100.0% of branches (206 of 206, 1 point excluded), 42 of 42 cover points | `make coverage` |
| mutants killed or proved equivalent | 30 | 30 of 30: 25 killed by their tests, 4 proved equivalent with eqy, 1 waived with its reason | `make mutants` |
| proofs | | 25 of 25 of Jackfish-FCU's tasks pass, with any single upset of a log control word proved to leave the log unchanged, and the chain fault of a fault line or acknowledge proved to come only from the same chain difference on two consecutive cycles | `make formal` |
| clock, default build, slow corner | 480 MHz | worst setup slack +56.7 ps at WC and hold slack +30.8 ps at BC, ideal clock, before placement, with both chains of every line, acknowledge and the reset and every control copy kept | `make synth-fcu` |
| size, default build | | 149,351 cells, 16,344 flops, 19,233 um2 (synthesized with `-noabc`) | `make synth-fcu` |
| layout, min build (16 lines, 1 pair, log 8) | every net routed, no DRC, no negative slack at WC and BC | every net routed, 0 router DRC violations, worst setup slack +226.5 ps at WC, worst hold slack +28.8 ps at BC (and +67.1 ps at WC), 27,136 cells (without fill), 3,422 um2, 42% utilization | `make pnr-fcu PARAMS_pnr="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"` |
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
| write wait behind reads | a cleared write that loses the port to a read takes the next free edge | every write issued on the first free port edge, or on the next after a read took the first, in an unbroken run of 48 reads at `MAX_READS` 1, 4 and 8 | `make test`, `lsc_write_wait_reads` |
| upsets masked or reported | 99% of 2,000 | 100.00%: 441 masked, 1,014 reported and recovered by rollback, 545 reported and failed, no miss, durations Weibull with shape 0.8 and a scale of one 800 MHz period. No run let a wrong write or device read reach the system before `fatal_o` | `make campaign-lsc` |
| mutants killed or proved equivalent | 30, at most 2 waived | 45 of 45 live rows (30 drawn first, 12 and then 6 for the new logic, 3 gone): 41 killed by their tests, 4 proved equivalent with eqy, none waived | `make mutants` |
| clock, default build, slow corner | 800 MHz | worst setup slack +90.4 ps at WC and hold slack +15.0 ps at BC, ideal clock, before placement | `make synth` (`synth-lsc`) |
| size, default build | | 24,600 cells, 4,724 flops, 3,700 um2 (synthesized with `-noabc`) | `make synth` (`synth-lsc`) |
| layout, default build | every net routed, no DRC, no negative slack at WC and BC | every net routed, 0 router DRC violations, worst setup slack +32.1 ps at WC and +328.6 ps at BC, worst hold slack +8.9 ps at BC and +4.8 ps at WC, 29,131 cells (without fill), 4,021 um2, 44% utilization | `make pnr` (`pnr-lsc`) |
| line and branch coverage of jf_lsc's `rtl/` | 90% each | 99.3% of lines (145 of 146), 97.9% of branches (232 of 237, 2 points excluded with reasons), 53 of 53 cover points | `make coverage` |
| proofs | | 14 of 14 of jf_lsc's tasks pass: store queue order, once-only and check-before-issue, a passed-over write issued at the next free port edge, safe state changed only by clean commits, exact restore time and bounded recovery, final states left only by reset, at small sizes | `make formal` |

jf_lbist:

| target | required | measured | source |
| --- | --- | --- | --- |
| signature | bit-exact with the reference model at every build | bit-exact in every session that reached COMPARE, over `SHIFT_DIV` 2, 7 and 16, `SE_SETTLE` 1, 4 and 15, `CAPTURE_PULSES` 1 to 4, `PATTERNS` 1 and 150, `CHAIN_LEN` 1, 2, 5 and the build's largest (63, 1,023 and 4,095), and several masks | `make test`, `lbist_signature_*`, `lbist_chain_len_max` |
| test time | the specification's formula, zero deviation | 0 cycles off S + (P+1)LD + P(2S+C) + P + 3 in every session that reached COMPARE | `make test` |
| shift and capture timing | one shift pulse every `SHIFT_DIV` cycles, capture pulses on consecutive cycles, controls changed only with the clock gated off and no pulse within `SE_SETTLE` cycles of a change | every CUT pulse and scan enable edge on the specified edge, and no violation of the CUT-interface checker, in every test | `make test` |
| upsets of the CUT control flops | none reaches the CUT | 1,416 single-copy upsets a build over all 8 voted groups, in every state and around each control change, and each copy stuck at 0 and 1: no change at any CUT port | `make test`, `lbist_vote_upsets`, `lbist_vote_stuck_copies` |
| periodic requests | exactly `PERIOD` cycles apart | 300 cycles apart at `PERIOD` 300, zero deviation | `make test`, `lbist_periodic` |
| detection of CUT faults | FAIL exactly for the stuck-at faults the model predicts as detected | FAIL for each of them (38 of 40, 35 of 40 and 30 of 32 faults at min, default and max) and PASS for the rest | `make test`, `lbist_detect_cut_faults` |
| detection of scan path faults | FAIL for every stuck-at fault on a scan-in, scan-out or chain link | 64 of 64, 256 of 256 and 512 of 512 | `make test`, `lbist_detect_scan_paths` |
| last flop of a chain at `CHAIN_LEN` 1 and 2 | observed | FAIL for a stuck-at fault on it and on a net seen only by it | `make test`, `lbist_lb1_last_flop` |
| functional transparency | outside a session the CUT clock pulses every cycle and every CUT control is functional | held in every test by the CUT-interface checker | `make test`, `lbist_transparency` |
| end to end with Jackfish-FCU | a failing session reaches `err_out_n_o`, a passing one raises nothing | `fail_o` and `error_o` pull the pin low 6 FCU cycles after their first synchronizer flop, and a passing session raises nothing | `make test`, `lbist_e2e_*` |
| mutants killed or proved equivalent | 30, at most 2 waived | 37 of 37 (30 drawn first, 7 for the voted copies and the new timing): 34 killed by their tests, 3 proved equivalent with eqy, none waived | `make mutants` |
| line and branch coverage of jf_lbist's `rtl/` | 90% each | 100.0% of lines (91 of 91), 100.0% of branches (130 of 130, 1 point excluded with its reason), 62 of 62 cover points, min and default builds | `make coverage` |
| proofs | | 5 of 5 of jf_lbist's tasks pass: no CUT pulse within `SE_SETTLE` cycles of a control change, one MISR step per unload pulse and none in the first load, and the CUT window, by k-induction, the session-end bound bounded at depth 72 within small limits, at the min build | `make formal` |
| clock, default build, slow corner | 800 MHz | worst setup slack +322.9 ps at WC and hold slack +24.5 ps at BC, ideal clock, before placement, and +1,967.6 ps setup and +59.3 ps hold slack to `cut_test_mode_o`, `cut_scan_en_o` and `cut_iso_o` on their two-cycle paths, one clock gate cell driving `cut_clk_o` and every voted copy kept | `make synth` (`synth-lbist`) |
| size, default build | | 4,097 cells, 662 flops, 590 um2 (synthesized with `-noabc`) | `make synth` (`synth-lbist`) |
| layout, default build | every net routed, no DRC, no negative slack at WC and BC | every net routed, 0 router DRC violations, worst setup slack +128.5 ps at WC and +142.1 ps at BC, worst hold slack +31.3 ps at BC and +15.6 ps at WC, to the three CUT controls +1,787.9 ps setup at WC and +76.1 ps hold at BC, 5,302 cells (without fill), 655 um2, 45% utilization | `make pnr` (`pnr-lbist`) |
