=================
Microarchitecture
=================

Jackfish-FCU is built from eight units behind one top level, ``jf_fcu``. The
fault path runs from the input stage through the policy table into the
self-checking core, which drives the error-out pin. The rollback sequencer,
the event log and the register file hang off that path and never hold it up.

Units
=====

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - contents
   * - input stage
     - ``jf_input``
     - synchronizers, glitch filters, gated level, occurrence, sticky status
   * - policy table
     - ``jf_policy``
     - classification, escalation buckets and leak ticks, the E3 reductions
   * - reaction controller
     - ``jf_reaction``
     - fatal state, alarm, reset request handshake (two copies)
   * - error-out controller
     - ``jf_errout``
     - asserted state, minimum time, toggle, release, pin flop (two copies)
   * - self-checking core
     - ``jf_core``
     - both copies, comparator, reload, voted acknowledge flags, pin AND
   * - rollback sequencer
     - ``jf_rollback``, ``jf_rollback_pair``
     - one sequencer per pair, spare allocation, global state
   * - event log
     - ``jf_log`` and ``jf_log_*``
     - voted timestamp counter, occurrence queue, drain, FIFO, overflow
       count, first-fault capture
   * - register file
     - ``jf_regs`` and ``jf_regs_*``
     - APB4 slave, configuration and policy storage with parity, lock and
       key, events and interrupt, read-back mux

The leaf wrappers are ``jf_sync`` (two-flop synchronizer), ``jf_reset_sync``
and ``jf_ram``. ``jf_ram`` is built from flops up to 4,096 bits and from
ASAP7 ``fakeregfile_64x64`` macros above, which only the 64-entry log needs.
The macro has no simulation model in the PDK, so ``dv/models`` holds one
written from its Liberty pin list.

Shared widths, field positions, state codes and register offsets are
localparams in ``rtl/include/jf_defs.vh`` and ``rtl/include/jf_regmap.vh``.

Pipeline
========

The fast path holds one register level per stage and no arbitration. The
stage names follow the specification.

.. list-table::
   :header-rows: 1

   * - edge
     - registers
     - unit
   * - E0, E1
     - two synchronizer flops per line
     - ``jf_input``
   * - E2
     - filter counter, filtered level, gated level, occurrence
     - ``jf_input``
   * - E3
     - fatal, interrupt and per-pair requests, occurrence codes, buckets,
       escalated flags, status
     - ``jf_policy``, ``jf_input``
   * - E4
     - fatal state, alarm, pair sequencers
     - ``jf_core``, ``jf_rollback``
   * - E5
     - asserted state, reset request
     - ``jf_core``
   * - E6
     - pin flop in each copy
     - ``jf_core``

The E3 stage computes each fault's effective severity, including the bucket
compare, and reduces over all faults in one AND-OR tree per request. The log
reads the E3 codes one cycle later and never stalls the path.

Commands from the register file (status clears, acknowledges, release
requests, log pops, profile restarts and the checker self-test) are flops set
on the edge that ends the APB setup phase, so each takes effect on the edge
that completes its write. No path runs from an APB input to a unit without a
flop.

Protection
==========

Configuration words, policy words and every per-fault state word carry a
parity bit computed from the next-state value. Each checker ends in a
detector flop, and the detectors form the live internal-fault vector that
sets the fatal state, blocks the release, is recorded in ``INTFAULT`` and is
logged. The reaction and error-out state is duplicated in ``jf_core`` and
compared every cycle. The acknowledge flags that must survive a reload and
the timestamp counter are triplicated and voted. Each copy of the core and of
the timestamp counter is its own instance with ``keep_hierarchy``, so
synthesis cannot merge them.

Synchronizer flops are not protected. The glitch filter masks an upset there
that is shorter than the filter length plus one cycle, and with a filter
length of 0 such an upset cannot be told from a real fault.

Budgets
=======

At 480 MHz the period is 2.083 ns. No adder is wider than 32 bits in one
stage, apart from the 64-bit timestamp incrementer, whose carry is an AND
tree. Timers are 24 bits. The drain finds the lowest pending fault index with
a two-level search over 32-bit groups in one cycle, and the overflow count
adds a three-stage population count. The read mux is registered.
