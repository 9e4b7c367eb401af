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
     - The reset synchronizer had one chain in that run. It now has two
       (design review RST-1), and neither campaign has been run on the
       change.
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
   * - The checks in ``syn/report.tcl`` that both chains of every line,
       acknowledge and the reset keep two flops per bit, and that every
       second copy of a control word keeps its flops, have not run on a
       netlist. Their logic was run only against a stub netlist in
       ``tclsh``, and a Yosys run of the min build kept every copy.
     - ``make synth`` was not run with this change.
   * - The copy select of the log control words adds a parity tree and a
       multiplexer in front of the queue drain and the FIFO full flag, about
       five gate levels, and the APB transfer state gains the same in front
       of the setup decode. Their timing has not been measured.
     - ``make synth`` was not run with this change.
   * - An upset of ``pready`` or ``pslverr`` in a response or read wait cycle
       gives the host a wrong response, completes a read early with 0, or
       makes the host repeat a write, so a ``LOG_POP`` write pops twice. It
       is reported as CFG_PARITY for one cycle.
     - Both drive the port straight from a flop, as specified, and the slave
       does not look at ``penable`` to hold a response.
   * - On the min build the route from ISOLATED to the unused pair code
       cannot be reached, because its only pair cannot be isolated.
     - The min build has one pair and no spare.
   * - Mutant 24 of ``dv/mutants/mutants.tsv`` (all-ones padding of the
       tail parity in ``jf_log_queue``) now survives its test, because the
       padding of the last parity chunk holds an even number of bits on every
       build, so the mutant is equivalent. ``dv/mutants/queue_head_ts.eqy``
       proves it equivalent, but the row still names ``log/min``. The lines
       of mutants 1 and 29 are gone, because the FIFO and the queue now read
       the selected copy of their control words.
     - The internal-fault vector grew from 9 to 10 bits, and the table has
       not been updated.
   * - jf_lsc has unprotected control flops: the valid and fire bits of the
       delay line and compare path, the store queue's valid bits, pointers
       and check and release counts, the system port register, the request
       buffer's entries and control, the read tracker, the replay data, the
       device region and ``BOOT_PC`` registers, and the restore beat
       register. A single upset there can drop a commit or let a wrong or
       unchecked access reach the system.
     - The plan protects the safe state, the store queue entries, the
       recovery state and the compare path only. A reach of its own for
       jf_lsc's flops needs a campaign like Jackfish-FCU's.
   * - In jf_lsc a cleared write waits at the store queue head for as long
       as a read leaves the request buffer on every edge. Nothing is lost or
       reordered, but a program that polls normal memory in an unbroken run
       of reads, within ``MAX_READS`` and a short read latency, can hold back
       its own earlier write with no fixed bound.
     - Reads take the port first so that alternating traffic runs at one
       request per cycle. A cleared write that lost the port on one edge
       could take it on the next, which costs a read only when reads leave
       on two edges in a row, but that rule is not in the specification or
       the RTL yet.
   * - jf_lsc's reference model does not follow the request buffer or the
       queue contents, so reads going first and a write waiting only while a
       read leaves are checked in ``store_full_same_word`` and the rate tests,
       not under random traffic. ``STATUS.HOLD`` for a device read still in
       flight at the stop, and ``m_in_o`` on the edge after the replay is
       released, are not predicted.
     - The model checks the system port's order by the commit rules only.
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
       mutants 2, 13 and 27 run at the smallest sizes, and the proof of 27
       compares the check's clean bit only while the check is valid, which is
       how the controller reads it.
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
   * - jf_lsc's bound checkers do not run at the end-to-end level with
       Jackfish-FCU.
     - The end-to-end build does not read ``dv/lsc/checkers/checkers.f``.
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
