=============
Design review
=============

The plan was reviewed before design work started, by reviewers who had only
the requirements and the plan, and again after a second reading of the plan
against the requirements. Each row below is a case that failed on the plan as
written, its severity, the change made and the test or run that covers it.
Test names refer to ``dv/tests/tests.list`` and the unit testbenches.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - A level-mode fatal fault stays high after the pin falls. Each cycle of
       the held request cancelled the seen acknowledge, so after the fault
       fell the pin could never be released.
     - high
     - A fatal set cancels only the pending release request. The seen
       acknowledge lasts until the pin rises.
     - ``held_fatal_release``, ``err_ack_held_reset`` (an acknowledge held
       across ``rst_n`` is not seen, a fresh rise is)
   * - DR-2
     - Release checked only level faults and the core comparator, so a live
       parity error let the pin rise, and a pulse fatal on the release cycle
       was cleared with no reaction.
     - high
     - Release needs no live internal fault and no fatal request, alarm
       expiry or no-spare outcome on that edge. Setting the fatal state has
       priority over clearing it.
     - ``release_fatal_collision``, ``release_alarm_collision``, ``release_nospare_collision``, ``release_parity_error``, ``parity_cfg_word`` (unrepaired policy word), ``parity_fault_state``, ``parity_request_word``
   * - DR-3
     - An upset clears the seen acknowledge in one copy while both are fatal.
       The mismatch changed nothing, so the copies differed forever and the
       pin stuck low.
     - high
     - Every registered mismatch reloads both copies to one defined state.
       The seen acknowledge is held in three voted flops outside the copies
       and is kept by the reload.
     - ``mismatch_selftest`` (reload through ``TEST.MISMATCH`` while fatal and acknowledged, then a normal release), ``core_copy_upset`` (an upset forced into each flop of each copy, released and while fatal and acknowledged, then a normal release)
   * - DR-4
     - A reset pulse while a pair's acknowledge is high lets a new request
       complete on the stale acknowledge, so no rollback happens. The reset
       handshake has the same fault.
     - high
     - A request rises only while its synchronized acknowledge is low, and
       the acknowledge timeout covers the wait.
     - ``rb_ack_stuck_reset``, ``rst_ack_stuck_reset``, rollback unit testbench
   * - DR-5
     - An ignored level-mode fault is high and software makes it fatal. There
       is no rising edge, so the pin falls with no occurrence, log entry or
       first-fault capture.
     - medium
     - An occurrence is a rising edge of the filtered level gated by a
       severity other than ignore, with timestamp two edges before its
       occurrence flop is set.
     - ``unmask_high_line``
   * - DR-6
     - A level-mode recoverable fault with a 15-cycle filter. The line drops
       with the acknowledge but reaches the filtered level after completion,
       so every attempt counts a recurrence and a healthy pair is isolated.
     - high
     - Level-mode persistence is judged when the retry window ends, and
       windows below 32 cycles are rejected.
     - ``level_recoverable_filter15``, rollback unit testbench
   * - DR-7
     - Two occurrences of one fault two cycles apart, the second escalated.
       The queue held only a bit per fault, so the drain logged the first as
       escalated. A policy write while queued falsified entries too.
     - high
     - The queue carries a 3-bit code per fault, classified at E3.
     - ``log_queue_full_writes``, log unit testbench
   * - DR-8
     - A second interrupt arrives while the alarm is armed. Software
       acknowledges the first and the alarm disarms, so the second is never
       guarded.
     - high
     - An interrupt while armed sets a pending flag, and an acknowledge that
       finds it set re-arms the alarm for a full timeout.
     - ``alarm_pending``
   * - DR-9
     - Occurrence flops, the E3 request word and the synchronizers were
       unprotected, so about 7% of area-weighted upsets went unreported.
     - high
     - Parity covers the occurrence flops and the E3 request word, the
       timestamp counter is triplicated and voted, and coverage is measured
       with a filter of at least one cycle on every line.
     - ``parity_fault_state`` (occurrence flops), ``parity_request_word``, ``vote_timestamp``; the campaign is not run yet, see known issues
   * - DR-10
     - A 64-bit timestamp split into halves with a registered carry reads
       2^32 too low for one cycle, so an occurrence then is logged out of
       order.
     - medium
     - One 64-bit incrementer whose carry is an AND tree.
     - log unit testbench (count deposited below the 32-bit carry and the 64-bit wrap), ``make formal`` (``jf_log`` prove and carry)

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-11
     - A level-mode recoverable fault with threshold 1 stays high. Its first
       occurrence is recoverable, but on the next cycle the bucket meets the
       threshold and the held request turns fatal. Escalating only the
       occurrence cycle instead would drop a real fatal request after one
       cycle.
     - high
     - A per-fault escalated flag, under parity, is decided at the
       occurrence and applied to the held level until it falls.
     - ``level_escalation_held``
   * - DR-12
     - A pending release request survives an alarm expiry, which blocks only
       its own edge, so the pin is released one edge later. A duplicate
       request written after a release stays pending for the next fatal.
     - high
     - A request is accepted only while the pin is asserted and is cancelled
       by the release and by every fatal set, with the cancel winning.
     - ``release_alarm_collision``, ``release_while_released``
   * - DR-13
     - With no spare left a permanent pair had no state. Its outcome blocked
       release for one edge only, so the pin could be released while the
       pair stayed faulty.
     - high
     - The pair enters FAILED, held until reset, and keeps the no-spare
       input of the fatal state set.
     - ``release_nospare_collision``, ``spares_0``
   * - DR-14
     - A mismatch re-asserts a released pin while the monitor still holds its
       acknowledge from the previous episode. Copying the acknowledge level
       into the reloaded state lets the pin rise without a new
       acknowledge.
     - high
     - The seen flag lives in voted flops that the reload does not touch. It
       is cleared at every assertion start and set only by a later rise.
     - ``mismatch_reassert_ack``
   * - DR-15
     - In toggling mode a fatal fault arrives while the pin is already low.
       Counting the minimum time from the last fall releases the pin early.
     - medium
     - The minimum time and the acknowledge are measured from the assertion
       start, the edge on which the reaction takes the pin flop.
     - ``toggle_min_from_start``
   * - DR-16
     - The three timestamp copies have identical inputs, so synthesis can
       merge them into one and an upset then goes unreported.
     - medium
     - Each copy is a separate instance with keep_hierarchy, and make synth
       checks that all three and both core copies survive.
     - ``make synth`` copy check (three timestamp copies and both core copies found)

