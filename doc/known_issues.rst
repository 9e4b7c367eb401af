============
Known issues
============

The items below are open targets, weaknesses found by tests, the campaign,
the mutants or reading, and limits of the checks, each with its reason.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - In ``make campaign`` and ``make campaign-long`` 30 and 31 reported
       runs had an output differ from the golden run before the internal
       fault was reported.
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
   * - While the chains of a line differ, the glitch filter repeats its last
       sample. A one-cycle upset of one chain flop at the end of a run
       therefore lengthens the run by one cycle, so a glitch of exactly ``L``
       cycles can pass a filter of length ``L``, and one at the start of a
       run shortens it by one. The same holds for the acknowledge
       synchronizers of the three blocks.
     - Two chains cannot tell an upset from a chain that samples one edge
       late, which the filter must follow.
   * - Two one-cycle upsets, one in each chain's first flop on consecutive
       cycles (chain B, then chain A), look like a pulse that chain B
       sampled one edge late. On a fault line they can make an occurrence,
       and on an acknowledge an acknowledge pulse (in jf_lsc a rollback
       request or an isolation, in jf_lbist an acknowledge edge), with no
       chain fault.
     - A double upset. A single upset is masked, delays an edge by one
       cycle, masks a one-cycle pulse or is reported.
   * - A pulse on a fault line or acknowledge narrower than one clock period
       plus the first flops' setup and hold window can be missed, and when
       one chain captures it on two edges and the other on none it sets the
       chain fault, which is fatal in Jackfish-FCU.
     - No two-chain rule can tell such a pulse from a chain flop stuck for
       two cycles. The specifications give this minimum width.
   * - jf_lsc's and jf_lbist's proofs feed both chains of the acknowledge
       synchronizer from one input, so the late-chain rule is checked in
       these blocks only by their tests and by the unit proof
       ``jf_ack_sync_prove`` of ``make formal``.
     - The block proofs were written before the rule and target other
       properties.
   * - In jf_lsc a one-cycle ``rb_req_i`` pulse in RUN freezes the pair,
       which stays FROZEN with ``mismatch_o`` low and no event until a full
       request, an isolation, a fatal cause or a reset.
     - As specified. Jackfish-FCU raises ``rb_req_o`` for a whole four-phase
       handshake, never for one cycle.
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
   * - In jf_lsc an upset of a request buffer valid bit or of the read
       tracker can send a stale normal read, or one read over the limit, on
       the edge before FAILED stops the pair.
     - These groups are checked on the edge after the upset, to keep the
       port paths short. The port register itself holds a request back in
       the cycle its parity fails.
   * - An upset of a jf_lsc device region register (``DEV0`` or ``DEV1`` base
       or mask) in RUN can class a device read accepted on the next edge as
       a normal read. It loads the port register on the edge FAILED is
       entered and stays there until the system takes it, so one device read
       can reach the system unchecked.
     - Blocking reads on that edge needs a new input of ``jf_lsc_bus``, which
       the bus unit testbench and the bus proofs do not yet connect.
   * - An upset that lowers jf_lsc's ``pready`` in a write's response cycle
       makes the host start the transfer again, so the write is done twice,
       on the FAILED edge. After FAILED, a self-test that an upset of the
       sequencer started runs on, and the specification leaves ``SELFTEST``
       and ``SELFTEST_DONE`` open in that case.
     - The slave does not look at ``penable``, as in Jackfish-FCU, and FAILED
       does not stop the self-test sequencer.
   * - After an upset of jf_lsc's self-test sequencer the specification
       leaves ``SELFTEST`` and the ``SELFTEST_DONE`` event open from edge
       t + 2, and it leaves ``CYCLE_HI`` open after an upset of a read's word
       select and the restore beats after an upset of the safe-state
       control. The reference model does not check them. Not tested at the
       top level: an APB write whose ``pready`` an upset lowers, and upsets
       of the recovery controller's run, stop, restore and pending flops.
       Multi-bit flops are mostly upset in bit 0 only.
     - The specification leaves these open, and the tests were written in
       one pass.
   * - jf_lsc's reference model does not predict ``STATUS.HOLD`` for a
       device read still in flight at the stop, or ``m_in_o`` on the edge
       after the replay is released.
     - The model checks these edges by the commit rules only.
   * - After a test deposits a wrong value into a bus control flop of jf_lsc
       (a store queue count, a request buffer flag or a read count), the
       reference model stops predicting the system port until the next
       reset. Only the commit checks run in that window.
     - The specification leaves the port open until FAILED.
   * - jf_lsc's bus unit testbench carries a model written by the unit's
       designer, which shares the designer's reading of the specification.
     - Only one model per unit was written. Independence rests on the
       top-level reference model.
   * - Mutant 4 of jf_lsc's table is killed by the bus unit testbench's
       directed ``test_tail_checks`` at the max build only. The eqy proofs of
       mutants 27 and 41 run at the smallest sizes, and the proofs of 27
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
   * - One line and five branch points of jf_lsc are never hit. The line is
       the branch of the control parity for a write of ``CTRL`` and
       ``IRQ_ENABLE`` on the same edge, which cannot happen because a write
       selects one word, so it is dead code and should be removed. The
       branches are the correction backlog of the safe state saturating at
       15, which needs a flipped PC bit held while the scrubber corrects 16
       words, and the carry into the upper half of the cycle counter and
       its inverted copy and the mismatch cycle's borrow and its inverted
       copy, which need 2^32 cycles.
     - Found in ``make coverage``. No test holds that many corrections, and
       the cycle counter is not in the specification's test access table,
       so it cannot be preset.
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
   * - A disagreement between the voted copies of a jf_lbist CUT control
       group is not reported. A copy with a permanent fault leaves its group
       unprotected without a sign, and a second fault in that group reaches
       the CUT.
     - Each copy is reloaded from the vote, which masks one upset. Reporting
       a disagreement was not specified.
   * - jf_lbist's ``test_req_o`` flop, the registered signature compare
       (``u_misr.match_q``), the held fault levels, the outcome, the event
       and counter pulses and the request and period timers are single
       unchecked flops. An upset can send the system a one-cycle request,
       turn a failing signature into PASS in the cycle COMPARE reads it,
       drop a FAIL before Jackfish-FCU samples it, or move a timeout or a
       periodic start.
     - The architecture's protection covers the configuration, the session
       state and the CUT controls. These flops were left out of the voted
       groups.
   * - An upset of jf_lbist's APB write data between the setup and the write
       is reported as CFG_PARITY, but the wrong value stays written, with
       parity that agrees, until software writes it again.
     - The parity is taken from the bus, so the register's own parity
       follows the upset value.
   * - A state fault of jf_lbist in the first cycle of SETUP hands the CUT
       back with one missed pulse and no CUT reset, and the session-end bound
       of the specification holds only without a state fault, because one in
       RESET or RELEASE restarts the hand-back.
     - As specified. Isolation has not risen in that cycle.
   * - jf_lbist's proofs cut the register file at its outputs, so its
       refusal rules, lock, parity and APB slave are not proved, and the
       configuration is assumed held during a session, apart from
       ``PERIODIC`` falling and ``PERIOD`` going to 0. The session-end
       bound is proved bounded (depth 72) within small limits and with the
       acknowledge falling within 2 cycles. A CUT pulse is taken as the gate
       enable of the cycle before, without the latch. No upset is modelled,
       and the induction rests on harness invariants on sequencer internals.
       Property 2 proves the timing of the MISR step, not the word's value.
     - Proof size and run time in CI. Signature values rest on the tests
       against the reference model.
   * - ``clock_enable_upsets`` turns every assertion and cover point off
       around its upsets of ``u_seq.clk_en_q``, because Verilator's
       ``$assertoff`` is global. In its three FAIL cases the reference model
       does not predict the signature, so only the outcome is checked. The
       upset tests of jf_lbist land every upset mid-cycle.
     - The upset breaks the sequencer checker's invariants on purpose.
   * - jf_lbist's netlist has had neither ``make gl-test`` nor a reset check
       from X. The 250 ps limit on the ``cut_clk_o`` delay is the SDC's own,
       because the specification gives none, and the CUT's clock tree is not
       modelled.
     - Not done yet.
   * - The eqy proofs of jf_lbist's mutant table compare the vote of each
       voted group, not each copy. Rows 4 and 20 name text that occurs more
       than once in ``jf_lbist_ctrl.v``, so ``dv/mutants/run.sh`` cannot move
       them when lines shift, and their line numbers are checked by hand.
     - The voted copies are tested by upset in ``vote_upsets``.
   * - jf_lbist's RELEASE has no timeout. A system that never drops the
       acknowledge holds jf_lbist in RELEASE, which shows only through
       refused periodic starts raising ``timeout_o``.
     - The plan gives no bound for the acknowledge's fall.
   * - jf_lbist's ``FAIL_COUNT`` saturation is not driven by any test, because
       it needs 65,535 failing sessions. Sessions at the min build with fewer
       than 25 unload pulses never reach the MISR's top bit, so only the longer
       tests exercise its feedback.
     - The first needs too long a run for CI. The second is a limit of the
       tests as written.
