============
Verification
============

The block is verified at the top level against one cycle-exact reference
model, with two unit testbenches for the rollback sequencer and the event log,
assertion checkers bound to every unit, and a check of the C register header
against the RTL include files. The model and the top-level tests were written
from the interface specification alone.

Top-level testbench
===================

``dv/tb/jf_tb_top.sv`` instantiates ``jf_fcu`` with the behavioral models
around it:

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - APB host
     - software: single and back-to-back transfers, random idle gaps,
       transfers abandoned on reset
   * - PMIC
     - external monitor: acknowledges a pin fall after a delay, holds the
       acknowledge until the rise, and checks on its own the minimum
       assertion time, the length of every released toggling phase and that
       no release comes without an acknowledge rise that the block can count
       (sampled low on edge 0 or later, then high)
   * - reset controller
     - answers ``rst_req_o`` four-phase after a latency, or never, or holds
       its acknowledge high, and can pulse the block's ``rst_n``
   * - lockstep pair
     - one per pair: rollback latency, acknowledge four-phase, drives the
       pair's fault line with transient, permanent or intermittent
       recurrence and drops it with the acknowledge, or never acknowledges

The reference model (``dv/tb/jf_ref_pkg.sv``) takes the same port values as
the block on every rising edge and predicts every output for the following
cycle. The scoreboard compares ``err_out_n_o``, ``irq_o``, ``rb_req_o``,
``pair_isolate_o``, ``rst_req_o`` and ``pready`` on every cycle, and
``prdata`` and ``pslverr`` on every response. Log entries are checked through
the registers that software reads, and every test ends with an audit that the
model's occurrences equal the entries read back plus ``LOG_OVERFLOW``. A
cycle watchdog fails a test that hangs. Simulation starts from random flop
values (``+verilator+rand+reset+2``) with assertions on.

``core_copy_upset`` flips one flop of one core copy between two clock edges,
by a hierarchical deposit from ``dv/tb/jf_tb_top.sv`` into
``dut.u_core.u_reaction_a``, ``u_reaction_b``, ``u_errout_a`` or
``u_errout_b``, and applies the same flip to the reference model. The bound
checkers state invariants of fault-free copies, so assertions are turned off
for the two edges from the upset to the reload. Verilator ignores the scope
argument of ``$assertkill``, so every checker is off on those two edges. An
upset that pulls a pin flop low while the pin is high drops
``err_out_n_o`` for the rest of that cycle, and the pin is high for one more
cycle before the reload asserts it. The PMIC leaves those two samples
unjudged. Handshake state codes 5 and 6 are not defined, so the two upsets
that would make them from DONE are left out of the asserted passes.

The ``parity_*``, ``vote_*`` and ``detector_flops`` tests flip one protected
flop the same way, from ``dv/tests/jf_tests_parity.svh``, and give the model
the same flip and the edge its detector is set. Assertions are off from the
flip until the upset is repaired and the pin released. The hierarchical names
are those of the specification's upset table. Flops that exist only on some
builds (pairs above 0, the log store as flops or as a macro) are reached by a
small module bound into the design from ``dv/tests/jf_tests_pkg.sv``, so
``parity_pair_every`` upsets the state of every pair and
``parity_log_places`` the oldest, a middle and the newest store entry and the
second FIFO entry. ``parity_log_control``, ``parity_log_overflow_pipe``,
``parity_first_fault`` and ``parity_regs_flops`` cover the queue and FIFO
control words, the overflow pipeline, the first-fault capture and the
register file's transfer, command, event and read flops, and
``pair_state_unused`` loads the unused pair state code. After every edge these
tests compare the detector flops, ``INTFAULT``, the log count and the two
oldest log places with the model, and each one-cycle site is checked three
ways: the pin falls on D + 3, an ``INTFAULT`` clear on D + 1 keeps the bit,
and a release written on D + 2 takes effect on D + 3.
``parity_log_queue`` checks the timestamp of every
logged LOG_PARITY rise and times release requests on both sides of the edge
on which a corrupted entry leaves the queue, so those edges are checked to the
cycle. A report that ends with a pop is checked with a release request on the
first edge after the pop that a write can reach. Whether the detector is still
live in the cycle of the pop itself cannot be seen at the ports.

The ``sync_*`` tests force the synchronizer chain flops of the first and
last fault line and of every acknowledge, and the acknowledges' held copies,
for 1, 2 and 5 cycles, and tell the model the same. Verilator builds no
``force`` from a class onto a flop that the design writes with nonblocking
assignments, so the value is deposited again between every two edges. Every
edge sees the forced value, but the flop holds its own loaded value for the
first half of each forced cycle. ``sync_line_upset`` covers every severity
at filter 0 and 15 with the line low and ``sync_line_upset_high`` with it
high. ``sync_edge_skew`` delays one chain by a cycle on the edge where the
input changes. A flop forced to one value never makes the chains swap, so in
these tests the filter and the held copies repeat their last sample while the
chains differ, and the detector is set from the second cycle of the same
difference. The upset tests hold the rollback and reset handshakes in REQ
and DROP, not in the states that wait for the acknowledge to fall first.

The ``upset_*`` tests drive the upsets whose outcome depends on traffic at
the moment of the flip. ``upset_queue_queued`` and ``upset_log_busy`` invert
each field of both copies of the queue and log FIFO control words while two
queued vectors drain, on the edge before a pop, in the setup cycle of a
``LOG_HEAD`` read and before a drain into a full log, and expect a log that
no upset touched. ``upset_apb_transfer`` places each register file transfer
flop in the setup and response cycles of reads and writes, so that a write
is taken twice, a read is taken again or ends early with zero data, and the
host sees an inverted response. ``upset_read_select`` sets every read select
outside a read with ``paddr`` held from the last transfer and reads
``prdata`` in the cycle after the flip, and sets or clears a select inside a
read. ``upset_key_command`` sets command strobes between the two key writes,
and ``upset_first_fault_ts`` reads ``FF_INFO``, ``FF_TS_LO`` and
``FF_TS_HI`` in the cycle of a valid-bit upset and after it. Each test also
states the expected register values and log entries directly, beside the
model.

The ``rst_*`` tests force the flops of both reset synchronizer chains
through the same deposits. ``rst_chain_upset`` forces each flop low for 1, 2
and 5 cycles after release while the pin is asserted and the last pair waits
in RB_REQ, and checks that no state is lost and that RST_SYNC and its log
entry appear on the edges of the specification. ``rst_short_pulse`` drives
``rst_n`` low for one cycle and for 2 ns between two rising edges.
``rst_release_skew`` holds either chain back by one and by two cycles at
release and checks edge 0 by a read set up on it and by a fault's timestamp.
Two cycles apart set RST_SYNC at edge 1, logged with timestamp -2 modulo
2^64.

