================================================
Logic BIST controller interface specification
================================================

The logic BIST controller jf_lbist tests one logic block that has scan chains,
the circuit under test (CUT), in the field and at speed. A pseudo-random
pattern generator (PRPG) and a phase shifter fill every chain in parallel, the
CUT's response is captured with one or more pulses of its functional clock,
and a multiple-input signature register (MISR) compacts what the chains shift
out. After the last pattern the MISR is compared with the signature that
software programmed. The outcome is reported through the registers and, as
held fault levels, to Jackfish-FCU.

A session takes the CUT away from the system. jf_lbist asks for it with a
four-phase handshake, clamps its outputs, runs the patterns, resets it with its
clock running and hands it back. Sessions start from software or from a
free-running period timer.

This document specifies what can be seen at the ports and through the
registers, to the cycle.

Notation
========

All logic runs on the rising edge of ``clk``. For a register ``x``, ``x[t]``
is its value during cycle ``t``, the interval after edge ``t`` and before edge
``t+1``. A signal "rises at edge t" when the flop that drives it changes to 1
at ``t``. The CUT clock "pulses at edge t" when ``cut_clk_o`` has a rising edge
together with edge ``t`` of ``clk``.

In timing formulas ``P`` is ``PATTERNS``, ``L`` is ``CHAIN_LEN``, ``D`` is
``SHIFT_DIV``, ``S`` is ``SE_SETTLE`` and ``C`` is ``CAPTURE_PULSES``, all as
programmed. ``NR`` is 16, the number of CUT clock pulses during the CUT reset.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
     - meaning
   * - ``NUM_CHAINS``
     - 8, 16, 32 or 64
     - 32
     - scan chains of the CUT
   * - ``CHAIN_LEN_W``
     - 6 to 12
     - 10
     - width of ``CHAIN_LEN``, so chains of up to ``2^CHAIN_LEN_W - 1`` flops
   * - ``PATTERN_W``
     - 8 to 24
     - 20
     - width of ``PATTERNS`` and ``PATTERN_DONE``

``MISR_W`` is 64 when ``NUM_CHAINS`` is 64 and 32 otherwise. The shipped builds
are min (8, 6, 8), default (32, 10, 20) and max (64, 12, 24), in the order of
the table.

Ports
=====

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 800 MHz, the CUT's functional clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4
   * - ``paddr``
     - in
     - 12
     - byte address
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``, ``pprot``
     - in
     - 4, 3
     - write strobes, protection
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``irq_o``
     - out
     - 1
     - level interrupt
   * - ``cut_clk_o``
     - out
     - 1
     - the CUT's clock, ``clk`` through a clock gate
   * - ``cut_test_mode_o``
     - out
     - 1
     - CUT in test mode (its own clock gates on, RAMs bypassed, asynchronous
       resets held inactive)
   * - ``cut_scan_en_o``
     - out
     - 1
     - scan enable, shift when high and capture when low
   * - ``cut_scan_in_o``
     - out
     - ``NUM_CHAINS``
     - scan-in bit of each chain
   * - ``cut_scan_out_i``
     - in
     - ``NUM_CHAINS``
     - last flop of each chain
   * - ``cut_iso_o``
     - out
     - 1
     - clamps the CUT's outputs to their idle values
   * - ``cut_rst_n_o``
     - out
     - 1
     - reset of the CUT, active low
   * - ``test_req_o``
     - out
     - 1
     - request for the CUT, to the system
   * - ``test_ack_i``
     - in
     - 1
     - acknowledge from the system, asynchronous
   * - ``fail_o``
     - out
     - 1
     - held level, to a fatal fault line of Jackfish-FCU
   * - ``timeout_o``
     - out
     - 1
     - held level, to an interrupt fault line of Jackfish-FCU
   * - ``error_o``
     - out
     - 1
     - held level, to a fatal fault line of Jackfish-FCU

Every output except ``cut_clk_o`` is driven by a flop, or for
``cut_test_mode_o``, ``cut_scan_en_o``, ``cut_iso_o`` and ``cut_rst_n_o`` by
the majority of three copies of one (see `Upsets`_). The clock gate is a
latch-based integrated clock gate whose enable is taken while ``clk`` is low,
so ``cut_clk_o`` never has a partial pulse.

CUT contract
============

A CUT is served by jf_lbist when it meets these rules:

* It has ``NUM_CHAINS`` scan chains of equal length ``CHAIN_LEN`` (shorter
  chains are padded at their scan-in end). Chain ``i`` takes
  ``cut_scan_in_o[i]`` and drives ``cut_scan_out_i[i]`` from its last flop.
* Every flop of a chain is clocked by ``cut_clk_o``. On a pulse with
  ``cut_scan_en_o`` high every chain shifts by one flop toward its scan-out
  end. On a pulse with ``cut_scan_en_o`` low every flop takes its functional
  next state.
* While ``cut_test_mode_o`` is high its internal clock gates are on, its RAMs
  are bypassed and its asynchronous resets are inactive, so every flop is
  controlled by the scan chains alone. Flops that still read an unknown value
  (X sources) sit in chains that software masks (see `Chain mask`_).
* ``cut_rst_n_o`` low resets every CUT flop, synchronously or asynchronously,
  within ``NR`` pulses of ``cut_clk_o``.
* While ``cut_iso_o`` is high the system ignores the CUT's outputs, which are
  clamped to their idle values.
* The system answers ``test_req_o`` with ``test_ack_i`` after it has quiesced
  the CUT, holds ``test_ack_i`` high while ``test_req_o`` is high and lowers it
  after ``test_req_o`` falls. It may drop ``test_ack_i`` early, which aborts a
  running session.

``cut_scan_en_o``, ``cut_test_mode_o`` and ``cut_iso_o`` are high-fanout nets
that are not timed at speed. Each of them changes only at an edge ``E`` at
which the CUT clock does not pulse, and the CUT clock then does not pulse at
edges ``E`` to ``E+S``, so the next pulse comes at ``E+S+1`` at the earliest.
The clock gate is closed in the cycle before every change, so
the edge of a change carries no pulse. Where a change follows a pulse
directly, it comes one edge after that pulse: at the start of a session (the
last functional pulse), after a capture (the last capture pulse), after an
abort in SETUP or TEST and where isolation falls after the CUT reset (the
last pulse in reset).