Code review
===========

The RTL and the testbench were read against the specification once every
unit ran at the top level. The upset tests and the campaign found further
cases. Each row follows the same form as above.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-17
     - ``err_ack_i`` is held high across ``rst_n``. The previous-acknowledge
       flags reset to 0, so the held level reads as a rise two edges later
       and releases the pin on an acknowledge given before the reset.
     - high
     - A rise counts only when ``err_ack_i`` is sampled low on an edge after
       reset and high on the next. Two voted fill flags keep the previous
       level high until the synchronizer holds real samples.
     - ``err_ack_held_reset``, ``make formal`` (``jf_core`` prove and
       reset)
   * - DR-18
     - A write to ``ERR_CFG`` or ``ERR_PERIOD`` is judged while the pin is
       asserted but lands two edges later. A release on the edge between
       runs the first released phase with the old setting.
     - medium
     - Such a write is rejected with ``PSLVERR`` when the pin is released on
       its setup edge.
     - ``err_cfg_write_release`` (setup at every offset from three cycles
       before to three after the release)
   * - DR-19
     - An upset starts or releases one core copy alone. The pin does not
       move, but the seen acknowledge is cleared, and the monitor never
       acknowledges again, so the pin stays low.
     - high
     - The seen acknowledge is cleared only when the pin as a whole starts or
       ends an assertion, tracked by a voted flag.
     - ``core_copy_upset``
   * - DR-20
     - A reload copies the reset handshake of the first copy, which can
       carry a corrupted request, so ``rst_req_o`` stays high outside the
       REQ state.
     - medium
     - The request flop is cleared on every edge that leaves the handshake
       in a state other than REQ.
     - ``core_copy_upset``
   * - DR-21
     - An upset in an escalation leak counter or its tick flop moves the
       ticks of a profile with no report. It was the only unsafe miss of the
       first campaign.
     - medium
     - One parity bit per profile over the counter and the tick, checked on
       every cycle and reported as POLICY_PARITY. The previous internal-fault
       levels and the rollback event flops got parity for the same reason.
     - ``parity_leak_counter``, ``parity_log_levels``,
       ``parity_pair_state``, ``make campaign``
   * - DR-22
     - An upset in the empty tail slot of the occurrence queue held a parity
       error until the next vector was pushed, so a release stayed refused
       for as long as no occurrence came.
     - medium
     - An empty queue slot is cleared on every cycle.
     - ``parity_log_idle``
   * - DR-23
     - The register file checker watched only the slave side of APB, so a
       host model that broke the protocol went unnoticed.
     - low
     - Master-side assertions (``psel`` held through the access, controls
       stable while ``penable`` is high, ``penable`` only after setup).
     - ``reset_values`` run once against a deliberately broken host copy
   * - DR-24
     - A one-cycle upset in an acknowledge synchronizer flop reads as an
       acknowledge. For ``err_ack_i`` it can count as the monitor's
       acknowledge, for ``rb_ack_i`` it ends a rollback handshake early.
     - medium
     - Two synchronizer chains and two held copies per acknowledge, see
       SYNC-2.
     - ``sync_err_ack_upset``, ``sync_rst_ack_upset``, ``sync_rb_ack_upset``

