=====================================
Jackfish-FCU interface specification
=====================================

Jackfish-FCU collects up to 512 asynchronous fault lines, classifies each
occurrence by a per-fault policy and reacts in hardware. A fatal fault drives
the active-low error-out pin on a timeline fixed to the cycle. A recoverable
fault rolls back one of up to eight lockstep core pairs. An interrupt fault
raises an interrupt and starts an alarm that turns fatal unless software
acknowledges it in time. Every occurrence is logged with a 64-bit timestamp or
counted as overflow.

This document specifies everything that can be seen at the ports and through
the registers, to the cycle. A verification model built from it predicts every
output on every cycle.

Notation
========

All logic runs on the rising edge of ``clk``. Active edges are numbered from
0 (see `Reset`_). For a register ``x``, ``x[t]`` is its value during cycle
``t``, which is the interval after edge ``t`` and before edge ``t+1``. An
update "at edge t" computes ``x[t]`` from values ``[t-1]``. An input "sampled
at edge t" is the port value just before edge ``t``. The testbench changes
inputs away from the rising edge.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
   * - ``NUM_FAULTS``
     - 16 to 512, a multiple of 16
     - 256
   * - ``NUM_PAIRS``
     - 1 to 8
     - 8
   * - ``LOG_DEPTH``
     - 8 to 64, a power of two
     - 32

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
     - clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``fault_i``
     - in
     - ``NUM_FAULTS``
     - asynchronous fault lines, active high
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, bit 0 set for a privileged access
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``irq_o``
     - out
     - 1
     - level interrupt
   * - ``rb_req_o``
     - out
     - ``NUM_PAIRS``
     - rollback request per lockstep pair
   * - ``rb_ack_i``
     - in
     - ``NUM_PAIRS``
     - rollback acknowledge per pair, asynchronous
   * - ``pair_isolate_o``
     - out
     - ``NUM_PAIRS``
     - pair taken out of service
   * - ``rst_req_o``
     - out
     - 1
     - reset request to the reset controller
   * - ``rst_ack_i``
     - in
     - 1
     - reset acknowledge, asynchronous
   * - ``err_out_n_o``
     - out
     - 1
     - error-out pin, low means error
   * - ``err_ack_i``
     - in
     - 1
     - acknowledge of the external monitor, asynchronous

Every output except ``err_out_n_o`` comes straight from a flop.
``err_out_n_o`` is the AND of two flops, one in each copy of the
self-checking core.

Reset
=====

``rst_n`` resets every flop of the block asynchronously, including the
configuration, the log and the timestamp counter. Its release passes through
two reset synchronizer chains, A and B, of two flops each. Both chains are
cleared while ``rst_n`` is low and shift in 1 while it is high. The internal
reset is asserted in every cycle in which the second flops of both chains hold
0::

   ra1[t] = 1               (0 while rst_n is low)
   ra2[t] = ra1[t-1]        (0 while rst_n is low)
   internal reset in cycle t = ~ra2[t] & ~rb2[t]

Chain B (``rb1``, ``rb2``) has the same equations and flops of its own. The
first rising edge that samples ``rst_n`` high sets the first flop of each
chain, the second sets both second flops and releases the internal reset, and
the third is edge 0, the first edge on which the rest of the block leaves its
reset state. A low pulse on ``rst_n`` of any length, even shorter than a
cycle, clears both chains and resets the whole block, and the release then
takes the same three edges from the rise of ``rst_n``. When the chains release
on different edges, the earlier one releases the internal reset and fixes
edge 0. While the internal reset is asserted the outputs hold these values.

.. list-table::
   :header-rows: 1

   * - output
     - value in reset
   * - ``err_out_n_o``
     - 0 (asserted)
   * - ``irq_o``, ``rb_req_o``, ``pair_isolate_o``, ``rst_req_o``
     - 0
   * - ``pready``, ``pslverr``
     - 0
   * - ``prdata``
     - 0

No APB transfer is accepted while the internal reset is asserted. A transfer in
progress when ``rst_n`` falls is abandoned. The block has a single clock and
reset domain, so a reset always applies to the whole block.

The synchronizer flops, flags and held copies of the fault lines and
acknowledges reset to 0 with the internal reset, so every synchronized
acknowledge is 0 in cycles 0 and 1 whatever the level of its port (see
`Synchronizers`_).

Reset chain check
-----------------

After release both chains hold 1, and a chain that falls to 0 cannot reset
anything, because the other chain keeps the internal reset released. A
disagreement flop ``dr``, cleared by ``rst_n`` itself, records whether the
second flops differed in the previous cycle::

   dr[t] = ra2[t-1] ^ rb2[t-1]

The RST_SYNC detector is set at edge ``t`` when ``(dr & (ra2 ^ rb2))[t-1]``,
that is, when the chains differed in cycles ``t - 2`` and ``t - 1``. The
detector is reset with the internal reset. Chains that release one cycle
apart differ in one cycle only and set nothing. RST_SYNC is internal fault
9 and is logged as fault index ``NUM_FAULTS + 9`` (see `Internal faults`_).
Forcing the chain flops is described in `Forcing synchronizer flops`_.

Synchronizers
=============

Every fault line and every acknowledge enters through two synchronizer chains,
A and B, of two flops each. Both chains sample the same port and are kept
apart in synthesis, so an upset in one of them shows as a disagreement between
the two. In simulation the chains of one input always agree unless a flop is
forced (see `Forcing synchronizer flops`_). In silicon an input that changes
close to a sampling edge can resolve differently in the two chains for one
cycle. This delays the input by at most one cycle and is not a fault.

A chain that samples an edge one cycle late differs from the other chain for
one cycle. When the input moves again on the next edge, the chains differ on
two consecutive cycles in opposite directions, because the late chain catches
up while the early chain moves on. This is called a swap. In both cases the
unit takes the late chain's sample. Only the same difference on two
consecutive cycles is treated as a broken chain.

A pulse at least one clock period plus the setup and hold window of the first
flops wide is captured by each chain on at least one edge. The timing
constraints give every asynchronous input a maximum input delay of half a
period, with setup timed to both first flops, so the two first flops see a
port edge less than half a period apart. Such a pulse therefore never shows
the same difference on two consecutive cycles. It reaches the unit once, at
most one cycle later than through agreeing chains, and sets no detector. A
shorter pulse can be missed by one or both chains, and when one chain captures
it on two edges and the other on none it sets FAULT_SYNC or ACK_SYNC.

Fault lines
-----------

Each fault line is ORed with its bit of the ``INJECT`` registers ahead of both
chains. For fault ``i``, chain A is::

   s1a[t] = fault_i[i] sampled at edge t  |  inject[i][t-1]
   s2a[t] = s1a[t-1]

Chain B (``s1b``, ``s2b``) has the same equations and flops of its own. A
disagreement flag ``dq`` remembers whether the chains differed in the previous
cycle, and ``aq`` holds chain A's previous sample::

   d[t]     = s2a[t] ^ s2b[t]
   dq[t]    = d[t-1]
   aq[t]    = s2a[t-1]
   swap[t]  = d[t] & dq[t] & (s2a[t] ^ aq[t])
   again[t] = d[t] & dq[t] & ~(s2a[t] ^ aq[t])

``swap`` is set when both chains moved in opposite directions, and ``again``
when the chains show the same difference as in the cycle before. How the
glitch filter takes its sample from the chains is given in `Glitch filter`_.

The FAULT_SYNC detector is set at edge ``t`` when any fault has
``(again & en)[t-1]``, that is, when the chains of a fault whose severity is
not ignore (``en``, see `Occurrence`_) showed the same difference in cycles
``t - 2`` and ``t - 1``. A swap never sets it. The chains of an ignored fault
are still compared, and a difference that continues after it is unmasked is
detected on the edge after the first cycle in which ``en`` is set.

Acknowledges
------------

The acknowledges form one vector of ``NUM_PAIRS + 2`` bits. Bit ``k`` below
``NUM_PAIRS`` is ``rb_ack_i[k]``, bit ``NUM_PAIRS`` is ``rst_ack_i`` and bit
``NUM_PAIRS + 1`` is ``err_ack_i``. Each bit has two chains, the flags
``dq`` and ``aq`` as for a fault line, and two held copies ``ha`` and ``hb``.
While the chains agree each copy loads its own chain. While they differ both
copies hold, except on a swap, where both invert. The copies therefore follow
the late chain.
The level ``s`` seen by the units moves only when both held copies agree. For
bit ``k``::

   a1a[t]   = port sampled at edge t
   a2a[t]   = a1a[t-1]
   d[t]     = a2a[t] ^ a2b[t]
   dq[t]    = d[t-1]
   aq[t]    = a2a[t-1]
   swap[t]  = d[t] & dq[t] & (a2a[t] ^ aq[t])
   again[t] = d[t] & dq[t] & ~(a2a[t] ^ aq[t])
   ha[t]    = d[t-1] ? (ha[t-1] ^ swap[t-1]) : a2a[t-1]
   hb[t]    = d[t-1] ? (hb[t-1] ^ swap[t-1]) : a2b[t-1]
   s[t]     = (ha[t] == hb[t]) ? ha[t] : s[t-1]