The scan-in register changes ``D - 1`` cycles before the next shift pulse
(at least one cycle), so its paths into the CUT are single-cycle paths. A
chain's last flop changes on a shift pulse ``D`` cycles before the next shift
pulse samples it, or ``S + 2`` cycles before after a capture, so the scan-out
paths have at least two cycles. Capture paths are timed at the clock period.

Pattern data
============

PRPG
----

The PRPG is a 32-bit Galois LFSR shifting left::

    next = {s[30:0], 1'b0} ^ (s[31] ? 32'h0040_0007 : 32'h0)

with the polynomial x^32 + x^22 + x^2 + x + 1. State 0 of a session is
``SEED`` and state ``k+1`` is the step of state ``k``. A zero seed is refused
by the register file.

The polynomials of the PRPG and the MISR are the maximal-length taps (32, 22,
2, 1) and (64, 63, 61, 60) of Xilinx application note XAPP052, "Efficient
Shift Registers, LFSR Counters, and Long Pseudo-Random Sequence Generators",
table 3.

Phase shifter
-------------

Each scan chain is fed by the XOR of three bits of the PRPG state. Chain ``i``
uses row ``i`` of the table below, and a build uses rows 0 to ``NUM_CHAINS -
1``. The table was drawn by a generator script with a fixed seed so that no
two chains share more than one tap, every PRPG bit feeds exactly six chains
and the rows of chains 0 to 31 are linearly independent. The RTL reads it as
the constant ``LB_PHASE_TAPS``, generated into the include file
``jf_lbist_phase.vh`` by ``rtl/gen/jf_lbist_phase.py``.

Shift pulses are numbered ``k = 0, 1, 2, ...`` over the whole session: the
first load, every load after a capture and the final unload. The bit shifted
into chain ``i`` on pulse ``k`` is the XOR of the three tapped bits of PRPG
state ``k``.

.. list-table:: Phase shifter taps (PRPG bit indices)
   :header-rows: 1

   * - chain
     - taps
     - chain
     - taps
     - chain
     - taps
     - chain
     - taps
   * - 0
     - 14, 21, 25
     - 16
     - 4, 7, 30
     - 32
     - 5, 13, 30
     - 48
     - 0, 2, 14
   * - 1
     - 19, 26, 27
     - 17
     - 17, 18, 27
     - 33
     - 23, 25, 28
     - 49
     - 1, 18, 28
   * - 2
     - 1, 13, 22
     - 18
     - 10, 17, 28
     - 34
     - 2, 7, 17
     - 50
     - 5, 24, 28
   * - 3
     - 0, 3, 9
     - 19
     - 10, 15, 21
     - 35
     - 6, 9, 10
     - 51
     - 4, 9, 15
   * - 4
     - 4, 10, 29
     - 20
     - 4, 6, 24
     - 36
     - 8, 26, 31
     - 52
     - 3, 10, 24
   * - 5
     - 2, 6, 30
     - 21
     - 0, 5, 18
     - 37
     - 11, 16, 31
     - 53
     - 4, 5, 16
   * - 6
     - 8, 16, 28
     - 22
     - 13, 19, 25
     - 38
     - 3, 27, 30
     - 54
     - 0, 6, 13
   * - 7
     - 11, 18, 20
     - 23
     - 1, 16, 29
     - 39
     - 6, 22, 29
     - 55
     - 1, 12, 17
   * - 8
     - 3, 7, 23
     - 24
     - 14, 22, 28
     - 40
     - 12, 24, 25
     - 56
     - 20, 25, 26
   * - 9
     - 5, 15, 19
     - 25
     - 5, 17, 21
     - 41
     - 1, 4, 26
     - 57
     - 17, 19, 31
   * - 10
     - 2, 12, 31
     - 26
     - 12, 23, 27
     - 42
     - 8, 19, 30
     - 58
     - 10, 18, 23
   * - 11
     - 13, 29, 31
     - 27
     - 2, 3, 22
     - 43
     - 6, 18, 31
     - 59
     - 15, 22, 27
   * - 12
     - 9, 16, 26
     - 28
     - 7, 8, 20
     - 44
     - 11, 21, 27
     - 60
     - 3, 8, 14
   * - 13
     - 11, 23, 24
     - 29
     - 11, 15, 26
     - 45
     - 0, 22, 23
     - 61
     - 20, 29, 30
   * - 14
     - 0, 8, 12
     - 30
     - 1, 14, 19
     - 46
     - 7, 12, 13
     - 62
     - 7, 16, 21
   * - 15
     - 14, 20, 24
     - 31
     - 9, 20, 21
     - 47
     - 15, 25, 29
     - 63
     - 2, 9, 11

Scan-in and scan-out
--------------------

``cut_scan_in_o`` is a register that always holds the phase shifter's output
for the current PRPG state. It is loaded with the phase of ``SEED`` when the
PRPG is seeded and with the phase of the next state whenever the PRPG steps.
Except as in `Abort`_, the PRPG steps once per shift pulse, in the cycle after
the pulse, so pulse ``k`` shifts in the phase of state ``k``. It keeps
stepping through the final unload, and it also steps after the last pulse of
the session.

The scan-out register samples ``cut_scan_out_i`` at the edge of every shift
pulse, before the chain moves. The first sample of an unload is therefore the
response captured in the last flop of each chain.

Chain mask
----------

Chain ``i`` feeds 0 into the MISR when bit ``i`` of ``CHAIN_MASK`` is set. Bits
at or above ``NUM_CHAINS`` do not exist.

MISR
----

The MISR is ``MISR_W`` bits wide and is cleared in SETUP. For each shift pulse
of an unload it takes one word, one cycle after the scan-out sample::

    next = {m[W-2:0], 1'b0} ^ (m[W-1] ? POLY : 0) ^ word

``word`` is the sampled scan-out word with the masked chains forced to 0,
zero-extended to ``W = MISR_W`` bits. ``POLY`` is ``32'h0040_0007`` (x^32 +
x^22 + x^2 + x + 1) or, at 64 chains, ``64'hB000_0000_0000_0001`` (x^64 + x^63
+ x^61 + x^60 + 1). The unloads are every load that follows a capture and the
final unload after the last capture. The MISR takes no word during the first
load of a session, which shifts out the CUT's functional state.

