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
   * - jf_lsc with alternating reads and writes and the system always ready
       accepts 0.909 requests per cycle at the default build and 0.923 at
       max, below one per cycle, with no cycle in which the system port sat
       empty while a request waited. A read at ``MAX_READS`` 1 accepts one
       request every three cycles with a latency of two.
     - A write that takes the port ahead of a read fills the two-entry
       request buffer. The one-per-cycle target holds for read bursts and
       write bursts alone (``throughput_reads``, ``throughput_writes``).
   * - jf_lsc's reference model does not model SECDED corrections, so
       ``ECC_CORRECTED`` and its event are checked from the specification in
       ``scrub_commit_race`` only. The REPLAY, ECC, queue parity and state
       parity fatal causes are driven by no top-level test yet.
     - The model and tests were written in one pass.
   * - jf_lsc's bus unit testbench carries a model written by the unit's
       designer, which shares the designer's reading of the specification.
     - Only one model per unit was written. Independence rests on the
       top-level reference model.
   * - Mutant 4 of jf_lsc's table is killed by the bus unit testbench's
       random stimulus at the max build and seed 1, not by a directed case.
       The eqy proofs of mutants 2, 13 and 27 run at the smallest sizes, and
       the proof of 27 compares the check's clean bit only while the check is
       valid, which is how the controller reads it.
     - A directed case and larger proofs were not written in this pass.
   * - jf_lsc's RTL is not counted by ``make coverage``, has no proofs in
       ``make formal``, and has not been synthesized or laid out, so its
       800 MHz target is unmeasured.
     - Left for the closure of jf_lsc.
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