Synchronizers and upset campaign
================================

The two-chain synchronizers and the campaign's durations were reviewed in
the same way before the change was made.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SYNC-1
     - With durations of shape 0.8 and a scale of one period, over a third of
       upsets last two cycles or more. The fault-line synchronizers are about
       4% of the area-weighted sites, so with a one-cycle filter about 27 of
       2,000 upsets make a spurious occurrence, more than the whole budget of
       20 misses.
     - high
     - Two chains per fault line. A sample counts toward the filter only
       when both chains show it. Chains that differ on two consecutive
       cycles raise an internal fault, except on an ignored line. The
       latency is unchanged.
     - ``sync_line_upset``, ``sync_line_upset_high``, ``sync_edge_skew``,
       ``fatal_latency_l0``,
       ``fatal_latency_l15``, ``make campaign``
   * - SYNC-2
     - The held copies after the acknowledge chains are one more register
       level, so every acknowledge edge is seen one cycle later. A model
       without that cycle mispredicts every release and handshake.
     - medium
     - The specification and the reference model add the cycle. An edge is
       only ever late.
     - ``sync_err_ack_upset``, ``sync_rst_ack_upset``, ``sync_rb_ack_upset``,
       ``sync_edge_skew``, and every release and handshake test

Reset synchronizer and upset rules
==================================