The session passes when the MISR equals ``SIGNATURE`` (both words at 64
chains) and fails otherwise.

Session
=======

States
------

.. list-table::
   :header-rows: 1

   * - code
     - state
     - meaning
   * - 0
     - IDLE
     - CUT in functional mode, its clock on every cycle
   * - 1
     - REQUEST
     - waiting for the acknowledge low, then raising ``test_req_o`` and
       waiting for the acknowledge high
   * - 2
     - SETUP
     - CUT clamped and in test mode, clock off, PRPG seeded, MISR cleared
   * - 3
     - TEST
     - shift and capture of every pattern and the final unload
   * - 4
     - COMPARE
     - MISR against ``SIGNATURE``
   * - 5
     - RESET
     - test mode off, CUT in reset with its clock running
   * - 6
     - RELEASE
     - isolation off, ``test_req_o`` low, waiting for the acknowledge low

The state register carries a parity bit. Codes 7 and a parity error are state
faults (see `Internal faults`_). Every transition below happens on the named
edge, so ``state[E]`` is the new state.

The port levels of each state are:

.. list-table::
   :header-rows: 1

   * - state
     - ``cut_iso_o``
     - ``cut_test_mode_o``
     - ``cut_scan_en_o``
     - CUT clock
     - ``cut_rst_n_o``
   * - IDLE, REQUEST
     - 0
     - 0
     - 0
     - every edge
     - 1
   * - SETUP
     - 1
     - 1
     - 1
     - off
     - 1
   * - TEST
     - 1
     - 1
     - by phase
     - by phase
     - 1
   * - COMPARE
     - 1
     - 1
     - 1
     - off
     - 1
   * - RESET
     - 1
     - 0
     - 0
     - off ``S + 1`` cycles, then on ``NR`` cycles
     - 0
   * - RELEASE
     - 0
     - 0
     - 0
     - off ``S + 1`` cycles, then every edge
     - 0 for ``S + 1`` cycles, then 1

The CUT clock and ``cut_rst_n_o`` change on the entry edge of a state.
``cut_iso_o``, ``cut_test_mode_o`` and ``cut_scan_en_o`` change one edge
later, so in the first cycle of a state they keep the levels of the state
before. The other exception is the hand-back after reset, in IDLE and REQUEST
(see `Reset`_).

Start
-----

A session starts in IDLE from a ``CTRL`` write with ``START`` set completing
at edge ``W``, which enters REQUEST at ``W``, or from a period timer expiry at
edge ``E``, which enters REQUEST at ``E``. A START and an expiry at one edge
start one session. A start in any other state is refused and counted as
missed (see `Outcomes and fault levels`_). Sessions start in IDLE during the
hand-back after reset too.

The period timer runs while ``CTRL.PERIODIC`` is set and ``PERIOD`` is not 0,
in every state. When both first hold at ``[W]``, after a write completing at
edge ``W``, the timer expires at edges ``W + 1 + k x PERIOD``, k = 1, 2, ...
At each expiry edge ``E`` it reloads from ``PERIOD[E-1]``, so a new
``PERIOD`` sets the interval that starts at the first expiry after the write
lands.
After a write completing at ``W`` clears ``PERIODIC`` or ``PERIOD``, an expiry
can still happen at ``W + 1`` and none later.

Handshake
---------

``test_ack_i`` enters through two chains of two flops, A and B, and two held
copies ``ha`` and ``hb``. Every flop is cleared by reset. Chain A and the
copies are::

   a1a[t] = test_ack_i sampled at edge t
   a2a[t] = a1a[t-1]
   d[t]   = a2a[t] ^ a2b[t]
   dq[t]  = d[t-1]
   aq[t]  = a2a[t-1]
   swap   = d & dq & (a2a ^ aq)
   again  = d & dq & ~(a2a ^ aq)
   ha[t]  = d[t-1] ? ha[t-1] ^ swap[t-1] : a2a[t-1]
   hb[t]  = d[t-1] ? hb[t-1] ^ swap[t-1] : a2b[t-1]
   s[t]   = (ha[t] == hb[t]) ? ha[t] : s[t-1]

Chain B (``a1b``, ``a2b``) has the same equations as chain A, and ``s`` is
the held acknowledge. While the chains agree, the copies take their sample.
In a cycle in which they differ, the copies repeat their last sample, unless
the difference is the opposite of the one in the cycle before (``swap``).
That is a chain one edge late catching up while the other moves again, and
the copies then take the value that the early chain left and the late chain
now shows. When both chains' first flops sample a new value at edge ``e0``,
the held level shows it in cycle ``e0 + 2`` and is "seen" by a transition at
``e0 + 3``. A difference between the chains never makes an edge seen early.
The same difference on two consecutive cycles (``again``) is a broken chain.
It and copies that differ are the internal fault ``ACK_SYNC`` (see `Internal
faults`_).

In silicon an input that changes close to a sampling edge can resolve
differently in the two chains for one cycle. This delays the input by at most
one cycle and is not a fault. A pulse at least one clock period plus the
setup and hold window of the first flops wide is sampled by each chain on at
least one edge. While the two first flops sample less than one period apart,
the chains then never show the same difference on two consecutive cycles, so
such a pulse is seen once, at most one cycle late, and raises no fault. The
SDC bounds that skew. ``test_ack_i`` has a maximum input delay of half a
period, with setup timed to both first flops and the clock tree between them,
so the two flops see an edge less than half a period apart. A shorter pulse
can be missed by one or both chains, and when one chain captures it on two
edges and the other on none it raises ACK_SYNC.

