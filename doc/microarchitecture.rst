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
``jf_reset_sync``, ``jf_copy_reg`` (the second copy of a control word) and
``jf_ram``. ``jf_ram`` is built from flops up to 4,096 bits and from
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
     - chain disagreement flags and chain A's previous samples, one each per
       fault
     - none
     - masked while the chains agree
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
     - two copies per unit, the first with one parity bit
     - corrected, and reported as LOG_PARITY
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
     - transfer state
     - two copies, the first with its own parity bit
     - corrected, and reported as CFG_PARITY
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
     - chain disagreement flags, chain A's previous samples and the held
       level
     - none
     - masked while the chains and the held copies agree
   * - ``jf_reset_sync``
     - two chains of two flops
     - chains compared
     - masked when it lasts one cycle, otherwise reported as RST_SYNC
   * - ``jf_reset_sync``
     - chain disagreement flag
     - none
     - masked

A fault line passes through two synchronizer chains. While they agree, the
glitch filter takes their common value. A chain that samples an edge one
cycle late makes them differ for one cycle, or for two cycles in opposite
directions when the input moves again on the next edge, and the filter then
follows the late chain. In a cycle in which the chains differ it repeats its
last sample, which is the filtered level, inverted while the counter runs, so
no flop holds it. When both chains have moved in opposite directions it takes
the other value. A flag per line remembers whether the chains differed in the
previous cycle and a second one holds chain A's previous sample. The same
difference on two consecutive cycles, on a line that is not ignored, sets the
FAULT_SYNC detector. A one-cycle upset in one chain can therefore delay an edge
by one cycle or mask a one-cycle pulse, a longer one is reported, and neither
moves the filtered level to a value that the other chain did not show. The
chains and the sample select cost no register level, so the fast path keeps
its six cycles. An upset in either flag does nothing while the chains agree.

The acknowledges use the same two chains, flags and rule in ``jf_ack_sync``,
followed by two held copies. While the chains agree each copy loads its own
chain. While they differ both hold, or both invert when both chains have moved
in opposite directions, so the copies follow the late chain as the filter
does. The level seen by the units moves only when both copies agree, and holds
its previous value while they differ. An upset in a chain or a copy can
therefore delay an acknowledge edge by one cycle or mask a one-cycle
acknowledge, but never make one. The same difference on two consecutive
cycles, or any difference between the copies, sets the ACK_SYNC detector. The
held level flop is read only while the copies differ, which is itself
reported. ``jf_lsc`` and ``jf_lbist`` use the same unit. The two chains of
every input are separate instances with ``keep_hierarchy``, so synthesis
cannot merge them, and ``make synth`` checks that each chain of every line,
every acknowledge and the reset keeps two flops per bit.

The reset is released through two chains as well, both cleared by ``rst_n``
and each loading 1. The internal active-low reset is the OR of the two chain
outputs, so it is asserted only while both chains hold 0, and ``rst_n`` still
asserts it at once because it clears both. An upset pulls at most one chain
low after release, which resets nothing and leaves no glitch on the internal
reset. The chains are compared, and two consecutive cycles apart set
RST_SYNC. The disagreement flag sits in ``jf_reset_sync`` and
is cleared by ``rst_n`` itself. The RST_SYNC detector flop sits in ``jf_fcu``
and is reset by the internal reset, so it is cleared by every real reset and
by nothing else.

The bypass word of the FIFO and the read register of the store reload on
every cycle. Each is used only by a pop on the next edge, which moves it into
the second entry, where its entry parity is checked. A log-store word outside
the occupied range, or holding one of the two oldest entries, is written
before it is read again.

The control words of the queue (occupancy and drain index) and of the FIFO
(count, pointers, head valid and bypass flags) are each held in two copies.
The first copy carries a parity bit, and the unit runs from the second copy
in any cycle in which that parity fails. Both copies reload from the value
used, so an upset of either copy, or of the parity bit, is corrected on the
next edge and changes no entry, count or order. A parity failure or a
difference between the copies is reported as LOG_PARITY. Each second copy is
a ``jf_copy_reg`` instance with ``keep_hierarchy``, because synthesis merges
flops that load the same value, and ``make synth`` checks that they survive. The parity tree of
the FIFO word (19 bits at the default size) and the copy select sit in front
of the full flag, which the drain reads, so that path is longer by about five
gate levels. The transfer state of the APB slave is protected the same way,
with a parity bit of its own, because a corrupted state would drop, repeat
or misanswer a transfer.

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

Lockstep comparator
===================

``jf_lsc`` is the second top level, with its own file list ``rtl/jf_lsc.f``.
It sits beside one core pair. The delay line holds M's outputs for ``LAG``
cycles and hands M's inputs to C ``LAG`` cycles late. The comparator checks
each of M's cycles against C's in a three-stage pipeline, and a clean check
commits the retire into the safe state and releases the bus request to the
system. The recovery controller stops the pair on a mismatch or a rollback
request, lets the bus unit drain, streams the safe state back into both cores
and restarts them. The check path never waits for the bus unit or the register
file.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - contents
   * - delay line
     - ``jf_lsc_lag``
     - M's other-input register, ``LAG`` stages of M's compare vector with
       its request and valid bits, ``LAG`` stages of M's inputs on their way
       to C
   * - comparator
     - ``jf_lsc_cmp``
     - compare input, group flags, check register, the retire carried to the
       commit, self-test sequencer
   * - bus unit
     - ``jf_lsc_bus``, ``jf_lsc_bus_reqbuf``, ``jf_lsc_bus_reads``
     - request buffer, store queue, system port register, read tracker,
       device-read gate, replay register, zero hold
   * - safe state
     - ``jf_lsc_ckpt``
     - state words in ``jf_ram``, PC register, commit port, scrubber, restore
       streamer, correction count
   * - recovery controller
     - ``jf_lsc_ctrl``
     - state register, synchronizers for ``rb_req_i`` and
       ``pair_isolate_i``, run and stop, fatal causes, the outputs to
       Jackfish-FCU
   * - register file
     - ``jf_lsc_regs``
     - APB4 slave, control and device regions, syndrome capture, counters,
       cycle counter, interrupt