The cases below were found by the upset campaign of release 1.1 and while the
upset rules of the specification were written. They were fixed in release 1.2.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - RST-1
     - An upset of the second reset synchronizer flop after release resets
       the whole block. The pin is asserted again and then rises while its
       fatal fault is live, and the log, the events and ``INTFAULT`` are
       lost. This was the only miss of the release 1.1 campaign.
     - high
     - Two chains, each cleared by ``rst_n``, and the internal reset released
       by either, so one chain pulled low resets nothing. Chains apart on two
       consecutive cycles raise RST_SYNC (``INTFAULT`` bit 9). The
       disagreement flag is cleared by ``rst_n`` and the detector by the
       internal reset. ``make synth`` checks that both chains survive.
     - ``rst_chain_upset``, ``rst_short_pulse``, ``rst_release_skew``,
       ``detector_flops``, ``fatal_latency_l0``, ``fatal_latency_l15``,
       ``reset_values``, ``make campaign`` and ``make campaign-long`` (no
       miss), ``make gl-reset``
   * - UPS-1
     - A log FIFO count upset that stays within the depth is reported for
       one cycle, after which entries are silently dropped or stale places
       are read. With two entries, clearing count bit 1 loses both.
     - high
     - A second copy of the FIFO control word (count, pointers, head valid,
       bypass flag), in instances of its own with ``keep_hierarchy`` so that
       synthesis cannot merge it into the first. The FIFO runs from it
       whenever the first copy fails its parity, and both copies reload from
       the value used. ``make synth`` checks that the copy survives.
     - ``parity_log_control``, ``upset_log_busy``, ``make formal``
       (``jf_log_fifo_upset``: any single control bit upset on any cycle
       leaves every output equal to a FIFO without upsets)
   * - UPS-2
     - An upset of the occurrence queue's occupancy or drain index with
       entries queued loses occurrences, writes them twice or counts them as
       overflow.
     - high
     - A second copy of the queue control word, used in the same way.
     - ``upset_queue_queued``, ``parity_log_control``, ``make formal``
       (``jf_log_queue_upset``, the same proof for the queue)
   * - UPS-3
     - An upset of the APB transfer state in a transfer ends, repeats or
       misanswers it. An upset of ``pready`` or ``pslverr`` had no rule, so
       no test could check it.
     - medium
     - A second copy of the transfer state with a parity bit of its own. The
       port outcome of a ``pready`` or ``pslverr`` upset is specified,
       including the repeated write when ``pready`` is cleared.
     - ``upset_apb_transfer``
   * - UPS-4
     - The specification left open which register a corrupted read select
       shows, whether a corrupted command counts in the key sequence, and
       what ``FF_TS_LO`` and ``FF_TS_HI`` read after an upset clears the
       first-fault valid bit.
     - low
     - Rules added to the specification. No RTL change.
     - ``upset_read_select``, ``upset_key_command``,
       ``upset_first_fault_ts``

Lockstep comparator
===================

The plan of jf_lsc was reviewed before its design started. Test names refer
to ``dv/lsc/tests.list`` (run as ``lsc_<name>``) and ``dv/lsc/e2e/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - LSC-1
     - A device read issues, then a rollback stops the pair before its
       response. The response is dropped, the replay register stays empty,
       and after the restart the read issues again and pops the device FIFO
       twice. A device read waiting behind released writes also issues
       during DRAIN.
     - high
     - Every issued device read fills the replay register even after a
       stop, and DRAIN waits for it. A device read that has not issued at a
       stop is dropped.
     - ``device_read_stop_sweep`` (a rollback on every cycle between issue
       and response, one pop each), ``rollback_device_read``
   * - LSC-2
     - After a rollback that holds a replay, a still-high interrupt makes
       the restarted core read another device register first, so a
       transient fault ends in FAILED or pops the FIFO again.
     - high
     - A device read issues only after every older retire has committed, so
       the safe PC is its own PC. After a restart with a replay held, the
       other inputs are held at zero until that read's retire commits.
     - ``replay_interrupt``
   * - LSC-3
     - The scrubber reads a word with a corrected bit, a clean retire
       commits a new value to it, and the scrub write-back puts the old value
       back. The next rollback restores a stale word.
     - high
     - The PC has its own coded register, commits have priority on the
       write port, and a scrub write-back is cancelled when its word was
       committed between its read and its write.
     - ``scrub_commit_race`` (a commit on every edge of the window)
   * - LSC-4
     - One request register with ready from a flop cannot accept a request
       per cycle under backpressure.
     - medium
     - A two-entry request buffer.
     - ``throughput_reads``, ``throughput_writes``, ``program_backpressure``
   * - LSC-5
     - A write issues no earlier than ``RETIRE_DIST + LAG + 3`` cycles after
       acceptance, so four entries at LAG 4 run bursts at 4/9 per cycle.
     - medium
     - The write rate is ``min(1, STORE_DEPTH / (RETIRE_DIST + LAG + 3))``,
       stated per build. The default build sustains one write per cycle.
     - ``throughput_writes`` on every build