A synchronizer flop forced to a value ``v`` in cycles ``a`` to ``b`` (see
`Test access`_) reads ``v`` in each of those cycles, and every equation that
uses it sees ``v``. The force is applied after edge ``a`` and released before
edge ``b + 1``, where the flop's own equation resumes. These consequences
follow from the equations:

* A chain flop forced for one cycle against the other chain raises no fault.
  It can delay an edge by one cycle or mask a one-cycle pulse.
* A chain flop forced to one value for two cycles or more, while the other
  chain shows the opposite value, raises ``ACK_SYNC``.
* A chain one edge late across a pulse is modelled by forcing chain B's first
  flop to the value that chain A's first flop held one cycle earlier. In the
  cycle in which ``a1a`` first shows the pulse, ``a1b`` is forced to the old
  value, and in the next cycle to the pulse value. That edge of the pulse is
  then seen one cycle late, a one-cycle pulse is seen once, and
  no fault is raised.
* A forced held copy raises ``ACK_SYNC`` in each cycle in which it differs
  from the other copy, and ``s`` holds while the copies differ.
* A forced ``dq``, ``aq`` or level flop has no effect while the chains and the
  copies agree.

REQUEST is entered at ``Q``. ``test_req_o`` rises at the first edge ``E > Q``
such that in cycle ``E - 1`` the held acknowledge is low and the hand-back
after reset is over. SETUP is entered at the first edge ``E_S`` after
``test_req_o`` has risen at which the acknowledge is seen high. With a system
that raises ``test_ack_i`` in time for its first flops to sample it at ``e0``,
``E_S = e0 + 3``.

REQUEST ends in IDLE at edge ``Q + T`` when SETUP has not been entered by then,
where ``T`` is ``QUIESCE_TIMEOUT`` or 1 when it is 0, read in each cycle of
REQUEST. This is the timeout: ``test_req_o`` falls, the outcome is TIMEOUT and
the CUT is never touched. When the acknowledge is seen high at edge ``Q + T``
the session goes on into SETUP. Because ``test_req_o`` rises at ``Q + 1`` at
the earliest and the acknowledge needs three more edges, a
``QUIESCE_TIMEOUT`` below 5 always times out.

SETUP and TEST
--------------

At ``E_S`` the CUT clock stops, so its last functional pulse is at ``E_S``.
``cut_iso_o``, ``cut_test_mode_o`` and ``cut_scan_en_o`` rise at ``E_S + 1``,
and the PRPG is seeded and the MISR cleared at the same edge. TEST is entered
at ``E_S + S + 1``.

In TEST one pattern is a load, a capture and the unload that overlaps the next
load. Loads are numbered ``j = 0`` to ``P``: load 0 is the first load, loads 1
to ``P - 1`` are unloads of pattern ``j`` and loads of pattern ``j + 1``, and
load ``P`` is the final unload. With ``B = E_S + S + 1`` and ``G = L x D + 2S +
C + 1``, load ``j`` starts at edge ``B + j x G`` and lasts ``L x D`` cycles.

.. list-table::
   :header-rows: 1

   * - event
     - edge
   * - shift pulse ``i`` of load ``j`` (i = 0 to L - 1)
     - ``B + jG + iD + 1``
   * - scan enable falls after load ``j < P``
     - ``B + jG + LD``
   * - capture pulse ``c`` after load ``j < P`` (c = 1 to C)
     - ``B + jG + LD + S + c``
   * - pattern ``j + 1`` captured, ``PATTERN_DONE`` increments
     - ``B + jG + LD + S + C``
   * - scan enable rises after the capture
     - ``B + jG + LD + S + C + 1``
   * - PRPG steps after a shift pulse at edge ``p``
     - ``p + 1``
   * - scan-out sample of a shift pulse at edge ``p``
     - ``p``
   * - MISR takes the word of a shift pulse at edge ``p`` of loads 1 to ``P``
     - ``p + 1``
   * - COMPARE entered
     - ``T_end = B + PG + LD``

The shift pulse is the first edge of its ``D``-cycle window, so shift pulses
of one load are exactly ``D`` edges apart and capture pulses are on
consecutive edges. Scan enable falls after the last shift pulse of a load
with at least one edge between them, because ``D`` is at least 2. It rises
one edge after the last capture pulse. ``PATTERN_DONE`` counts the patterns
captured in the running or last session. It is 0 from ``E_S`` and increments
at the edge of the last capture pulse of each pattern.

COMPARE and outcome
-------------------

COMPARE lasts two cycles because the compare is registered. At ``T_end + 2``
the outcome is recorded, ``fail_o`` rises on FAIL and RESET is entered.

The test time from the start of SETUP to the outcome is::

    T_end + 2 - E_S = S + (P + 1) x L x D + P x (2S + C) + P + 3

The fixed cycles are ``P + 3``. One per pattern comes from scan enable rising
one edge after the last capture pulse, one from the controls rising one edge
after the last functional pulse at the start of SETUP, and two are the cycles
of COMPARE. The session's length from the rise of ``test_req_o`` adds the
handshake, ``E_S`` minus that edge.

RESET and RELEASE
-----------------

RESET is entered at ``R`` (``T_end + 2``, or an abort edge). The CUT clock
stops and ``cut_rst_n_o`` falls at ``R``, and ``cut_test_mode_o`` and
``cut_scan_en_o`` fall at ``R + 1``. The CUT clock is off in cycles ``R`` to
``R + S`` and on in cycles ``R + S + 1`` to ``R + S + NR``, so the CUT gets
``NR`` pulses in reset, at edges ``R + S + 2`` to ``R + S + NR + 1``.

RELEASE is entered at ``R + S + NR + 1``, and ``test_req_o`` falls and the CUT
clock stops there. ``cut_iso_o`` falls at ``R + S + NR + 2``. At ``R + 2S + NR
+ 2`` ``cut_rst_n_o`` rises and the clock runs again, pulsing at every edge
from ``R + 2S + NR + 3``. IDLE is entered at the first edge ``E > R + 2S + NR +
2`` at which the acknowledge is seen low. Isolation therefore always falls
while the CUT is still in reset.

