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
     - two synchronizer chains per line, glitch filters, gated level,
       occurrence, sticky status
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

The leaf wrappers are ``jf_sync`` (two-flop synchronizer), ``jf_ack_sync``
(two ``jf_sync`` chains with held copies, for the acknowledges),
``jf_reset_sync`` and ``jf_ram``. ``jf_ram`` is built from flops up to 4,096 bits and from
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
     - two flops in each of the two synchronizer chains of a line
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

Error-out release
=================

The previous acknowledge level in ``jf_core`` resets high and stays high until
the acknowledge synchronizer holds a real sample of ``err_ack_i``. Three fill
flags, set on edges 0, 1 and 2 after reset, mark that point, and from edge 3
the level follows ``err_ack_s``. An acknowledge that rose before reset ended
therefore reads as a steady high and is never counted as a rise. The seen
flag is cleared only when the pin as a whole starts or ends an assertion,
found by comparing the OR of the two copies' asserted states with a voted copy
of that OR from the previous edge. An upset that starts or releases one copy
alone therefore keeps an acknowledge that was already seen. The fill flags and
the previous pin state are triplicated and voted with the other acknowledge
flags, so an upset in one of them is corrected and reported as VOTE.

The register file judges a write to ``ERR_CFG`` or ``ERR_PERIOD`` against the
asserted state and against the pin release decided for the same edge, which
``jf_core`` exports from the comparison above. A write that meets the release
is rejected, so the mode and period cannot change between the release edge
and the next assertion start, and every released phase runs with the setting
held at the release. This adds a combinational path from the release terms of
the copies, which contain the minimum-time and alarm compares, to the write
decision and the ``pslverr`` flop. The fatal path does not pass through it.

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

Every flop group is listed below. A detector flop is not listed, because an
upset that sets it is reported through ``INTFAULT`` like the fault it
watches.

.. list-table::
   :header-rows: 1

   * - unit
     - flops
     - protection
     - an upset is
   * - ``jf_input``
     - synchronizers, two chains of two flops per fault
     - chains compared
     - masked when it lasts one cycle, otherwise reported as FAULT_SYNC
       unless the fault is ignored
   * - ``jf_input``
     - chain disagreement flags, one per fault
     - none
     - masked
   * - ``jf_input``
     - filter counter, filtered level, gated level, occurrence, status
     - parity per fault
     - reported as INPUT_PARITY
   * - ``jf_policy``
     - E3 request word
     - one parity bit
     - reported as POLICY_PARITY
   * - ``jf_policy``
     - codes, buckets, escalated flags
     - parity per fault
     - reported as POLICY_PARITY
   * - ``jf_policy``
     - leak counter and tick flop
     - parity per profile
     - reported as POLICY_PARITY
   * - ``jf_core``
     - reaction and error-out state, pin flops
     - two copies compared
     - reported as MISMATCH
   * - ``jf_core``
     - acknowledge flags
     - three voted copies
     - corrected, and reported as VOTE
   * - ``jf_rollback``
     - pair state, attempt, recurrence flag, timers, request, isolate
     - parity per pair, unused state code decoded as FAILED
     - reported as PAIR_PARITY
   * - ``jf_rollback``
     - ``RB_DONE`` and ``PAIR_ISOLATED`` event flops
     - one parity bit
     - reported as PAIR_PARITY
   * - ``jf_log``
     - timestamp counter
     - three voted copies
     - corrected, and reported as VOTE
   * - ``jf_log``
     - previous internal-fault levels
     - one parity bit
     - reported as LOG_PARITY
   * - ``jf_log``
     - queue entries
     - parity per 96-bit chunk and per timestamp
     - reported as LOG_PARITY
   * - ``jf_log``
     - queue occupancy and drain index, FIFO count, pointers and flags
     - one parity bit per unit, count above ``LOG_DEPTH`` checked
     - reported as LOG_PARITY
   * - ``jf_log``
     - FIFO head and second entry
     - entry parity
     - reported as LOG_PARITY
   * - ``jf_log``
     - FIFO bypass word, log store and its read register
     - entry parity
     - reported as LOG_PARITY when the entry moves into the second entry,
       masked when the word holds no entry
   * - ``jf_log``
     - overflow pipeline and count, first-fault capture
     - parity per stage and per capture
     - reported as LOG_PARITY
   * - ``jf_regs``
     - configuration, policy, injection and lock words
     - parity per word
     - reported as CFG_PARITY until the word is rewritten
   * - ``jf_regs``
     - transfer flops, command flops (write strobes and commands) and read
       selects
     - one parity bit
     - reported as CFG_PARITY
   * - ``jf_regs``
     - read data
     - one parity bit
     - reported as CFG_PARITY
   * - ``jf_regs``
     - event flops (``EVENTS``, ``INTFAULT``, ``irq_o``)
     - one parity bit
     - reported as CFG_PARITY
   * - ``jf_ack_sync``
     - synchronizers, two chains of two flops per acknowledge
     - chains compared
     - masked when it lasts one cycle, otherwise reported as ACK_SYNC
   * - ``jf_ack_sync``
     - held copies, two per acknowledge
     - copies compared
     - reported as ACK_SYNC
   * - ``jf_ack_sync``
     - chain disagreement flags and the held level
     - none
     - masked
   * - ``jf_fcu``
     - reset synchronizer
     - none
     - missed