``jf_lsc`` shares ``jf_sync``, ``jf_ack_sync``, ``jf_reset_sync`` and
``jf_ram`` with Jackfish-FCU. ``jf_lsc_secded_enc`` and ``jf_lsc_secded_dec``
are the combinational encoder and decoder of the extended Hamming (39,32) code
used for the safe state. The 32 data bits sit at the code positions that are
not powers of two, the six check bits at positions 1 to 32, and the overall
parity in bit 38. The all-zero word is the code word of 0. At 39 bits a word
the safe state takes 624 to 2,496 bits. This is below the 4,096-bit limit of
``jf_ram``, and the safe state is built from flops in every build. Widths,
field positions, state codes and register offsets are localparams in
``rtl/include/jf_lsc_defs.vh`` and ``rtl/include/jf_lsc_regmap.vh``.

Check and commit pipeline
-------------------------

The rows below follow one cycle ``t`` of M, with ``X = t + LAG + 2`` the
check edge.

.. list-table::
   :header-rows: 1

   * - edge
     - registers
     - unit
   * - t
     - first delay stage: M's compare vector, the request accepted flag
       (``m_req_valid_i`` and ``m_req_ready_o``) and the valid bit
       (``m_run_o`` in that cycle). A request also enters the request
       buffer.
     - ``jf_lsc_lag``, ``jf_lsc_bus``
   * - t + 1 to t + LAG - 1
     - further delay stages
     - ``jf_lsc_lag``
   * - t + LAG
     - compare input: M's delayed vector and C's vector straight from its
       ports, both padded with zeros to ``NUM_GROUPS`` groups, the accepted
       flag, the valid bit, and a parity bit over the accepted flag and M's
       request and retire fields
     - ``jf_lsc_cmp``
   * - t + LAG + 1
     - one flag per group, the parity check result, the valid bit, 11
       control bits with their own parity bit, and the retire data and next
       PC as 39-bit code words
     - ``jf_lsc_cmp``
   * - X
     - check register: valid, clean, the control bits and their parity bit,
       the two code words. The state becomes FROZEN on a mismatch.
     - ``jf_lsc_cmp``, ``jf_lsc_ctrl``
   * - X + 1
     - commit into the safe state and the bus unit. ``mismatch_o``, the
       syndrome and ``MISMATCH_COUNT`` after a mismatch.
     - ``jf_lsc_ckpt``, ``jf_lsc_bus``, ``jf_lsc_ctrl``, ``jf_lsc_regs``

The delay line clears its valid and accepted bits on a stop and leaves the
vectors alone, because the valid bits gate them. The group stage XORs the two
input registers and ORs each 32-bit group. The controller decides the freeze
from the flag-stage registers (any group flag, the parity check or a failed
control parity) in the cycle before X. The state is therefore FROZEN on X
itself, and ``mismatch_o`` rises on ``X + 1``.

The carried control bits are the request accepted flag, the request direction,
``ret_valid``, ``ret_bus``, ``ret_wr_en`` and the 6-bit index. They, the
retire data and the next PC are taken from M's compare input register, the
same bits that were compared. The data and PC are encoded at the flag stage
and written into the safe state unchanged. No copy that was not compared is
written, and an upset after the flag stage reaches the safe state as a
correctable word.

The control parity is checked again behind the check register. A failure
withdraws the clean check (``chk_clean_o`` low), and that cycle does not
commit. In RUN the controller treats a valid check that is not clean as a
mismatch, so the pair freezes on ``X + 1`` and the freeze is counted and
captured as a mismatch checked on that edge.

A check commits when it is valid and clean and the state at ``[X]`` is RUN.
The commit acts on ``X + 1``.

.. list-table::
   :header-rows: 1

   * - carried bits
     - action
   * - ``ret_valid``, ``ret_wr_en``, index below ``STATE_WORDS``
     - state word written
   * - ``ret_valid``
     - PC register loaded
   * - request accepted, write
     - write counted as checked
   * - request accepted, read
     - read marked as checked
   * - ``ret_valid``, ``ret_bus``
     - replay released if it holds an answered device read, otherwise the
       oldest unreleased write released

An index of ``STATE_WORDS`` or more writes no word, and the PC still commits.

Self-test
~~~~~~~~~

A start pulse from the register file on edge W makes the compare input load
the patterns in place of the vectors on edges ``W + 1`` to ``W + 33``, with
the valid and accepted bits forced low. Nothing is checked or committed. The
differing bit is placed on M's side for even bit positions and on C's side for
odd ones, which exercises both input registers. A 6-bit step counter
judges each pattern two edges after it was loaded and ends the run on
``W + 35``. The comparator takes the start pulse in any state. The STOPPED
rule is applied only by the register file.

Bus unit
--------

Request buffer
~~~~~~~~~~~~~~

The request buffer is a two-entry skid buffer (head and tail).
``m_req_ready_o`` is a flop that is high while the tail is empty. An entry
holds 71 bits: direction, address, data, strobes, a device flag and a parity
bit over direction, address, data and strobes. The device flag and the parity
bit are computed as the request arrives, from the device region registers of
that cycle.

Each entry also holds a same-word mask with one bit per store queue slot. On
arrival every slot's word address (``addr[31:2]``) is compared with the
request's, and the result is registered. When a write leaves the head for slot
s, the entries behind it take their bit s from their own compare with that
write, because their registered compare was made against the slot's previous
write. A read at the head is held while any slot in its mask is valid.

Read checks arrive in request order. A 4-bit count holds the reads that left
the buffer before their check (at most ``LAG + 3``), and a check goes to them
first, then to an unchecked read at the head, then to the tail.

The head leaves the buffer as follows:

* A write enters the store queue when the queue is not full.
* A read outside the device regions loads the system port register when the
  read tracker has room, no same-word hold applies and the port register is
  free.
* A device read goes through the device-read gate.