Chain B (``a1b``, ``a2b``) has the same equations as chain A. ``s`` is 0
while the internal reset is asserted. It is written ``rb_ack_s[k]``,
``rst_ack_s`` and ``err_ack_s`` for the three ports, and the units use it in
cycle ``t`` as any other ``[t]`` value. Without forcing, ``s[t]`` is the port
value sampled at edge ``t - 2`` for ``t >= 2``. Every acknowledge edge
therefore takes effect one cycle later than it would through a single two-flop
synchronizer. An edge is never seen early. In silicon a chain that samples an
edge one cycle late delays it by one more cycle. A one-cycle pulse seen late
by chain B, with ``a2a`` set in cycle ``t + 1`` only and ``a2b`` in cycle
``t + 2`` only, moves both held copies to 1 at edge ``t + 3`` and back to 0
at ``t + 4``, so ``s`` shows the pulse one cycle late.

The ACK_SYNC detector is set at edge ``t`` when any bit has ``again`` in
cycle ``t - 1``, or ``ha != hb`` in cycle ``t - 1``. It is set whatever the
state of the handshakes and the pin.

Forcing synchronizer flops
--------------------------

A testbench can force the flops below to model an upset in a synchronizer.
Paths are relative to the ``jf_fcu`` instance, ``i`` is a fault index and
``k`` an acknowledge bit as defined in `Acknowledges`_.

.. list-table::
   :header-rows: 1

   * - path
     - flop
   * - ``u_input.u_sync_a.stage1_q[i]``
     - ``s1a`` of fault ``i``
   * - ``u_input.u_sync_a.stage2_q[i]``
     - ``s2a`` of fault ``i``
   * - ``u_input.u_sync_b.stage1_q[i]``
     - ``s1b`` of fault ``i``
   * - ``u_input.u_sync_b.stage2_q[i]``
     - ``s2b`` of fault ``i``
   * - ``u_input.last_a_q[i]``
     - ``aq`` of fault ``i``
   * - ``u_ack_sync.u_chain_a.stage1_q[k]``
     - ``a1a`` of bit ``k``
   * - ``u_ack_sync.u_chain_a.stage2_q[k]``
     - ``a2a`` of bit ``k``
   * - ``u_ack_sync.u_chain_b.stage1_q[k]``
     - ``a1b`` of bit ``k``
   * - ``u_ack_sync.u_chain_b.stage2_q[k]``
     - ``a2b`` of bit ``k``
   * - ``u_ack_sync.held_a_q[k]``
     - ``ha`` of bit ``k``
   * - ``u_ack_sync.held_b_q[k]``
     - ``hb`` of bit ``k``
   * - ``u_ack_sync.last_a_q[k]``
     - ``aq`` of bit ``k``
   * - ``u_reset_sync.u_chain_a.stage1_q``
     - ``ra1``
   * - ``u_reset_sync.u_chain_a.stage2_q``
     - ``ra2``
   * - ``u_reset_sync.u_chain_b.stage1_q``
     - ``rb1``
   * - ``u_reset_sync.u_chain_b.stage2_q``
     - ``rb2``

A flop forced to a value ``v`` in cycles ``a`` to ``b`` reads ``v`` in each
of those cycles, and every equation that uses it sees ``v``. The force is
applied after edge ``a`` and released before edge ``b + 1``, away from the
rising edge. The flop keeps ``v`` until edge ``b + 1``, where its own equation
resumes from the values at ``[b]``. A second-stage flop therefore loads a
forced first-stage value at ``b + 1``. No other flop of the block is forced
in this way.

These consequences follow from the equations. A fault-line flop forced for one
cycle against the other chain makes the filter repeat its last sample in that
cycle. This can delay an edge of the line by one cycle or mask a one-cycle
pulse, and it sets no detector. A run whose end is delayed gains one sample,
so a pulse of ``L`` cycles, one short of what the filter needs, can then pass.
Forced for two cycles or more, it also sets FAULT_SYNC unless the fault is
ignored. A flop held at one value never makes a swap, so while it is forced
the filter takes only values on which both chains agree and the filtered level
never moves to a value that the other chain did not show. An acknowledge chain
flop forced for one cycle can likewise delay an edge by one cycle or mask a
one-cycle pulse, and forced for two cycles or more it sets ACK_SYNC. A forced
held copy sets ACK_SYNC on the edge after each cycle it differs from the other
copy, and ``s`` holds its value while the copies differ. A forced ``aq`` has
an effect only in a cycle in which the chains differ and differed in the cycle
before, where it decides between a swap and the same difference again.

A chain one edge late is modelled by forcing its first flop, in two
consecutive cycles, to the values that the other chain's first flop held one
cycle earlier. Forcing ``s1b`` to 0 in cycle ``t`` and to 1 in cycle ``t + 1``
around a pulse that ``s1a`` shows in cycle ``t`` only gives ``s2a`` set in
cycle ``t + 1`` only and ``s2b`` set in cycle ``t + 2`` only. The filter
repeats its sample in cycle ``t + 1`` and takes 1 on the swap in cycle
``t + 2``, so at filter length 0 the level rises at edge ``t + 3``, one cycle
later than with agreeing chains, falls at edge ``t + 4``, and FAULT_SYNC is
not set.

A reset chain flop is forced only to 0 and only while ``rst_n`` is high. After
edge 0 such a force never asserts the internal reset, and its only effect is
RST_SYNC, as below for a force starting in cycle ``a``. A difference between
the chains in cycles ``c`` to ``d`` sets RST_SYNC at edges ``c + 2`` to
``d + 1`` when ``d > c``.

.. list-table::
   :header-rows: 1

   * - flop forced to 0
     - cycles forced
     - RST_SYNC live
   * - ``ra2`` or ``rb2``
     - 1 (``a``)
     - never
   * - ``ra2`` or ``rb2``
     - 2 (``a`` to ``a + 1``)
     - ``a + 2`` to ``a + 3``
   * - ``ra2`` or ``rb2``
     - 5 (``a`` to ``a + 4``)
     - ``a + 2`` to ``a + 6``
   * - ``ra1`` or ``rb1``
     - 1
     - never
   * - ``ra1`` or ``rb1``
     - 2
     - ``a + 3`` to ``a + 4``
   * - ``ra1`` or ``rb1``
     - 5
     - ``a + 3`` to ``a + 7``

A first flop forced to 0 in the cycle after the first edge that samples
``rst_n`` high makes its chain release one edge late. The other chain releases
the internal reset on the usual edge, so edge 0 does not move, and RST_SYNC is
not set.

Fault path
==========

Glitch filter
-------------

The glitch filter holds the filtered level ``lvl`` and a 4-bit counter
``cnt``. ``L`` is the filter length of the fault's policy word. In every
cycle the filter takes one sample ``smp`` from the chains, with ``d`` and
``swap`` as in `Fault lines`_::

   held[t] = lvl[t] ^ (cnt[t] != 0)
   smp[t]  = d[t] ? (held[t] ^ swap[t]) : s2a[t]

   if smp[t-1] == lvl[t-1]:        lvl[t] = lvl[t-1], cnt[t] = 0
   else if cnt[t-1] >= L[t-1]:     lvl[t] = smp[t-1], cnt[t] = 0
   else:                           lvl[t] = lvl[t-1], cnt[t] = cnt[t-1] + 1

``held[t]`` equals ``smp[t-1]``, the last sample taken. While the chains
agree the filter takes their common value. In a cycle in which they differ
without a swap it repeats its last sample, so a run in progress goes on and no
run starts. On a swap it takes the value that the early chain left, which the
late chain now shows. The filtered level moves to a new value once the filter
has taken that value on ``L + 1`` consecutive cycles. Both edges are
filtered.

Occurrence
----------

A fault is enabled when its severity is not ignore, ``en[t] = (sev[t] != IGNORE)``.
The gated level ``g`` and the occurrence flop ``occ`` are::

   g[t]   = lvl[t] & en[t-1]
   occ[t] = lvl[t] & en[t-1] & ~g[t-1]

An occurrence is a rising edge of the gated level. Unmasking a fault whose
filtered level is already high is an occurrence, set one edge after the policy
write. The edge on which ``occ`` is set is called E2.

The timestamp of an occurrence is the number of the edge E0 = E2 - 2. For an
occurrence made by a filtered edge, E0 is the edge on which the first flops
captured the last sample of the qualifying run. When a chain was one edge
late, E0 is the edge on which the later first flop captured it. For one made
by a policy write that completes at edge W, E2 = W + 1 and the timestamp is
W - 1.

Classification
--------------

At edge E3 = E2 + 1 each occurrence is classified with the policy word, bucket
and profile as they stand in cycle E2. An occurrence whose severity reads
ignore in cycle E2 (a policy write at edge E2) is discarded: it sets no
status, writes no log entry and causes no reaction. For fault ``i`` at edge
``t``, with every right-hand value taken at ``[t-1]``::

   v        = occ & en                         valid occurrence
   thr      = threshold of the fault's escalation profile
   esc_now  = v & (sev == INTERRUPT | sev == RECOVERABLE) & thr != 0 & bucket >= thr
   e        = v ? esc_now : esc
   eff      = raise(sev, e)
   held     = mode == LEVEL & g & en

``raise`` moves interrupt to recoverable and recoverable to fatal when its
second argument is set, and returns the severity unchanged otherwise. A fatal
occurrence is never escalated. The per-fault escalated flag ``esc`` records
the escalation decided at the occurrence and holds it while a level-mode
fault stays high, so later bucket changes do not alter the reaction to one
occurrence::

   esc[t] = v ? esc_now : (held ? esc : 0)