A session that has no state fault is bounded for a system that lowers
``test_ack_i`` in time for both synchronizer chains to sample it low no later
than edge ``F + A``, where ``F`` is the edge at which ``test_req_o`` falls.
With REQUEST entered at ``Q``, ``T`` as in `Handshake`_ and ``TT`` the test
time above, IDLE is entered no later than edge::

    Q + T + TT + max(2S + NR + 3, S + NR + A + 4)

A timeout, or an abort in REQUEST, ends the session by ``Q + T``. Any other
abort only shortens it. A state fault in RESET or RELEASE starts the
hand-back again.

Reset
=====

``rst_n`` resets every flop asynchronously and is released through a
synchronizer with two chains. The logic leaves reset two edges after ``rst_n``
rises, and edge 0 is the first edge at which it is out of reset. For example,
when ``rst_n`` rises between edges ``a`` and ``a + 1``, the synchronizer flops
take 1 at ``a + 1`` and ``a + 2`` and edge 0 is ``a + 3``.

While in reset the clock gate is on, ``cut_iso_o`` is high, ``cut_rst_n_o``,
``cut_test_mode_o``, ``cut_scan_en_o``, ``cut_scan_in_o``, ``test_req_o``,
``fail_o``, ``timeout_o``, ``error_o`` and ``irq_o`` are low, and ``pready``
is low. A CUT left holding scan data by a reset of jf_lbist in mid-session is
therefore reset with its clock running and never drives its outputs unclamped.
The clock gate takes its enable while ``clk`` is low, so the clock is on
from the first edge that follows a low phase of ``clk`` after ``rst_n`` has
fallen. When ``rst_n`` falls while ``clk`` is high, ``cut_clk_o`` follows the
gate's old enable for the rest of that high phase (at power-up, the latch's
unknown initial value), and the next rising edge pulses. Because ``rst_n``
acts at once, the settle rule of the CUT contract does not hold across it:
``cut_scan_en_o`` and ``cut_test_mode_o`` can fall between two edges and the
CUT clock can pulse at the next edge. The CUT's asynchronous
reset takes effect as test mode falls, so that pulse finds the CUT already in
reset.

After reset the state is IDLE and the CUT is handed back as at the end of a
session, with a settle of 15 cycles whatever ``SE_SETTLE`` holds. The CUT
clock pulses at every edge up to edge 16 and is off in cycles 16 to 31.
``cut_iso_o`` falls at edge 17, ``cut_rst_n_o`` rises at edge 32 and the
clock pulses at every edge from 33. ``test_req_o`` rises no earlier than edge
33, so a session started before waits in REQUEST. APB transfers are taken
from edge 0.

A reset of jf_lbist alone in mid-session lowers ``test_req_o`` at once. The
system sees the request fall, and a new session waits in REQUEST until the
acknowledge is seen low. A reset of the system alone is seen as the
acknowledge falling (see `Collisions`_).

Outcomes and fault levels
=========================

.. list-table::
   :header-rows: 1

   * - outcome
     - code
     - cause
     - recorded at
   * - NONE
     - 0
     - no session since reset
     -
   * - PASS
     - 1
     - MISR equals ``SIGNATURE``
     - ``T_end + 2``
   * - FAIL
     - 2
     - MISR differs from ``SIGNATURE``
     - ``T_end + 2``
   * - TIMEOUT
     - 3
     - no acknowledge within ``QUIESCE_TIMEOUT``
     - the timeout edge
   * - ABORTED
     - 4
     - ``CTRL.ABORT``, the acknowledge falling or an internal fault
     - see `Abort`_

``STATUS.OUTCOME`` shows the last outcome from the edge it is recorded until
the next one. The session ends at the edge ``E`` at which IDLE is entered. At
``E + 1`` ``EVENT.DONE`` is set, and ``FAIL_COUNT`` counts one when the
outcome is FAIL.

.. list-table::
   :header-rows: 1

   * - level
     - rises at
     - falls at
   * - ``fail_o``
     - the edge a FAIL is recorded
     - ``W`` of a write of 1 to ``EVENT.FAIL``
   * - ``timeout_o``
     - the edge a TIMEOUT is recorded, or ``t + 1`` for a periodic start
       refused in cycle ``t``
     - ``W`` of a write of 1 to ``EVENT.TIMEOUT``
   * - ``error_o``
     - ``t + 1`` for an internal fault seen in cycle ``t``
     - ``W`` of a write of 1 to ``EVENT.ERROR``

A level set and cleared at one edge stays set. An internal fault that lasts
sets ``error_o`` again at the edge after the clear.

A start is refused when the state in its cycle is not IDLE. A START write
completing at ``W`` is refused when ``state[W-1]`` is not IDLE, and an expiry
at ``E`` when ``state[E-1]`` is not IDLE. ``MISSED_COUNT`` then counts one,
also when a START and an expiry are refused in one cycle, and it counts at
``t + 2`` for a start refused in cycle ``t``. ``RUN_COUNT`` counts one at ``Q +
1`` for REQUEST entered at ``Q``. The counters stop at 0xFFFF.

Abort
-----

An abort is seen in cycle ``t`` when a ``CTRL`` write with ``ABORT`` set
completes at ``t + 1``, when the acknowledge is seen low at ``t + 1`` in SETUP,
TEST or COMPARE, or when an internal fault is seen in cycle ``t``. It acts at
edge ``t + 1`` by the state at ``[t]``:

.. list-table::
   :header-rows: 1

   * - state
     - action at ``t + 1``
   * - IDLE
     - none
   * - REQUEST
     - IDLE, ``test_req_o`` falls, outcome ABORTED, the CUT is never touched
   * - SETUP, TEST
     - RESET, outcome ABORTED. The CUT clock is off from cycle ``t + 1``, and
       ``cut_test_mode_o`` and ``cut_scan_en_o`` fall at ``t + 2``. A shift
       pulse at ``t + 1`` still reaches the CUT but steps neither the PRPG
       nor the MISR.
   * - COMPARE
     - the outcome recorded at ``T_end + 2`` is ABORTED, nothing else changes
   * - RESET, RELEASE
     - none, the outcome already recorded stays