On a stop the buffer is emptied, apart from writes at its front that are
already checked and released. The store queue passes their number (0 to 2),
and they enter the queue during DRAIN.

Store queue
~~~~~~~~~~~

The queue has ``STORE_DEPTH`` slots of address, data, strobes and a parity
bit, a valid bit per slot, read and write pointers and an occupancy count.
Two further counts hold how many of the oldest unissued writes have checked
and how many have been released. Checks and releases come in queue order,
which is why counts are enough. They may run up to two ahead of the queue
because a checked write can still wait in the request buffer, and they are
``log2(STORE_DEPTH) + 1`` bits wide.

The head issues into the system port register when it is valid, each count is
non-zero or steps up in the same cycle, its parity is good, the port register
is free and no read leaves the request buffer. A write can therefore leave on
the commit edge itself, which is edge ``t + RETIRE_DIST + LAG + 3`` at the
earliest for a write accepted at t. On issue the occupancy and both counts
drop by one. The parity of the head is computed combinationally. A failure
while the head is cleared sets an error flop, the write does not issue, and
the controller enters FAILED with cause ``QUEUE_PARITY`` on the next edge.

On a stop the queue keeps those of the first ``min(checked, released)`` writes
that it holds, moves the write pointer behind them, and sets both counts to the
number kept in the queue and the request buffer.

System port and read tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sys_req_*`` come from one register. Its parity bit is not computed from
the register's next value but carried from the entry that loads it, the
inverse of the store queue slot's bit for a write and, for a read, the request
buffer entry's bit corrected for the data, strobes and device flag that the
register does not take. The parity tree then stays off the queue's read
multiplexer, and an entry upset before the port also fails the port check.
The parity is checked by the registered check that raises ``PORT_PARITY`` and
by the same tree in the cycle the register drives the port, where a failure
holds ``sys_req_valid_o`` low. That gate sits on an output with 70% of the
period left and costs no cycle.

The register is loaded when it is empty or accepted on the same edge, by a
cleared write that was passed over before, then a normal read leaving the
request buffer, then any cleared write. A device read loads it only when it is
empty and the queue is empty. A read loads zero data and strobes.

Reads go first because a read that waits keeps the request buffer full, so
``m_req_ready_o`` falls and M loses a cycle, while a cleared write that waits
only stays in the queue. With writes first, alternating reads and writes to
distinct words would meet at the port every few writes and lose about one
cycle in eleven at the default build. The order also keeps the commit out of
the buffer's pop, so no path runs from the check register into the request
buffer's entries. A cleared write that loses the port to a read sets
``write_first_q``, which holds every normal read in the buffer until the write
has issued. The flag is set from the commit but read only from its flop, so
the pop still sees no commit. A write therefore waits at most one free port
edge, and a read pays a cycle only when reads leave on two free edges in a
row while a cleared write waits.

The read tracker has three counts of ``ceil(log2(MAX_READS + 2))`` bits.

.. list-table::
   :header-rows: 1

   * - count
     - holds
   * - in flight
     - reads in the port register or at the system, limited to
       ``MAX_READS``, a response on the same edge freeing a place
   * - outstanding
     - reads accepted by the system and not yet answered
   * - dropped
     - the oldest reads in flight whose core was stopped, set to the in-flight
       count at a stop

A response is taken only while a read is outstanding, and ``sys_rsp_valid_i``
is ignored otherwise. A taken response reaches M in the cycle it arrives unless
it is dropped. A write response with an error sets a flop that the register
file turns into ``BUS_ERROR``. The drained flop is set from the next-cycle
values when the port register is empty, no read is outstanding and the store
queue and request buffer are empty.

Device reads, replay and zero hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A device read waits at the head of the request buffer until its check has
arrived, the port register is empty, the store queue is empty and no read is
in flight. The core contract then guarantees that every older retire has
committed. With no replay held, it issues and sets the device flag, and its
address is kept in the replay register. Because it issues alone, the next
response is its own, and that response fills the replay data and error even
when it is dropped for M. While the replay is held, a committed retire with
``ret_bus`` set releases it instead of a write.

When the pair stops while a device read is in flight or a replay is held, the
zero hold is set. It forces M's other-input register to 0 from the stop edge
itself and is cleared by the release of the replay. ``m_in_o`` is 0 up to and
including the release edge. C sees the same zeros through the delay line.

A device read that reaches the gate while a replay is held is compared with the
replay address. If it matches, the read leaves the buffer without going to the
system, and M gets the replay data and error from a flop one cycle later. If it
differs, the read is not answered and a flop raises the fatal cause ``REPLAY``
on the next edge. ``STATUS.REPLAY`` reads the device flag ORed with the replay
held flag, and is also set while a device read is in flight.

Safe state
----------

The ``STATE_WORDS`` code words are held in ``jf_ram``, which has one write
port and one registered read port and is not reset. Commits have priority on
the write port over scrub write-backs, and these over the start-up zero
writes. The read port serves the
restore pass in RESTORE and the scrubber otherwise. A commit writes the code
word carried from the comparator as it is.

The PC is a separate 39-bit code register, reset to the code word of 0. It is
decoded every cycle. Its next value is, in priority, the committed PC code,
the code of ``BOOT_PC`` at the PC beat of a start-up pass, and the corrected
code when the decoder finds one flipped bit. Two flipped bits raise the fatal
cause ``ECC`` at once, so FAILED follows on the next edge.

Every word read is decoded and re-encoded in the cycle after the read edge. The
scrubber reads word p when ``CTRL.SCRUB_EN`` is set, the safe state is
initialized and the state is not RESTORE, and steps p with wrap at
``STATE_WORDS - 1``. A word with one flipped bit is written back in the next
cycle. The write-back is cancelled when a commit wrote the same word on the
read edge (a stale flag registered with the read) or when a commit writes any
word in that cycle. A scrub therefore never puts an older value back. A word
with two flipped bits raises ``ECC``.