The classified outputs, registered at edge E3, are:

.. list-table::
   :header-rows: 1

   * - signal
     - value at ``[t]``
   * - ``fatal_req``
     - OR over faults of ``(v | held) & eff == FATAL``
   * - ``int_occ``
     - OR over faults of ``v & eff == INTERRUPT``
   * - ``rec_occ[p]``
     - OR over faults of ``v & eff == RECOVERABLE & pair == p``
   * - ``rec_level[p]``
     - OR over faults of ``held & eff == RECOVERABLE & pair == p``
   * - ``code[i]``
     - ``v ? {esc_now, eff} : 0`` (3 bits, the log's occurrence code)

A level-mode fault that stays high therefore holds ``fatal_req`` while its
effective severity is fatal. A pulse-mode fault requests for one cycle.

Status
------

Each fault has a sticky status bit, read in ``STATUS`` and cleared by writing
1. A clear takes effect on the edge that completes the write, and a set on the
same edge wins::

   status[t] = (en & (occ | (mode == LEVEL & g)))[t-1] | (status[t-1] & ~clear)

In pulse mode the bit is set by the occurrence. In level mode it is also held
set while the gated level is high, and stays set after the level falls until
cleared.

Escalation
----------

Every fault selects one of four profiles (``ESC_PROF0`` to ``ESC_PROF3``). A
profile has a threshold (0 disables escalation) and a leak period ``P`` in
cycles (0 disables leaking). Each profile runs a leak counter ``lc`` and a
tick flop::

   if P == 0 or profile written at edge t:   lc[t] = 0, tick[t] = 0
   else if lc[t-1] >= P - 1:                 lc[t] = 0, tick[t] = 1
   else:                                     lc[t] = lc[t-1] + 1, tick[t] = 0

After reset or a write to the profile at edge W, ticks are set at edges
W + P, W + 2P and so on. Each fault has a 4-bit saturating bucket, updated at
E3 from the valid occurrence ``v`` and its profile's ``tick``, both at
``[t-1]``. An occurrence increments it, a tick decrements it (not below 0), and
both together leave it unchanged.

Fast-path timing
----------------

.. list-table::
   :header-rows: 1

   * - edge
     - register set
   * - E0
     - first flops capture the last sample of the qualifying run
   * - E1
     - second flop of each chain
   * - E2
     - filtered level, gated level, occurrence
   * - E3
     - classified requests, codes, status, bucket
   * - E4
     - fatal state, alarm, pair sequencers
   * - E5
     - error-out asserted state, reset request
   * - E6
     - pin flop in each copy

Nothing on this path waits for the APB port, the log or a rollback, so a fatal
fault drives ``err_out_n_o`` low on edge E0 + 6, which is ``6 + L`` edges after
the edge that captured the first sample of the run. If the pin is already low
it stays low.

Reaction controller
===================

The reaction controller holds the fatal state, the alarm and the reset
request handshake. Two identical copies run in the self-checking core. Their
inputs at edge ``t`` are the ``[t-1]`` values of ``fatal_req``, ``int_occ``,
``nospare`` (from the rollback sequencer), ``internal`` (OR of all live
internal-fault detectors), the configuration and the command pulses.

Fatal state
-----------

::

   fatal_set = fatal_req | expire | nospare | internal
   fatal[t]  = fatal_set | (fatal[t-1] & ~release)

``expire`` and ``release`` are defined below. Setting the fatal state has
priority over clearing it. The fatal state is 0 after reset.

Alarm
-----

The alarm holds ``armed``, ``pending`` and a 24-bit cycle counter ``ac``. ``T``
is ``ALARM_TIMEOUT``, ``io`` is ``int_occ`` and ``ack`` is an ``ALARM_ACK``
write completing at edge ``t``::

   expire = armed & ac >= T

   if alarm disabled:            armed = 0, pending = 0, ac = 0
   else if expire:               armed = 0, pending = 0, ac = 0
   else if armed and ack:
       if pending | io:          ac = 1, pending = 0          (re-arm)
       else:                     armed = 0, ac = 0
   else if armed and io:         pending = 1, ac = ac + 1
   else if armed:                ac = ac + 1 (saturating)
   else if io:                   armed = 1, ac = 1

An interrupt occurrence classified at E3 arms the alarm at E4, and the alarm
expires at edge E4 + ``T``, which sets the fatal state on that edge. The pin
falls at E6 + ``T``. An acknowledge that completes on the expiry edge is too
late and has no effect. An interrupt that arrives while armed sets the pending
flag, and an acknowledge that finds it set, or that meets an interrupt on the
same edge, re-arms the alarm for a full timeout from the acknowledge edge.
Clearing ``CTRL.ALARM_EN`` disarms the alarm on the next edge.

Reset request handshake
-----------------------

The handshake runs once for each episode of the fatal state. ``TO`` is
``RST_TIMEOUT`` and ``ht`` is a 24-bit counter. States are those of
``STATE.RST``:

.. list-table::
   :header-rows: 1

   * - state
     - action at edge ``t``
   * - IDLE (0)
     - if ``fatal``: when ``CTRL.RST_REQ_EN`` is set, go to REQ with the
       request high if ``rst_ack_s`` is 0, else to WAIT_LOW, with ``ht = 1``;
       when it is clear, go to DONE
   * - WAIT_LOW (1)
     - if ``rst_ack_s`` is 0, go to REQ and raise the request
   * - REQ (2)
     - if ``rst_ack_s`` is 1, go to DROP and lower the request
   * - DROP (3)
     - if ``rst_ack_s`` is 0, the handshake is complete: go to DONE and pulse
       the done event
   * - DONE (4)
     - if ``fatal`` is 0, go to IDLE

In WAIT_LOW, REQ and DROP, when the handshake does not complete on edge ``t``
and ``ht[t-1] >= TO``, it times out: the request falls, the state goes to DONE
and the timeout event pulses. Otherwise ``ht`` counts up. A handshake started
at edge S therefore times out at edge S + ``TO``. The request rises only while
the synchronized acknowledge is low, so an acknowledge left high by an earlier
handshake or across a reset never completes a new one. ``rst_req_o`` is the
request flop of the first copy. On every edge other than a reload, the
request flop is cleared when the handshake is left in a state other than REQ,
so a request that a reload has loaded outside REQ falls on the next edge (see
`Self-checking core`_). The done and timeout pulses are high for the cycle
after the edge that decided them.

Rollback sequencer
==================

Each pair has its own sequencer, and all run in parallel. States are those of
``PAIR_STATE``.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ACTIVE (0)
     - in service, no episode
   * - RB_WAIT (1)
     - rollback started, waiting for ``rb_ack_s`` to be low
   * - RB_REQ (2)
     - ``rb_req_o`` high, waiting for the acknowledge
   * - RB_DROP (3)
     - ``rb_req_o`` low, waiting for the acknowledge to fall
   * - OBSERVE (4)
     - retry window running after a completed rollback
   * - ISOLATED (5)
     - ``pair_isolate_o`` high until reset
   * - FAILED (6)
     - permanent fault with no spare left, fatal until reset
   * - (7)
     - unused, treated as FAILED (see `Unused state code`_)

At each edge ``t`` a pair's sequencer uses ``rec_occ[p]``, ``rec_level[p]``,
``rb_ack_s[p]`` and the configuration at ``[t-1]``. ``LIMIT``, ``SPARES``,
``WIN`` and ``TO`` are the fields of ``RB_CFG``, ``RB_WINDOW`` and
``RB_TIMEOUT``. A *start* sets ``recur = 0`` and ``ht = 1`` and enters RB_REQ
with ``rb_req_o`` high when ``rb_ack_s`` is 0, or RB_WAIT otherwise.

.. list-table::
   :header-rows: 1

   * - state
     - action at edge ``t``, first matching row
   * - ACTIVE
     - ``rec_occ``: attempt = 1, start
   * - RB_WAIT, RB_REQ, RB_DROP
     - RB_DROP and ``rb_ack_s`` = 0 (complete): fail if ``recur | rec_occ``,
       else enter OBSERVE with ``wt = 1``
   * -
     - ``ht >= TO``: permanent, ``rb_req_o`` falls
   * -
     - otherwise RB_WAIT goes to RB_REQ (request rises) when ``rb_ack_s`` = 0,
       RB_REQ goes to RB_DROP (request falls) when ``rb_ack_s`` = 1,
       ``recur |= rec_occ`` and ``ht`` counts up
   * - OBSERVE
     - ``rec_occ``: fail
   * -
     - ``wt >= WIN``: fail if ``rec_level``, else back to ACTIVE with
       attempt = 0 and the rollback-done event
   * -
     - otherwise ``wt`` counts up
   * - ISOLATED, FAILED
     - stay until reset
   * - 7
     - enter FAILED

A *fail* with ``attempt < LIMIT`` increments the attempt and starts the next
rollback on the same edge. A fail at the limit, or a handshake timeout, makes
the fault *permanent*. A permanent pair is isolated when the number of pairs
with ``pair_isolate_o`` high at ``[t-1]`` plus the number of lower-index pairs
turning permanent and isolated on the same edge is below ``SPARES``. It then
enters ISOLATED, raises ``pair_isolate_o`` and pulses the pair-isolated event.
Otherwise it enters FAILED.

``rb_req_o[p]`` and ``pair_isolate_o[p]`` are flops loaded from the state that
the pair enters on each edge::

   rb_req_o[p][t]       = state[t] == RB_REQ
   pair_isolate_o[p][t] = state[t] == ISOLATED
                          | (state[t] == FAILED & pair_isolate_o[p][t-1])

On every edge a pair also clears the fields that its new state does not use:
``recur`` and ``ht`` unless the state is RB_WAIT, RB_REQ or RB_DROP, ``wt``
unless it is OBSERVE, and the attempt when it is ACTIVE, ISOLATED or FAILED.

A recurrence during the rollback handshake is remembered and judged when the
handshake completes. The retry window is judged at its end, at edge C +
``WIN`` after the completion edge C, and a recoverable occurrence on that edge
counts as a recurrence. A level-mode recoverable fault that is still high at
the window's end (``rec_level``) is a recurrence too. Recoverable occurrences
for an ISOLATED or FAILED pair are logged and cause no rollback.

``nospare`` is high in every cycle in which any pair is FAILED or holds code
7, so the fatal state cannot be released until reset. The global state in
``STATE.GLOBAL`` is SAFE_FAILURE (4) when a pair is FAILED or holds code 7,
otherwise DEGRADED_ROLLBACK (3) when a bit of ``pair_isolate_o`` is high and a
pair is in an episode (RB_WAIT to OBSERVE), DEGRADED (2) when a bit of
``pair_isolate_o`` is high, ROLLBACK (1) when a pair is in an episode, and
NORMAL (0) otherwise.

Unused state code
-----------------

No rule of the sequencer enters code 7, so only an upset of the state register
can put a pair there. The true state of the pair is then lost, and the pair is
treated as FAILED. In every cycle t in which pair p holds code 7:

* its field of ``PAIR_STATE`` reads 7, and ``PAIR_ATTEMPT`` reads the attempt
  it holds;
* ``nospare`` is high and ``STATE.GLOBAL`` reads SAFE_FAILURE, so the fatal
  state is set at t + 1;
* ``rec_occ[p]`` and ``rec_level[p]`` are ignored, and no event is pulsed.

On edge t + 1 the pair enters FAILED, with the attempt, ``recur``, ``ht`` and
``wt`` cleared. ``rb_req_o[p]`` is low from t + 1, and ``pair_isolate_o[p]``
keeps the level it had in cycle t until reset, so an isolated pair stays
isolated. A pair in RB_DROP, ISOLATED or FAILED reaches code 7 when one bit of
its state is inverted, and the parity of its sequencer word reports this (see
`Upsets`_). A released pin falls at t + 3.

Error-out controller
====================

Two identical copies of the error-out controller run in the self-checking
core. Each holds the asserted state ``asserted``, the release request ``relp``,
a 24-bit minimum-time counter ``mc``, a toggle counter ``tc``, a toggle phase
and its pin flop ``pin``. ``MIN`` is ``ERR_MIN``, ``H`` is half of
``ERR_PERIOD`` and ``relcmd`` is an ``ERR_RELEASE`` write completing at edge
``t``. All right-hand values are at ``[t-1]``::

   release     = asserted & relp & mc >= MIN & seen & ~fatal_set
   asserted[t] = (asserted | fatal) & ~release
   start       = asserted[t] & ~asserted[t-1]
   mc[t]       = start ? 1 : mc + 1 (saturating)
   relp[t]     = ~release & ~fatal_set & (relp | (relcmd & asserted))
   pin[t]      = ~asserted & (mode == STATIC | phase)

   toggle:  if release or asserted:   tc = 0, phase = 1
            else if tc >= H - 1:      tc = 0, phase = ~phase
            else:                     tc = tc + 1

After reset ``asserted`` is 1, ``pin``, ``relp``, ``mc`` and ``tc`` are 0 and
the phase is 1, so the pin is low from reset until the first release. The
assertion start is the edge on which the reaction takes control of the pin
flop, whatever the pin's level, so in toggling mode a fault that arrives while
the pin is low still starts a full minimum time. The pin stays low for at
least ``MIN`` cycles of each assertion.

``seen`` records a rise of the monitor's acknowledge after the assertion
start. It is held outside the two copies in three voted flops, together with
the previous acknowledge level ``ap`` and the previous asserted state of the
pin ``pa``::

   pas[t]  = asserted[t] of copy A | asserted[t] of copy B
   seen[t] = (pas[t] != pa[t-1]) ? 0 : seen | (err_ack_s & ~ap)
   pa[t]   = pas[t]
   ap[t]   = (t >= 3) ? err_ack_s : 1

``pas`` is computed on edge ``t`` from the copies' own updates, and ``pa``
keeps it until the next edge, so a copy flop forced between two edges does
not change ``pa``. While the copies agree, ``seen`` is therefore cleared on
every assertion start and every release. A copy that starts or releases
while the other copy is asserted leaves ``pas`` at 1 and keeps ``seen``. The
pin is *released on edge t* when ``pa[t-1]`` is 1 and ``pas[t]`` is 0.

After reset ``seen`` is 0, and ``ap`` and ``pa`` are 1. ``ap`` stays 1 on
edges 0, 1 and 2, because ``err_ack_s[0]`` and ``err_ack_s[1]`` are reset
values and not samples of the port. A rise therefore counts only when
``err_ack_i`` is sampled low on an edge ``u >= 0`` and high on edge ``u + 1``,
and it is counted on edge ``u + 4``. An acknowledge held high across a reset, or left
high from an earlier assertion, does not count. It must fall and rise again.

The pin is released on edge R when a software release request is pending, the
minimum time has passed, a rise of ``err_ack_s`` has been seen since the
assertion start, and no fatal condition is presented on that edge. A fatal
condition is any ``fatal_set`` term: a fatal request (a level-mode fatal fault
that is still high keeps it), alarm expiry, a FAILED pair or a live internal
fault. The release clears the fatal state, and ``err_out_n_o`` rises on edge
R + 1.

A release request is accepted only while the pin is asserted. It is cancelled
by the release and by every edge on which any source sets the fatal state,
whether or not the state was already set, and the cancellation wins over a
request on the same edge. A level-mode fatal fault held high therefore
cancels every request until it falls, but does not cancel the seen
acknowledge.

In static mode the released pin is high. In toggling mode it rises on R + 1,
stays high for ``H`` cycles, low for ``H`` cycles, and so on, until the pin is
asserted again. The mode and ``H`` are those held in cycle R. A write to
``ERR_CFG`` or ``ERR_PERIOD`` whose setup ends on edge S is rejected when
``STATE.ASSERTED`` is clear at ``[S-1]`` or the pin is released on edge S
(see `APB transfers`_). An accepted write takes effect on edge S + 1, and the
earliest release after it is on S + 1, so no write changes the setting from
cycle R until the next assertion start. Every released phase is therefore
exactly ``H`` cycles long.

Self-checking core
==================

The core compares the complete state of the two reaction and error-out copies
on every cycle and registers the result in ``mm``. A detection suppresses the
next one, because the reload makes the copies equal::

   mm[t] = ~mm[t-1] & (copy A state[t-1] != copy B state[t-1])

On every edge ``t`` with ``mm[t-1]`` set, both copies load one defined state
instead of their normal update: the reset handshake state, request and
counter that the first copy held at ``[t-1]`` (the handshake makes no step on
a reload edge and pulses neither event), and
``fatal`` = 1, ``asserted`` = 1, ``pin`` = 0, ``relp`` = 0, ``mc`` = 1, ``tc``
= 0, phase 1, alarm disarmed with no pending flag and ``ac`` = 0. If the pin
was released this is an assertion start. The voted ``seen`` flag is not
loaded, so a mismatch while asserted keeps an acknowledge that was already
seen, and a mismatch that re-asserts a released pin needs a new acknowledge.
``err_out_n_o`` is the AND of the two pin flops, so either copy can assert
it.

Internal faults
===============

Every detector below is a flop, set on the edge after the faulty state first
appears. Its output is a live internal fault for as long as it is set.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - detects
   * - 0
     - MISMATCH
     - the ``mm`` flop of the self-checking core
   * - 1
     - CFG_PARITY
     - parity of any configuration register word (policy, injection and lock
       words included) and of the register file's transfer, command, read
       and event flops, and a difference between the two copies of the
       transfer state
   * - 2
     - INPUT_PARITY
     - parity of any fault's filter counter, filtered level, gated level,
       occurrence and status
   * - 3
     - POLICY_PARITY
     - parity of the classified request word, the codes, the buckets, the
       escalated flags, and each profile's leak counter and tick flop
   * - 4
     - PAIR_PARITY
     - parity of any pair sequencer's state and of the flops that set the
       ``RB_DONE`` and ``PAIR_ISOLATED`` events
   * - 5
     - LOG_PARITY
     - parity of the occurrence queue, the log entries, the queue and log
       FIFO control words, the overflow pipeline and count, the first-fault
       capture and the previous internal-fault levels, a difference between
       the two copies of either control word, and a log entry count above
       ``LOG_DEPTH``
   * - 6
     - VOTE
     - disagreement among the three copies of the timestamp counter or of the
       voted acknowledge flags
   * - 7
     - FAULT_SYNC
     - the two chains of a fault that is not ignored show the same
       difference on two consecutive cycles (see `Fault lines`_)
   * - 8
     - ACK_SYNC
     - the two chains of an acknowledge show the same difference on two
       consecutive cycles, or its two held copies differ (see
       `Acknowledges`_)
   * - 9
     - RST_SYNC
     - the two reset synchronizer chains differ on two consecutive cycles
       (see `Reset chain check`_)

Parity is computed from the next-state value whenever a word is written and
checked on every cycle. How long a parity error stays live, and what the upset
does, is given for every group in `Upsets`_.

A detector set at edge D sets its bit of ``INTFAULT`` and the ``INTERNAL``
event at edge D + 1, and sets the fatal state at D + 1 like a fatal request at
E3 does. Its rising edge is logged as an occurrence of fault index
``NUM_FAULTS + bit`` with severity fatal and timestamp D - 3. While any
detector is live, the pin cannot be released.

Writing ``TEST.MISMATCH`` at edge W flips the second copy's alarm pending flag
at W, so ``mm`` is set at W + 1. A write at a reload edge W flips the reloaded
flag, so ``mm`` is set again at W + 1. Writing ``TEST.PARITY`` at edge W
inverts the stored parity of ``CTRL`` at W, so CFG_PARITY is set at W + 1 and
stays live until ``CTRL`` is rewritten. A second ``TEST.PARITY`` write with
no ``CTRL`` write between inverts the stored parity again, which repairs it.

Event log
=========

The log keeps a 64-bit timestamp counter, a two-entry occurrence queue, a log
FIFO of ``LOG_DEPTH`` entries, an overflow count and the first-fault capture.

Occurrence vector
-----------------

In cycle ``t`` the log sees the vector ``V[t]``, made of the codes classified
at edge ``t`` and, above them, the rising edges of the internal-fault
detectors set at edge ``t``. Every occurrence in ``V[t]`` has timestamp
``t - 3``, modulo 2^64. Internal faults carry severity fatal and no
escalated flag.

Queue, drain and FIFO
---------------------

At each edge ``t``, with all conditions taken at ``[t-1]``:

1. Drain. When the queue holds an entry, its oldest entry ``H`` has a mask of
   occurrences not yet drained. If the FIFO is full, every remaining
   occurrence of ``H`` is counted as overflow and ``H`` leaves the queue.
   Otherwise the lowest remaining fault index of ``H`` is written into the
   FIFO, and ``H`` leaves the queue if it was its last.
2. Arrival. When ``V[t-1]`` holds an occurrence and the queue held fewer than
   two entries at ``[t-1]``, it is pushed. Otherwise all its occurrences are
   counted as overflow.
3. Pop. An ``LOG_POP`` write completing at edge ``t`` removes the oldest FIFO
   entry if the FIFO held one at ``[t-1]``. A pop of an empty log is ignored.

The FIFO is full when it held ``LOG_DEPTH`` entries at ``[t-1]``, so a pop on
the same edge does not make room for the drain. An occurrence classified at E3
is therefore written into the FIFO at E3 + 2 at the earliest. The entry count
in ``LOG_STATUS`` and the head entry in ``LOG_HEAD`` include every entry
written at edge ``t`` and exclude every entry popped at ``t``.

Every occurrence is logged or counted exactly once. Entries appear in
timestamp order, and entries with one timestamp appear in rising fault index.

Overflow count
--------------

Occurrences counted as overflow at edge ``t`` are added to ``LOG_OVERFLOW`` at
edge ``t + 3``, through a pipelined population count, and the ``LOG_OVERFLOW``
event is set at ``t + 4`` whenever a nonzero amount was added, even when the
count was saturated or cleared on that edge. The count saturates at
2^32 - 1. A write to ``LOG_OVERFLOW`` completing at edge ``t`` clears it, and an
addition on the same edge is kept: the count becomes the added amount.

First-fault capture
-------------------

When no capture is held at ``[t-1]``, or a write to ``FF_INFO`` completes at
edge ``t``, and ``V[t-1]`` holds an occurrence, the lowest index of
``V[t-1]`` is captured at edge ``t`` with its severity, escalated flag and
timestamp ``t - 4``. Otherwise a write to ``FF_INFO`` clears the capture.
Capture reads the occurrence vector directly, so overflow never hides it.

Registers
=========

APB transfers
-------------

The register file is an APB4 slave on ``clk``. Edge S is the first edge on
which ``psel`` is sampled high while no transfer is in progress. It ends the
setup phase, and the transfer's address, direction, data, strobes and
protection are taken at S. A transfer whose ``psel`` is high when the block
leaves reset is taken with S = 0.

A write completes at edge W = S + 1, with ``pready`` high in cycle S. It takes
effect at W, so register values ``[W]`` and every unit include it. Its error
response is decided from the inputs at S and the state at ``[S-1]``.

A read has one wait state. ``pready`` is low in cycle S and high in cycle
S + 1, when ``prdata`` and ``pslverr`` hold the response, and the read
completes at edge S + 2. The read value is the register state at ``[S]``.
``pready`` is low in every other cycle.

The slave keeps a transfer state, which is idle in every cycle except cycle S
of a write and cycles S and S + 1 of a read. An edge is a setup edge S exactly
when it samples ``psel`` high after an idle cycle. The slave does not look at
``penable``, so a host that holds a transfer with ``psel`` high has it taken
again on the edge after the next idle cycle.

A write is rejected with ``pslverr`` when any of these holds, and a rejected
write changes nothing except the lock-violation event and the key sequence:

* the address is unmapped or not word aligned;
* the register is read-only;
* ``pstrb`` is not 4'b1111;
* ``pprot[0]`` is 0 (unprivileged);
* a field is out of range (see the register table);
* the register is covered by the lock and the lock is set;
* ``ERR_CFG`` or ``ERR_PERIOD`` is written while the pin is released
  (``STATE.ASSERTED`` clear at ``[S-1]``), or the pin is released on edge S.

A write to a lock-covered register while the lock is set also sets the
``LOCK_VIOLATION`` event at W, whatever else is wrong with it. A misaligned
address maps to no register, so it never counts as a locked write. Range
checks look only at the field (for example ``ALARM_TIMEOUT[23:0]``), and
reserved bits of a write are ignored. A read is
rejected with ``pslverr`` only when its address is unmapped or not word
aligned, and then returns 0. Reads of write-only registers return 0. No read
has a side effect.

Lock and key
------------

Any accepted write to ``LOCK`` sets the lock. The lock covers ``CTRL``,
``ALARM_TIMEOUT``, ``ERR_CFG``, ``ERR_PERIOD``, ``ERR_MIN``, ``RST_TIMEOUT``,
``RB_CFG``, ``RB_WINDOW``, ``RB_TIMEOUT``, ``TEST``, ``ESC_PROF0-3``,
``EVENT_EN``, ``INJECT`` and ``POLICY``. Status clears, acknowledges, release
requests, log pops, ``FF_INFO``, ``LOG_OVERFLOW``, ``EVENTS``, ``INTFAULT``,
``LOCK`` and ``KEY`` stay writable.

A write of ``0x4B45_5931`` to ``KEY`` arms the key sequence. A write of
``0x4B45_5932`` to ``KEY`` that is the next write after the arming write
clears the lock. Any other write, accepted or rejected and to any address,
disarms the sequence, and an accepted ``KEY`` write of the first value
re-arms it. A rejected ``KEY`` write (bad strobes or an unprivileged access)
only disarms it. Reads do not affect the sequence. ``KEY`` writes are never
rejected for their value.

Events and interrupt
--------------------

``EVENTS`` holds nine sticky event bits, cleared by writing 1. A set and a
clear on the same edge leave the bit set. ``irq_o`` is a flop:
``irq_o[t] = |(EVENTS & EVENT_EN)[t-1]``.

.. list-table::
   :header-rows: 1

   * - bit
     - event
     - set at edge ``t`` when
   * - 0
     - INTERRUPT
     - ``int_occ[t-1]``
   * - 1
     - RB_DONE
     - an episode ended back in ACTIVE at ``t - 1``
   * - 2
     - PAIR_ISOLATED
     - a pair entered ISOLATED at ``t - 1``
   * - 3
     - LOG_NOT_EMPTY
     - the FIFO held an entry at ``[t-1]``
   * - 4
     - LOG_OVERFLOW
     - ``LOG_OVERFLOW`` grew at ``t - 1``
   * - 5
     - LOCK_VIOLATION
     - a locked write completes at ``t``
   * - 6
     - RST_DONE
     - the reset handshake completed at ``t - 1``
   * - 7
     - RST_TIMEOUT
     - the reset handshake timed out at ``t - 1``
   * - 8
     - INTERNAL
     - any internal-fault detector is set at ``[t-1]``

Register map
------------

Addresses are byte offsets. L marks registers covered by the lock. Reserved
bits read 0 and ignore writes.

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
     - 0x4A46_4355
     - identification
   * - 0x004
     - ``PARAMS``
     - RO
     - build
     - [9:0] ``NUM_FAULTS``, [19:16] ``NUM_PAIRS``, [30:24] ``LOG_DEPTH``
   * - 0x008
     - ``CTRL``
     - RW, L
     - 0
     - [0] ``ALARM_EN``, [1] ``RST_REQ_EN``
   * - 0x00C
     - ``ALARM_TIMEOUT``
     - RW, L
     - 0x400
     - [23:0] timeout in cycles, 1 to 0xFFFFFF
   * - 0x010
     - ``ALARM_ACK``
     - WO
     - 
     - any write acknowledges the alarm
   * - 0x014
     - ``ERR_CFG``
     - RW, L
     - 0
     - [0] ``MODE``: 0 static, 1 toggling; writable only while asserted
   * - 0x018
     - ``ERR_PERIOD``
     - RW, L
     - 0x10
     - [23:0] toggle period in cycles, even, 2 to 0xFFFFFE; writable only
       while asserted
   * - 0x01C
     - ``ERR_MIN``
     - RW, L
     - 0
     - [23:0] minimum assertion time in cycles
   * - 0x020
     - ``ERR_RELEASE``
     - WO
     - 
     - any write requests release of the pin
   * - 0x024
     - ``RST_TIMEOUT``
     - RW, L
     - 0x400
     - [23:0] reset handshake timeout, 1 to 0xFFFFFF
   * - 0x028
     - ``RB_CFG``
     - RW, L
     - 0x3
     - [2:0] ``LIMIT``, 1 to 7; [6:4] ``SPARES``, 0 to ``NUM_PAIRS`` - 1
   * - 0x02C
     - ``RB_WINDOW``
     - RW, L
     - 0x100
     - [23:0] retry window in cycles, 32 to 0xFFFFFF
   * - 0x030
     - ``RB_TIMEOUT``
     - RW, L
     - 0x400
     - [23:0] rollback handshake timeout, 1 to 0xFFFFFF
   * - 0x034
     - ``TEST``
     - WO, L
     - 
     - [0] ``MISMATCH``, [1] ``PARITY``: force one checker fault each
   * - 0x038
     - ``LOCK``
     - RW
     - 0
     - read [0] lock state; any write sets the lock
   * - 0x03C
     - ``KEY``
     - WO
     - 
     - key sequence
   * - 0x040 + 4k
     - ``ESC_PROFk``
     - RW, L
     - 0
     - [3:0] threshold, 0 disables; [31:8] leak period, 0 disables
   * - 0x050
     - ``EVENTS``
     - RW1C
     - 0
     - [8:0] events
   * - 0x054
     - ``EVENT_EN``
     - RW, L
     - 0
     - [8:0] event enables
   * - 0x058
     - ``INTFAULT``
     - RW1C
     - 0
     - [9:0] sticky internal faults, set while live
   * - 0x05C
     - ``STATE``
     - RO
     - 
     - [0] fatal, [1] asserted, [2] pin level, [3] release pending,
       [4] acknowledge seen, [5] alarm armed, [6] alarm pending,
       [10:8] reset handshake state, [14:12] global rollback state,
       [23:16] ``pair_isolate_o``
   * - 0x060
     - ``PAIR_STATE``
     - RO
     - 0
     - [4p+2:4p] state of pair p
   * - 0x064
     - ``PAIR_ATTEMPT``
     - RO
     - 0
     - [4p+2:4p] current attempt of pair p; it becomes 0 when the pair
       enters ACTIVE, ISOLATED or FAILED
   * - 0x068
     - ``LOG_STATUS``
     - RO
     - 0
     - [6:0] entries in the log
   * - 0x06C
     - ``LOG_OVERFLOW``
     - RW
     - 0
     - [31:0] occurrences counted as overflow; any write clears
   * - 0x070
     - ``LOG_HEAD``
     - RO
     - 0
     - oldest entry: [9:0] fault index, [17:16] severity, [20] escalated,
       [31] valid; 0 when empty
   * - 0x074
     - ``LOG_HEAD_TS_LO``
     - RO
     - 0
     - timestamp [31:0] of the oldest entry, 0 when empty
   * - 0x078
     - ``LOG_HEAD_TS_HI``
     - RO
     - 0
     - timestamp [63:32] of the oldest entry, 0 when empty
   * - 0x07C
     - ``LOG_POP``
     - WO
     - 
     - any write removes the oldest entry
   * - 0x080
     - ``FF_INFO``
     - RW
     - 0
     - first fault, fields as ``LOG_HEAD``; any write clears
   * - 0x084
     - ``FF_TS_LO``
     - RO
     - 0
     - timestamp [31:0] of the first fault
   * - 0x088
     - ``FF_TS_HI``
     - RO
     - 0
     - timestamp [63:32] of the first fault
   * - 0x100 + 4k
     - ``STATUSk``
     - RW1C
     - 0
     - status of faults 32k to 32k + 31
   * - 0x140 + 4k
     - ``INJECTk``
     - RW, L
     - 0
     - injection of faults 32k to 32k + 31
   * - 0x180 + 4k
     - ``LEVELk``
     - RO
     - 0
     - filtered level of faults 32k to 32k + 31
   * - 0x800 + 4i
     - ``POLICYi``
     - RW, L
     - 0x1_0003
     - [1:0] severity, [6:4] target pair (below ``NUM_PAIRS``),
       [9:8] profile, [15:12] filter length, [16] mode: 1 level, 0 pulse

``STATUSk``, ``INJECTk`` and ``LEVELk`` exist for k below ``NUM_FAULTS``/32
rounded up, and ``POLICYi`` for i below ``NUM_FAULTS``. Bits above
``NUM_FAULTS`` - 1 in the last word read 0 and ignore writes. Severities are
0 ignore, 1 interrupt, 2 recoverable, 3 fatal. After reset every fault is
fatal in level mode with no filter, the lock is clear and every event is
disabled.

Collisions
==========

.. list-table::
   :header-rows: 1

   * - requests that meet on one edge
     - outcome
   * - status clear and a new status set
     - the bit stays set and the occurrence is processed as usual
   * - alarm acknowledge and alarm expiry
     - expiry wins, the fatal state is set and the alarm disarms
   * - alarm acknowledge and interrupt occurrence
     - the alarm re-arms for a full timeout
   * - release and any fatal condition
     - no release, the fatal state is set and the request is cancelled
   * - release request write and a fatal set
     - the request is cancelled
   * - release request write while released
     - ignored
   * - ``ERR_CFG`` or ``ERR_PERIOD`` write whose setup ends on the release
       edge
     - the release takes place and the write is rejected with ``pslverr``
   * - mismatch reload and release
     - the reload wins and the pin stays asserted
   * - locked write
     - rejected, nothing changes, lock-violation event set
   * - key sequence interrupted by any write
     - the sequence restarts, the lock stays set
   * - event clear and event set
     - the event stays set
   * - ``INTFAULT`` clear and a live detector
     - the bit stays set
   * - log drain, log pop and a new vector
     - all three take effect, fullness judged before the edge
   * - ``LOG_OVERFLOW`` clear and an addition
     - the count becomes the addition
   * - ``FF_INFO`` clear and a new occurrence
     - the new occurrence is captured
   * - several pairs turn permanent
     - the lowest pair index takes the remaining spares first
   * - recoverable occurrence during the pair's own handshake
     - remembered and judged at completion as a recurrence
   * - handshake completion and timeout
     - completion wins
   * - window expiry and a recoverable occurrence
     - the occurrence is a recurrence
   * - policy write to ignore at E2 of an occurrence
     - the occurrence is discarded

Upsets
======

An upset in a flop group under parity raises the internal fault of its unit
for a time that depends on how the group reloads, and what the upset does
depends on where the group feeds. Both are given below for every group, with
the paths through which a testbench can upset it.

Upset timing
------------

An upset in cycle U inverts one flop after edge U and before edge U + 1, away
from the rising edge, and is not held. From edge U + 1 the flop follows its own
equation again, starting from the inverted value. Parity covers each group as
a whole, or each word, queue chunk or pipeline stage of it. One inverted bit is
therefore always a parity error, and an even number of bits inverted in one
word is not.

Every group is checked in every cycle. A check that fails in cycle t sets the
detector of its unit at edge t + 1, so an upset is detected at U + 1 at the
earliest. A detector is *live from A to B* when it is set at edge A and clears
at edge B, so it reads 1 in cycles A to B - 1. While set it acts as given in
`Internal faults`_.

Most groups reload on every edge and take their parity from the next-state
value, so the parity of an upset word is recomputed from the corrupted value
at U + 1 and the detector is live from U + 1 to U + 2. The per-fault words of
the input stage and the policy table and the E3 request word follow this rule
as well. The corrupted value itself is not repaired. A flop that holds its
value keeps the inverted bit, and the unit carries on from it.

Live times
----------

.. list-table::
   :header-rows: 1

   * - group
     - fault
     - live
     - effect of the upset
   * - pair sequencer of pair p
     - PAIR_PARITY
     - U + 1 to U + 2
     - The sequencer goes on from the corrupted fields by the rules of
       `Rollback sequencer`_, including `Unused state code`_. A field that
       the state does not use is cleared at U + 1. The request and isolate
       flops drive ``rb_req_o[p]`` and ``pair_isolate_o[p]`` in cycle U and
       follow their equations from U + 1, so an isolate flop set in a FAILED
       pair stays set. The parity flop has no effect.
   * - ``RB_DONE`` and ``PAIR_ISOLATED`` event flops
     - PAIR_PARITY
     - U + 1 to U + 2
     - The event is set at U + 1 without its cause, or missed once.
   * - occurrence queue entry
     - LOG_PARITY
     - U + 1 to L + 1, where L is the edge on which the entry leaves the
       queue. A slot that holds no entry in cycle U is cleared at U + 1, and
       the fault is live from U + 1 to U + 2.
     - A corrupted code adds, removes or changes the occurrence of that
       fault if it is still to be drained. A corrupted timestamp or timestamp parity is not recomputed.
       It goes into every log entry that the drain writes from the queue
       entry after the upset, and each of them carries the error in the log
       (see the log rows). An occurrence counted as overflow carries nothing.
       An empty slot has no effect.
   * - queue control word (occupancy, drain index), either copy
     - LOG_PARITY
     - U + 1 to U + 2
     - None. In cycle U the queue runs from the second copy when the parity
       of the first fails, and from the first copy otherwise. Both copies
       reload from it at U + 1.
   * - log place 0 (head register)
     - LOG_PARITY
     - With an entry in the log in cycle U, U + 1 to P + 1, where P is the
       edge of the first pop after U. With the log empty in cycle U,
       U + 1 to U + 2, because the head of an empty log is reloaded on every
       edge.
     - ``LOG_HEAD``, ``LOG_HEAD_TS_LO`` and ``LOG_HEAD_TS_HI`` read the
       corrupted fields up to P, and the pop at P removes the entry. An
       empty log has no effect and ``LOG_HEAD`` reads 0.
   * - log place 1
     - LOG_PARITY
     - With two or more entries in cycle U, U + 1 to P2 + 1, where P2 is the
       edge of the second pop after U. Otherwise U + 1 to U + 2.
     - The entry reaches place 0 with the corrupted fields. With fewer than
       two entries there is no effect.
   * - log store word of an entry in place 2 or higher
     - LOG_PARITY
     - Let M be the edge of the pop that moves the entry into place 1. If
       M >= U + 2, from M + 1 to the edge after the pop that removes the
       entry from place 0. If M = U + 1, never.
     - The entry reaches place 0 with the corrupted fields, unless
       M = U + 1, where the entry moves up unchanged.
   * - log store word of place 0 or 1, or of no entry
     - none
     - never
     - None. The word is not read before it is written again.
   * - store read register
     - LOG_PARITY
     - If a pop completes at U + 1, the log holds three or more entries in
       cycle U and the entry in place 2 was not written at edge U, from
       U + 2 to the edge after the pop that removes that entry from place 0.
       Otherwise never.
     - In the first case the entry in place 2 moves into place 1 with the
       corrupted bit. Otherwise none, because the register is reloaded.
   * - store bypass word
     - LOG_PARITY
     - If the entry in place 2 in cycle U was written at edge U and a pop
       completes at U + 1, from U + 2 to the edge after the pop that removes
       that entry from place 0. Otherwise never.
     - In the first case the entry moves into place 1 with the corrupted
       bit. Otherwise none.
   * - log FIFO control word (count, pointers, head valid, bypass flag),
       either copy
     - LOG_PARITY
     - U + 1 to U + 2
     - None, as for the queue control word. ``LOG_STATUS``, ``LOG_HEAD`` and
       the entry order are those of a log without the upset.
   * - overflow pipeline (group, partial and total sums)
     - LOG_PARITY
     - U + 1 to U + 2
     - Inverting bit k of a group sum, a partial sum or the total changes
       by 2^k the amount added to ``LOG_OVERFLOW`` at U + 3, U + 2 or U + 1,
       upward when the upset sets the bit and downward when it clears it.
       The ``LOG_OVERFLOW`` event follows the changed amount one edge after
       the addition.
   * - overflow count and grown flag
     - LOG_PARITY
     - U + 1 to U + 2
     - ``LOG_OVERFLOW`` reads the corrupted count from cycle U and counts on
       from it until cleared. A grown flag set by the upset sets the
       ``LOG_OVERFLOW`` event at U + 1, and one cleared by it misses the
       event once.
   * - first-fault capture
     - LOG_PARITY
     - U + 1 to U + 2
     - ``FF_INFO``, ``FF_TS_LO`` and ``FF_TS_HI`` read the corrupted capture
       from cycle U until it is replaced or cleared. A valid bit cleared by
       the upset makes all three read 0 from cycle U, and the first
       occurrence in ``V[U]`` or later is captured as after a clear. A valid
       bit set by the upset blocks capture until ``FF_INFO`` is written, and
       the three registers read the fields held, which are 0 after a clear.
   * - previous internal-fault levels in the log
     - LOG_PARITY
     - U + 1 to U + 2
     - In the cycle that reads the corrupted level, a detector that is live
       can be logged a second time, or one that rises is not logged.
   * - leak counter ``lc`` or ``tick`` of profile k
     - POLICY_PARITY
     - U + 1 to U + 2
     - The counter runs on from the corrupted value, so the ticks of profile
       k no longer fall on the edges given in `Escalation`_, and a corrupted
       ``tick`` can move the buckets of the profile's faults by one step. A
       write to ``ESC_PROFk`` at edge W restarts the counter, so ticks fall
       on W + P, W + 2P and so on. Buckets converge once they leak to 0.
   * - configuration, policy, injection and lock words
     - CFG_PARITY
     - U + 1 to W + 1, where W is the edge on which the next accepted write
       to the word completes. ``LOCK`` is rewritten by any accepted write to
       ``LOCK`` and by the write that unlocks it.
     - The register reads, and the units use, the corrupted value up to W.
       An inverted parity flop has no other effect.
   * - register file transfer flops
     - CFG_PARITY
     - U + 1 to U + 2
     - The transfer state runs from its second copy when the parity of the
       first fails, so an upset of either copy or of its parity flop has no
       effect.

       ``pready`` and ``pslverr`` show the inverted bit in cycle U, and the
       slave goes on as if they had not been upset. When ``pready`` is
       cleared in the response cycle of a transfer (S of a write, S + 1 of
       a read), the host holds the transfer and the slave takes it again as
       a new transfer at S + 2 for a write or S + 3 for a read, so a write
       takes effect at S + 1 and again at S + 3. When ``pready`` is set in
       the wait cycle S of a read, the host completes the read at S + 1 with
       ``prdata`` and ``pslverr`` both 0, and the slave takes no transfer
       before S + 3. ``pslverr`` inverted in a response cycle gives the host
       the opposite response, and a write takes effect or not as decided.
       Outside a response cycle the host ignores both.

       The read error flop inverted in cycle S of a read inverts ``pslverr``
       in cycle S + 1. The write data flops inverted in cycle S of an
       accepted write change the data stored at S + 1, with fresh parity and
       no new range check. The word index flops inverted in cycle S of an
       accepted ``POLICY`` or ``INJECT`` write move the write to the word
       that the corrupted index addresses, and in cycle S of a read they
       select the word as given for the read flops. In other cycles these
       flops have no effect.

       The key-armed flop, once inverted, arms or disarms the key sequence,
       and the next write decides from the inverted value.
   * - register file command flops (write strobes and commands)
     - CFG_PARITY
     - U + 1 to U + 2
     - A flop set by the upset acts as if its write had completed at U + 1,
       with the write data and word index flops as data and index, and the
       word written takes fresh parity. A ``TEST.PARITY`` strobe therefore
       inverts the stored parity of ``CTRL``, which stays live until
       ``CTRL`` is rewritten. A flop cleared by the upset drops its write or
       command. A command set by the upset is not a write for the key
       sequence, so the sequence stays armed or disarmed as it was. An
       unlock strobe set by the upset clears the lock.
   * - register file read flops (read selects and read data)
     - CFG_PARITY
     - U + 1 to U + 2
     - ``prdata`` in cycle U + 1 is the OR of the words of every read
       select set in cycle U, each addressed by the word index flops in
       cycle U, which hold ``paddr[10:2]`` sampled at edge U. A read select
       set by the upset therefore adds its word, inside a response or
       outside one, and a select cleared in cycle S of a read makes the read
       return 0. The words are the register values at ``[U]``:

       * the misc select reads the register at byte offset
         ``4 * index[5:0]``, or 0 where that offset holds no readable
         register;
       * the status, injection and level selects read ``STATUSk``,
         ``INJECTk`` and ``LEVELk`` with k = ``index[3:0]``, or 0 where k has
         no word;
       * the policy select reads ``POLICYi`` with i = ``index[8:0]``, or 0
         where i is at or above ``NUM_FAULTS``.

       An inverted read data bit shows on ``prdata`` in cycle U, in a
       response or outside one.
   * - register file event flops (``EVENTS``, ``INTFAULT``, ``irq_o``)
     - CFG_PARITY
     - U + 1 to U + 2
     - An inverted ``EVENTS`` or ``INTFAULT`` bit keeps its value until its
       source sets it or software clears it. An ``INTFAULT`` bit set this
       way is not a live internal fault. ``irq_o`` shows an inverted bit in
       cycle U and follows ``EVENTS`` and ``EVENT_EN`` again from U + 1.
   * - detector flop of a unit
     - its own
     - U to U + 1
     - A detector set by the upset counts as set at edge U, and its rise is
       logged with timestamp U - 3. It reloads from the checks at U + 1.
   * - reset chain disagreement flop ``dr``
     - none
     - never
     - None while the reset chains agree.
   * - fault-line flags ``dq`` and ``aq``
     - FAULT_SYNC
     - never while the chains of the fault agree in cycle U, otherwise at
       most U + 1 to U + 2
     - None while the chains agree in cycle U, because both flags are read
       only when the chains differ and both reload at U + 1. In a cycle in
       which they differ, an inverted flag can change how that cycle is
       judged (first cycle of a difference, swap, or the same difference
       again). The sample the filter takes in cycle U can then change,
       FAULT_SYNC can be set at U + 1 unless the fault is ignored, and a
       detection can move to the next cycle of the same difference.
   * - acknowledge flags ``dq`` and ``aq`` and the previous level ``s``
     - ACK_SYNC
     - never while the chains of the bit agree in cycle U, otherwise at most
       U + 1 to U + 2
     - None while the chains agree in cycle U, and for ``s`` while the held
       copies agree, which is the only time it is read. In a cycle in which
       the chains differ, an inverted flag can change how that cycle is
       judged, as for the fault-line flags. The value that both held copies
       take at U + 1 can then change, ACK_SYNC can be set at U + 1, and a
       detection can move to the next cycle of the same difference.

The store holds every log entry, including those in places 0 and 1, and the
entry in place 2 is read from it one cycle ahead through the read register.
The n-th entry written since reset, counting from 0, is held in store word n
mod ``LOG_DEPTH``. A log entry carries an error when its parity is wrong, and
such an entry is live in every cycle in which it holds place 0 or 1, whatever
the group it came from.

Upset paths
-----------

A testbench may invert the flops below. Paths are relative to the ``jf_fcu``
instance. ``p`` is a pair below ``NUM_PAIRS``, ``a`` a store word below
``LOG_DEPTH``, ``b`` a bit of a log entry word, ``i`` a fault below
``NUM_FAULTS``, ``k`` a profile or an internal fault and ``c`` a queue chunk.
Pair 0, store words 0 to 7, faults 0 to 15, group 0, part 0 and queue chunk 0
exist on the min, default and max builds, and every path below exists on all
three except the store and read register paths, which are given per
``LOG_DEPTH``.

A log entry word has 78 bits: [9:0] fault index, [11:10] severity, [12]
escalated, [76:13] timestamp and [77] even parity over the word. In a queue
vector the code of fault ``i`` is bits [3i+2:3i], the rise of internal fault
``k`` is bit ``3 * NUM_FAULTS + k``, and parity chunk ``c`` covers bits
[96c+95:96c]. The group sum of group ``g`` is ``group_sum_q[7g+6:7g]``, the
partial sum of part ``r`` (groups 4r to 4r + 3) is ``part_sum_q[9r+8:9r]``
and the total is ``total_q[10:0]``.

.. list-table::
   :header-rows: 1

   * - group
     - paths
   * - pair sequencer
     - ``u_rollback.gen_pair[p].u_pair.`` ``state_q[2:0]``,
       ``attempt_q[2:0]``, ``recur_q``, ``ht_q[23:0]``, ``wt_q[23:0]``,
       ``req_q``, ``isolate_q``, ``parity_q``
   * - rollback event flops
     - ``u_rollback.`` ``done_q``, ``isolated_q``, ``event_par_q``
   * - occurrence queue entry
     - ``u_log.u_queue.`` ``head_vec_q``, ``head_par_q[c]``,
       ``head_ts_q[63:0]``, ``head_ts_par_q`` (oldest entry) and
       ``tail_vec_q``, ``tail_par_q[c]``, ``tail_ts_q[63:0]``,
       ``tail_ts_par_q`` (second entry)
   * - queue control word
     - ``u_log.u_queue.`` ``occupancy_q[1:0]``, ``next_index_q[9:0]``,
       ``control_par_q`` (first copy) and ``u_occupancy_b.value_q[1:0]``,
       ``u_next_index_b.value_q[9:0]`` (second copy)
   * - log place 0 and place 1
     - ``u_log.u_fifo.head_q[b]``, ``u_log.u_fifo.second_q[b]``
   * - log store word, ``LOG_DEPTH`` up to 32
     - ``u_log.u_fifo.u_ram.g_flops.mem_q[a][b]``
   * - log store word, ``LOG_DEPTH`` 64
     - ``u_log.u_fifo.u_ram.g_macro.g_slice[b / 64].u_macro.mem[a][b % 64]``
   * - store read register, ``LOG_DEPTH`` up to 32
     - ``u_log.u_fifo.u_ram.g_flops.rd_data_q[b]``
   * - store read register, ``LOG_DEPTH`` 64
     - ``u_log.u_fifo.u_ram.g_macro.g_slice[b / 64].u_macro.rdata_out[b % 64]``
   * - store bypass word
     - ``u_log.u_fifo.bypass_word_q[b]``
   * - log FIFO control word
     - ``u_log.u_fifo.`` ``count_q[6:0]``, ``read_ptr_q``, ``write_ptr_q``
       (log2 ``LOG_DEPTH`` bits each), ``head_valid_q``, ``bypass_q``,
       ``control_par_q`` (first copy) and ``u_count_b.value_q[6:0]``,
       ``u_read_ptr_b.value_q``, ``u_write_ptr_b.value_q``,
       ``u_head_valid_b.value_q[0]``, ``u_bypass_b.value_q[0]`` (second
       copy)
   * - overflow pipeline
     - ``u_log.u_overflow.`` ``group_sum_q``, ``part_sum_q``,
       ``total_q[10:0]``, ``group_par_q``, ``part_par_q``, ``total_par_q``
   * - overflow count and grown flag
     - ``u_log.u_overflow.`` ``count_q[31:0]``, ``grew_q``, ``count_par_q``
   * - first-fault capture
     - ``u_log.u_first.`` ``valid_q``, ``index_q[9:0]``, ``code_q[2:0]``
       ([1:0] severity, [2] escalated), ``ts_q[63:0]``, ``par_q``
   * - previous internal-fault levels
     - ``u_log.`` ``internal_q[k]``, ``internal_par_q``
   * - leak counter and tick
     - ``u_policy.`` ``leak_count_q[24k+23:24k]``, ``tick_q[k]``,
       ``leak_parity_q[k]``
   * - configuration words
     - ``u_regs.u_cfg.`` ``u_ctrl``, ``u_alarm_timeout``, ``u_err_cfg``,
       ``u_err_period``, ``u_err_min``, ``u_rst_timeout``, ``u_rb_cfg``,
       ``u_rb_window``, ``u_rb_timeout``, ``u_event_en`` and
       ``g_prof[k].u_prof``, each with ``.value_q`` and ``.parity_q``
   * - policy, injection and lock words
     - ``u_regs.u_policy.g_policy[i].u_word``,
       ``u_regs.u_policy.g_inject[i / 32].u_word`` and
       ``u_regs.u_apb.u_lock``, each with ``.value_q`` and ``.parity_q``
   * - register file transfer flops
     - ``u_regs.u_apb.`` ``state_q[1:0]`` (0 idle, 1 write, 2 read wait,
       3 read data), ``state_par_q`` (its parity),
       ``u_state_b.value_q[1:0]`` (second copy), ``pready_q``, ``pslverr_q``, ``wr_data_q[31:0]``,
       ``index_q[8:0]``, ``read_bad_q``, ``key_armed_q``,
       ``control_parity_q``
   * - register file command flops
     - ``u_regs.u_apb.`` ``we_ctrl_q``, ``we_alarm_timeout_q``,
       ``we_err_cfg_q``, ``we_err_period_q``, ``we_err_min_q``,
       ``we_rst_timeout_q``, ``we_rb_cfg_q``, ``we_rb_window_q``,
       ``we_rb_timeout_q``, ``we_test_parity_q``, ``we_event_en_q``,
       ``we_events_q``, ``we_intfault_q``, ``we_inject_q``,
       ``we_policy_q``, ``we_lock_q``, ``unlock_q``, ``lock_violation_q``,
       ``cmd_esc_restart_q[3:0]``, ``cmd_alarm_ack_q``, ``cmd_release_q``,
       ``cmd_test_mismatch_q``, ``cmd_log_pop_q``, ``cmd_ff_clear_q``,
       ``cmd_ovf_clear_q``, ``cmd_status_clear_q[i]``
   * - register file read flops
     - ``u_regs.u_apb.`` ``rd_misc_q``, ``rd_status_q``, ``rd_inject_q``,
       ``rd_level_q``, ``rd_policy_q`` (parity in ``control_parity_q``) and
       ``u_regs.u_rdmux.`` ``prdata_q[31:0]``, ``parity_q``
   * - register file event flops
     - ``u_regs.u_event.`` ``events_q[8:0]``, ``intfault_q[k]``, ``irq_q``,
       ``parity_q``
   * - detector flops
     - ``u_rollback.parity_err_q``, ``u_log.parity_err_q``,
       ``u_regs.parity_err_q``, ``ack_sync_err_q``, ``rst_sync_err_q``
   * - reset chain disagreement flop
     - ``u_reset_sync.differ_q``
   * - fault-line flags
     - ``u_input.differ_q[i]``, ``u_input.last_a_q[i]``
   * - acknowledge flags and previous level
     - ``u_ack_sync.differ_q[k]``, ``u_ack_sync.last_a_q[k]``,
       ``u_ack_sync.level_q[k]``, with ``k`` an acknowledge bit as in
       `Acknowledges`_