An abort in REQUEST wins over the acknowledge seen high in the same cycle.
An abort in the first cycle of SETUP, ``t = E_S``, still raises
``cut_iso_o`` and ``cut_test_mode_o``, seeds the PRPG and clears the MISR at
``t + 1``, as seen on ``cut_scan_in_o`` and in ``MISR_LO``. Test mode falls
again at ``t + 2`` and scan enable stays low, with the CUT clock off
throughout.

Internal faults
---------------

.. list-table::
   :header-rows: 1

   * - fault
     - ``INTFAULT`` bit
     - seen in cycle ``t`` when
   * - configuration parity
     - 0 ``CFG_PARITY``
     - a configuration register, ``IRQ_ENABLE`` or the APB write flops
       disagree with their parity at ``[t-1]``
   * - state parity
     - 1 ``STATE_PARITY``
     - the state and its parity disagree, or the state code is 7, at ``[t]``
   * - acknowledge synchronizer
     - 2 ``ACK_SYNC``
     - the two chains of ``test_ack_i`` show the same difference at
       ``[t-1]`` and ``[t]`` (``again`` at ``[t]``, see `Handshake`_), or the
       held copies differ at ``[t]``
   * - reset synchronizer
     - 3 ``RESET_SYNC``
     - the two chains of the reset synchronizer differ at ``[t-1]`` and
       ``[t]``

An internal fault raises ``error_o`` at ``t + 1``, sets its ``INTFAULT`` bit at
``t + 2`` and aborts the session as in `Abort`_. A state fault leaves the state
at ``t + 1`` for RESET when ``cut_iso_o[t]`` is high and for IDLE otherwise,
``test_req_o`` falls in the second case, and the outcome becomes ABORTED.
``cut_iso_o``, ``cut_test_mode_o`` and ``cut_scan_en_o`` keep their levels at
``t + 1``, because the state they follow cannot be trusted, and follow the new
state from ``t + 2``. A state fault in the first cycle of SETUP finds
``cut_iso_o`` still low, so the CUT misses the pulse at ``t + 1`` only and is
handed back with no reset. A start in the same cycle as a state fault is
dropped and not counted.

Registers
=========

APB transfers
-------------

The register file is an APB4 slave on ``clk`` with a 12-bit byte address, as
in Jackfish-FCU. Edge ``S`` is the first edge at which ``psel`` is sampled high
while no transfer is in progress. A write completes at ``W = S + 1`` with
``pready`` high in cycle ``S`` and takes effect at ``W``. A read has one wait
state: ``pready`` is high in cycle ``S + 1`` with ``prdata`` and ``pslverr``,
and it returns the register state at ``[S]``.

A write is refused with ``pslverr`` and changes nothing (a ``START`` in it
included) when the address is unmapped or misaligned, the register is
read-only, ``pstrb`` is not 4'b1111, ``pprot[0]`` is 0, a field is out of
range, or it writes a configuration register while the block is busy in cycle
``S - 1`` or ``CTRL.LOCK`` is set. The block is busy in a cycle when the state
is not IDLE or a start is accepted in it, so an accepted configuration write
lands no later than the edge a session starts, and that session uses it.
A ``CTRL`` write counts as a configuration write when it changes ``PERIODIC``
from 0 to 1, and a ``PERIOD`` write when its value is not 0. A write that
clears ``PERIODIC`` or writes 0 to ``PERIOD`` stops periodic sessions and is
refused only while ``CTRL.LOCK`` is set, so it is accepted in every state. No
session reads either register, so the running session goes on unchanged, and
`Start`_ gives the last expiry after such a write. ``START`` and ``ABORT`` are
writable in every state and after ``LOCK``. A read is refused only for an
unmapped or misaligned address, and then returns 0. Reserved bits of a write
are ignored.

Register map
------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A46_4C42
     - identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - build
     - ``NUM_CHAINS`` [7:0], ``CHAIN_LEN_W`` [15:8], ``PATTERN_W`` [23:16]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``START`` [0] and ``ABORT`` [1] (write 1 for a pulse, read 0),
       ``PERIODIC`` [2], ``LOCK`` [3] (write 1 to set, cleared only by reset)
   * - 0x00C
     - ``SHIFT_CFG``
     - RW
     - 0x0002_0102
     - ``SHIFT_DIV`` [4:0] (2 to 16), ``SE_SETTLE`` [11:8] (1 to 15),
       ``CAPTURE_PULSES`` [18:16] (1 to 4)
   * - 0x010
     - ``CHAIN_LEN``
     - RW
     - 1
     - [CHAIN_LEN_W-1:0], not 0
   * - 0x014
     - ``PATTERNS``
     - RW
     - 1
     - [PATTERN_W-1:0], not 0
   * - 0x018
     - ``SEED``
     - RW
     - 1
     - PRPG seed, not 0
   * - 0x01C, 0x020
     - ``SIGNATURE_LO``, ``_HI``
     - RW
     - 0
     - expected MISR. ``_HI`` exists only at 64 chains
   * - 0x024, 0x028
     - ``CHAIN_MASK_LO``, ``_HI``
     - RW
     - 0
     - one bit per chain. ``_HI`` exists only at 64 chains
   * - 0x02C
     - ``PERIOD``
     - RW
     - 0
     - period timer in cycles, 0 stops it
   * - 0x030
     - ``QUIESCE_TIMEOUT``
     - RW
     - 1024
     - [23:0], cycles of REQUEST before a timeout
   * - 0x034
     - ``STATUS``
     - RO
     - 0
     - ``STATE`` [2:0], ``BUSY`` [4], ``OUTCOME`` [10:8], ``LOCKED`` [12]
   * - 0x038, 0x03C
     - ``MISR_LO``, ``_HI``
     - RO
     - 0
     - the MISR, final after a session. ``_HI`` reads 0 below 64 chains
   * - 0x040
     - ``PATTERN_DONE``
     - RO
     - 0
     - patterns captured in the running or last session
   * - 0x044
     - ``RUN_COUNT``
     - RO
     - 0
     - sessions started, 16 bits, saturating
   * - 0x048
     - ``FAIL_COUNT``
     - RO
     - 0
     - sessions that ended in FAIL, 16 bits, saturating
   * - 0x04C
     - ``MISSED_COUNT``
     - RO
     - 0
     - starts refused, 16 bits, saturating
   * - 0x050
     - ``EVENT``
     - RW1C
     - 0
     - ``DONE`` [0], ``FAIL`` [1], ``TIMEOUT`` [2], ``ERROR`` [3]
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``EVENT`` bit [3:0]
   * - 0x058
     - ``INTFAULT``
     - RW1C
     - 0
     - ``CFG_PARITY`` [0], ``STATE_PARITY`` [1], ``ACK_SYNC`` [2],
       ``RESET_SYNC`` [3], sticky