The restore streamer counts steps with a 7-bit counter that is 0 on entry
to RESTORE. It reads word k on step k, and the beat register (valid, PC flag,
index, data) is loaded one edge after the read data, so word k reaches both
cores on edge ``R + 2 + k``. The PC beat follows on ``R + SW + 2``, and its PC
flag ends RESTORE on ``R + SW + 3``. A separate done flop would be merged with
the PC flag in synthesis, and reading the flag keeps the end of RESTORE under
the beat parity. Restore reads are
corrected and counted but not written back. The start-up pass reads nothing.
It writes the zero code into each word as it sends 0, sends ``BOOT_PC`` as the
PC, and sets the initialized flag as the pass ends.

A word read and the PC can both report a correction on one edge. A 4-bit count
of owed corrections, saturating at 15, passes them to the register file one
per cycle.

Recovery controller
-------------------

The state register holds the 3-bit state and a start-up flag that selects the
zero pass and the move from RESTORE to RUN. One parity bit over both is
computed from the next-state value and checked every cycle. A parity error
enters FAILED from any state with cause ``STATE_PARITY``. Isolation overrides
the normal transition, and a fatal cause overrides both. The four cause bits
are sticky and are recorded in every state, so a cause met in ISOLATED is
recorded without a change of state.

The run flop rises on the edge the state becomes RUN and stays high through
the cycle after the state leaves RUN, when the stop flop is high. Every unit
acts on the stop at the next edge, the stop edge P, on which ``m_run_o``
falls. A restore flop mirrors the RESTORE state for the safe state. The commit
enable is combinational from the check register and the state.

Two flops lead to ``mismatch_o``. The freeze flag is set on X for a mismatch
checked in RUN and drives the syndrome capture and the count. A pending flag,
set with it unless ``rb_req_i`` was also seen on X, raises ``mismatch_o`` on
``X + 1`` if the state is still FROZEN, and ``mismatch_o`` stays high only
while the state is FROZEN. ``fatal_o`` and ``rb_ack_o`` are flops set from the
next state. The freeze flag has an inverted copy, and the register file sees
the AND of the two, so an upset of either counts and captures nothing.

``rb_req_i`` (bit 0) and ``pair_isolate_i`` (bit 1) pass through one
``jf_ack_sync`` of width 2, as the acknowledges of Jackfish-FCU do. Each line
passes two chains of two flops, which are separate ``jf_sync`` instances with
``keep_hierarchy``, then two held copies. A copy loads its own chain while the
chains agree and holds while they differ. A flag remembers whether the chains
differed in the cycle before, and a flop keeps chain A's previous sample. A
difference opposite to the one of the cycle before is a chain one edge late
catching up while the other moves again. Both copies then invert, which gives
them the late chain's sample, so a pulse that one chain samples an edge late
is seen once, one cycle late, instead of being lost. A level flop is used
while the copies differ. A level is seen three edges after the first flops
sample it. The same difference on two consecutive cycles, or copies apart,
set the ``SYNC_ERROR`` event, which is not a fatal cause.

Register file
-------------

A 2-bit transfer state (idle, write, read wait, read data) serves the APB4
port. The setup edge S is taken from ``psel`` alone, and ``penable`` is not
used. A write is judged on S from the inputs and the state at ``[S-1]``, and
``pready`` and ``pslverr`` are set on S. The data and word select are captured
on S and the register is written on ``S + 1``. A read captures its word select
on S, and the read data register is loaded on ``S + 1`` from the state at
``[S]``.

The ``CTRL`` and ``SELFTEST`` starts are decoded into command flops on S and
become one-cycle start pulses on ``S + 1``. A self-test start is refused while
a ``CTRL`` start is still pending. Each command flop and pulse has an inverted
copy, and the AND of the flop and its copy is what acts. The transfer flops,
the response flops and the write flops carry one parity bit each. The
response parity is loaded inverted when the transfer flops fail theirs, so a
read decoded from a bad word select ends with ``pslverr``. ``pslverr`` and
``prdata`` are gated by the response parity on the way out, and the register
write enables by the write parity.

The syndrome is captured on ``X + 1`` from the freeze flag and from a copy of
the group flags delayed by one cycle, which are the flags behind the check on
X. The capture takes the cycle counter less one, a 32-bit decrement per half
with a borrow from the lower one. ``MISMATCH_COUNT`` and ``ECC_CORRECTED`` are
32-bit saturating counters, and a clearing write keeps an event of the same
edge. The 64-bit cycle counter steps its upper half on the AND of the lower
half, and a ``CYCLE_LO`` read latches the upper half. ``IRQ_STATUS`` takes its
events with a set winning over a clear, two flops find the edges into FAILED
and ISOLATED, and ``irq_o`` is a flop.

Protection
----------

Every flop group of ``jf_lsc`` is in one of three classes. A group covered by
the compare turns an upset into a failed check of some cycle, so the pair
rolls back. A checked group carries parity, a copy or SECDED, and an error is
a fatal cause. A masked group is rewritten before it is used.

Parity bits and inverted copies of the checked groups are loaded from the
next-state value and checked behind the register on every edge, except the
request buffer entries, which are checked as they leave the buffer and before
a device read issues. The store queue control and the request buffer control
keep an inverted copy instead of a parity bit, because a parity tree behind
their next-state logic missed the 1.25 ns cycle by up to 95 ps in ``make
synth-lsc``. With the copies the default build meets it with 90.4 ps of setup
slack at the slow corner in ``make synth-lsc``, and the worst path runs from
the check register through the commit into a safe-state word. The path from a
request buffer entry through its parity check and the pop into the drained
flop is kept short because the buffer applies the pop last in its empty flag.
Each check ends in an error flop, so the fatal cause is recorded one edge
after the check. Two checks feed the controller without an error flop: the
reset chain comparison, which is two gates, and the restore beat parity,
which must stop the restart on the edge that would otherwise start the cores.
No parity tree is registered in an extra stage. The widest is the read
tracker's at 80 bits behind the replay data multiplexer.

