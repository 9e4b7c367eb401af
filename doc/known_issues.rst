============
Known issues
============

The items below are open targets, weaknesses found by tests, the campaign,
the mutants or reading, and limits of the checks, each with its reason.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - The one miss of ``make campaign`` (99.95% masked or reported) and of
       ``make campaign-long`` (99.95%) is run 1547, an upset of
       ``u_reset_sync.stage2_q`` at cycle 2654 for 1 and 3 cycles. It resets
       the block, so the pin is asserted again, it is high on cycles where
       the golden pin is low, reset and rollback requests, an interrupt and
       a log entry are lost, and software is out of step. It is counted as
       unsafe. No other run missed.
     - The reset synchronizer is not protected (see the next row).
   * - ``make pnr`` at 32 lines, 8 pairs and log depth 32 has not completed
       in three attempts. The third, on release 1.0's RTL, reached detailed
       routing with 47,506 cells, no global-route overflow, +265.7 ps worst
       setup slack at WC after clock tree synthesis and +185.6 ps after
       global routing, and was killed by the machine running out of memory at
       60% of its first detailed-routing pass, at 12.9 GB peak, with 4,295
       violations at that point. The min build was routed instead and passes
       every check of ``make pnr``.
     - Test builds of this session shared the 24 GB machine with the
       router. The 32-line build needs the machine to itself.
   * - A fault line with a glitch filter of 0 whose synchronizer chain is
       stuck raises the chain-disagreement internal fault, which is fatal,
       and the pin cannot be released while the fault stays live.
     - Two chains that keep disagreeing cannot be told from a broken chain.
   * - The chains of an ignored line are not checked until the line is
       unmasked.
     - An ignored line has no effect at all, by the specification.
   * - ``make synth`` checks that both core copies and all three timestamp
       copies survive synthesis, but not that both synchronizer chains of
       every line and acknowledge do. The campaign's own synthesis keeps
       both chains of every line and acknowledge (its register table).
     - The check was not added to ``syn/report.tcl`` yet.
   * - An upset of the log FIFO's count that stays within the depth is
       reported for one cycle only, after which entries are silently added or
       dropped. Upsets of the APB transfer flops and ``pready``/``pslverr``
       can corrupt a transfer in progress and are reported for one cycle.
     - Found while writing the live-time rules. A consistency check between
       the count and the pointers would close the first.
   * - The specification leaves some upset outcomes open, so no test checks
       them: what places added by a log count upset read, the entry order
       after a count upset to a nonzero value, an occurrence queue control
       upset with entries queued, upsets of the APB transfer state, ``pready``
       and ``pslverr`` in a transfer, which register a corrupted read select
       shows, whether a corrupted command counts in the key sequence, and
       ``FF_TS_LO`` and ``FF_TS_HI`` after an upset clears the first-fault
       valid bit. On the min build the route from ISOLATED to the unused
       pair code cannot be reached, because its only pair cannot be isolated.
     - Found while writing the upset tests. Each needs a rule first.
   * - Some flop groups of jf_lsc are still open: the restore step, scrub
       pointer and read flags of the safe state, the correction backlog, the
       self-test flops, the ``CTRL`` and ``SELFTEST`` command flops and the
       APB transfer flops. An upset there can skip or repeat a restore beat,
       start the pair or a self-test, or answer one APB transfer wrongly.
     - They are neither covered by the compare nor checked, and no campaign
       has yet shown them masked.
   * - In jf_lsc a normal read whose request buffer entry has a parity
       error, and a request whose port register or read tracker is upset,
       can reach the system on the edge the error is found, one edge before
       FAILED stops the pair. An upset that sets the port register's valid
       bit while it is empty repeats its last request, which can be a write,
       and one that sets a request buffer valid bit can send a stale read.
     - The parity checks are registered to keep the port paths short. A
       device read is blocked by its entry check, because it is the one read
       that must not repeat.
   * - jf_lsc's reference model does not predict ``STATUS.HOLD`` for a
       device read still in flight at the stop, or ``m_in_o`` on the edge
       after the replay is released.
     - The model checks these edges by the commit rules only.
   * - After a test deposits a wrong value into a bus control flop of jf_lsc
       (a store queue count, a request buffer flag or a read count), the
       reference model stops predicting the system port until the next
       reset. Only the commit checks run in that window.
     - The specification leaves the port open until FAILED.
   * - The specification does not say on which edge a device read leaves the
       request buffer after its request is checked. The model takes the edge
       after the check register marks it, which the design does.
     - Found while tightening the REPLAY edge.
   * - jf_lsc's bus unit testbench carries a model written by the unit's
       designer, which shares the designer's reading of the specification.
     - Only one model per unit was written. Independence rests on the
       top-level reference model.
   * - Mutant 4 of jf_lsc's table is killed by the bus unit testbench's
       directed ``test_tail_checks`` at the max build only. The eqy proofs of
       mutants 13, 27 and 41 run at the smallest sizes, and the proofs of 27
       and 41 compare the check's clean bit, carried data and PC only while
       the check or flag stage is valid, which is how the controller and the
       safe state read them.
     - Larger proofs were not written.
   * - Rows 38 and 39 of jf_lsc's mutant table (reset values of the request
       buffer's tail and head entries) are not proved by ``lsc_reqbuf.eqy``,
       which compares every register of the buffer, so ``make mutants``
       fails on them. Both entries are read only while valid, so they are
       equivalent at the bus unit, but no proof at that level was written.
       Rows 35 and 42 are waived with their reasons.
     - A bus-level eqy environment is needed.
   * - jf_lsc's proofs are of safety properties, apart from the bounded
       recovery time, so a bus unit that never releases a write passes them
       and only the tests catch it. The bus unit's ``bmc`` task reaches 16
       cycles, too few for a replay after a restart, which only the
       k-induction tasks cover. The bus harness lets a restore take any
       length and the device regions change in any state but RUN, looser
       than the specification. The recovery controller's transition model
       follows the RTL's structure, so a misreading shared by both would not
       be found. The scrub pointer order, the ``SCRUB_EN`` and initialized
       gating and the ``ECC_CORRECTED`` count are checked only in the tests.
     - Proofs at small sizes, written in one pass.
   * - Three branch points of jf_lsc are never hit: the correction backlog
       of the safe state saturating at 15, which needs a flipped PC bit held
       while the scrubber corrects 16 words, and the carry into the upper
       half of the cycle counter and the mismatch cycle's borrow, which need
       2^32 cycles.
     - No test holds that many corrections, and the cycle counter is not in
       the specification's test access table, so it cannot be preset.
   * - An upset in a flop of the reset synchronizer resets the whole block,
       which clears the log, the events and ``INTFAULT``.
     - The reset synchronizer is not protected.
   * - An upset in a pin flop of one core copy while the pin is released
       drives ``err_out_n_o`` low for the rest of that cycle, high for one
       cycle, and low again from the reload. The monitor sees a short glitch
       before the assertion.
     - The pin is the AND of the two copies' pin flops, as specified, so
       either copy asserts it at once.
   * - Verilator ignores the scope of ``$assertkill``, so every bound
       checker is off for the edges around each upset that a test forces,
       not only the checker of the upset unit.
     - Simulator limit.
   * - Most proofs apply reset only in the first step. The core and the
       rollback sequencer also have harnesses with reset at any step. The
       proofs model no upsets, constrain timers to small values, and the
       queue proof assumes the timestamp does not wrap. The end-to-end log
       proof is bounded at 20 cycles.
     - Proof size and run time in CI.
   * - The unit testbenches of ``jf_log`` and ``jf_rollback`` carry models
       written by the units' designers. Independence rests on the top-level
       reference model.
     - Only one model per unit was written.
   * - ``make gl-test`` simulates the netlist in Verilator on the cell
       functions of the platform's Liberty files. With the platform's
       Verilog cell models Verilator failed ``reset_values`` on a netlist
       that passes it on the Liberty functions (``STATE`` read 0x2 where the
       model expects 0x12). The cause in the Verilog models was not found.
     - ``make gl-reset`` runs the Verilog cell models in Icarus, which
       cannot run the class-based testbench.