A fault line passes through two synchronizer chains, and a sample counts
toward the glitch filter only in a cycle in which both chains show it. An
upset in one chain therefore never moves the filtered level, whatever the
filter length. It only restarts the qualifying run, which delays a real edge
by the length of the upset at most. A disagreement flag per line remembers
the previous cycle, and two consecutive cycles of disagreement on a line that
is not ignored set the FAULT_SYNC detector. The chains cost no register level,
so the fast path keeps its six cycles. An upset in a disagreement flag either
does nothing or moves a detection by one cycle.

The acknowledges use the same two chains, followed by two held copies that
move only when the chains agree. The level seen by the units moves only when
both copies agree, and holds its previous value while they differ. An upset in
a chain or a copy can therefore delay an acknowledge edge but never make one.
Two consecutive cycles of chain disagreement, or any difference between the
copies, set the ACK_SYNC detector. The held level flop is read only while the
copies differ, which is itself reported. The two chains of every input are
separate instances with ``keep_hierarchy``, so synthesis cannot merge them.

An upset in the reset synchronizer resets the whole block, which asserts the
pin and clears the log and ``INTFAULT``.

The bypass word of the FIFO and the read register of the store reload on
every cycle. Each is used only by a pop on the next edge, which moves it into
the second entry, where its entry parity is checked. A log-store word outside
the occupied range, or holding one of the two oldest entries, is written
before it is read again.

Three rules keep a corrupted log control word from lasting. The unused
occupancy code of the queue acts as two entries held, so the occupancy is
legal again on the next edge. The FIFO counts as full at any count of
``LOG_DEPTH`` or more, so a count pushed above the depth stops the writes and
comes down with the pops while it is reported. The read pointer takes the
write pointer on every edge after a cycle with the FIFO empty, so a pointer
upset lasts at most until the log is next empty.

A pair sequencer that holds the unused state code enters FAILED on the next
edge and counts as FAILED in the meantime. Its isolate flop keeps its value
in FAILED, so an isolated pair whose state is upset is never put back in
service.

The leak counters, the tick flops, the previous internal-fault levels and the
rollback event flops all reload on every cycle, and their parity is computed
from the next-state value, so an upset keeps its detector live for one cycle.
The leak parity is taken from the incremented count beside the wrap compare,
so the compare drives only one more mux. None of these checks is on the fast
path.

Budgets
=======

At 480 MHz the period is 2.083 ns. No adder is wider than 32 bits in one
stage, apart from the 64-bit timestamp incrementer, whose carry is an AND
tree. Timers are 24 bits. The drain finds the lowest pending fault index with
a two-level search over 32-bit groups in one cycle, and the overflow count
adds a three-stage population count. The read mux is registered.