Where an upset could act in the cycle before its error flop is set, the check
is also applied where the value is used. The port register's parity holds
``sys_req_valid_o`` low, the APB response parity forces ``pslverr``, the APB
write parity blocks the register write, and the freeze flag, the command
flops and start pulses, the write response error flag, the safe state's
control (for the owed corrections and the decode of a word read) and the
self-test sequencer act only while they agree with their inverted copies.
An upset of these groups therefore sets no event and starts nothing before
FAILED.

A passed-over write keeps its mark in ``write_first_q``, which blocks every
normal read from the port until the write has issued. The mark comes from a
flop, so the commit stays off the path into the request buffer's entries.

The copies of the compare path valid bits are stored inverted, because
synthesis merges a flop with an identical copy even when it carries ``keep``.

.. list-table::
   :header-rows: 1

   * - unit
     - flops
     - bits (min, default, max)
     - class and check
     - an upset is
   * - ``jf_lsc_lag``
     - M's compare vector, ``LAG`` stages
     - 151, 414, 1,084
     - compare
     - a mismatch when the cycle is compared, masked otherwise
   * - ``jf_lsc_lag``
     - accepted, valid and parity bits, ``LAG`` stages
     - 3, 6, 12
     - compare, parity checked at the compare input
     - a mismatch on the check of the cycle that carries it
   * - ``jf_lsc_lag``
     - M's inputs on the way to C, ``LAG`` stages
     - 37, 104, 272
     - compare
     - a mismatch once C's outputs differ, masked when C ignores the input
   * - ``jf_lsc_lag``
     - M's other-input register and its parity
     - 2, 17, 33
     - compare, parity folded into the delay line parity of the next cycle
     - a mismatch on the check of M's cycle that saw it
   * - ``jf_lsc_cmp``
     - compare input registers
     - 320, 448, 576
     - compare, and parity over M's request and retire fields
     - a mismatch
   * - ``jf_lsc_cmp``
     - accepted flag and parity bit at the compare input, delay line error
     - 3, 3, 3
     - compare, parity
     - a mismatch
   * - ``jf_lsc_cmp``
     - valid bits at the compare input, flag and check stages, with a copy
       each
     - 6, 6, 6
     - compare, copies compared
     - a mismatch. At the check stage the clean check is withdrawn.
   * - ``jf_lsc_cmp``
     - group flags and the parity check result
     - 6, 8, 10
     - compare
     - a mismatch, recovered by a rollback
   * - ``jf_lsc_cmp``
     - control bits at the flag and check stages, each group with a parity
       bit
     - 24, 24, 24
     - compare, parity
     - a mismatch at the flag stage. At the check stage the clean check is
       withdrawn, which is a mismatch one edge later.
   * - ``jf_lsc_cmp``
     - retire data and next PC at the flag and check stages
     - 156, 156, 156
     - checked, SECDED
     - carried into the safe state and corrected there
   * - ``jf_lsc_cmp``
     - clean flag of the check
     - 1, 1, 1
     - compare
     - a mismatch when cleared. When set it is masked, because the pair froze
       on that edge and the check does not commit.
   * - ``jf_lsc_cmp``
     - self-test busy flag, step and result, their inverted copy
     - 16, 16, 16
     - checked, ``CONFIG_PARITY`` every edge
     - FAILED. The run ends and reports its result only while the copy
       agrees. A false busy flag loads patterns, and the cycles they displace
       never commit.
   * - ``jf_lsc_bus_reqbuf``
     - entries
     - 142, 142, 142
     - checked, ``REQUEST_PARITY`` as the entry leaves and before a device
       read issues
     - FAILED. A device read with a bad entry does not issue. A normal read
       can reach the system on the edge its error is found.
   * - ``jf_lsc_bus_reqbuf``
     - ready, valid and check flags, same-word masks, count of reads gone
       before their check, their inverted copy and error flop
     - 37, 53, 85
     - checked, ``REQUEST_PARITY`` every edge
     - FAILED
   * - ``jf_lsc_bus``
     - store queue entries
     - 276, 552, 1,104
     - checked, ``QUEUE_PARITY`` as the entry issues
     - FAILED, and the write does not issue
   * - ``jf_lsc_bus``
     - store queue valid bits, pointers, occupancy, checked and released
       counts, passed-over mark, drained flop, their inverted copy and error
       flop
     - 39, 57, 83
     - checked, ``QUEUE_CONTROL`` every edge
     - FAILED
   * - ``jf_lsc_bus``
     - system port register, parity and error flop
     - 72, 72, 72
     - checked, ``PORT_PARITY`` every edge, and in the cycle it drives the
       port
     - FAILED. ``sys_req_valid_o`` is low while the register fails its
       parity, so the request never reaches the system.
   * - ``jf_lsc_bus_reads``
     - in-flight, outstanding and dropped counts, device read, replay held,
       replay answer and zero hold flags, replay address, data and error,
       parity and error flop
     - 77, 80, 83
     - checked, ``READ_PARITY`` every edge
     - FAILED
   * - ``jf_lsc_bus``, ``jf_lsc_bus_reads``
     - queue parity error and replay error flops
     - 2, 2, 2
     - checked, the flop is the result of its own check
     - FAILED with a false ``QUEUE_PARITY`` or ``REPLAY``
   * - ``jf_lsc_bus``
     - write response error flop and its inverted copy
     - 2, 2, 2
     - checked, ``QUEUE_CONTROL`` every edge
     - FAILED. ``BUS_ERROR`` is set only while the two agree.
   * - ``jf_ram``
     - safe-state words
     - 624, 1,560, 2,496
     - checked, SECDED
     - corrected by the next scrub or restore read and counted
   * - ``jf_ram``
     - read register
     - 39, 39, 39
     - checked, SECDED
     - corrected as decoded, masked while no read is pending
   * - ``jf_lsc_ckpt``
     - PC register
     - 39, 39, 39
     - checked, SECDED
     - corrected on the next edge and counted
   * - ``jf_lsc_ckpt``
     - restore step, scrub pointer, read flags and address, initialized flag,
       owed corrections, their inverted copy and error flop
     - 51, 59, 59
     - checked, ``RESTORE_PARITY`` every edge
     - FAILED. A beat with a wrong index or data can reach the cores on the
       next edge, but a restore that would end on the edge after enters
       FAILED instead. Owed corrections are reported, and a word read is
       decoded, only while the copy agrees.
   * - ``jf_lsc_ckpt``
     - restore beat register and parity
     - 41, 41, 41
     - checked, ``RESTORE_PARITY`` every edge
     - FAILED on the edge of the check, before the cores run. The PC flag
       ends RESTORE, so a false end is caught on the same edge.
   * - ``jf_lsc_ctrl``
     - state, start-up flag and parity bit
     - 5, 5, 5
     - checked, ``STATE_PARITY``
     - FAILED on the next edge
   * - ``jf_lsc_ctrl``
     - fatal causes, run, stop and restore flops, freeze and pending flags,
       ``mismatch_o``, ``fatal_o`` and ``rb_ack_o`` flops, parity and error
       flop, inverted copy of the freeze flag
     - 23, 23, 23
     - checked, ``CONTROL_PARITY`` every edge
     - FAILED. A false stop or run flip acts for one cycle before it is
       found, and a false signal reaches Jackfish-FCU for that cycle. The
       freeze flag counts and captures only while its copy agrees.
   * - ``jf_ack_sync``
     - synchronizers, two chains of two flops per line
     - 8, 8, 8
     - checked, chains compared
     - masked when it lasts one cycle, otherwise ``SYNC_ERROR``
   * - ``jf_ack_sync``
     - held copies, two per line
     - 4, 4, 4
     - checked, copies compared
     - ``SYNC_ERROR``, and the level holds while the copies differ
   * - ``jf_ack_sync``
     - chain disagreement flags, chain A's previous samples and the held
       level
     - 6, 6, 6
     - masked
     - masked
   * - ``jf_reset_sync``
     - two chains of two flops
     - 4, 4, 4
     - checked, chains compared
     - masked when it lasts one cycle, otherwise ``RESET_SYNC``. The block is
       never reset by one chain.
   * - ``jf_reset_sync``
     - chain disagreement flag
     - 1, 1, 1
     - masked
     - masked, or a detection one cycle early or late
   * - ``jf_lsc_regs``
     - transfer state, read word select and error flag, ``pready``,
       ``pslverr``, read data, captured write data, word select and pending
       write, one parity bit per group of the three
     - 83, 83, 83
     - checked, ``CONFIG_PARITY`` every edge, and where used
     - FAILED. A response that fails its parity ends with ``pslverr`` and no
       data, and a write whose flops fail writes nothing. An upset that
       lowers ``pready`` in a write's response cycle makes the host's
       transfer start again, so the write is done twice.
   * - ``jf_lsc_regs``
     - ``CTRL`` and ``SELFTEST`` command flops and start pulses, their
       inverted copies
     - 8, 8, 8
     - checked, ``CONFIG_PARITY`` every edge, and where used
     - FAILED. A flop acts only while its copy agrees, so an upset starts
       neither the pair nor a self-test.
   * - ``jf_lsc_regs``
     - ``BOOT_PC``, device regions, ``CTRL.SCRUB_EN``, ``IRQ_ENABLE``,
       parity bits and error flop
     - 175, 175, 175
     - checked, ``CONFIG_PARITY`` every edge
     - FAILED
   * - ``jf_lsc_regs``
     - syndrome, mismatch cycle, counters, ``BUS_ERROR``, cycle counter and
       latch, self-test result, interrupt status, edge flops and ``irq_o``,
       each with an inverted copy
     - 486, 490, 494
     - checked, ``CONFIG_PARITY`` every edge
     - FAILED
   * - ``jf_lsc_regs``
     - flags behind the check and their inverted copy
     - 10, 14, 18
     - checked, ``CONFIG_PARITY`` every edge
     - FAILED