The ``jf_regs`` checker also watches the master side of APB. It checks that
``psel`` stays high from the setup cycle to the end of the access, that
``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` hold over the same
span, that the access phase follows one setup cycle, and that ``penable``
falls after the completing cycle. A copy of the APB host broken in three ways
(``psel`` dropped while a read waits, ``paddr`` changed in the access phase,
``penable`` raised without a setup cycle) was run once outside the
repository on ``reset_values`` at the min build, and the checker fired in
each case (``a_psel_held``, ``a_controls_stable``,
``a_penable_after_setup``).

Tests are listed in ``dv/tests/tests.list`` and run on three builds: min (16
lines, 1 pair, log depth 8), default (256, 8, 32) and max (512, 8, 64). Random
tests use ``$urandom`` on fixed seeds.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``reset_values``, ``apb_rejects``, ``lock_key``
     - reset values, every ``pslverr`` cause, locked writes, an interrupted
       key sequence
   * - ``reset_mid_traffic``
     - ``rst_n`` in mid-traffic and an access on the first cycle after reset
   * - ``fatal_latency_l0``, ``fatal_latency_l15``
     - fault to pin with every line rising, back-to-back APB and every pair
       rolling back
   * - ``fatal_during_rollbacks``
     - a fatal fault while all pairs roll back
   * - ``status_clear_collision``
     - a fault arriving in the cycle its status is cleared
   * - ``unmask_high_line``
     - unmasking a line that is already high, at each severity
   * - ``escalation_leak``, ``level_escalation_held``
     - escalation across leak ticks to recoverable and fatal, and the held
       escalated flag of a level-mode fault
   * - ``alarm_ack_expiry``, ``alarm_pending``
     - acknowledge on and around the expiry edge, a second interrupt while
       armed
   * - ``held_fatal_release`` and the ``release_*`` tests
     - release blocked by each fatal condition, requests while released
   * - ``mismatch_selftest``, ``mismatch_reassert_ack``
     - comparator self-test while fatal and acknowledged, and a mismatch
       that re-asserts a released pin
   * - ``toggle_min_from_start``, ``timers_min``, ``timers_max``
     - minimum time in toggling mode, timers at their smallest and largest
       values
   * - ``rst_handshake``, ``rst_ack_never``, ``rst_ack_stuck_reset``
     - reset request handshake, timeout, acknowledge held across reset
   * - ``rollback_recurrence``, ``retry_limit_1``, ``retry_limit_7``,
       ``spares_0``, ``spares_max``, ``two_pairs_permanent``
     - recurrence during the pair's own rollback, retry limits, spare
       budgets, two pairs permanent on one edge with one spare
   * - ``rb_ack_never``, ``rb_ack_stuck_reset``,
       ``level_recoverable_filter15``
     - acknowledge timeout, acknowledge held across reset, a level-mode
       recoverable fault with filter 15
   * - ``log_all_lines``, ``log_bursts``, ``log_queue_full_writes``
     - every line on one cycle, bursts while software pops, escalation and
       policy writes while the queue is full
   * - ``random_mix_a`` to ``random_mix_c``
     - long random runs mixing faults, software, pairs and resets
   * - ``err_ack_held_reset``
     - ``err_ack_i`` held high across ``rst_n`` with repeated release
       requests, then a fresh rise; the acknowledge first sampled high on
       each edge from -2 to 2 with a release request taken on edge 0
   * - ``err_cfg_write_release``
     - ``ERR_CFG`` and ``ERR_PERIOD`` writes whose setup edge lies from three
       edges before to three edges after the release edge, from static and
       from toggling mode, with every released phase measured by the PMIC
   * - ``core_copy_upset``
     - one upset deposited into each flop of each copy of the reaction and
       error-out controllers, in static and toggling modes, released and
       asserted, then the reload, ``INTFAULT``, the log entry and a normal
       release
   * - ``parity_cfg_word``, ``parity_selftest``
     - an upset in the stored parity and in bit 0 of every configuration
       word (``CTRL`` to ``EVENT_EN``, ``ESC_PROF0-3``, ``INJECT0``,
       ``POLICY0``, ``POLICY15``, ``LOCK``), release refused until the word is
       rewritten; ``TEST.PARITY`` repaired by a second write and restarted by
       a ``CTRL`` write, and both ``TEST`` bits in one write
   * - ``parity_fault_state``, ``parity_request_word``, ``parity_pair_state``,
       ``parity_leak_counter``
     - upsets in each input-stage and policy flop of faults 5 and
       ``NUM_FAULTS`` - 1, in each E3 request flop, in the sequencer state,
       parity and event flops of pair 0, and in a profile's leak counter and
       tick, each once on a released pin and once on the edge a pending
       release would take effect
   * - ``parity_log_queue``, ``parity_log_overflow``, ``parity_log_idle``,
       ``parity_log_store``, ``parity_log_levels``
     - upsets in a queue entry that is written into the log or counted as
       overflow, a corrupted timestamp carried into an empty log, behind two
       older log entries and from the second queue slot, a vector parity
       error held until an entry of three occurrences leaves, empty queue
       slots (also behind one queued entry) and the empty log head, the
       oldest log entry until it is popped, and the previous internal-fault
       levels, also while a detector is live
   * - ``vote_timestamp``, ``vote_ack_flags``, ``detector_flops``
     - an upset in each copy of the timestamp counter with occurrences
       stamped around it, in each replica of the voted acknowledge flags, and
       in the comparator and every parity and vote detector flop
   * - ``cover_rb_complete_timeout``, ``cover_window_end_occurrence``
     - rollback handshake completing on its timeout edge and one edge after
       it, a recoverable occurrence on the last edge of the retry window and
       one edge later
   * - ``cover_reload_release``, ``cover_alarm_ack_interrupt``,
       ``cover_rst_wait_low``
     - ``TEST.MISMATCH`` timed so that the reload meets a due release, an
       alarm acknowledge on the edge after an interrupt is classified, a
       reset request that waits in WAIT_LOW for an acknowledge left high by a
       timed-out handshake
   * - ``cover_ignore_at_classification``, ``cover_intfault_clear_live``,
       ``cover_first_fault_clear``
     - a policy write to ignore at E2 and at E3 of an occurrence,
       ``INTFAULT`` and ``EVENTS`` cleared while the parity detector is live,
       ``FF_INFO`` cleared one edge before, on and after the capture of two
       faults on one cycle
   * - ``upset_queue_queued``, ``upset_log_busy``
     - queue and log FIFO control words upset with entries queued, before a
       pop, in a ``LOG_HEAD`` read and with the log full
   * - ``upset_apb_transfer``, ``upset_read_select``, ``upset_key_command``,
       ``upset_first_fault_ts``
     - transfer, read and command flops upset inside transfers and between
       the key writes, and the first-fault valid bit around a capture
   * - ``sync_line_pulse_lag``
     - one-cycle pulses on faults 0 and ``NUM_FAULTS`` - 1, recoverable and
       fatal at filter 0, and 3-cycle pulses at filter 2, with the chains
       agreeing and with chain A or chain B one edge late on every pulse
       edge. Each pulse is one occurrence with its status bit, log entry,
       rollback request or pin fall, one cycle later when a chain is late,
       and sets no FAULT_SYNC. ``last_a_q`` forced alone changes nothing,
       and forced low in the cycle of a swap it loses the pulse and sets
       FAULT_SYNC
   * - ``sync_ack_pulse_lag``
     - one-cycle acknowledges with the chains agreeing and with either chain
       one edge late. On ``err_ack_i`` with a release pending after the
       minimum time the pulse releases the pin, and on ``rst_ack_i`` in REQ
       and ``rb_ack_i[0]`` in RB_REQ it completes the handshake, one cycle
       later when a chain is late and without ACK_SYNC. ``last_a_q`` is
       forced as for the fault lines
   * - ``rst_chain_upset``, ``rst_short_pulse``, ``rst_release_skew``
     - reset chain flops forced low after release, a one-cycle and a
       sub-cycle ``rst_n`` pulse, chains released one and two cycles apart

Unit testbenches
================

``dv/unit/rollback`` checks ``jf_rollback`` at 1 and 8 pairs and
``dv/unit/log`` checks ``jf_log`` at (16, 8), (256, 32) and (512, 64), each
against its own cycle model written from the specification. The log bench
deposits the timestamp count just below the 32-bit carry and the 64-bit wrap,
and the 64-entry build runs through the behavioral model of the RAM macro.

Formal proofs
=============

``make formal`` runs the SymbiYosys tasks in ``dv/formal`` with the yices
engine, two at a time, and fails unless every task ends in PASS. A failed
task, an undecided induction, an error and a time-out all count as failed.
Each task prints one result line with its status, its time and its reach,
which is an unbounded proof by k-induction (with the induction depth), a
bounded check with its depth, or a cover run with its depth.

Apart from the two upset tasks of the log, the harnesses model no upset.
They run at 16 fault lines, 2 pairs and log
depth 8, and hold the timers to small values: alarm timeout 1 to 4, reset and
rollback handshake timeouts 1 to 4, minimum assertion time 0 to 4, toggle
period 2 to 6 and retry window 1 to 4 cycles. Reset is applied in the first
step only, except in the ``jf_core`` and ``jf_rollback`` tasks marked below,
in which it can assert again in any later step.

.. list-table::
   :header-rows: 1

   * - task
     - properties
     - reach
     - reset
   * - ``jf_core_prove``
     - The first copy and the pin are released only with a pending software
       request, a rise of ``err_ack_i`` sampled after reset and after the
       assertion start, the minimum time passed, and no fatal condition
       (fatal request, alarm expiry, no-spare outcome, internal fault) or
       reload on that edge. The request and the acknowledge are checked
       against references built from the ports, with the acknowledge taken
       through the top-level synchronizer. A fatal condition at E3 holds the
       pin low at E6, and in static mode a released pin falls only three
       edges after a fatal condition or one edge after a reload. Released
       toggle phases last exactly half the period. The alarm expires exactly
       ``ALARM_TIMEOUT`` cycles after it was armed or re-armed. The copies are
       equal after a reload, and the reset request keeps its four-phase
       order.
     - unbounded, depth 8
     - first step
   * - ``jf_core_reset``
     - as ``jf_core_prove``
     - unbounded, depth 8
     - any step
   * - ``jf_rollback_hold``
     - Per pair, the request rises only with the acknowledge low and falls
       only with it high or when the pair turns permanent. A request and its handshake end
       within ``RB_TIMEOUT`` cycles and a retry window within ``RB_WINDOW``.
       Isolated pairs stay within the spare budget, ``nospare`` is high
       exactly while a pair is FAILED, and no pair leaves ISOLATED or FAILED.
       The configuration is held after reset.
     - unbounded, depth 8
     - first step
   * - ``jf_rollback_vary``
     - as ``jf_rollback_hold`` with the configuration changing on any cycle,
       the bounds taken against the value at the previous edge
     - unbounded, depth 8
     - first step
   * - ``jf_rollback_reset``
     - as ``jf_rollback_hold``
     - unbounded, depth 8
     - any step
   * - ``jf_log_queue_prove``
     - A freely chosen occurrence, of any fault or internal-fault slot on any
       cycle, leaves the occurrence queue exactly once, as a FIFO write with
       the code it was presented with or as overflow, and is never both
       queued and gone. The per-slot counts of occurrences in and out agree.
       Entries are written in timestamp order, and in rising index within one
       timestamp, so none is written twice. A queued entry drains one
       occurrence on every edge the FIFO has room. The FIFO full flag is free,
       and the timestamp counts up from a free start without a wrap.
     - unbounded, depth 4
     - first step
   * - ``jf_log_fifo_prove``
     - Every word leaves the log FIFO in the order written and unchanged,
       and the count never passes ``LOG_DEPTH``, given that the queue never
       writes a full FIFO, which ``jf_log_prove`` checks.
     - unbounded, depth 4
     - first step
   * - ``jf_log_queue_upset``, ``jf_log_fifo_upset``
     - A single upset of any bit of either copy of the queue's or the log
       FIFO's control word, or of its parity bit, on any cycle, leaves every
       output equal to that of an unupset copy of the unit. The upset is
       modelled as the flop read inverted for one cycle, which equals a real
       upset because every one of these flops reloads on every edge.
     - unbounded, depth 4
     - first step
   * - ``jf_log_overflow_prove``
     - ``LOG_OVERFLOW`` adds exactly the counted occurrences three edges
       later, saturates, and keeps an addition that meets a clear.
     - unbounded, depth 4
     - first step
   * - ``jf_log_prove``
     - The timestamp reads t - 3 in cycle t, steps by exactly one and its
       copies agree. The FIFO count steps with writes and pops.
     - unbounded, depth 4
     - first step
   * - ``jf_log_carry``
     - The timestamp steps by one across the 32-bit carry.
     - bounded, depth 10
     - none, count deposited
   * - ``jf_log_flow``
     - The whole log writes only occurrences that were presented, with their
       timestamp and code, in timestamp order.
     - bounded, depth 20
     - first step
   * - ``jf_input_prove``
     - An enabled occurrence or held level-mode fault sets status, status
       stays set until cleared and has a cause, and an occurrence is a rising
       edge of the gated level. With chain B free, the filter holds the last
       sample it took, repeats it while the chains differ and takes the other
       value when both chains have moved in opposite directions, and it
       follows a chain that shows the other chain's previous sample in every
       cycle. FAULT_SYNC is set exactly when a fault that is not ignored
       shows the same difference on two consecutive cycles, and never by a
       chain one cycle late.
     - unbounded, depth 8
     - first step
   * - ``jf_ack_sync_prove``
     - With chain B free, the held copies of a 2-bit ``jf_ack_sync`` never
       part, the level follows the late chain by the same rule as the
       filter, and the error is raised exactly by the same difference on two
       consecutive cycles, never by a chain one cycle late.
     - unbounded, depth 8
     - first step
   * - ``jf_policy_prove``
     - An interrupt fault never requests fatal, a fatal occurrence requests
       fatal unescalated, and escalation raises exactly one level.
     - unbounded, depth 4
     - first step

Each harness has a cover task that reaches its main cases, among them a
release after a reload and after a later reset, alarm expiry on an
acknowledge edge, a full toggle phase, two pairs turning permanent on one
edge with one spare, and an occurrence dropped from the queue tail. The log
result rests on the queue, FIFO and overflow proofs together, because each
assumes only what its neighbour guarantees. The whole log is checked end to
end only to depth 20.

The same properties are written as concurrent assertions in
``dv/checkers/jf_*_formal_sva.sv``, bound to their units by
``dv/checkers/jf_formal_sva_bind.sv`` and compiled into the top-level
testbench, where they run at the shipped sizes with the timers unrestricted.
Left out are the invariants that only make the proofs inductive and the
absence of parity errors, which the unit checkers assert. The ``jf_core``
checker takes ``err_ack_s`` as its input and applies the reset rule for the
previous acknowledge level itself. The log checker follows every occurrence by
per-slot counts, matches every write to the occurrence presented at its
timestamp and checks that writes come in strict order, which together give the
exactly-once result of the queue proof. Bounds that the proofs take against
held configuration are checked against the value at the previous edge. These
checkers assume no upset either, so each stops at the first internal fault
that its unit detects (a parity error, a split vote, or a copy difference
other than the self-test flip) and stays off until reset, and says so in the
test log. Each checker was seen to fail on a one-line fault put into its unit
in a copy of the design (a late alarm expiry, a late handshake timeout, a
skipped queued occurrence, an occurrence on every cycle of a high level, an
interrupt escalated to fatal).

The chain properties of ``jf_input_prove`` and ``jf_ack_sync_prove`` are
asserted by the input checker and by ``dv/checkers/jf_ack_sync_checker.sv``,
bound to ``jf_fcu``, which reads the acknowledge chains, held copies and
ACK_SYNC detector. Both take chain A's previous sample from the chain itself,
so a test that forces ``last_a_q`` while the chains differ turns them off
until the edge that judges that cycle has passed. Both were seen to fail on a
copy of the design in which a sample counted only while the chains agreed, the
input checker in ``sync_line_pulse_lag`` and ``sync_line_upset`` and the
acknowledge checker in ``sync_ack_pulse_lag``.

Fault-injection campaign
========================

``make campaign`` injects 2,000 single upsets into the default build (256
lines, 8 pairs, log depth 32) from a fixed seed and prints the outcome table
and the figures below. It runs outside CI and writes its results to
``<build>/campaign/runs/summary.txt``, which lists every miss with its site
and effect. The harness is built in the synthesis folder
(``CAMPAIGN_SYNTH``), so ``make campaign-long`` run after it on the same
sites reuses the harness and only draws new durations.

Sites and durations
-------------------

``dv/campaign/jf_sites.py`` synthesizes the design with Yosys, maps its flops
onto the ASAP7 RVT slow-corner sequential library and traces every mapped
flop back to the register bit it holds. Each mapped flop is one site,
weighted by the Liberty area of its cell (0.379 um2 for ``DFFASRHQNx1``,
0.365 um2 for ``DFFHQx4``). The log store is held in flops at this depth, so
its bits are sites like any other. Register bits that synthesis removes are
not sites. Weighting by area follows section 6-1 of the thesis "Experimental
Assessment of Fault Coverage for Fault-Tolerant High-Performance Processors".

Durations are drawn from a Weibull distribution, as section 6-2 of the same
thesis prescribes. The copy of the thesis at hand ends within section 6-2,
before its own shape and scale and before the metric formulas of its section
7-1, so the shape, the scale and the formulas below are the project's. The
shape is 0.8 and the scale one clock period (2.083 ns). A flop upset lasts
until the flop next loads, which for nearly every flop here is the next edge,
so one period is the natural scale, and a shape below 1 gives the decreasing
hazard of transient disturbances with a tail of multi-cycle upsets (about one
in six lasts three cycles or more). Every drawn duration is rounded up to
whole cycles, at least one. ``make campaign-long`` runs the same sites and
upset cycles with a scale of four periods as a sensitivity figure. Both are
set in the Makefile (``CAMPAIGN_WEIBULL`` and ``CAMPAIGN_LONG_WEIBULL``, shape,
scale and the scale's unit). An upset of n cycles inverts the bit right after
a clock edge and holds the inverted value across the next n - 1 edges, after
which the flop takes its normal next value. Each upset starts on a cycle drawn
uniformly between cycles 900 and 3,900 of the workload.

Workload
--------

The harness (``dv/campaign/jf_campaign.cpp``) runs the Verilator model with
behavioral models of the monitor, the reset controller, the eight pairs and
software, and compares every run with one golden run. Software programs the
recommended configuration: every line has a glitch filter of at least one
cycle, two escalation profiles are active, every event is enabled and the
lock is set. The 256 lines of the default build are set up as follows.

.. list-table::
   :header-rows: 1

   * - lines
     - severity
     - capture
     - filter (cycles)
   * - 0 to 15
     - fatal
     - level
     - 1 to 4
   * - 16 to 63
     - fatal
     - pulse
     - 1 to 4
   * - 64 to 127
     - interrupt (64 to 79 escalating)
     - pulse
     - 1 to 4
   * - 128 to 191
     - recoverable (128 to 135 escalating)
     - pulse, level from 184
     - 1 to 4
   * - 192 to 223
     - interrupt
     - level
     - 8
   * - 224 to 239
     - ignore
     - pulse
     - 1 to 4
   * - 240 to 255
     - recoverable
     - pulse
     - 15

A filter of 1 to 4 cycles means line ``i`` has ``1 + i mod 4``, so 52 lines
each have 1, 2, 3 and 4 cycles, 32 lines have 8 and 16 lines have 15. In all,
64 lines are fatal, 96 interrupt, 80 recoverable and 16 ignored.

.. list-table::
   :header-rows: 1

   * - cycles
     - activity
   * - 0 to 900
     - reset, policy and configuration writes
   * - 900 to 3,900
     - faults of every severity in both capture modes, ignored lines
       included, rollbacks, a pair that keeps failing until it is isolated,
       escalation, a burst that overflows the log, an alarm that expires
       while software is busy, releases, reset handshakes, interrupt
       service and log readout over APB
   * - from 100 cycles after the last upset ends
     - three bursts of 16 interrupt faults, 300 cycles apart, which write 48
       log entries, more than the log holds, so every log-store word is
       written again and read out
   * - the next 800 cycles
     - no faults, longer than any timer of the configuration
   * - last 400 cycles
     - readout of status, levels, events, ``INTFAULT``, state, pair state,
       log status, overflow count and first-fault capture

The golden run must contain every activity of this table and end with the
pin released, the alarm disarmed, the reset handshake idle, no pair in an
episode and the log empty, or the campaign stops.

Outcomes
--------

Each run is classified at the end of its window.

.. list-table::
   :header-rows: 1

   * - outcome
     - rule
   * - masked
     - no output differs from the golden run, and at the end the whole model
       state and the software state equal the golden run's
   * - reported
     - ``INTFAULT`` becomes nonzero within the window, whatever the outputs
       did before (the summary counts runs whose outputs differed first)
   * - missed, unsafe
     - a pin assertion, reset request, rollback request or isolation is
       lost, late or early, the pin is high while the golden pin is low, a
       golden log entry is lost or changed, or state still differs at the end
       with no output showing it
   * - missed, safe
     - any other miss, such as an extra reaction, an extra log entry or a
       different read value

Because the workload rewrites every log word and lets every timer run out, an
upset whose effect is still held in state at the end is a miss and never
counted as masked. Section 7-1 of the thesis names the two figures below.
Its formulas fall outside the copy at hand, so the project defines them as
follows.

.. list-table::
   :header-rows: 1

   * - figure
     - definition
   * - detection coverage
     - (masked + reported) / runs, at least 99% required
   * - undetected unsafe failure probability
     - missed unsafe / runs

``make campaign`` fails when a run crashes, runs past its 60 s watchdog or
is left unclassified, when the model holds state that the flop list misses,
when the flop list, fault list, site table, library or RTL file list is
missing, when the golden run lacks part of its workload, and when detection
coverage is below 99%.

Results
-------

Both runs used the same 2,000 sites and upset cycles on 16,346 mapped
flops, which hold 16,348 RTL register bits. Two bits are
removed by synthesis, and no flop holds more than one bit, so both reset
synchronizer chains and both copies of the log control words and of the APB
transfer state are sites of their own.

.. list-table::
   :header-rows: 1

   * - run
     - masked
     - reported
     - missed, safe
     - missed, unsafe
     - detection coverage
     - undetected unsafe
   * - ``make campaign``, scale one period
     - 427
     - 1,573
     - 0
     - 0
     - 100.00%
     - 0.00%
   * - ``make campaign-long``, scale four periods
     - 387
     - 1,613
     - 0
     - 0
     - 100.00%
     - 0.00%

No run missed. In the two runs, 30 and 31 reported runs showed a different
output before ``INTFAULT`` was set. One upset in each run hit the reset
synchronizer, the second flop of chain A, and was reported as RST_SYNC. The
36 upsets of ``u_input.last_a_q`` and the 4 of ``u_ack_sync.last_a_q`` were
masked, because the chains agreed in their cycles. A first synthesis of this release merged each second
copy of the log control words and of the transfer state into its first copy
(33 flops holding two bits). The copies were then placed in kept instances,
and the figures above are from that design.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line bugs, drawn once by
``dv/mutants/draw.sh`` with ``shuf`` over the lines of the units and given
one fault each from a fixed list of operators, half of them in control logic.
``make mutants`` runs ``dv/mutants/run.sh``, which applies each bug to a
private copy of the RTL and never to the design itself. It first builds the
unmutated design for every testbench named in the table and runs each named
test on it, and a row whose test fails there gets no verdict. A row whose text
has moved to another line keeps its row, and the runner writes the new line
number into the table when the text occurs exactly once in its file. A row
whose text is gone, or whose mutant does not build, is commented out with its
reason, and a later run of ``draw.sh`` appends a successor.

A row is killed when its test fails through the scoreboard, a unit
testbench's model, a bound checker or the cycle watchdog. A build error, a
crash or a wall-clock time-out is no kill. A mutant that cannot change any
output is proved equivalent with eqy. Each proof starts both designs from
reset and compares, besides the outputs, every register of the unit through a
wrapper in ``dv/mutants``, with a register masked only where the logic never
reads it. The proofs are unbounded (k-induction at depth 2). ``make mutants``
fails unless every row is killed, proved equivalent or waived, and at most
two rows may be waived, each with its reason in the table.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
     - test or proof
   * - killed
     - 25
     - by top-level tests on the min build (``reset_values``,
       ``lock_key``, ``escalation_leak``, ``retry_limit_1``), the log
       testbench at (16, 8) and the rollback testbench at 1 pair
   * - proved equivalent
     - 4
     - see below
   * - waived
     - 1
     - row 33, the reset value of the log FIFO's bypass word, which is
       loaded from the write word on every edge and read only while the
       bypass flag, loaded on the same edge, is set
   * - left the table
     - 4
     - row 4, whose line in ``jf_log_queue`` went when the empty tail slot
       was made to clear on every cycle (it had been proved equivalent), row
       8, whose line in ``jf_core`` went when the previous-acknowledge flags
       were made to reset to 1, and rows 1 and 29, whose lines went when the
       FIFO and the queue began to read their control words through the copy
       select. ``draw.sh`` appended rows 31 to 34 in their place.

.. list-table::
   :header-rows: 1

   * - row
     - bug
     - why no output can change
     - proof
   * - 5
     - a mismatch reload sets the toggle counter to all ones
     - the counter is cleared on the next edge while the pin is asserted, and
       both copies hold the same value, so the comparator sees no difference
     - ``core_toggle.eqy``, ``jf_core``
   * - 24
     - the tail of the queue's last parity chunk is padded with ones
     - the padding of the last 96-bit chunk holds an even number of bits on
       every build, so its parity is unchanged
     - ``queue_head_ts.eqy``, as for row 26
   * - 26
     - the head timestamp of the log queue resets to all ones
     - the head is reloaded while the queue is empty, and the timestamp
       reaches only the log FIFO, which uses it only on a write
     - ``queue_head_ts.eqy``, ``jf_log_queue`` and ``jf_log_fifo`` at 16
       faults and depth 8, joined as in ``jf_log``
   * - 27
     - an idle pair sequencer holds its handshake timer at all ones
     - the timer is read only in the handshake states, which load it, and 24
       ones have the parity of zero
     - ``pair_timer.eqy``, ``jf_rollback_pair``

Jackfish-FCU's table is run first, jf_lsc's second and jf_lbist's third,
eight mutants at a time, as part of ``.ci/run`` (see `Continuous integration`_).

Coverage
========

``make coverage`` reports each block apart, Jackfish-FCU as described here
and jf_lsc as described under `Coverage of jf_lsc`_. For each it gives the
line and branch coverage of the files of the block's file list and the hit
count of every cover point in its test plan. For Jackfish-FCU it counts the
runs of ``make test`` on the min and default builds, every top-level test that
``dv/tests/tests.list`` names for them, and the unit testbenches of
``jf_rollback`` (1 and 8 pairs) and ``jf_log`` (all three sizes, so the RAM
macro path of ``LOG_DEPTH`` 64 is counted). These testbenches are built with
``--coverage-line`` and ``--coverage-user``, so coverage needs no build or run
of its own. The max top-level build is not counted and carries no counters.
With them it elaborated no point that the counted runs lack, hit no point that
they miss and gave the same figures, while its compile time doubled.
``COVERAGE_CONFIGS="min default max"`` counts it again. The target fails when
any counted run did not pass, a known failure included, or left no coverage
file, when a figure is below 90%, when a cover point was never hit, and when
an exclusion no longer matches a point or its point was hit.

``dv/coverage/report.sh`` merges the data with ``verilator_coverage`` and
takes the figures from its summary. Verilator's line points are statement
blocks and case items, and its branch points are the two arms of every ``if``
and ``?:``. A point is counted once however many builds and parameter
variants elaborate it, and it is hit when any run hits it. The points that no
run hit are printed with their file and line, and
``build/coverage/annotate`` holds the annotated sources.

Two settings keep the counts true to the design:

* Counting starts at the first clock edge, which falls inside the first
  reset (``dv/coverage/jf_cover_start.sv``). Before it, combinational blocks
  evaluate the random power-up state and would mark unreachable branches as
  hit.
* Block splitting is off (``-fno-split``). Verilator otherwise moves the
  counter of a split combinational block into a piece that runs once at
  start-up, and the block reads as never hit.

Exclusions are listed in ``dv/coverage/exclusions.list``, one point a line
with its reason. A point is named by its file, its kind and a piece of its
source line, so the list survives edits that move lines.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/checkers/jf_cover_points.sv``, bound to ``jf_fcu``. They read unit ports
and top-level wires. The minimum assertion time and the pair handshake and
window counts are counted in the checker from the assertion start and the
pair state codes. Hit counts are read from the coverage data, because
``get_coverage()`` returns 0 in Verilator.

.. list-table::
   :header-rows: 1

   * - cover point
     - case
   * - ``cp_status_clear_set``
     - status clear on the edge that sets the bit again
   * - ``cp_alarm_ack_expiry``, ``cp_alarm_ack_interrupt``
     - alarm acknowledge on the expiry edge, and on the edge an interrupt
       occurrence is presented
   * - ``cp_release_fatal_request``, ``cp_release_level_fatal``,
       ``cp_release_alarm_expiry``, ``cp_release_nospare``,
       ``cp_release_internal``
     - a release that is due, or a release request written while every other
       release condition holds, on an edge where a new fatal request, a held
       level-mode fatal fault, alarm expiry, a FAILED pair or a live internal
       fault is presented
   * - ``cp_release_request_fatal_set``, ``cp_release_request_released``
     - release request written on an edge that sets the fatal state, and while
       released
   * - ``cp_reload_release``
     - mismatch reload on the edge a pending release is due
   * - ``cp_locked_write``, ``cp_key_interrupted``
     - write to a lock-covered register while locked, and any write but the
       second key after the first, while locked
   * - ``cp_event_clear_set``, ``cp_intfault_clear_live``
     - ``EVENTS`` clear of a bit set on the same edge, ``INTFAULT`` clear of a
       live detector
   * - ``cp_log_drain_pop_arrival``
     - drain, pop and a new vector on one edge
   * - ``cp_fifo_full_queue_full``
     - vector arriving while the queue and the FIFO are full
   * - ``cp_overflow_clear_add``
     - ``LOG_OVERFLOW`` clear on the edge an addition lands
   * - ``cp_first_fault_clear_capture``, ``cp_first_fault_tie``
     - ``FF_INFO`` clear meeting a new occurrence, and a capture among two or
       more occurrences of one cycle
   * - ``cp_recurrence_in_rollback``
     - recoverable occurrence during the pair's own handshake
   * - ``cp_complete_at_timeout``
     - handshake completion on its timeout edge
   * - ``cp_occurrence_at_window_end``
     - recoverable occurrence on the last edge of the retry window
   * - ``cp_two_pairs_permanent``
     - two pairs turning permanent on one edge
   * - ``cp_ignore_at_classification``
     - policy write to ignore at E2 of an occurrence
   * - ``cp_pair_active`` to ``cp_pair_failed``
     - each of the seven pair states in some pair
   * - ``cp_global_normal`` to ``cp_global_safe_failure``
     - each of the five global states
   * - ``cp_interrupt``, ``cp_recoverable``, ``cp_recoverable_escalated``,
       ``cp_fatal``, ``cp_fatal_escalated``
     - every classified severity, with and without escalation (an escalated
       code is never interrupt)

A held level-mode fatal fault cancels every release request, so its cover
point counts a request written while the fault is held.

Gate level
==========

``make gl-test`` and ``make gl-reset`` run outside CI on the netlist that
``make pnr-fcu`` synthesizes for its build (32 lines, 8 pairs, log depth 32), and
fail when the netlist or a cell model is missing. ``make gl-test`` flattens
the netlist onto the cell functions of the platform's ASAP7 Liberty files
with Yosys and runs ``fatal_latency_l0`` in the top-level testbench, with the
testbench's parameters set to the netlist's and no bound checker, because the
checkers read RTL names. The parity and core upset tests deposit into RTL
flop names and are left out of the gate-level build. ``make gl-reset`` runs
the netlist in Icarus with the platform's Verilog cell models, every flop
starting from X, holds reset for 8 cycles with every input idle, and checks
that ``err_out_n_o``, ``irq_o``, ``rst_req_o``, ``rb_req_o``,
``pair_isolate_o``, ``pready`` and ``pslverr`` are known in reset and on each
of the 64 cycles after it, with the pin asserted.

Layout check
============

``syn/pnr_check.tcl`` reads the routed design with its extracted
parasitics and fails on an unrouted net, a router violation, a missing
report, an input without a delay, an unconstrained endpoint, or negative
setup or hold slack at either corner. Until this release it took the first
path that the timer returned for each corner and check instead of the worst,
so the min build's figures first given for release 1.1 (+1,215.7 ps setup
at WC and +57.6 ps hold at BC) were not the worst paths. Rerun on the same
routed design, the corrected check gave +539.1 ps setup at WC and +29.9 ps
hold at BC.

The min build (16 lines, 1 pair, log depth 8) was laid out from the same
configuration and constraints on an 8-core machine in 52 minutes, while
simulations and the synthesis of jf_lsc ran beside it. The check passes with
every net routed, 0 router violations, +226.5 ps worst setup slack at WC
(+1,103.4 ps at BC) and +28.8 ps worst hold slack at BC (+67.1 ps at WC).
The layout holds 27,136 cells without fill, 3,422 um2 at 42% utilization. On
its synthesized netlist ``make gl-test`` measured 6 cycles at each of the four
measurements of ``fatal_latency_l0``, and ``make gl-reset`` found every
control output known.

Continuous integration
======================

``.ci/run`` runs ``make ci``, which is lint, elab, test, coverage, formal
and mutants, for the three blocks. On a clean clone with 8 cores and an empty
``HOME`` it took 1,623 s, while no other job ran. 645 results passed, none
failed, and no known failure is listed. Coverage was met for all three
blocks, 39 of 39 proofs of Jackfish-FCU and jf_lsc and 5 of 5 of jf_lbist
passed, and every live mutant row was killed, proved equivalent or waived:
30 of Jackfish-FCU's (one waived), and 45 of jf_lsc's and 37 of jf_lbist's
(none waived). Each mutant's copy and objects are removed once its result is
written, so the run holds about 5 GB of build output at its end.

Measured results
================

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - make target and test
   * - fatal fault to pin, filter 0
     - 6 cycles
     - 6, on every build, under full load
     - ``make test``, ``fatal_latency_l0``
   * - fatal fault to pin, filter 15
     - 21 cycles
     - 21, on every build, under full load
     - ``make test``, ``fatal_latency_l15``
   * - alarm timeout deviation
     - 0 cycles
     - 0 at 1 and at 0xFFFFFF
     - ``make test``, ``timers_min``, ``timers_max``
   * - toggle period deviation
     - 0 cycles
     - 0 at 2 and at 0xFFFFFE
     - ``make test``, ``timers_min``, ``timers_max``
   * - occurrences logged or counted
     - every one
     - every one, with the cycle it was synchronized on
     - ``make test``, ``log_*`` and the audit in every test
   * - masked or reported upsets
     - at least 99% of 2,000
     - 100.00%, and 0.00% undetected unsafe. 100.00% and 0.00% with a
       scale of four periods
     - ``make campaign``, ``make campaign-long``
   * - RTL line coverage
     - at least 90%
     - 100.0% (141 of 141 points, one more excluded)
     - ``make coverage``
   * - RTL branch coverage
     - at least 90%
     - 100.0% (206 of 206 points)
     - ``make coverage``
   * - test plan cover points
     - every one hit
     - 42 of 42
     - ``make coverage``

The coverage figures come from all 185 counted runs, the top-level runs on
the min and default builds and the five runs of the log and rollback unit
testbenches.

Lockstep comparator
===================

jf_lsc is verified at its own top level against one transaction-level
reference model, written from its interface specification alone, with a
testbench of its own for the bus unit, assertion checkers bound to the bus
unit, the recovery controller and the safe state, an end-to-end level with the real
Jackfish-FCU, and a check of its C register header. Its tests run in
``make test`` on the min, default and max builds of the specification.

Testbench
---------

``dv/lsc/tb/jf_lsc_tb_top.sv`` and the end-to-end top both include
``dv/lsc/tb/jf_lsc_env.svh``, which instantiates ``jf_lsc`` with these models:

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - core (two copies)
     - a deterministic interpreter of a small instruction set (ALU
       operations, loads, stores, device reads and writes, branches and an
       interrupt from the other inputs) that meets the core contract, with a
       retire distance of ``RETIRE_DIST``. A fault can be injected into one
       copy at a chosen cycle: a register bit, an output bit or a retire
       field, once or recurring.
   * - system
     - memory with random latency and random backpressure, in-order read and
       write responses, optional error responses, and a device region whose
       reads pop a FIFO and flag any second pop of an entry or a repeated
       write
   * - APB host
     - software, as for Jackfish-FCU
   * - rollback partner
     - a behavioral Jackfish-FCU handshake on ``rb_req_i`` and
       ``pair_isolate_i``, through a random number of cycles

The reference model (``dv/lsc/tb/jf_lsc_ref_pkg.sv``) follows every edge and
predicts every check edge, freeze, ``mismatch_o`` edge, DRAIN length, restore
beat, committed retire, ``rb_ack_o`` edge and register value. A checker on the
system port fails on any write or device read that reaches it before its
request was checked clean and its retire committed, or twice. Every program
test ends with the pair's registers and memory compared with a run of the
interpreter alone. Tests that flip a safe-state code word, the PC's code word,
the state parity bit or a store queue parity bit (the flops of the
specification's test access table) tell the model, which predicts every
correction, ``ECC_CORRECTED`` count and event, scrub write-back and its
cancellation, and the fatal cause with its exact edge. The ``+BREAK=`` option makes one prediction wrong on
purpose, and every test was seen to fail under at least one setting.

The model also follows the request buffer, the store queue and the system
port register edge by edge, from the rules of the specification's bus path:
the buffer head and the queue head are judged on the state before the edge, a
read that can leave takes a free port first, and a write passed over once
takes the next free edge while reads wait. It predicts ``m_req_ready_o`` on
every cycle and which request, if any, is placed on the system port at every
edge, and a test fails on the first difference. Tests that deposit a wrong
value into a bus control flop turn this prediction off until the next reset,
because the specification does not say what the port does before FAILED.
The commit checks above stay on. ``+BREAK=bus`` predicts the older rule, in
which a read always goes first, and ``program_fault_free``,
``store_full_same_word`` and ``write_wait_reads`` fail under it.

Tests that deposit into a checked flop group (the test access table of the
specification) tell the model, which predicts the fatal cause, its
``STATUS`` bit, the ``fatal_o`` edge and FAILED. An entry of the request
buffer is judged on the edge the model has it leave the buffer, or wait for
nothing but its parity. The model also predicts what the specification lets
such an upset do before FAILED: a request lost by the port register, an APB
response with an error, a late read or a write that takes no effect, and a
correction added to the owed count. It leaves unchecked only what the
specification leaves open: the restore beats built from an upset safe-state
control, ``CYCLE_HI`` after an upset of a read's word select, and after an
upset of the self-test sequencer ``SELFTEST.BUSY`` from the upset on and the
rest of ``SELFTEST`` and the ``SELFTEST_DONE`` event from ``t + 2``.

The bus unit's own testbench (``dv/lsc/unit/bus/jf_lsc_bus_tb.sv``) drives
the unit's ports with random traffic, backpressure, in-order checks and
releases and stops at random times, against a cycle model of the unit
written by its designer.

The end-to-end level (``dv/lsc/e2e``) connects ``jf_lsc`` (default build,
800 MHz) with the real ``jf_fcu`` (16 lines and one pair, or two pairs where
a spare is needed) on a clock 0.1 to 0.4% off 5/3 of the pair's, with a
random phase. ``mismatch_o`` drives a recoverable pulse-mode line for pair 0
and ``fatal_o`` a fatal line. A small model of Jackfish-FCU written from its
specification checks ``rb_req_o``, ``pair_isolate_o`` and ``err_out_n_o`` on
every FCU edge. jf_lsc's checkers (``dv/lsc/checkers/checkers.f``) are bound
at this level too.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``startup_boot_pc``, ``registers``, ``register_rules``
     - start-up from ``BOOT_PC``, reset values, access rules and ``pslverr``
   * - ``selftest_pass``, ``selftest_fail``, ``selftest_while_running``
     - the 33 patterns, a failing flag forced through ``u_cmp.group_q``, and
       a start refused outside STOPPED
   * - ``program_fault_free``, ``program_backpressure``,
       ``program_interrupts``
     - random programs under random latency and backpressure
   * - ``detection``
     - single-cycle output faults checked on edge ``t + LAG + 2`` and
       ``mismatch_o`` on ``t + LAG + 3``
   * - ``recovery_register``, ``recovery_output``, ``recovery_retire``,
       ``recovery_recurring``
     - single faults in one copy at random cycles, recovered by rollbacks,
       ending with the fault-free registers and memory
   * - ``rollback_requests``, ``rollback_device_read``,
       ``device_read_stop_sweep``, ``replay_interrupt``
     - rollbacks requested for other faults, and device reads across a stop
       with one pop each
   * - ``restore_time``
     - the restore time formula, exact, with an idle and a busy bus
   * - ``isolate``, ``isolate_during_restore``
     - isolation in every state, including RESTORE
   * - ``mismatch_on_rb_req_edge``, ``scrub_commit_race``,
       ``store_full_same_word``, ``syndrome_clear_capture``
     - the collisions of the specification, with every system port accept
       edge of the full queue predicted, a write passed over by a read
       included
   * - ``write_wait_reads``
     - a write followed by 48 reads of normal memory, at read latencies of 1
       to 3 cycles, 0 to 3 other instructions between them and random
       backpressure: from its release the write takes the first free port
       edge, or the next one when a read takes the first, and a pass where a
       read took it must occur. It runs at ``MAX_READS`` 1, 4 and 8 on the
       three builds
   * - ``queue_control_fatal``, ``request_parity_fatal``,
       ``port_parity_fatal``, ``read_parity_fatal``,
       ``config_parity_fatal``, ``restore_parity_fatal``,
       ``control_parity_fatal``, ``control_flop_fatal``
     - one bit of each listed flop of the group inverted in STOPPED, and the
       group's parity bit under random traffic: the cause, its ``STATUS``
       bit, ``IRQ_STATUS.FATAL``, the ``fatal_o`` edge and FAILED on the
       specification's edge, with ``rb_req_i`` and a start ignored after. A
       device read waiting at the buffer head with a flipped entry fails the
       pair without reaching the device, and a restore beat with a flipped
       parity fails the pair at the start, middle and end of a restore
   * - ``safe_control_fatal``
     - each flop of the safe state's control and its copy inverted in
       STOPPED, four of them in RUN with the scrub on, the restore step at
       the start, middle and end of a rollback's restore, and the beat's PC
       flag: ``RESTORE_PARITY`` on the specification's edge, no restart and
       no ``rb_ack_o``, and the correction an upset of the owed count adds
       counted on ``t + 2``
   * - ``freeze_copy_fatal``
     - the freeze flag's copy inverted in STOPPED and in RUN, and the flag or
       its copy inverted just after a mismatch is checked on X:
       ``CONTROL_PARITY`` on ``X + 2``, ``mismatch_o`` on ``X + 1`` as usual,
       and no count, capture or ``MISMATCH`` event
   * - ``write_error_fatal``, ``flags_behind_fatal``
     - the write response error flag and the group flags behind the check,
       each with its copy: the cause on ``t + 2``, and for the error flag
       ``BUS_ERROR`` never set
   * - ``selftest_control_fatal``
     - the self-test sequencer and its copy, idle and in the middle of a
       self-test: ``CONFIG_PARITY`` on ``t + 2`` with no ``SELFTEST_DONE``
       event before it
   * - ``apb_flop_fatal``
     - the transfer flops in a read's wait cycle, the response flops in its
       response cycle, the write flops between S and W, and each group with
       no transfer: an error response with ``prdata`` 0 on time, a read one
       or two cycles late with its data when the transfer state is upset, a
       write that takes no effect, a lone ``pready`` with an error, and
       ``CONFIG_PARITY`` on ``t + 2``
   * - ``command_flop_fatal``
     - each ``CTRL`` and ``SELFTEST`` command flop, start pulse and copy
       inverted in STOPPED, the self-test ones also after a finished
       self-test: the state still STOPPED and ``SELFTEST`` unchanged at
       ``[t + 1]``, and ``CONFIG_PARITY`` on ``t + 2``
   * - ``port_upset_accepted``
     - a write, a normal read and a device read held on the system port,
       with the port register's address, data or parity inverted in the
       cycle the system becomes ready: no request on the port, the write
       never in memory, the device never read, later writes issued in order
       and ``PORT_PARITY`` on ``t + 2``. The valid bit set on an empty
       register repeats nothing
   * - ``control_outputs_fatal``
     - the recovery controller's ``mismatch_o``, ``rb_ack_o`` and ``fatal_o``
       flops and one recorded cause inverted in STOPPED and in RUN: the
       output inverted in the cycle after the upset, ``fatal_o`` kept high,
       the cause bit read back from ``[t + 1]``, no event, and
       ``CONTROL_PARITY`` on ``t + 2``
   * - ``request_read_held``
     - a normal read waiting at the buffer head behind a read the system
       holds, with one bit of its entry inverted: ``REQUEST_PARITY`` on the
       edge after it leaves, ``PORT_PARITY`` one edge later, and the read
       never reaches the system
   * - ``compare_covered_upsets``
     - the parity of ``m_in_o``, the valid, fire and parity bits of every
       delay stage and the compare path's valid bits and their copies, each
       inverted once in RUN under random traffic: a mismatch checked on the
       specification's edge, with the check before it not committed for the
       check register's valid bit, then a rollback by the behavioral FCU and
       the program's end as on the interpreter
   * - ``reset_sync_chains``
     - each flop of each reset chain held low for 1, 2 and 5 cycles under
       random traffic and during a rollback: one cycle changes nothing and
       the program ends as on the interpreter, two or more raise
       ``RESET_SYNC`` on the specification's edge, and the block is never
       reset
   * - ``reset_sync_release``, ``reset_pulse``
     - chain b released 0 to 3 edges after chain a, with edge 0 on time and
       ``RESET_SYNC`` from two edges apart, and ``rst_n`` pulses of one
       cycle and of a fifth of a cycle in mid-traffic, each resetting the
       block
   * - ``sync_rb_pulse_late``
     - a one-cycle pulse on ``rb_req_i`` in RUN under random traffic, once
       with both chains of ``u_ctrl.u_fcu_sync`` together and once with
       chain b's first flop deposited one edge behind chain a's. The pulse is
       seen for one edge, on ``e0 + 3`` or ``e0 + 4``, and the pair stays
       FROZEN without ``mismatch_o``, ``SYNC_ERROR`` or ``fatal_o`` until a
       full request rolls it back and the program ends as on the interpreter
   * - ``sync_isolate_pulse_late``
     - the same two pulses on ``pair_isolate_i``, which isolate the pair on
       ``e0 + 3`` or ``e0 + 4`` for good, with the ``ISOLATED`` event and no
       ``SYNC_ERROR`` or ``fatal_o``
   * - ``sync_handshake_late``
     - four rollback handshakes under random traffic whose rise and fall
       each reach chain b one edge late. FROZEN follows on ``e0 + 4``,
       ``rb_ack_o`` rises ``D + SW + 4`` edges later and RUN returns on
       ``f0 + 4``, with no ``SYNC_ERROR``
   * - ``sync_chains_apart``
     - each chain flop of both synchronizer bits held against the other
       chain for 1, 2 and 5 cycles and each held copy for one, with the
       port low in RUN and ``rb_req_i`` high in ACKED. Two cycles or more
       set ``SYNC_ERROR`` and ``irq_o`` on the specification's edge, one
       cycle sets nothing, and no state changes
   * - ``isolate_states``
     - isolation from every state, and ``rb_req_i`` ignored in STOPPED and
       ISOLATED
   * - ``ecc_scrub_correct``, ``ecc_restore_correct``, ``ecc_pc_correct``,
       ``ecc_scrub_cancel``
     - single-bit flips corrected by the scrub, a restore read and the PC's
       own decode, counted, and a scrub write-back cancelled by a commit to
       the same word and to another word on the next edge
   * - ``ecc_every_bit``
     - each of the 39 code bits of one safe-state word flipped alone, found
       by the scrub on its predicted edge and corrected, with no fatal cause
   * - ``ecc_scrub_fatal``, ``ecc_restore_fatal``, ``ecc_pc_fatal``,
       ``queue_parity_fatal``, ``state_parity_fatal``,
       ``replay_address_fatal``, ``fatal_while_isolated``
     - every fatal cause at its exact edge: two-bit flips, a store queue
       parity error in RUN, DRAIN and ISOLATED with the write kept off the
       port, a state parity error in every state, a device read after a
       restart at another address, and a cause while ISOLATED that is
       recorded but changes no state
   * - ``throughput_writes``, ``throughput_reads``
     - write, read and alternating rates with the system always ready and
       under random backpressure, each against a target derived from the
       parameters
   * - ``reset_alone``, ``reset_mid_traffic``, ``reset_first_cycle``,
       ``fcu_reset_alone``
     - each reset alone, in mid-traffic and with an access in the first
       cycle after it
   * - ``e2e_transient``, ``e2e_recurring``, ``e2e_no_spare``,
       ``e2e_fcu_reset``
     - one rollback for a transient fault, every retry to isolation, the
       no-spare outcome at the error-out pin, and the FCU's reset alone
       during a rollback handshake

Mutants of jf_lsc
-----------------

``dv/mutants/lsc_mutants.tsv`` holds jf_lsc's own deliberate bugs, drawn
with the same script and committed before any run. The first 30 rows, 15 in
control logic and 15 in data, were drawn with the first version, rows 31 to
42 were appended for the write wait and the protection logic, and rows 43 to
48 for the copies and checks of the last flop groups. Rows 12, 28 and 31
left the table because their lines are gone, so 45 rows are live. Rows whose
statement a later change replaced were pointed at the statement that now
does the same job, with the same change. ``make mutants`` runs them after
Jackfish-FCU's table. 41 are killed by their tests (the jf_lsc top-level
tests or the bus unit testbench). Four reset values that no logic reads
before it loads them are proved equivalent with eqy from reset at the
smallest sizes, with k-induction of depth 2: rows 27 and 41 by
``lsc_cmp.eqy``, and rows 38 and 39 by ``lsc_reqbuf_entry.eqy``, which
compares the request buffer's entries only while they are valid and feeds
the buffer a pop only with a valid head (the bus checker asserts this in the
tests and the bus proofs). Row 13, proved equivalent before, is killed now,
because the safe state's inverted control copy sees the changed reset value
on the first edge, and rows 35 and 42, waived before, are killed for the same
reason by their copies. None is waived.

Coverage of jf_lsc
------------------

``make coverage`` reports jf_lsc apart from Jackfish-FCU, from the jf_lsc
top-level runs on the min and default builds and the bus unit testbench's
three runs, over every file of ``rtl/jf_lsc.f`` (the leaves shared with
Jackfish-FCU count in both blocks). Each block needs 90% of its lines and
branches and every one of its cover points. jf_lsc's cover points are in
``dv/lsc/checkers/jf_lsc_cover_points.sv``: every state entered, every
transition of the specification, every fatal cause recorded, the replay
answering a device read, the zero hold, a scrub write-back cancelled both
ways, a full queue with and without a write waiting, a same-word hold, with a
full queue too, a write passed over by a read, a stray system response and a
syndrome clear on a capture edge. Every fatal cause is reached by the tests
that deposit into its group, so a known failure among them leaves its runs
uncounted and can leave a cause's point unhit. A run listed as a known
failure is named in the report and left out of the counts. Two points are
excluded in ``dv/coverage/lsc_exclusions.list``, each with its reason, and the
report and annotated sources go to ``build/lsc_coverage``. In the last run
jf_lsc reached 99.3% of its lines (145 of 146) and 97.9% of its branches (232
of 237) over all 137 of its runs, with 53 of 53 cover points. The end-to-end level is not counted, because the
points the counted runs miss need upsets or a wrap of the cycle counter, which
its tests do not drive. The max build is not counted either: with counters it
added no point and took a third longer to build.

Proofs of jf_lsc
----------------

``make formal`` runs these SymbiYosys tasks for jf_lsc. Each property is
written once, in a checker under ``dv/lsc/checkers`` that the jf_lsc
testbench binds in Verilator and the formal harness reads, and the harness
holds the assumptions, each naming the rule of the specification it stands
for.

.. list-table::
   :header-rows: 1

   * - task
     - sizes
     - what is proved
   * - ``jf_lsc_bus.sby`` ``prove1``, ``prove2``, ``reset1``, ``reset2``
     - ``STORE_DEPTH`` 4, ``LAG`` 1, ``MAX_READS`` 1 and 2
     - writes reach the system port in order, exactly once, never skipped
       and only after their check and release, tracked by tag from the
       unit's own check and commit inputs. Device reads issue only after
       their check, behind every older write, alone and once. Unbounded by
       k-induction of depth 3, with reset in the first step or at any step
   * - ``jf_lsc_bus.sby`` ``bmc``, ``cover``
     - as above, ``MAX_READS`` 2
     - the port properties without the induction invariants to depth 16,
       and a full queue, a released write issued, a drop by a stop, a device
       read issued and one answered from the replay, reached within 24 steps
   * - ``jf_lsc_ckpt.sby`` ``code``, ``cover``
     - one word
     - the safe state's encoder and decoder equal the checker's own code
       functions for every word
   * - ``jf_lsc_ctrl.sby`` ``prove``, ``reset``, ``upset``
     - ``STATE_WORDS`` 16, the comparator, bus unit and register file free
     - the safe state and its PC change only by the commit of a clean check
       or the start-up pass, a scrub write-back only writes back the value
       it read, FAILED is left only by reset and ISOLATED only by reset or a
       state parity error, the transition table and outputs, and the restore
       time of exactly ``D + SW + 3`` from FROZEN and ``D + SW + 4`` from
       RUN. Unbounded by k-induction of depth 4, with reset in the first
       step, at any step, and with the state parity bit free on every cycle
   * - ``jf_lsc_ctrl.sby`` ``bound``, ``reach``, ``cover``
     - as above
     - with ``rb_req_i`` held until ``rb_ack_o``, no isolation, no fatal cause
       and the bus idle within 4 cycles of DRAIN, ACKED follows within
       ``4 + SW + 3`` cycles from FROZEN (one more from RUN), by k-induction
       of depth 4, and it is reached with the longest drain, every state is
       reached and a scrub write-back is cancelled, within 50 steps

The proofs of the recovery controller replace the safe state's encoders
and decoders by the checker's code functions, which the ``code`` task proves
equal. The end-to-end level does not bind the checkers.

Synthesis and layout of jf_lsc
------------------------------

``make synth-lsc`` and ``make pnr-lsc`` take jf_lsc's default build
through the same ASAP7 flow as Jackfish-FCU, with its own configuration
(``syn/lsc/config.mk``) and constraints (``syn/lsc/constraints.sdc``) at
800 MHz. The cores, the system bus and the APB host sit on jf_lsc's clock
tree, so their port delays are given from the clock at one of jf_lsc's flops
(``-reference_pin``). ``rb_req_i``, ``pair_isolate_i`` and ``rst_n`` are
asynchronous and carry no hold check. The synthesis check also requires the
two compare input registers, M's delayed copy and C's, to survive with equal
flop counts. The first layout attempt timed every port from the clock pin,
and clock tree synthesis stopped when hold repair reached its buffer limit
on the direct paths from the core inputs to their flops.

.. list-table::
   :header-rows: 1

   * - figure
     - ``make synth-lsc``
     - ``make pnr-lsc``
   * - worst setup slack, WC
     - +90.4 ps (ideal clock)
     - +32.1 ps
   * - worst hold slack, BC
     - +15.0 ps (ideal clock)
     - +8.9 ps (+4.8 ps at WC)
   * - cells
     - 24,600, with 4,724 flops
     - 29,131 without fill, with 1,671 repair buffers
   * - area
     - 3,700 um2
     - 4,021 um2, 44% utilization
   * - routing
     -
     - every net routed, 0 router violations

Both ran on the final RTL, with the late-chain rule in the synchronizer of
``rb_req_i`` and ``pair_isolate_i``. The layout took 46 minutes on 8 threads,
with detailed routing at 10.4 GB peak, while the test suites and the upset
campaigns ran beside it.

Upset campaign of jf_lsc
------------------------

``make campaign-lsc`` injects 2,000 single upsets into the flops of jf_lsc's
default build while the testbench core pair runs a program, and compares
every run with a fault-free run of the same program. It runs outside CI and
writes ``<build>/campaign-lsc/summary.txt``, which holds the figures, the
outcome table, the outcomes per unit and every miss with its site, upset edge,
duration and effect. Before anything runs, the RTL and the testbench are
copied into the build folder, and ``source.txt`` there records the commit and
the ``git diff --stat`` of the files that ran.

Sites are found as for Jackfish-FCU. ``dv/campaign/jf_sites.py`` synthesizes
jf_lsc with Yosys, maps its flops onto the ASAP7 RVT slow-corner sequential
library and weights each mapped flop by the Liberty area of its cell. FSM
recoding is turned off (``-nofsm``) so that every mapped flop holds a bit of
an RTL register. The safe-state copy is held in flops at this size, so its
words are sites like any other. Flops that synthesis merges are one site, and
an upset there inverts every register bit that the flop holds.

Durations are drawn from a Weibull distribution with shape 0.8 and a scale
of one 800 MHz period (1.25 ns), rounded up to whole cycles, at least one,
from seed 20240611. These are the values the project fixed for Jackfish-FCU,
with the scale taken as one period of jf_lsc's own clock. An upset of n
cycles inverts its bit right after a clock edge and holds the inverted value
across the next n - 1 edges. Its edge is drawn uniformly over the program
window of the fault-free run, from the edge on which software sets
``CTRL.RUN`` to the last edge before the pair sits idle at its halt, so the
start-up restore is inside the window.

Workload
~~~~~~~~

``dv/campaign/jf_lsc_campaign_top.sv`` includes the testbench's
``jf_lsc_env.svh``, so jf_lsc meets the same two behavioral cores and system
memory as in ``make test``. ``dv/campaign/jf_lsc_campaign.cpp`` clocks the
Verilator model and inverts flops by name through its symbol table. The
program is the testbench's random program of 1,000 instructions with loops,
loads and stores to memory (byte stores included), device reads of the FIFO
and counter regions (6% of instructions) and device writes (5%). The system
is ready on 85% of cycles and answers reads after 1 to 6 cycles. Software
sets both device regions, ``BOOT_PC``, every interrupt enable, ``CTRL.RUN``
and ``SCRUB_EN``. The other inputs (``in_i``) are held at zero, so the
program takes no interrupt.

The harness answers ``mismatch_o`` with a reduced model of Jackfish-FCU's
rollback sequencer for one pair on a recoverable line.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - ``mismatch_o`` and ``rb_ack_o`` seen after
     - 3 edges
   * - retry limit
     - 3 rollbacks
   * - retry window after a completed handshake
     - 1,024 edges
   * - handshake timeout
     - 4,096 edges

A rise of ``mismatch_o`` starts a rollback, which raises ``rb_req_i`` until
``rb_ack_o`` is seen and then lowers it. A rise during the handshake or
within the window after it starts the next attempt, and a rise after the
third attempt, or a handshake timeout, raises ``pair_isolate_i`` for good.
``fatal_o`` gets no answer.

A run ends when both cores have sat at the halt with an empty pipeline, no
system access outstanding and the sequencer idle for 64 edges, when the pair
is failed or isolated, or at an edge limit of four times the fault-free end
plus 20,000 edges. A run that ends at the halt then gets one more rollback, so
the safe state is written into both cores before they are read. The record
of a run holds:

- the system port trace, every accepted request with its edge
- the state words and PC of both cores
- the system memory, the device write log and the device read counts
- a readout over APB of ``CTRL``, ``STATUS``, ``BOOT_PC``, both device
  regions, ``SYNDROME``, ``MISMATCH_CYCLE``, ``MISMATCH_COUNT``,
  ``ECC_CORRECTED``, ``BUS_ERROR``, ``SELFTEST``, ``IRQ_ENABLE``,
  ``IRQ_STATUS`` and ``CYCLE``, the last as its distance from the edge of the
  read

Outcomes
~~~~~~~~

A run is reported when ``mismatch_o``, ``fatal_o`` or ``irq_o`` rises after
start-up. Every interrupt event is enabled, and none occurs in the
fault-free run, so ``irq_o`` carries the internal faults that do not end in
FAILED, such as a corrected ECC error or a synchronizer disagreement.

.. list-table::
   :header-rows: 1

   * - outcome
     - rule
   * - masked
     - nothing reported, and the port trace (requests in order, without
       their edges), the core state words, the memory, the device log and
       the register readout equal the fault-free run's. A masked run whose
       accesses moved in time is counted on its own line
   * - reported, recovered
     - reported, and the writes, the device reads, the memory, the device
       log and the core state words equal the fault-free run's. Normal reads
       can repeat after a rollback, and the status registers count the report
   * - reported, failed or isolated
     - reported, and the pair ended in FAILED or ISOLATED
   * - missed, unsafe
     - nothing reported, and a write, a device read, a memory word, a device
       log entry, a core state word or a configuration register (``CTRL``,
       ``BOOT_PC``, the device regions, ``IRQ_ENABLE``) differs, or the run
       reaches its edge limit
   * - missed, safe
     - nothing reported, and only normal reads or the status and counter
       registers differ

The summary also counts reported runs in which a write or device read
differed from the fault-free run before the report, and lists, with its
site, upset edge, duration and effect, every run in which a write or device
read that the fault-free run did not make at that place in order reached the
system before ``fatal_o`` rose. Detection coverage is
(masked + reported) / injected, at least 99% required, and the probability
of undetected unsafe failure is missed unsafe / injected. The values and
formulas are the project's own, because the copy at hand of the thesis
"Experimental Assessment of Fault Coverage for Fault-Tolerant
High-Performance Processors" ends within section 6-2, before its own.

``make campaign-lsc`` fails when a run crashes, exits with an error, passes
its 120 s wall-clock watchdog or leaves an incomplete record, when the
fault-free run does not end clean, when a mapped flop holds no RTL register
bit or the model lacks one, and when detection coverage is below 99%.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - outcome
     - runs
     - share
   * - masked
     - 441
     - 22.05%
   * - reported, recovered
     - 1,014
     - 50.70%
   * - reported, failed
     - 545
     - 27.25%
   * - missed, safe
     - 0
     - 0%
   * - missed, unsafe
     - 0
     - 0%

The fault-free run executes from edge 18 to edge 1,939 with 239 writes, 147
normal reads and 61 device reads at the system port. The 4,724 sites weigh
1,767.5 um2, and 681 of the upsets (34%) hit the safe-state words. No masked
run moved an access in time, and no run ended isolated.

.. list-table::
   :header-rows: 1

   * - figure
     - required
     - measured
     - make target
   * - detection coverage
     - at least 99% of 2,000
     - 100.00%
     - ``make campaign-lsc``
   * - probability of undetected unsafe failure
     -
     - 0.00%
     - ``make campaign-lsc``

No run let a write or device read that the fault-free run did not make reach
the system before ``fatal_o`` rose, and no reported run had such an access
before its report. The 14 upsets of the system port register all ended in
FAILED, with the register's request held from the system by its parity
check.

Logic BIST controller
=====================

jf_lbist is verified at its own top level against one transaction-level
reference model, written with the top-level tests from its interface
specification and its port list alone, and end to end with the real
Jackfish-FCU. Its tests run in ``make test`` on the min (8 chains, 6, 8),
default (32, 10, 20) and max (64, 12, 24) builds of the specification, and
their results are named ``lbist_<test>``. Known failures of jf_lbist are
listed in ``dv/lbist/known_failures.list``, which is empty.

Testbench
---------

``dv/lbist/tb/jf_lbist_tb_top.sv`` instantiates ``jf_lbist`` with these
models:

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - CUT (``jf_lbist_cut.sv``)
     - ``NUM_CHAINS`` chains of a length set by the test, a scan multiplexer
       on every flop, a fixed pseudo-random next-state network of three-input
       gates between the flops, X-source flops, flops with synchronous and
       with asynchronous reset, functional outputs behind the clamp, and one
       stuck-at fault at a time on any net
   * - system (``jf_lbist_system.svh``)
     - answers ``test_req_o`` after a random delay, never, or drops
       ``test_ack_i`` after a set number of cycles, and lowers it after
       ``test_req_o`` falls
   * - APB host
     - software, single and back-to-back transfers with random gaps,
       transfers abandoned on reset

The CUT's gate for flop j of chain i and its three source flops are drawn
from a fixed hash of (i, j), so capture does real work and the model can
follow it. Its chains are rings in memory, so that a shift moves no data and
the longest chain of the max build (4,095 flops on 64 chains) runs in seconds.
The flops on chains 1 and ``NUM_CHAINS - 2`` at index 1, 4, 7 and so on are
X sources. They hold random values until the CUT is reset and, when the test
enables them, capture a random value, so only a mask makes a signature
predictable. A stuck-at fault can sit on a flop output, a gate output, one
gate input pin, a chain's scan-in or scan-out, or the scan link into a flop.
Outside test mode the scan flops hold and a functional counter advances on
every pulse, and the functional outputs are that counter mixed with the first
flop of some chains, so scan data left in the CUT shows at its outputs until
the CUT is reset. The CUT samples its controls at the falling edge of
``clk`` and again whenever they move while ``clk`` is low, because
``jf_lbist``'s own asynchronous reset moves them mid-cycle.

The system drives ``test_ack_i`` at falling edges of ``clk``, so the
synchronizer latency is exact and SETUP follows an acknowledge driven after
edge m at edge m + 4. It also fails a test when ``test_req_o`` rises while
the acknowledge is high or when ``cut_test_mode_o`` rises without an
acknowledge sampled high three edges earlier.

Reference model
---------------

``dv/lbist/tb/jf_lbist_ref_pkg.sv`` predicts, for the configuration that
software wrote, the whole session at transaction level: the PRPG, the phase
shifter (the specification's table, from the committed include file), the
first load that is not compacted, every capture through the CUT's network,
every unload with the chain mask, and the MISR. It follows a single stuck-at
fault along the scan path in closed form, without shifting, and marks every
value that an X source reaches, so a test fails when an unmasked unknown bit
would enter a predicted signature. It also holds the register file: reset
values, the refusal rules with ``pslverr``, write-1-to-clear events, the lock,
the counters and ``STATUS``. The test time is the specification's formula with
its two fixed cycles.

Every session that runs to its end is checked at the ports against the
specification's edges: ``test_req_o`` at W + 1 after the START write, SETUP
after the acknowledge, every CUT pulse from SETUP to the release of the CUT's
reset against the specification's list of edges (shift pulses, capture
pulses, the 16 reset pulses, none elsewhere), every edge of
``cut_scan_en_o``, the outcome edge, ``fail_o``, the falls of
``cut_rst_n_o``, ``cut_iso_o`` and ``test_req_o``, the rise of
``cut_rst_n_o``, and the DONE interrupt at the edge the specification gives
from the acknowledge's fall. After it ``STATUS``, ``MISR``, ``PATTERN_DONE``,
the three counters and ``EVENT`` are read against the model, and the event
clears must drop the fault levels.

CUT interface checker
---------------------

``dv/lbist/tb/jf_lbist_cut_checker.sv`` watches the CUT's ports in every
test:

* when ``cut_scan_en_o``, ``cut_test_mode_o`` or ``cut_iso_o`` changes at
  edge E, no CUT pulse at edges E + 1 to E + ``SE_SETTLE`` (15 after reset);
* shift pulses of one load exactly ``SHIFT_DIV`` edges apart and
  ``CHAIN_LEN`` of them, capture pulses on consecutive edges and
  ``CAPTURE_PULSES`` of them;
* a pulse on every edge outside a session and while ``jf_lbist`` is in reset;
* ``cut_iso_o`` high while the CUT holds scan data, that is from the first
  pulse in test mode or with scan enable high until the CUT's asynchronous
  reset has been applied and one pulse has taken its synchronous reset.

Tests whose sessions are cut short turn off only the count of pulses per load.
Nothing is judged before ``rst_n`` has been low once, and the clock in reset
from the second falling edge of a reset on, because flops that power up with
the internal reset already low see no reset edge in simulation and take their
reset value only at the first ``clk`` edge. The unit checkers of
``dv/lbist/checkers``, bound to ``jf_lbist_ctrl`` and ``jf_lbist_seq``, are
compiled into the same testbench and the end-to-end level.
A copy of the testbench with an extra CUT pulse in a settle and with
isolation dropped in RESET was run once outside the repository, and the
checker fired in both cases.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it drives and checks
   * - ``registers``, ``register_rules``
     - every register against the model after reset and after random
       writes, unmapped and misaligned addresses, read-only registers, the
       ``_HI`` words below 64 chains, every out-of-range field, reserved bits,
       strobes, protection, back-to-back transfers
   * - ``session_pass``, ``startup_check``
     - whole sessions, and the specification's start-up check with a wrong
       ``SIGNATURE``
   * - ``signature_masks``, ``signature_shift_settle``,
       ``signature_capture``, ``signature_patterns``,
       ``signature_chain_len``, ``chain_len_max``
     - the signature bit-exact with the model for masks (none, all but one,
       single chains, random), ``SHIFT_DIV`` 2, 7 and 16, ``SE_SETTLE`` 1, 4
       and 15, ``CAPTURE_PULSES`` 1 to 4, ``PATTERNS`` 1 and 150, and
       ``CHAIN_LEN`` 1, 2, 5 and the build's largest
   * - ``mask_x_sources``
     - X sources enabled, their chains masked
   * - ``detect_cut_faults``
     - random stuck-at faults on flop outputs, gate outputs and gate pins,
       with one and two capture pulses
   * - ``detect_scan_paths``
     - both stuck-at faults on every chain's scan-in and scan-out and on
       every link of a three-flop chain
   * - ``lb1_last_flop``
     - LB-1: the last flop's output and its capture net at ``CHAIN_LEN`` 1
       and 2, on the first and last chain
   * - ``lb2_scan_enable_settle``
     - LB-2: ``SE_SETTLE`` 1 and 15 at ``SHIFT_DIV`` 2 and 16
   * - ``lb3_ack_after_timeout``
     - LB-3: an acknowledge seen on the timeout edge (the session goes on)
       and one edge later (timeout, then a START that waits for the
       acknowledge to fall)
   * - ``lb3_start_after_reset``
     - LB-3: a reset in TEST with the acknowledge high and a START written
       in the first cycle after reset, with the acknowledge falling late and
       early
   * - ``lb4_abort_states``, ``lb4_parity_states``, ``ack_drop_states``
     - LB-4: ``CTRL.ABORT``, a configuration parity error (one bit of
       ``u_regs.seed_q`` flipped and flipped back) and the acknowledge's fall
       in REQUEST, SETUP, TEST at mid-shift and mid-capture, COMPARE, RESET,
       RELEASE and IDLE, with the CUT clock, reset, isolation, ``error_o``,
       ``INTFAULT`` and the outcome checked
   * - ``lb5_reset_states``, ``reset_mid_shift``, ``reset_mid_capture``
     - LB-5: ``rst_n`` in every state, every output's reset level, a CUT
       pulse on every edge in reset, ``cut_iso_o`` falling at edge 17 and
       ``cut_rst_n_o`` rising at edge 32, and a session after it
   * - ``reset_first_cycle``
     - reset alone in IDLE, a read, a write and a START whose setup edge is
       edge 0, and a transfer cut by reset
   * - ``periodic``
     - requests ``PERIOD`` apart, exact test time of each periodic session,
       stopping between expiries, and a period shorter than a session whose
       refused expiries raise ``timeout_o``
   * - ``timeout``, ``start_during_session``, ``config_during_session``,
       ``lock``
     - ``QUIESCE_TIMEOUT`` 50 and 4, a refused START counted as missed,
       refused configuration writes in every session state, the lock
   * - ``transparency``
     - the CUT's functional count equal to the ``clk`` count over IDLE and
       REQUEST, outputs unclamped and controls at their functional values
   * - ``collisions``
     - START and a period expiry on one edge (one session), a ``SEED`` write
       landing on the edge REQUEST is entered (used by that session) and one
       judged in the cycle an expiry is accepted (refused), START
       refused in REQUEST, SETUP, COMPARE, RESET and RELEASE, a write of 1
       to ``EVENT.FAIL`` on the edge ``fail_o`` is set, and ``CTRL.ABORT`` on
       the edge the acknowledge is seen high in REQUEST
   * - ``state_parity_states``
     - the state parity bit (``u_ctrl.state_parity_q``) flipped in REQUEST,
       SETUP and TEST at mid-shift and mid-capture, with the exit to IDLE or
       RESET, ``error_o`` and ``INTFAULT.STATE_PARITY`` checked
   * - ``sync_faults``
     - chain a of the acknowledge synchronizer
       (``u_ctrl.u_ack_sync.u_chain_a``) and of the reset synchronizer
       (``u_reset_sync.u_chain_a``) forced apart for two cycles, and the
       acknowledge's held copies apart for one, in IDLE (``error_o`` and
       ``INTFAULT`` only, no reset) and at mid-shift (abort)
   * - ``counters_saturate``
     - 65,540 sessions aborted in REQUEST and then 65,540 refused STARTs,
       ``RUN_COUNT`` and ``MISSED_COUNT`` held at 0xFFFF (min build only,
       because the counters are 16 bits at every build)
   * - ``vote_upsets``
     - one copy of each voted group (gate enable, test mode, isolation, CUT
       reset, scan enable, hand-back phase and count, sequencer phase)
       flipped in IDLE, in every session state, around each control change
       and in the hand-back after reset, 1,416 upsets a build: every pulse
       and edge as the model predicts, each control changing once a session,
       no internal fault
   * - ``vote_stuck_copies``
     - each copy forced to all zeros and all ones through IDLE, a checked
       session and a reset of jf_lbist
   * - ``clock_enable_upsets``
     - ``u_seq.clk_en_q`` flipped with the gate on (no change) and off (one
       pulse added or removed, FAIL in TEST, PASS elsewhere)
   * - ``parity_lock_ctrl``, ``parity_irq_enable``, ``parity_apb_write``
     - ``LOCK`` flipped either way and a ``CTRL`` write on the next edge,
       ``IRQ_ENABLE`` flipped in every state, and the APB write flops
       (data, word select, write enable, START and ABORT pulses and their
       parity bits) flipped between setup and write, each with
       ``CFG_PARITY``, ``error_o`` and its clears as specified
   * - ``setup_first_cycle``
     - an abort, a parity error and a state fault in the first cycle of
       SETUP
   * - ``state_code_7``
     - the unused state code deposited with agreeing parity in IDLE,
       REQUEST, mid-shift and mid-capture
   * - ``random_sessions``
     - random configurations, masks, system delays and faults, and sessions
       in which the system takes the acknowledge back after a random number
       of granted cycles (ABORTED when that is seen in SETUP, TEST or
       COMPARE, PASS otherwise)
   * - ``ack_late_chain``
     - a one-cycle acknowledge in REQUEST (SETUP, then an abort in its first
       cycle), a one-cycle drop in TEST (abort) and a whole session, each
       with both chains agreeing and with chain B's first flop
       (``u_ctrl.u_ack_sync.u_chain_b.stage1_q``) forced one edge behind
       chain A across each acknowledge edge. The edges come from a
       cycle model of the synchronizer's equations, fed the same forces, and
       a late chain must delay the edge by one cycle and raise no
       ``ACK_SYNC``
   * - ``ack_sync_forces``
     - 300 trials in IDLE of random acknowledge edges and one-cycle pulses,
       each with one synchronizer flop (of either chain, ``differ_q``,
       ``last_a_q``, a held copy or ``level_q``) written with random values
       for one to three cycles. ``error_o`` must rise exactly where the
       synchronizer model raises ``ACK_SYNC``, and nowhere else
   * - ``periodic_stop_busy``
     - ``PERIOD`` 50 with 49-cycle sessions, so every cycle is busy, and a
       ``CTRL`` write of 0 at REQUEST + 0, 1, 24, 48, 49 and four random
       points of the third session. Each is taken, at most the expiry on the
       next edge starts one more session, every session runs to PASS at the
       model's edges, and writes that set ``PERIODIC`` or a nonzero
       ``PERIOD`` while busy are refused
   * - ``periodic_stop_abort``
     - ``PERIOD`` 1, and twelve rounds of ``CTRL.ABORT`` (alone, which also
       clears ``PERIODIC``, or with ``PERIODIC`` kept) in each state of the
       second session and at three random edges, then ``CTRL`` 0 and
       ``PERIOD`` 0. The
       model gives each session's edges and outcome, the refused expiries
       (``MISSED_COUNT``, ``timeout_o``) and the last start. Under ``LOCK``
       the same stop writes, and an ABORT that clears ``PERIODIC``, are
       refused and the sessions go on

A detection test programs the model's fault-free signature, runs the session
with the fault in the CUT and expects FAIL exactly when the model's faulty
signature differs. The scan-path and LB-1 tests also require the model to
predict detection. At the min build a word fills only the eight low bits of
the MISR, so a session of fewer than 25 unload pulses never reaches its top
bit and does not exercise its feedback, and most short sessions of the tests
are of that kind. A copy of the model with a wrong feedback polynomial passed
``session_pass`` at the min build and failed ``signature_patterns`` and
``chain_len_max``, which are longer.

End to end with Jackfish-FCU
----------------------------

``dv/lbist/e2e/jf_lbist_e2e_top.sv`` runs jf_lbist's default build at 800 MHz
beside Jackfish-FCU's min build on a clock 0.1 to 0.3% off 5/3 of jf_lbist's,
with a random phase. ``fail_o`` and ``error_o`` drive fatal level-mode lines
and ``timeout_o`` an interrupt line. The pin is released once after reset.
``e2e_pass`` runs two passing sessions and expects no pin fall, no FCU
interrupt and no FCU status bit. ``e2e_fail`` and ``e2e_error`` (a
configuration parity error) expect ``err_out_n_o`` low exactly 6 FCU edges
after the FCU edge that first samples the line high, as the Jackfish-FCU
specification gives for a filter of 0. ``e2e_timeout`` expects the FCU
interrupt and no pin fall.

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - measured by
   * - top-level tests
     - 139 of 139 pass (47 tests at min, 46 at default and max)
     - ``make test``
   * - end-to-end tests
     - 4 of 4 pass
     - ``make test``
   * - signature against the model
     - bit-exact in every session that reached COMPARE
     - ``make test``
   * - test time
     - 0 cycles off S + (P+1)LD + P(2S+C) + P + 3 in every session that
       reached COMPARE
     - ``make test``
   * - periodic requests
     - 300 cycles apart at ``PERIOD`` 300, 0 deviation
     - ``lbist_periodic``
   * - scan-in, scan-out and link faults
     - 64, 256 and 512 injected, every one FAIL
     - ``lbist_detect_scan_paths``
   * - other stuck-at faults
     - FAIL exactly where the model predicts detection (38 of 40, 35 of 40
       and 30 of 32 predicted detected at min, default and max)
     - ``lbist_detect_cut_faults``
   * - single-copy upsets of the voted CUT controls
     - 1,416 a build, none seen at a CUT port, none raising an internal
       fault
     - ``lbist_vote_upsets``
   * - fail_o and error_o to err_out_n_o
     - 6 FCU edges from the first sample
     - ``lbist_e2e_fail``, ``lbist_e2e_error``

These figures come from one run of ``make test-lbist`` with seed 1. The
upset, parity and state code tests also passed with seeds 2, 3 and 7, run
outside ``make``. ``FAIL_COUNT`` was not driven to saturation, because that
takes 65,535 whole sessions.

The CUT-interface checker was also run against the first version of the
RTL, which changed the CUT controls on the edge of the last pulse before a
settle, and ``session_pass`` failed there on that rule.

Mutants of jf_lbist
-------------------

``dv/mutants/lbist_mutants.tsv`` holds jf_lbist's deliberate bugs: 30 rows,
15 in control logic and 15 in data, drawn with the same script from its own
seed and committed before any run, and 7 rows drawn later from another seed
over the voted copies, the voter and the changed lines of the controller,
sequencer and register file. Every row runs in ``make mutants``, after
jf_lsc's table. 34 are killed by the top-level tests or the data unit
testbench and 3 are proved equivalent, none is waived. Row 17, the reset
value of the period timer's enable, is proved by ``lbist_ctrl_timer.eqy``,
which compares every register of the session control from reset. Row 2, a
settle count's reset value, is proved by ``lbist_ctrl_count.eqy``, which
compares the count only in SETUP and COMPARE, where it is read. Row 13, the
read address capture, is proved by ``lbist_regs_read.eqy`` at the min build,
with every register of the register file compared and the read word and its
error flag only in a read's wait state. These two use the ``abc pdr`` engine,
because k-induction does not close on a register compared in some states
only. Rows whose statement the voted copies replaced were pointed at the
statement that now does the same job, with the same change.

Proofs of jf_lbist
------------------

``make formal`` also runs the tasks of ``dv/formal/lbist/jf_lbist.sby``, and
``make formal-lbist`` runs them alone. The harness holds the whole jf_lbist
at its min build (8 chains, ``CHAIN_LEN_W`` 6, ``PATTERN_W`` 8). The
properties are written once, in ``dv/lbist/checkers/jf_lbist_props.sv``,
which is bound to jf_lbist in every top-level and end-to-end test at the
shipped sizes and read by the harness.

.. list-table::
   :header-rows: 1

   * - property
     - rule of the interface specification
   * - settle (``p_settle``)
     - when ``cut_scan_en_o``, ``cut_test_mode_o`` or ``cut_iso_o`` changes
       at edge E, no CUT pulse at edges E to E + ``SE_SETTLE``
   * - signature (``p_clock_off``, ``p_sample_*``, ``p_compact_*``,
       ``p_pattern_done_*``, ``p_rise_after_capture``)
     - the CUT clock is off in SETUP and COMPARE, the scan-out register
       samples on exactly the shift pulses of TEST, and the
       MISR takes one word the edge after each shift pulse while
       ``PATTERN_DONE`` is not 0 and none otherwise. ``PATTERN_DONE`` is 0 in
       SETUP, steps by one only on a capture pulse and never passes
       ``PATTERNS``, and scan enable rises in TEST only after a capture
       pulse, so the first load is never compacted and every shift pulse of
       an unload gives the MISR exactly one word
   * - session end (``p_idle_no_request``, ``p_request_to_release``,
       ``p_release_end``, ``p_session_bound``)
     - ``test_req_o`` is low in IDLE, RELEASE is entered within T + TT + S +
       17 cycles of REQUEST (the handshake limit, the test time and the CUT
       reset), IDLE follows on the first edge after the settle at which the
       acknowledge is seen low, and with a system that lowers ``test_ack_i``
       in time a session ends within the bound of the specification's RESET
       and RELEASE section
   * - session window (``p_window_entry``, ``p_functional_outside``,
       ``p_boot_release``)
     - SETUP is entered only from REQUEST with ``test_req_o`` high and the
       acknowledge seen high. From IDLE or REQUEST the CUT is never in test
       mode, isolated or in reset, except in the hand-back after a reset of
       jf_lbist, whose edges are checked

A CUT pulse at edge t is taken as the clock gate's enable in cycle t - 1.
The gate's latch itself is not modelled. ``p_session_bound`` sits in the
harness, because it needs the system's timing. The testbench checks its two
parts, ``p_request_to_release`` and ``p_release_end``, against whatever
acknowledge the system model gives.

.. list-table::
   :header-rows: 1

   * - task
     - properties
     - reach
     - reset
   * - ``prove``
     - settle, signature, session window, ``p_idle_no_request``
     - unbounded, k-induction at depth 20
     - first step
   * - ``reset``
     - as ``prove``
     - unbounded, k-induction at depth 20
     - any step
   * - ``bound``
     - session end
     - bounded, depth 72 from any IDLE state that the ``prove`` task allows
     - none
   * - ``boot``
     - all, among them the hand-back edges after reset
     - bounded, depth 40
     - first step
   * - ``cover``
     - a timeout, an unload of the third pattern, an abort in TEST and a
       session that passes
     - cover, depth 80
     - any step

Every session starts in IDLE, and the longest session within the limits of
the ``bound`` task lasts 69 cycles, so its depth of 72 covers every session
whatever the state it starts from. The harness assumes:

* every configuration field within the specification's range, and in the
  ``bound`` task ``SHIFT_DIV`` 2 to 3, ``SE_SETTLE``, ``CAPTURE_PULSES``,
  ``CHAIN_LEN`` and ``PATTERNS`` 1 to 2, ``PERIOD`` 0 to 12 and
  ``QUIESCE_TIMEOUT`` 0 to 8;
* configuration held from the cycle after IDLE is left until IDLE is entered
  again, as the refusal of configuration writes while busy gives;
* ``START``, ``ABORT``, the event clears, the configuration parity error and
  the signature compare free on every cycle, and ``test_ack_i`` and
  ``cut_scan_out_i`` free;
* in the ``bound`` task only, a system whose acknowledge reaches the
  synchronizer's first flops low no later than 2 edges after
  ``test_req_o`` falls and stays low while the request is low;
* no upset. That no state fault is seen is asserted.

The register file is cut at its outputs, so its refusal rules, parity and
lock are not part of the proof. Invariants of the sequencer (``p_seq_*`` in
the harness) make the induction close; they read its phase and counts and
are proved with the properties. In the testbench the properties stop at the
first state fault until the next reset and say so in the test log, because
a state fault may end a session or restart the hand-back outside the rules
above.

On the block's first version, which changed the CUT controls on the edge of
a CUT pulse, the ``boot`` task fails ``p_settle`` and ``p_boot_release``
at the hand-back after reset, where isolation fell with a pulse at edge 16,
the ``prove`` task fails ``p_settle``, and so does the testbench's
``session_pass``. Copies of the design with one-line faults (the MISR
compacting in the first load, RELEASE left before the CUT's reset is
released, test mode following the next state, no handshake timeout) fail
``p_compact_only_unload``, ``p_functional_outside``, ``p_settle`` and
``p_request_to_release``.

Coverage of jf_lbist
--------------------

``make coverage`` counts jf_lbist from the runs of ``make test`` at the min
and default builds, every test of ``dv/lbist/tests.list``, with the same
flags and report as the other blocks (``make coverage-lbist`` runs it alone).
One branch point is excluded in ``dv/coverage/lbist_exclusions.list``: the
default of the APB transfer case, whose four codes each have their own item.
The cover points are in ``dv/lbist/checkers/jf_lbist_cover.sv``. Beside the
test plan's (every state and outcome, an abort in each state, every
``CAPTURE_PULSES`` value, a masked chain, a missed periodic start, a timeout
and each internal fault), they count one copy outvoted in each of the 8
voted groups and an upset of each new parity source, because Verilator
counts no line or branch in the continuous assignments of the copies and
voters. ``state_code_7`` deposits the unused state code with agreeing parity
in IDLE, REQUEST, mid-shift and mid-capture, which no other test reaches.
The result is 91 of 91 lines, 130 of 130 branches and 62 of 62 cover points.
Counted once with the max build too, the 64-chain words and MISR add 1 line
and 6 branches, all hit.

Synthesis and layout of jf_lbist
--------------------------------

``make synth-lbist`` and ``make pnr-lbist`` run the default build from
``syn/lbist/config.mk`` and ``syn/lbist/constraints.sdc`` with
``OPENROAD_CLKGATE`` defined, so ``jf_clock_gate`` maps to the platform's
ICGx1 cell. The checks fail unless exactly one gate cell drives
``cut_clk_o``, every voted group has its three copies at their width, and
every voter bit is one majority cell. ``cut_clk_o`` is a generated clock on
the gate cell's output. The scan-out path is a two-cycle path, the scan-in
path keeps one cycle with its hold moved one edge earlier, and test mode,
scan enable and isolation are two-cycle paths with their hold on the
launching edge, each with its reason in the SDC. Both checks print the worst
setup and hold slack to these three ports and fail when it is negative or
no path reaches them.
``cut_clk_o`` is also timed as data from ``clk`` in a group of its own, with
a delay limit of 250 ps that the SDC sets. On the final RTL, synthesis gave
+322.9 ps setup slack at WC and +24.5 ps hold slack at BC with an ideal
clock, and +1,967.6 ps setup and +59.3 ps hold slack to the three CUT
controls. The layout routed every net with no router violation, +128.5 ps
setup slack at WC (+183.1 ps on the logic alone, the rest is the
``cut_clk_o`` group) and +31.3 ps hold slack at BC (+15.6 ps at WC). To the
CUT controls it gave +1,787.9 ps setup slack at WC and +76.1 ps hold slack at
BC (+239.7 ps at WC). It holds 5,302 cells without fill, 655 um2 at 45%
utilization.