The configuration registers are ``CTRL.PERIODIC``, ``SHIFT_CFG``,
``CHAIN_LEN``, ``PATTERNS``, ``SEED``, ``SIGNATURE``, ``CHAIN_MASK``,
``PERIOD`` and ``QUIESCE_TIMEOUT``. Each has a parity bit, checked every
cycle, and so has ``IRQ_ENABLE``. A write gives a word the parity of the
written value, so it replaces an earlier upset together with the word.
``CTRL`` is the exception because ``LOCK`` is only ever set. A ``CTRL`` write
changes the parity of ``CTRL`` by the bits it changes, so an upset of
``PERIODIC``, ``LOCK`` or their parity bit stays a configuration parity fault
in every cycle until reset.

The APB write flops (write enable, word select and data, held from the setup
edge to the write, and the ``START`` and ``ABORT`` pulses) carry two parity
bits taken from the bus. An upset of one of them in cycle ``u`` is a
configuration parity fault seen in cycle ``u + 1``. The write enable, the
pulses and their parity bit are loaded on every edge, so their fault is seen
in that one cycle. The word select, the data and their parity bit hold until
the setup edge ``S`` of the next write, so their fault is seen in every cycle
from ``u + 1`` to ``S``. When that next
write is a write of 1 to ``EVENT.ERROR``, ``error_o`` is set again on the edge
it is cleared and stays set. When the upset
hits the data between the setup edge and the write at ``W``, the wrong value
is written with a parity that agrees with it and the fault is seen in cycle
``W``, so software rewrites the configuration after a ``CFG_PARITY`` fault.
A ``START`` or ``ABORT`` pulse made by an upset in cycle ``u`` acts as a
command seen in cycle ``u``. An upset ``START`` in IDLE therefore enters
REQUEST at ``u + 1``, and the fault aborts it at ``u + 2`` before
``test_req_o`` rises.

Below 64 chains a write to a ``_HI`` word gets ``pslverr`` like an
unmapped address, and a read returns 0 without error. ``CHAIN_MASK`` bits at
or above ``NUM_CHAINS`` read 0. ``STATUS.BUSY`` is the busy term of `APB
transfers`_.

Events and interrupt
--------------------

``EVENT.FAIL``, ``EVENT.TIMEOUT`` and ``EVENT.ERROR`` read ``fail_o``,
``timeout_o`` and ``error_o``, and a write of 1 clears the level. ``EVENT.DONE``
is set at ``E + 1`` for a session ending at ``E`` and is cleared by a write of
1. A set and a clear at one edge leave it set. ``irq_o[t]`` is the OR of
``EVENT[t-1] & IRQ_ENABLE[t-1]``, so ``irq_o`` rises at ``T_end + 3`` for an
enabled FAIL and at ``E + 2`` for an enabled DONE.

Collisions
==========

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - START or expiry in REQUEST to RELEASE
     - refused, ``MISSED_COUNT`` counts one, an expiry also raises
       ``timeout_o``, the session goes on
   * - START and expiry in one IDLE cycle
     - one session, nothing missed
   * - ABORT in IDLE, also in one ``CTRL`` write with START
     - no effect on the abort's part, the session starts
   * - ABORT or internal fault in REQUEST
     - ends like a timeout with outcome ABORTED, the CUT is never touched
   * - ABORT or internal fault in SETUP or TEST
     - RESET at the next edge, outcome ABORTED
   * - ABORT or internal fault in COMPARE
     - outcome ABORTED, the hand-back runs as usual
   * - ABORT in RESET or RELEASE
     - no effect
   * - internal fault in IDLE, RESET or RELEASE
     - ``error_o`` and ``INTFAULT`` only
   * - acknowledge changing in IDLE
     - no effect, a later session waits in REQUEST for it to be low
   * - acknowledge low before ``test_req_o`` in REQUEST
     - the wait that ``test_req_o`` needs, no effect
   * - acknowledge seen low in SETUP, TEST or COMPARE
     - abort as above, outcome ABORTED
   * - acknowledge seen low in RESET
     - no effect, RELEASE then ends as soon as its settle is over
   * - acknowledge seen low in RELEASE
     - the end of the session once the settle after isolation is over
   * - acknowledge seen high on the timeout edge
     - SETUP, the session goes on
   * - acknowledge seen high in the cycle of an ABORT in REQUEST
     - the abort wins
   * - configuration write in REQUEST to RELEASE, or in the cycle a start is
       accepted
     - refused with ``pslverr``
   * - configuration write landing at the edge REQUEST is entered
     - applies to that session
   * - write of 1 to an ``EVENT`` bit at the edge its level is set
     - the bit stays set
   * - reset of jf_lbist in any session state
     - the CUT is clamped and reset at once, and handed back as in `Reset`_

Start-up check
==============

A latent fault that makes the compare always pass is found by software. At
start-up, before the first real session, software runs one session with a
``SIGNATURE`` that differs from the known good signature in one bit and
expects FAIL, ``fail_o`` and ``FAIL_COUNT`` one higher. It then writes 1 to
``EVENT.FAIL``, programs the good signature and, where the system requires it,
sets ``CTRL.LOCK``. Jackfish-FCU sees ``fail_o`` during the check, so the
check runs while the fault line's severity is ignore or before the line is
enabled.