Logic BIST controller
=====================

``jf_lbist`` is the third top level, with its own file list
``rtl/jf_lbist.f``. The session control owns the handshake with the system,
the CUT's isolation, test mode and reset, and the hand-back of the CUT. The
sequencer runs the shift and capture phases inside TEST and drives the CUT
clock enable and scan enable together with the step, sample and compaction
enables of the PRPG and the MISR. Every unit runs on ``clk`` at 800 MHz and
is reset by the two-chain reset synchronizer. The register file holds the
configuration and status.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - contents
   * - session control
     - ``jf_lbist_ctrl``
     - state register and its parity, ``jf_ack_sync`` of ``test_ack_i``,
       request timer, period timer, voted hand-back phase and count, voted
       CUT control flops, outcome, fault levels, internal faults
   * - sequencer
     - ``jf_lbist_seq``
     - voted phase register and scan enable, window and settle count, pulse
       count of the load, pattern count, output flops
   * - voted register
     - ``jf_lbist_tmr``
     - three copies in ``jf_copy_reg`` instances and a ``jf_lbist_vote``
       voter, each kept as its own instance
   * - pattern generator
     - ``jf_lbist_prpg``
     - 32-bit LFSR, phase shifter, scan-in register
   * - signature register
     - ``jf_lbist_misr``
     - scan-out register, chain mask, MISR, registered compare
   * - register file
     - ``jf_lbist_regs``
     - APB4 slave, configuration with parity and lock, counters, events,
       interrupt
   * - clock gate
     - ``jf_clock_gate``
     - latch-based gate of ``cut_clk_o``, mapped to the platform's
       integrated clock gate in synthesis

``jf_lbist`` shares ``jf_sync``, ``jf_ack_sync``, ``jf_reset_sync`` and
``jf_copy_reg`` with the other blocks. It has no RAM. Widths, state and phase codes, outcomes,
internal faults and events are localparams in ``rtl/include/jf_lbist_defs.vh``,
register offsets and fields in ``rtl/include/jf_lbist_regmap.vh``, and the
phase shifter's table is generated into ``rtl/include/jf_lbist_phase.vh``.

Session control
---------------