Amendments to the lockstep comparator
-------------------------------------

The bounded write wait, the upset protection classes and the two-chain reset
synchronizer were reviewed against the architecture by one reviewer, who found
no failing case in them. The rows below record the cases that the amendments
close.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - LSC-6
     - Reads take the system port ahead of cleared writes. A program that
       polls normal memory in an unbroken run of reads, within
       ``MAX_READS`` and a short read latency, holds back its own earlier
       write with no bound.
     - medium
     - A cleared write at the queue head that lost the port to a read takes
       it at the next free port edge, ahead of any read. The mark is a flop,
       so the commit stays off the request buffer's path, and alternating
       traffic keeps one request per cycle.
     - ``write_wait_reads``, ``throughput_reads``, ``throughput_writes``,
       ``make formal`` (``jf_lsc_bus`` prove and reset tasks, the bound
       checker's ``a_write_wait``)
   * - LSC-7
     - Release 1 protected only the safe state, the store queue entries, the
       recovery state and the compare data. An upset in the delay line or
       compare valid bits, the bus unit's control, the system port register,
       the read tracker and replay, the configuration registers or the
       restore beat could drop a commit or let a wrong or unchecked access
       reach the system unreported.
     - high
     - Every flop group is covered by the compare, checked or masked. The
       valid and fire bits join the compare parity, the valid bits of the
       compare path have inverted copies, the status registers have
       inverted copies, and the other groups carry parity with a fatal cause
       each. Groups still open are listed in the known issues.
     - ``make campaign-lsc``, ``compare_covered_upsets``,
       ``queue_control_fatal``, ``request_parity_fatal``,
       ``port_parity_fatal``, ``read_parity_fatal``, ``config_parity_fatal``,
       ``restore_parity_fatal``, ``control_parity_fatal``
   * - LSC-8
     - An upset in a reset synchronizer flop resets the whole block after
       release and drops everything in flight.
     - high
     - Two chains, the block held in reset only while both hold it. Chains
       that differ on two consecutive cycles are the fatal cause
       ``RESET_SYNC``.
     - ``reset_pulse``, ``reset_sync_release``, ``reset_sync_chains`` (a
       chain flop forced low for 1, 2 and 5 cycles)

Rows LSC-9 to LSC-12 close the flop groups that the amendments left without
a class. LSC-13 and LSC-14 record a case that ``make campaign-lsc`` found and
one that a test found after the amendments. These rows have not had a review
of their own.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - LSC-9
     - An upset of the restore step or the read address during RESTORE
       skips or repeats a beat, and both cores restart from the same wrong
       state, which the compare cannot see. An upset of the scrub flags or
       the owed count writes a word back to the wrong place or miscounts
       corrections.
     - high
     - The safe state's control keeps an inverted copy, checked every edge
       as ``RESTORE_PARITY``. RESTORE ends from the PC beat's flag, which the
       beat parity covers, so a restore that would end on the edge of the
       error enters FAILED. A word read or an owed correction is not judged
       while the group disagrees with its copy.
     - ``safe_control_fatal``, ``restore_parity_fatal``, ``restore_time``
   * - LSC-10
     - An upset of the ``CTRL`` command flop or start pulse starts the pair
       from STOPPED without a write. An upset of the self-test step or result
       reports a PASS for a test that did not run.
     - high
     - Each command flop and pulse has an inverted copy and acts only while
       the two agree. The self-test sequencer has an inverted copy and
       reports only while it agrees. Both are checked every edge as
       ``CONFIG_PARITY``.
     - ``command_flop_fatal``, ``selftest_control_fatal``,
       ``selftest_pass``, ``selftest_fail``
   * - LSC-11
     - An upset of the APB word select or read data answers a read with a
       wrong value, and an upset of the captured write data or word select
       writes a register that software did not write.
     - medium
     - The transfer, response and write flops carry a parity bit each. A
       response that fails ends with ``pslverr`` and no data, and a write
       whose flops fail writes nothing. ``CONFIG_PARITY`` every edge.
     - ``apb_flop_fatal``, ``registers``, ``register_rules``
   * - LSC-12
     - An upset of the write response error flag or of the flags behind the
       check sets ``BUS_ERROR`` or a wrong ``SYNDROME`` with no report.
     - low
     - The flag keeps an inverted copy in ``QUEUE_CONTROL`` and sets
       ``BUS_ERROR`` only while the two agree. The flags behind the check
       join the status copies in ``CONFIG_PARITY``.
     - ``write_error_fatal``, ``flags_behind_fatal``
   * - LSC-13
     - An upset of the port register's address or data while the system
       accepts the request sends a wrong access, because the register is
       checked on the edge after. Five runs of ``make campaign-lsc`` did so.
       A normal read whose buffer entry is upset reaches the system too.
     - high
     - ``sys_req_valid_o`` is gated by the register's parity in the same
       cycle, on an output with 70% of the period left. The parity is carried
       from the entry that loads the register, so a bad buffer entry also
       fails the port check.
     - ``port_upset_accepted``, ``port_parity_fatal``,
       ``request_read_held``, ``request_parity_fatal``
   * - LSC-14
     - An upset of the freeze flag in STOPPED sets the ``MISMATCH`` event,
       counts a mismatch and captures a syndrome one edge before FAILED, and
       the specification does not say whether it may.
     - low
     - The freeze flag has an inverted copy and acts only while the two
       agree. The specification states that an upset of a checked flop sets
       no event before FAILED, and lists what it can still do.
     - ``control_flop_fatal``, ``freeze_copy_fatal``,
       ``control_outputs_fatal``

Logic BIST controller
=====================

The plan of jf_lbist was reviewed before its design started, together with
the two-chain reset synchronizer that it shares. LB-6 to LB-8 were found in
the first version of the block and fixed in the second. Test names refer to
``dv/lbist/tests.list`` (run as ``lbist_<name>``). Every jf_lbist test also
runs the checkers on the CUT interface and the unit checkers of the
sequencer and the session control.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - LB-1
     - The scan-out register sampled one cycle after each shift pulse. After
       a capture the last flop's response had already moved on, so the last
       flop of every chain was never compacted, and at ``CHAIN_LEN`` 1 every
       sample was a PRPG bit and no functional fault could fail. A model
       written from the same rule would agree and hide it.
     - high
     - The scan-out register samples on the edge of each shift pulse, before
       the chain moves, and the MISR takes the word one cycle later. The
       scan-out paths have at least two cycles.
     - ``lb1_last_flop`` (a stuck-at fault on the last flop of a chain and
       on a capture net seen only by it, at ``CHAIN_LEN`` 1 and 2),
       ``detect_scan_paths``
   * - LB-2
     - Scan enable rose at the end of the settle after capture, so at
       ``SE_SETTLE`` 8 and ``SHIFT_DIV`` 2 it was stable for two cycles
       before the first shift pulse instead of eight. SETUP did not set it
       before the first load.
     - high
     - Scan enable rises at the start of SETUP and of the settle after
       capture. No CUT pulse comes within ``SE_SETTLE`` edges of a change of
       scan enable, test mode or isolation, and SETUP's settle is part of
       the test-time formula.
     - ``lb2_scan_enable_settle`` at ``SE_SETTLE`` 1 and 15 and
       ``SHIFT_DIV`` 2, the CUT-interface checker in every test, and the
       sequencer's settle assertion
   * - LB-3
     - A timeout lowered ``test_req_o`` just after the system had
       acknowledged. A START soon after found the acknowledge still high,
       entered SETUP and scanned a core that the system had returned to
       service. A START right after a reset of jf_lbist in mid-session did
       the same.
     - high
     - ``test_req_o`` rises only after the held acknowledge is seen low, and
       ``QUIESCE_TIMEOUT`` covers that wait too. After reset it also waits
       for the CUT's hand-back.
     - ``lb3_ack_after_timeout``, ``lb3_start_after_reset``
   * - LB-4
     - ``CTRL.ABORT`` or a configuration parity error while REQUEST waited
       for the acknowledge gated the clock and reset a core that was never
       handed over. An abort in RELEASE did the same after isolation was
       cleared.
     - high
     - An abort or internal fault in REQUEST ends like a timeout and never
       touches the CUT. In COMPARE it only changes the outcome to ABORTED,
       and in RESET and RELEASE an abort has no effect and an internal fault
       only raises ``error_o``.
     - ``lb4_abort_states``, ``lb4_parity_states`` (each state, checking
       the CUT clock, reset and isolation), ``ack_drop_states``,
       ``state_parity_states``
   * - LB-5
     - A reset of jf_lbist in TEST dropped isolation at once while the CUT
       still held scan data, so the system could take a random write from
       the CUT on the first edge.
     - medium
     - ``cut_iso_o`` is high in reset and falls only after the CUT has been
       held in reset with its clock running, before ``cut_rst_n_o`` rises.
       The hand-back after reset is the one at the end of a session.
     - ``lb5_reset_states`` (a reset in every session state, with the
       checker that no CUT output is unclamped while the CUT holds scan
       data), ``reset_mid_shift``, ``reset_mid_capture``
   * - LB-6
     - ``cut_scan_en_o``, ``cut_test_mode_o`` and ``cut_iso_o`` changed on
       the edge of the last CUT pulse before a settle (the last functional
       pulse, the last capture pulse, an abort in TEST and the last pulse of
       the CUT reset). These nets are not timed at speed, so the change raced
       the pulse on a path whose hold is not checked.
     - high
     - The clock gate stops the CUT clock first, and the three nets change
       one edge later, on an edge with no pulse, then stay stable for
       ``SE_SETTLE`` edges. The test time gains one cycle per pattern and
       one at the start of SETUP, and each settle of the hand-back one cycle.
     - ``lb2_scan_enable_settle`` at ``SE_SETTLE`` 1 and 15 and
       ``SHIFT_DIV`` 2, ``setup_first_cycle``, ``lb4_abort_states``,
       ``lb5_reset_states``, the CUT-interface checker in every test, and
       the settle property of ``make formal-lbist``
   * - LB-7
     - The gate enable, test mode, isolation and CUT reset flops, the
       hand-back phase and count and the sequencer's phase were single
       flops. One upset could reset, clamp, stop the clock of or scan a CUT
       in normal use, and nothing reported it.
     - high
     - Three copies of each, and of scan enable, kept apart in synthesis,
       each reloaded from their vote. The CUT outputs are driven through one
       majority cell per bit, so a change of one copy cannot glitch
       ``cut_rst_n_o`` or the clock gate's enable.
     - ``vote_upsets`` (one copy of every group in every state),
       ``vote_stuck_copies`` (one copy held at 0 or 1 for a whole session
       and across a reset), and the checks of ``make synth-lbist`` that
       every copy survives and every voter bit is one majority cell
   * - LB-8
     - A ``CTRL`` write recomputed the parity of ``CTRL`` from the current
       ``LOCK`` flop, so an upset of ``LOCK`` followed by a ``CTRL`` write
       was hidden. ``IRQ_ENABLE`` and the APB write flops had no parity.
     - medium
     - The parity of ``CTRL`` changes only by the bits a write changes.
       ``IRQ_ENABLE`` has a parity bit, and the write flops carry two parity
       bits taken from the bus. Every error is ``CFG_PARITY``.
     - ``parity_lock_ctrl``, ``parity_irq_enable``, ``parity_apb_write``

Late chain samples and stopping periodic sessions
=================================================

SYNC-3, LB-9 and LB-10 were found in the laid-out RTL and constraints of
Jackfish-FCU 1.2, jf_lsc and jf_lbist 1.0. Their fixes were reviewed by one
reviewer who had only the requirements and the changed plan, and SYNC-4,
SYNC-5 and LB-11 are that reviewer's findings. SYNC-1's rule that a sample
counts only when both chains show it is replaced by SYNC-3's.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SYNC-3
     - A pulse one period wide that chain B's first flop samples one edge
       after chain A's shows as 1/0 and then 0/1. The filter counted only
       samples on which both chains agreed, and any difference on two
       consecutive cycles set FAULT_SYNC, so the occurrence was lost and the
       pin fell. A one-period ``err_ack_i`` pulse was lost and set ACK_SYNC.
       jf_lsc (``rb_req_i``, ``pair_isolate_i``) and jf_lbist
       (``test_ack_i``) share the acknowledge synchronizer.
     - high
     - Chain A's previous sample is kept. A difference in the opposite
       direction on the next cycle is a swap, on which the filter and the
       held copies take the late chain's sample. While the chains differ
       otherwise they repeat their last sample. Only the same difference on
       two consecutive cycles is a chain fault.
     - ``sync_line_pulse_lag``, ``sync_ack_pulse_lag``, jf_lsc's
       ``sync_rb_pulse_late``, ``sync_isolate_pulse_late``,
       ``sync_handshake_late`` and ``sync_chains_apart``, jf_lbist's
       ``ack_late_chain`` and ``ack_sync_forces``, the ``jf_input`` and
       ``jf_ack_sync`` proofs of ``make formal``
   * - SYNC-4
     - A pulse exactly one period wide whose two edges both fall in the
       setup and hold window of both first flops can resolve as 1 on two
       edges in one chain and 0 on both in the other. That is the same
       difference twice, so the chain fault is set with no broken chain.
     - high
     - No rule on two chains can tell this pulse from a flop stuck for two
       cycles. The specifications give the minimum pulse width, one period
       plus the first flops' setup and hold window, and say that a shorter
       pulse can be missed or set the chain fault.
     - ``sync_line_upset`` and ``sync_err_ack_upset`` (a chain flop held
       against the other for two cycles sets the fault)
   * - SYNC-5
     - Repeating the last sample while the chains differ lengthens a run by
       one cycle when one chain drops one cycle early, and shortens it when
       one chain rises one cycle late. With an upset of one chain flop at
       the end of a glitch of ``L`` cycles, a filter of length ``L`` passes
       it.
     - low
     - None in the design: two chains cannot tell an upset from a late
       sample. The specification states the effect in its forcing rules and
       the known issues list it.
     - ``sync_line_upset`` (every chain flop forced for one cycle, checked
       against the reference model)
   * - LB-9
     - With ``PERIOD`` no longer than a session, every cycle is busy, and a
       ``CTRL`` write that cleared ``PERIODIC`` or a ``PERIOD`` write of 0
       was a configuration write, refused while busy. Periodic sessions
       could not be stopped except by reset.
     - high
     - A write that clears ``PERIODIC`` or writes ``PERIOD`` as 0 is
       accepted in every state unless ``LOCK`` is set. No session reads
       either register. Setting ``PERIODIC`` or a nonzero ``PERIOD`` while
       busy is still refused.
     - ``periodic_stop_busy``, ``periodic_stop_abort``
   * - LB-10
     - ``cut_test_mode_o``, ``cut_scan_en_o`` and ``cut_iso_o`` were false
       paths, which also voided their output delays, so neither synthesis
       nor layout checked these high-fanout nets, whose budget is two
       cycles.
     - medium
     - A multicycle path of two cycles for setup with hold on the launch
       edge, and the output delays kept. The synthesis report and the layout
       check print and judge the slack to these ports.
     - ``make synth-lbist``, ``make pnr-lbist``
   * - LB-11
     - A ``CTRL`` write let through while busy because it clears
       ``PERIODIC`` could change another ``CTRL`` field that the running
       session uses.
     - medium
     - None needed. The other bits of ``CTRL`` are ``START`` and ``ABORT``,
       which are accepted in every state, and ``LOCK``. No session reads a
       field of ``CTRL``.
     - ``periodic_stop_busy``, ``periodic_stop_abort``