Upsets
======

The configuration registers, ``IRQ_ENABLE``, the APB write flops and the
session state carry parity, and an upset in them is reported as an internal
fault.

The flops that control the CUT are kept as three voted copies each: the gate
enable, test mode, isolation and CUT reset flops and the hand-back phase and
count of the session control, and the phase and scan enable of the sequencer.
At every edge each copy is loaded with the next value computed from the vote
of the three, so an upset of one copy is outvoted while it lasts and is
overwritten at the next edge. One copy forced to any value for any number of
cycles changes nothing at the ports while the other two are free.

``cut_test_mode_o``, ``cut_scan_en_o``, ``cut_iso_o`` and ``cut_rst_n_o`` are
each driven by the vote of their copies through one majority cell. The cell
holds its output while two inputs agree, so a change of the third copy cannot
glitch the output. This matters most for ``cut_rst_n_o``, which is an
asynchronous reset of the CUT. The vote of the gate enable copies passes the
same kind of cell before the clock gate's latch, so ``cut_clk_o`` neither
loses nor gains a pulse. A disagreement between copies is not reported, and
two copies upset together are outside this rule.

An upset in the PRPG, the MISR, the sequencer's counters or the scan registers
changes the signature, so the session reports FAIL. That is a safe false
failure, counted like any other. The sequencer's clock enable is a single
flop ORed with the voted gate enable, so its upset adds or removes a CUT pulse
only while the gate is off, which is during SETUP, TEST and COMPARE and the
settles of the hand-back, and never while the CUT runs functionally.
``test_req_o`` is a single flop. An upset of it lasts one cycle and is not
reported, and the system can take it for a request.

Test access
===========

Tests may force or deposit these flops, named relative to jf_lbist. The last
column gives the outcome of an upset of one flop of the row.

.. list-table::
   :header-rows: 1

   * - flops
     - meaning
     - upset of one flop
   * - ``u_ctrl.state_q``, ``u_ctrl.state_parity_q``
     - session state and its parity
     - state fault
   * - ``u_ctrl.u_ack_sync.u_chain_a.stage1_q``, ``stage2_q``, the same in
       ``u_chain_b``
     - ``a1a``, ``a2a``, ``a1b`` and ``a2b`` of the acknowledge synchronizer
       (see `Handshake`_)
     - an acknowledge edge seen one cycle late or a one-cycle pulse
       missed, no fault
   * - ``u_ctrl.u_ack_sync.held_a_q``, ``held_b_q``
     - held copies ``ha`` and ``hb``
     - ``ACK_SYNC``, and ``s`` holds for that cycle
   * - ``u_ctrl.u_ack_sync.differ_q``, ``last_a_q``
     - ``dq`` and ``aq``
     - none
   * - ``u_ctrl.u_ack_sync.level_q``
     - ``s[t-1]``, read only while the copies differ
     - none
   * - ``u_reset_sync``
     - the reset synchronizer
     - ``RESET_SYNC``, no reset
   * - ``u_regs.seed_q``, ``u_regs.period_q`` and the other ``*_q`` words,
       ``u_regs.irq_enable_q``
     - configuration registers and ``IRQ_ENABLE``
     - ``CFG_PARITY``
   * - ``u_regs.parity_q[9:0]``
     - even parity of ``CTRL`` (``PERIODIC`` and ``LOCK``), ``SHIFT_CFG``,
       ``CHAIN_LEN``, ``PATTERNS``, ``SEED``, ``SIGNATURE_LO``,
       ``CHAIN_MASK_LO``, ``PERIOD``, ``QUIESCE_TIMEOUT`` and
       ``IRQ_ENABLE``, bit 0 first
     - ``CFG_PARITY``
   * - ``u_regs.g_hi``
     - the ``_HI`` words and their parity bits, at 64 chains only
     - ``CFG_PARITY``
   * - ``u_regs.wr_q``, ``u_regs.wr_word_q``, ``u_regs.wr_data_q``,
       ``u_regs.wr_parity_q``
     - APB write enable, word select and data, and the even parity of word
       select and data
     - ``CFG_PARITY``
   * - ``u_regs.start_cmd_q``, ``u_regs.abort_cmd_q``,
       ``u_regs.cmd_parity_q``
     - ``START`` and ``ABORT`` pulses, and the even parity of these two and
       the write enable
     - ``CFG_PARITY``, and the pulse acts
   * - ``u_seq.clk_en_q``
     - the sequencer's clock enable, 1 bit, loaded on every edge
     - a CUT pulse added or removed at the next edge, only while the gate
       enable of the control is off. In TEST the signature changes, so
       FAIL, except after the last shift pulse of the final unload. In
       SETUP, COMPARE and the hand-back the outcome is unchanged.
   * - ``u_ctrl.u_gate``
     - gate enable of the control, reset value 1
     - none
   * - ``u_ctrl.u_test_mode``
     - ``cut_test_mode_o``, reset value 0
     - none
   * - ``u_ctrl.u_iso``
     - ``cut_iso_o``, reset value 1
     - none
   * - ``u_ctrl.u_cut_rst_n``
     - ``cut_rst_n_o``, reset value 0
     - none
   * - ``u_ctrl.u_hb``
     - hand-back phase, 2 bits, OFF 0, SETTLE 1, HOLD 2, UNCLAMP 3, reset
       value HOLD
     - none
   * - ``u_ctrl.u_hb_count``
     - hand-back count, 5 bits, reset value 16
     - none
   * - ``u_seq.u_phase``
     - sequencer phase, 3 bits, reset value 0
     - none
   * - ``u_seq.u_scan_en``
     - ``cut_scan_en_o``, reset value 0
     - none

Each voted group has three copies, ``u_copy_a``, ``u_copy_b`` and
``u_copy_c``, whose flops are ``value_q``. A copy holds its value XOR the
group's reset value, so the copies of the gate enable and of isolation hold
the inverted level. An upset of one copy, or a force of one copy for any
number of cycles, leaves every port unchanged.
