============
Known issues
============

The items below are open targets, weaknesses found by tests, the campaign,
the mutants or reading, and limits of the checks, each with its reason.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - The ``make pnr-lsc`` figures are from jf_lsc before every flop group
       was checked. The synthesis was rerun on the final RTL (+17.5 ps setup
       at WC), the layout was not.
     - The layout needs the machine to itself, at the start of a session.
   * - In ``make campaign`` and ``make campaign-long`` 32 reported runs had
       an output differ from the golden run before the internal fault was
       reported.
     - Not analysed run by run. A check reports on the edge after it sees
       an upset, so an output driven from the upset flop can differ first.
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
   * - A reset chain flop stuck at 0 after release keeps RST_SYNC live, so
       the pin cannot be released until the next reset.
     - Two chains that keep disagreeing cannot be told from a broken chain.
   * - An upset of ``pready`` or ``pslverr`` in a response or read wait cycle
       gives the host a wrong response, completes a read early with 0, or
       makes the host repeat a write, so a ``LOG_POP`` write pops twice. It
       is reported as CFG_PARITY for one cycle.
     - Both drive the port straight from a flop, as specified, and the slave
       does not look at ``penable`` to hold a response.
   * - On the min build the route from ISOLATED to the unused pair code
       cannot be reached, because its only pair cannot be isolated.
     - The min build has one pair and no spare.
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
       buffer's tail and head entries) are proved equivalent by
       ``lsc_reqbuf_entry.eqy`` at ``STORE_DEPTH`` 4 only, and only with the
       buffer popped while its head is valid. The bus checker asserts that
       in the tests and the bus proofs, but the eqy environment assumes it.
     - Larger proofs were not written.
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
   * - ``lsc_control_flop_fatal`` is a listed known failure on every build.
       After a deposit into ``u_ctrl.freeze_mismatch_q`` in STOPPED, FAILED
       comes on the specified edge, but the MISMATCH event is also set one
       edge earlier, which the reference model does not predict. Its runs on
       the min and default builds are left out of ``make coverage``.
     - The specification does not say which events an upset of a recovery
       control flop may set before FAILED.
   * - In ``make campaign-lsc`` five reported runs (upsets of
       ``u_bus.sys_addr_q`` or ``sys_wdata_q`` while the system accepted the
       request) let a wrong access reach the system before ``fatal_o`` rose.
     - The port register is checked on the edge after it is loaded, see the
       row on the port register above.
   * - jf_lbist has not been synthesized or laid out, so its 800 MHz clock is
       not measured, and it is not counted in ``make coverage`` or proved in
       ``make formal``. Its synthesis needs ``OPENROAD_CLKGATE`` defined, so
       that ``jf_clock_gate`` maps to the platform's clock gate cell, and a
       check that exactly one such cell is in the netlist.
     - Not started. The block's first version lands with its tests.
   * - jf_lbist changes ``cut_scan_en_o``, ``cut_test_mode_o`` or
       ``cut_iso_o`` on the edge of the last CUT pulse before a settle (the
       last functional pulse at the start of a session, the last capture
       pulse, an abort in TEST and the last pulse in the CUT reset). The CUT
       takes the old value on that pulse, but these nets are not timed at
       speed, so the change races the pulse on a net whose hold is not
       checked. The CUT-interface checker follows the specification's rule
       and allows it.
     - The specification reads a change at edge E as a change in a cycle
       with the clock off after it. Moving each change one edge after the
       last pulse, and the test-time formula with it, would remove the
       race. Not done yet.
   * - jf_lbist's CUT control flops (the gate enable, test mode, isolation
       and CUT reset flops, the hand-back phase and count) and the
       sequencer's phase are single flops. One upset can reset, clamp or
       stop the clock of the CUT while it is in normal use, and nothing
       reports it.
     - Three voted copies kept apart in synthesis would close it. Not built.
   * - jf_lbist's RELEASE has no timeout. A system that never drops the
       acknowledge holds jf_lbist in RELEASE, which shows only through
       refused periodic starts raising ``timeout_o``.
     - The plan gives no bound for the acknowledge's fall.
   * - jf_lbist's configuration parity misses two cases. A ``CTRL`` write
       recomputes the parity of ``CTRL`` from the current ``LOCK`` flop, so
       an upset of ``LOCK`` followed by a ``CTRL`` write is not detected, and
       ``IRQ_ENABLE`` and the APB write data flops carry no parity.
     - Found by reading the register file. Not fixed yet.
   * - Rows 2 and 13 of jf_lbist's mutant table are waived by reasoning (a
       counter reset value reloaded before it is read, and the read address
       capture used only in a read's wait state). An eqy proof of row 2 did
       not close by induction.
     - No proof was found in the time given.
   * - jf_lbist's ``FAIL_COUNT`` saturation is not driven by any test, because
       it needs 65,535 failing sessions. Sessions at the min build with fewer
       than 25 unload pulses never reach the MISR's top bit, so only the longer
       tests exercise its feedback. The system model changes ``test_ack_i``
       only at falling edges of ``clk``, so an acknowledge seen one cycle late
       by the synchronizer is not modelled.
     - The first needs too long a run for CI. The other two are limits of
       the tests as written.
