============
Known issues
============

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - The fault-injection campaign (2,000 area-weighted upsets, Weibull
       durations with shape 0.7 and scale one cycle, default build, filter
       of 1 to 15 cycles on every line) gives 96.10% masked or reported when
       every flop is compared at the end, short of the 99% target. Leaving
       unused log-store words out of that comparison gives 99.50%. The 8
       unsafe misses all hit the unprotected escalation leak counters in
       ``jf_policy``, and the 2 safe misses hit a rollback event flop and a
       synchronizer flop.
     - The leak counters carry no parity yet. The harness in
       ``dv/campaign`` has no make target yet, so the figure comes from a
       manual run of it.
   * - ``make coverage`` and ``make mutants`` are not part of CI although
       every unit now runs at the top level. The targets exit with an error.
     - The coverage exclusions and the mutant table are not finished.
   * - The formal proofs apply reset only in the first step, model no
       upsets and constrain the timers to small values (listed in each
       harness).
     - Proof size.
   * - No committed top-level test forces an upset into one copy of the
       core. The reload is covered through ``TEST.MISMATCH`` only.
     - The test needs a hierarchical force into the design.
   * - ``make pnr`` has not completed a layout, so routing, DRC, slow and
       fast corner slack and the gate-level check are unmeasured.
     - The layout run did not finish.
   * - ``make synth`` times the design before placement only, with an
       ideal clock.
     - Layout has not run, see above.
   * - The seven flops in ``jf_log`` that hold the previous internal-fault
       detector levels have no parity, so an upset there can log a spurious
       internal fault or miss one entry.
     - Found in design, not yet fixed.
   * - The unit testbenches of ``jf_log`` and ``jf_rollback`` carry models
       written by the units' designers. Independence rests on the top-level
       reference model.
     - Only one model per unit was written so far.
   * - The ``jf_regs`` checker watches the slave side of APB only. A master
       that drops ``psel`` in mid-transfer is not flagged.
     - Not yet written.
   * - The voted previous-acknowledge flags reset to 0, so an ``err_ack_i``
       held high across a reset reads as a rise two edges later and counts
       as the acknowledge of the assertion that starts at reset.
     - Found by reasoning during the proofs. The specification does not yet
       say which is wanted.
   * - A write to ``ERR_CFG`` or ``ERR_PERIOD`` is judged while the pin is
       asserted at ``[S-1]`` but lands at S + 1. A release on edge S lets the
       first released phase run with the old setting, so the monitor can see
       one irregular phase.
     - Found by reasoning, not yet covered by a test or fixed.