The next state is computed from the registered state, the held acknowledge,
the command pulses of the register file, the period timer and the sequencer's
done flag. The gate enable and ``cut_rst_n_o`` are loaded from the next state
and change on the edge the state changes. ``cut_test_mode_o`` and
``cut_iso_o`` are loaded from the registered state and change one edge later,
on an edge at which the clock gate has already stopped the CUT clock. On a
state fault they keep their value for that edge, because the registered state
they decode is the one that failed. ``test_req_o`` is a single flop loaded
from the next state. The sequencer's start and stop are decoded from the next
state in the cycle before, so the sequencer's own flops turn on SETUP's entry
edge. The SETUP count is loaded with ``SE_SETTLE``, so SETUP lasts one cycle
longer than the settle that follows the rise of the controls.

The hand-back is a small phase register beside the state, with a 5-bit count:

.. list-table::
   :header-rows: 1

   * - phase
     - CUT clock
     - ``cut_iso_o``
     - ``cut_rst_n_o``
     - length
   * - SETTLE
     - off
     - 1
     - 0
     - ``SE_SETTLE + 1``
   * - HOLD
     - on
     - 1
     - 0
     - 16
   * - UNCLAMP
     - off
     - 0 from its second cycle
     - 0
     - ``SE_SETTLE + 1``, or 16 after reset
   * - OFF
     - on outside SETUP to COMPARE
     - by state
     - 1
     -

RESET starts the phase at SETTLE, and the end of HOLD moves RESET to RELEASE.
Each settle has one cycle more than ``SE_SETTLE``, because test mode falls
one edge after SETTLE starts and isolation one edge after UNCLAMP starts. The
phase resets to HOLD with a count of 16, which gives the outputs the levels
that reset requires, and then runs to OFF while the state is IDLE.
REQUEST raises ``test_req_o`` only in phase OFF. The CUT clock enable is the
OR of the vote of the control's gate copies and the sequencer's pulse flop,
and the clock gate's latch takes it while ``clk`` is low.

The request timer counts up from 1 on REQUEST's entry edge and is compared
with the live ``QUIESCE_TIMEOUT``, so a write that lands on the entry edge
applies. The period timer counts down from ``PERIOD``. The compare with one
is taken a cycle ahead from the compare with two, so the 32-bit decrement and
the compare sit on separate paths. The expiry is the AND of two flops.

A state fault cannot trust the state, so the control decides from
``cut_iso_o``: with isolation high the CUT may hold scan data and is handed
back through RESET, and otherwise the state returns to IDLE.

Sequencer
---------

.. list-table::
   :header-rows: 1

   * - phase
     - length
     - CUT clock enable
     - scan enable
   * - SETUP
     - ``SE_SETTLE + 1``
     - 0
     - 1 from its second cycle
   * - SHIFT
     - ``CHAIN_LEN`` windows of ``SHIFT_DIV`` cycles
     - first cycle of each window
     - 1
   * - SETTLE_CAPTURE
     - ``SE_SETTLE``
     - 0
     - 0
   * - CAPTURE
     - ``CAPTURE_PULSES``
     - every cycle
     - 0
   * - SETTLE_SHIFT
     - ``SE_SETTLE + 1``
     - 0
     - 1 from its second cycle
   * - DONE
     - until stop
     - 0
     - 1

A 5-bit count runs down through each window, settle and capture. The load's
remaining pulses and the pattern count are separate counters. Whether the
current load is the final unload is registered from the pattern count a cycle
after the count changes, which is at least a settle before the load ends.
Scan enable is loaded from the registered phase, so it rises one edge after
SETUP or SETTLE_SHIFT is entered, which is one edge after the last CUT pulse.
It falls on the edge SETTLE_CAPTURE is entered, which has no pulse because
``SHIFT_DIV`` is at least 2. A stop keeps it for one edge, so it falls
together with test mode. It drives ``cut_scan_en_o`` through its voter.

The scan pipeline of one shift pulse, with ``w`` the first cycle of its
window:

.. list-table::
   :header-rows: 1

   * - cycle or edge
     - action
   * - cycle ``w``
     - clock enable and sample enable high
   * - edge ``w + 1``
     - CUT pulse, the chains move, the scan-out register takes the last
       flops
   * - cycle ``w + 1``
     - PRPG step enable, and the compaction enable in an unload
   * - edge ``w + 2``
     - PRPG and scan-in register take the next state, MISR takes the masked
       word
   * - edge ``w + D``
     - next window

Because ``SHIFT_DIV`` is at least 2, the last word of the final unload is in
the MISR by the end of its window, and the done flag is decoded in that
window's last cycle. The flag is also high whenever the phase is not one of
the running phases, which the control reads only in TEST. The MISR's compare is registered, so COMPARE reads it in
its second cycle.

Pattern generator and signature register
----------------------------------------

``jf_lbist_prpg`` loads the PRPG state and the scan-in register on the same
edge, the state with the seed or its Galois step and the scan-in register with
the phase shifter applied to that next state, so the scan-in register always
shows the phase of the current state. A load wins over a step. Each chain's
phase is an XOR of three taps from the generated table, two gate levels.

``jf_lbist_misr`` takes ``cut_scan_out_i`` into the scan-out register on the
edge of each shift pulse and compacts the masked word one edge later. The
clear wins over a compaction. The compare with ``SIGNATURE`` is a register, so
the 32-bit or 64-bit equality stays off the control's paths.

Register file and clock gate
----------------------------

``jf_lbist_regs`` is built like the other blocks' register files. A write is
judged in the cycle before its setup edge and takes effect one edge after it,
and a read has one wait state. Configuration writes are refused while the
control's busy term is high, which includes the cycle in which a start is
accepted. A write that clears ``PERIODIC`` or writes 0 to ``PERIOD`` is
judged against the lock alone, because only the period timer reads these
words and periodic sessions must stay stoppable. Every configuration word and
``IRQ_ENABLE`` carries an even parity bit written with it, and the registered
result of the check goes to the control as an internal fault. The parity of
``CTRL`` is instead updated by the bits a write changes, because ``LOCK`` is
only ever set and a recomputed parity would hide an earlier upset of it. The
write flops are covered by two parity bits: one over the word select and
data, taken from ``paddr`` and
``pwdata`` at the setup edge, and one over the write enable and the
``START`` and ``ABORT`` pulses. Both are checked every cycle in the same
registered check.

``jf_clock_gate`` is a latch open while ``clk`` is low followed by an AND with
``clk``, which simulation, lint and the elaboration check see. The elaboration
check allows exactly this one latch. With ``OPENROAD_CLKGATE`` defined the
wrapper instantiates the flow's ``OPENROAD_CLKGATE`` cell instead, which the
platform maps to ``ICGx1_ASAP7_75t_R``. Synthesis must define the macro and
find exactly one ICG cell in the netlist, because a latch and an AND gate from
standard cells are not timed as a clock gate.

Timing
------

At 800 MHz the period is 1.25 ns. The widest adders are the 32-bit period
decrement and the 24-bit request timer increment, each alone between flops.
The compares of the period timer, of the final load and of the MISR with
``SIGNATURE`` are registered a cycle ahead or behind, which costs the second
cycle of COMPARE and nothing else. Two compares stay in the next-state logic:
the 24-bit request timer against ``QUIESCE_TIMEOUT`` and the zero test of the
load's pulse count (up to 12 bits). Each voted register adds one majority
gate in front of the next-state logic that reads it. The parity of the APB
write flops is a 37-input XOR tree behind ``pwdata``, ``paddr`` and the
write decode. At the default build ``make synth-lbist`` reports a worst
setup slack of 322.9 ps at the slow corner and a worst hold slack of 24.5 ps
at the fast corner with an ideal clock, so no path needed a change and none
costs a cycle. Its report also checks that every copy survives as its own
flops and that every voter bit is one majority cell, which is a
``MAJx2_ASAP7_75t_R`` in that netlist.

Protection
----------

Every flop group of ``jf_lbist`` is in one of five classes. A checked group
carries parity or a second chain, and an error is an internal fault. A voted
group has three copies, each reloaded from the vote, so an upset of one copy
is corrected at the next edge and reaches no port. A signature group changes
the signature when upset, so the session reports FAIL, a safe false failure.
A masked group is rewritten before it is read. Groups marked open have none of
these and are listed as known issues.

The voted groups sit in ``jf_lbist_tmr``. Its copies are ``jf_copy_reg``
instances and its voter a ``jf_lbist_vote`` instance, each with
``keep_hierarchy``, because synthesis merges flops that load the same value.
A copy holds its value XOR the group's reset value, since ``jf_copy_reg``
resets to zero. Every output voter is a separate instance of three inputs per
bit, so it maps to one majority cell. While two inputs of such a cell agree,
one conducting path holds the output, so a change of the third input cannot
glitch ``cut_rst_n_o``, the other CUT controls or the clock gate's enable. The
gate enable is the vote ORed with the sequencer's clock enable, and the clock
gate's latch takes it while ``clk`` is low.

.. list-table::
   :header-rows: 1

   * - unit
     - flops
     - class and check
     - an upset is
   * - ``jf_lbist_ctrl``
     - session state
     - checked, parity every cycle
     - a state fault, the session is aborted
   * - ``jf_lbist_ctrl``
     - ``jf_ack_sync`` of ``test_ack_i``
     - checked, two chains and held copies
     - ``ACK_SYNC`` when the chains show the same difference on two
       consecutive cycles or the copies differ, an edge is only ever late.
       The disagreement flag, chain A's previous sample and the level flop
       are masked.
   * - ``jf_lbist``
     - reset synchronizer
     - checked, two chains
     - ``RESET_SYNC`` when they differ, no reset from one chain
   * - ``jf_lbist_ctrl``
     - gate enable, test mode, isolation and CUT reset flops, hand-back
       phase and count
     - voted
     - corrected at the next edge, no change at any port
   * - ``jf_lbist_seq``
     - phase and scan enable
     - voted
     - corrected at the next edge, no change at any port
   * - ``jf_lbist_regs``
     - configuration words and ``IRQ_ENABLE``
     - checked, one parity bit each, every cycle
     - ``CFG_PARITY``. ``CTRL`` keeps the error until reset.
   * - ``jf_lbist_regs``
     - APB write enable, word select, data, ``START`` and ``ABORT`` pulses
     - checked, two parity bits from the bus, every cycle
     - ``CFG_PARITY``, a wrong value written when it hits the data before
       its write
   * - ``jf_lbist_seq``
     - window, load and pattern counts, final-load flag, unload flag, step,
       sample and compaction enables
     - signature
     - FAIL
   * - ``jf_lbist_seq``
     - clock enable
     - signature in a session, masked otherwise
     - FAIL in TEST. Outside a session the voted gate enable is on, or the
       CUT is held in reset or clamped in a settle.
   * - ``jf_lbist_prpg``, ``jf_lbist_misr``
     - PRPG, scan-in and scan-out registers, MISR
     - signature
     - FAIL
   * - ``jf_lbist_ctrl``
     - seed and clear pulse, SETUP and COMPARE count, abort flag of COMPARE
     - signature or masked
     - FAIL or ABORTED, or an outcome up to 15 cycles early or late, in a
       session, nothing outside one
   * - ``jf_lbist_ctrl``
     - request timer
     - open
     - a timeout earlier or later than ``QUIESCE_TIMEOUT``
   * - ``jf_lbist_ctrl``
     - period timer
     - open
     - a periodic start earlier, later or added
   * - ``jf_lbist_ctrl``
     - ``test_req_o`` flop
     - open
     - a request of one cycle to the system
   * - ``jf_lbist_ctrl``
     - fault levels, outcome, event and counter pulses
     - open
     - a fault level set or cleared, a wrong status or count
   * - ``jf_lbist_misr``
     - registered compare
     - open
     - in the cycle COMPARE reads it, PASS for a failing signature
   * - ``jf_lbist_regs``
     - APB read path, counters, events, ``INTFAULT``, interrupt flop
     - open
     - one wrong read or response, a wrong count, event or interrupt
