===========================================
Lockstep comparator interface specification
===========================================

The lockstep comparator jf_lsc sits beside one core pair that runs one program
in delayed lockstep. The main core M runs ahead. The checker core C runs the
same instruction stream ``LAG`` cycles later, on M's inputs delayed by ``LAG``
cycles. jf_lsc delays M's outputs by the same amount, compares them with C's
every cycle and commits only what compared clean: committed register writes go
into a protected safe-state copy, and committed bus writes go out to the
system. On a mismatch, or when Jackfish-FCU requests a rollback of the pair,
everything not yet committed is dropped, both cores are stopped, the safe state
is written back into both and both restart from it. Jackfish-FCU decides by
its own retry and isolation rules whether the pair is rolled back again,
isolated or failed.

This document specifies what can be seen at the ports and through the
registers, to the cycle where the block fixes the cycle.

Notation
========

All logic runs on the rising edge of ``clk``. For a register ``x``, ``x[t]``
is its value after edge ``t`` and before edge ``t+1``. A signal "rises on edge
E" when the flop that drives it changes to 1 at E. A port value "at edge t" is
the value sampled at edge ``t``, just before it. Core signals are numbered by
the edge at which they are sampled, so "M's outputs at edge t" and "cycle t"
of M mean the values M drives just before edge ``t``. ``SW`` stands for
``STATE_WORDS``.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
     - meaning
   * - ``LAG``
     - 1 to 4
     - 2
     - cycles by which C runs behind M
   * - ``STATE_WORDS``
     - 16 to 64
     - 40
     - architectural 32-bit state words, not counting the PC
   * - ``MISC_W``
     - 8 to 128
     - 64
     - other compared core outputs
   * - ``IN_W``
     - 1 to 32
     - 16
     - other core inputs (interrupts, external events)
   * - ``STORE_DEPTH``
     - 4 to 16, a power of two
     - 8
     - store queue entries
   * - ``RETIRE_DIST``
     - 1 to 4
     - 2
     - the core's cycles from a bus request to the retire of its instruction,
       used only for the write rate below
   * - ``MAX_READS``
     - 1 to 8
     - 4
     - outstanding system reads

The shipped builds are:

.. list-table::
   :header-rows: 1

   * - build
     - LAG
     - STATE_WORDS
     - MISC_W
     - IN_W
     - STORE_DEPTH
     - RETIRE_DIST
     - MAX_READS
   * - min
     - 1
     - 16
     - 8
     - 1
     - 4
     - 2
     - 1
   * - default
     - 2
     - 40
     - 64
     - 16
     - 8
     - 2
     - 4
   * - max
     - 4
     - 64
     - 128
     - 32
     - 16
     - 2
     - 8

The compare vector of one core and one cycle is ``CMP_W = 143 + MISC_W`` bits
wide (see `Compare`_), split into ``NUM_GROUPS = ceil(CMP_W / 32)`` groups of
32 bits: 5 groups at min, 7 at default and 9 at max.

Ports
=====

All ports are synchronous to ``clk`` except ``rst_n``, ``rb_req_i`` and
``pair_isolate_i``. M and C have the same core ports with the prefixes ``m_``
and ``c_``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - the pair's clock, 800 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``m_req_valid_i``, ``m_req_write_i``
     - in
     - 1
     - bus request and its direction (1 is a write)
   * - ``m_req_addr_i``, ``m_req_wdata_i``
     - in
     - 32
     - byte address and write data
   * - ``m_req_strb_i``
     - in
     - 4
     - byte strobes of a write
   * - ``m_req_ready_o``
     - out
     - 1
     - request accepted when high with ``m_req_valid_i``
   * - ``m_rsp_valid_o``, ``m_rsp_error_o``
     - out
     - 1
     - read response, in request order
   * - ``m_rsp_data_o``
     - out
     - 32
     - read data
   * - ``m_ret_valid_i``
     - in
     - 1
     - an instruction retires
   * - ``m_ret_pc_i``
     - in
     - 32
     - PC of the next instruction
   * - ``m_ret_wr_en_i``, ``m_ret_wr_idx_i``, ``m_ret_wr_data_i``
     - in
     - 1, 6, 32
     - state-word write of the retiring instruction
   * - ``m_ret_bus_i``
     - in
     - 1
     - the retiring instruction made a bus write or a device read
   * - ``m_misc_i``
     - in
     - ``MISC_W``
     - other compared outputs
   * - ``m_in_o``
     - out
     - ``IN_W``
     - other inputs
   * - ``m_run_o``
     - out
     - 1
     - the core runs while high
   * - ``m_restore_valid_o``, ``m_restore_pc_o``
     - out
     - 1
     - restore beat, and the beat carries the PC
   * - ``m_restore_idx_o``, ``m_restore_data_o``
     - out
     - 6, 32
     - state-word index and value, or the PC
   * - ``c_*``
     - 
     - 
     - the same for C
   * - ``sys_req_valid_o``, ``sys_req_write_o``
     - out
     - 1
     - system request and its direction
   * - ``sys_req_addr_o``, ``sys_req_wdata_o``
     - out
     - 32
     - byte address and write data
   * - ``sys_req_strb_o``
     - out
     - 4
     - byte strobes
   * - ``sys_req_ready_i``
     - in
     - 1
     - system accepts the request
   * - ``sys_rsp_valid_i``, ``sys_rsp_error_i``
     - in
     - 1
     - read response, in read request order
   * - ``sys_rsp_data_i``
     - in
     - 32
     - read data
   * - ``sys_wrsp_valid_i``, ``sys_wrsp_error_i``
     - in
     - 1
     - write response, in write request order
   * - ``in_i``
     - in
     - ``IN_W``
     - other inputs of the pair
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
   * - ``mismatch_o``
     - out
     - 1
     - to a recoverable fault line of Jackfish-FCU
   * - ``fatal_o``
     - out
     - 1
     - to a fatal fault line of Jackfish-FCU
   * - ``rb_req_i``, ``rb_ack_o``
     - in, out
     - 1
     - rollback four-phase handshake with Jackfish-FCU
   * - ``pair_isolate_i``
     - in
     - 1
     - Jackfish-FCU has taken the pair out of service

Every output comes straight from a flop except ``m_rsp_valid_o``,
``m_rsp_data_o`` and ``m_rsp_error_o``, which pass a system read response to M
in the cycle it arrives, and ``m_restore_*`` and ``c_restore_*``, which are
driven by the same flops. Three outputs also pass through the check of the
flops that drive them: ``sys_req_valid_o`` (see `System port`_), and
``pslverr`` and ``prdata`` (see `APB transfers`_).

Reset
=====

``rst_n`` clears every flop asynchronously. It is released through a reset
synchronizer with two chains of two flops each, both cleared by ``rst_n``.
The logic is held in reset only while both chains hold it, so it leaves
reset on the edge where the first chain releases. With both chains sampling
``rst_n`` high first at edge ``e``, the logic leaves reset after edge
``e + 1``, and edge 0, the first edge at which the logic is out of reset, is
``e + 2``. A pulse of ``rst_n`` shorter than a cycle still clears both
chains and resets everything. After reset the state is STOPPED, every output
is 0, the safe state is not initialized, and every register holds its reset
value.

The chains are compared on every edge. They may differ for one cycle, as when
one of them samples the release an edge late. Chains that differ at both
``[E-2]`` and ``[E-1]`` are the fatal cause ``RESET_SYNC``, recorded and
FAILED entered on edge E (see `Fatal causes`_). The block is never put into
reset by one chain alone. Some cases, with edges counted as above:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - both chains release together
     - edge 0 is ``e + 2``, no fault
   * - one chain releases one edge later
     - edge 0 is ``e + 2``, no fault
   * - one chain releases two or more edges later
     - edge 0 is ``e + 2``, ``RESET_SYNC`` and FAILED on edge ``e + 3``
   * - after release, the second flop of one chain held low for n cycles
       (``[t]`` to ``[t+n-1]``)
     - n = 1: no effect. n >= 2: ``RESET_SYNC`` and FAILED on edge ``t + 2``
   * - after release, the first flop of one chain held low for n cycles
       (``[t]`` to ``[t+n-1]``)
     - n = 1: no effect. n >= 2: ``RESET_SYNC`` and FAILED on edge ``t + 3``

No port accepts a transfer while the logic is in reset: ``m_req_ready_o``,
``sys_req_valid_o`` and ``pready`` are 0, and read and write responses that
arrive are ignored. A reset of jf_lsc alone drops everything in flight.
Jackfish-FCU then sees ``rb_ack_o`` and ``mismatch_o`` low, and a rollback
handshake it had started runs into its acknowledge timeout. A reset of
Jackfish-FCU alone lowers ``rb_req_i`` and ``pair_isolate_i``, which jf_lsc
takes as a normal fall (see `Recovery`_), except that ISOLATED and FAILED are
left only by jf_lsc's own reset.

Core contract
=============

A core sits in the pair when it meets these rules:

* It drives its outputs as a function of its own state and inputs only, so
  two copies with equal state and equal inputs drive equal outputs.
* While ``run`` is low it makes no request, retires nothing, drops unfinished
  work and takes restore beats. A beat with ``restore_pc`` low writes state
  word ``restore_idx``, and a beat with ``restore_pc`` high sets the PC.
  When ``run`` rises it starts at the restored PC.
* Requests leave in program order, and an instruction makes at most one bus
  access. Writes are posted. Reads get one response each, in request order,
  and the core accepts a response in any cycle.
* At most one instruction retires per cycle, with the PC of the next
  instruction and at most one state-word write, whose index is below
  ``STATE_WORDS``. ``ret_bus`` is high when the retiring instruction made a
  bus write or a read inside a device region.
* The retire of a write or device read comes after its request was accepted.
  Every instruction older than a device read has retired no later than the
  device read's request. No retire waits for a younger instruction's request
  to be accepted.

Compare
=======

Delay line
----------

C receives at edge ``t + LAG`` exactly what M received at edge ``t``:
``req_ready``, ``rsp_valid``, ``rsp_data``, ``rsp_error``, ``in`` and ``run``.
M's outputs at edge ``t`` are delayed so that they meet C's outputs at edge
``t + LAG`` at the compare input. On a stop (edge P, see `Stop`_) the delay
line is cleared, so ``c_run_o``, ``c_req_ready_o``, ``c_rsp_valid_o``,
``c_rsp_data_o``, ``c_rsp_error_o`` and ``c_in_o`` are 0 at every edge after P
until M's values of edges after P arrive.

``m_in_o`` is registered: ``m_in_o[t] = in_i`` at edge ``t``, or 0 while the
zero hold is set (see `Device reads and replay`_).

Check
-----

The compare vector of a core at one edge is, from bit 0 up: ``req_valid``
(0), ``req_write`` (1), ``req_addr`` (2 to 33), ``req_wdata`` (34 to 65),
``req_strb`` (66 to 69), ``ret_valid`` (70), ``ret_pc`` (71 to 102),
``ret_wr_en`` (103), ``ret_wr_idx`` (104 to 109), ``ret_wr_data`` (110 to
141), ``ret_bus`` (142) and ``misc`` (143 up). It is padded with zeros to
``NUM_GROUPS`` groups of 32 bits, group ``g`` holding bits ``32g`` to
``32g+31``. Every field is compared whatever the valid bits say.

M's cycle ``t`` is compared when ``m_run_o`` was 1 at edge ``t``, that is
``m_run_o[t-1] = 1``, and no stop has cleared it. For such a cycle:

.. list-table::
   :header-rows: 1

   * - edge
     - step
   * - t + LAG
     - M's delayed outputs of edge t and C's outputs at edge t + LAG are
       registered at the compare input, with a parity bit over M's retire and
       request fields
   * - t + LAG + 1
     - one flag per group (any bit differs) registered, and the parity of M's
       copy checked
   * - t + LAG + 2
     - the check of cycle t is registered: a mismatch when any group flag or
       the parity check is set, clean otherwise

The retire fields that are committed come from M's copy at the compare input,
carried to the commit with their parity and then with the safe state's code,
so no copy that was not compared is ever written.

The retire and request control bits of M's copy (valid bits, write enable,
index, ``ret_bus``) keep a parity bit in the check register too. When it
fails in the cycle after a clean check on edge X, the check does not commit
and counts as a mismatch checked on edge ``X + 1``.

A difference at M's edge ``t`` is therefore checked on edge ``t + LAG + 2``
and, in RUN, ``mismatch_o`` rises on edge ``t + LAG + 3``.

Commit
------

A check of cycle ``t`` registered clean on edge ``X = t + LAG + 2`` commits
when the state at ``[X]`` is RUN. A check registered on the edge the state
leaves RUN does not commit. On edge ``X + 1`` a committed check:

* writes the retire's state word into the safe state, if ``ret_valid`` and
  ``ret_wr_en`` were set;
* writes the retire's next PC into the safe state's PC, if ``ret_valid`` was
  set;
* marks M's request of cycle ``t``, if ``req_valid`` and ``req_ready`` were
  both 1 at edge ``t``, as checked;
* releases, if ``ret_valid`` and ``ret_bus`` were set, the held replay when
  there is one whose read has been answered, and otherwise the oldest write in
  the store queue that no retire has released yet.

Commits are in order, and a mismatch stops all commits from its cycle on. The
safe state therefore always holds the state after the last committed retire,
every write of the instructions up to it reaches the system exactly once, and
no write of a later instruction reaches it.

Bus path
========

Request buffer
--------------

M's requests enter a two-entry request buffer. ``m_req_ready_o`` is 0 in
reset and while the buffer holds two requests, and 1 otherwise, so a request
can be accepted at every edge while the head leaves at every edge. The head
leaves the buffer on edge E:

* a write, into the store queue when the queue is not full at ``[E-1]``, so
  a write that issues from the queue on E makes no room for the head on E;
* a read outside both device regions, to the system port when fewer than
  ``MAX_READS`` reads are in flight (on the system port or outstanding) or one
  of them gets its response at that edge, and no store queue entry holds a
  write to the same word address (``addr[31:2]``);
* a read inside a device region, as described under `Device reads and
  replay`_.

C's requests never reach the system. They are only compared.

Store queue
-----------

Writes enter the ``STORE_DEPTH``-entry store queue in order, each with a
parity bit over its direction, address, data and strobes. The head issues
to the system port once its request has been checked and its retire has
released it, in order and exactly once. A write accepted at edge ``t`` issues
no earlier than edge ``t + RETIRE_DIST + LAG + 3``, so with one write request
per cycle the queue sustains ``min(1, STORE_DEPTH / (RETIRE_DIST + LAG + 3))``
writes per cycle: 4/6 at min, one at default and one at max.

The parity of the head is checked at every edge E at which the head is
both checked and released, whether or not the system port takes it on E,
and while the pair is stopped too. A parity error on E is the fatal cause
``QUEUE_PARITY``: the write does not issue, and the cause is recorded and
FAILED entered on edge ``E + 1``.

System port
-----------

``sys_req_*`` come from one request register. A request stays on the port,
unchanged, until ``sys_req_ready_i`` is 1 at an edge. ``sys_req_valid_o`` is
the register's valid bit gated by the register's parity check of the same
cycle, so it is 0 in every cycle in which the register (valid, direction,
address, data, strobes and parity bit) fails the check. The system then sees
no request, while the block still counts the request as taken when
``sys_req_ready_i`` is 1. ``PORT_PARITY`` is recorded and FAILED entered on
the edge after such a cycle. An upset of the register therefore never reaches
the system, and a request lost this way is followed by FAILED. The parity bit
is carried from the entry that loads the register, the store queue entry of a
write or the request buffer entry of a read. A normal read whose buffer entry
fails its parity (``REQUEST_PARITY``, see `Fatal causes`_) therefore also
fails the port check in every cycle it is on the port, and ``PORT_PARITY`` is
recorded one edge after ``REQUEST_PARITY``. The register is free at
an edge at which it is empty or its request is accepted, and it then takes at
most one new request. A write at the store queue head may issue when it is
checked, released and its parity is good. At a free edge E:

#. If the head write may issue and it was passed over at an earlier free
   edge, it takes the register, and no read leaves the request buffer on E.
#. Otherwise a read that can leave the request buffer takes the register.
#. Otherwise a head write that may issue takes it.

The head write is passed over at E when it may issue at E and a read takes
the register instead. It keeps that mark until it issues, through stalled
edges of the system and through a stop. A write that may issue therefore
waits at most one free edge for reads, and a program that polls normal memory
cannot hold back its own earlier write. A read held back by the rule stays at
the buffer head and leaves at the next free edge.

With the system always ready and no same-word hold, M's requests are accepted
at one per cycle for reads, writes and any mix of the two, as long as the read
limit and the store queue have room. A read is in flight from the edge it
leaves the request buffer to the edge its response arrives. A write holds a
queue slot from the edge it enters the queue to the edge it issues, and the
store queue rate above assumes that its retire comes ``RETIRE_DIST`` cycles
after its request.

A read is outstanding from the edge its request is accepted by the system to
the edge its response arrives. Read responses arrive in read request order
and write responses in write request order. A read response that is not
dropped reaches M in the cycle it arrives: ``m_rsp_valid_o = 1`` with
``sys_rsp_data_i`` and ``sys_rsp_error_i``. A write response with
``sys_wrsp_error_i`` set sets ``BUS_ERROR.WRITE`` and the ``BUS_ERROR``
event on the next edge.

Device reads and replay
-----------------------

An address is inside device region ``r`` when ``((addr ^ DEVr_BASE) &
DEVr_MASK) == 0`` and ``DEVr_MASK`` is not 0. A read inside a region (a
device read) waits at the head of the request buffer until its request has
been checked clean, the store queue is empty, the system port register holds
no request and no read is outstanding. It leaves the buffer on the first edge
E at which these hold at ``[E-1]``, so at the earliest one edge after the
commit that marks it checked. By the core contract every older retire has then
committed, so the safe PC is the device read's own PC. It then issues to the
system port. Its response goes to M as usual and is also kept, with the
read's address, in the replay register until the read's retire commits.

When the pair stops, a device read that has issued keeps its place: its
response is dropped for M but still fills the replay register, and DRAIN waits
for it. A device read that has not issued is dropped with the request buffer.

After a stop with a replay held, ``m_in_o`` is held at 0 (the zero hold) from
the stop edge until the edge after the replay is released, so C also sees 0
through the delay line and the restarted pair reaches the same device read
first. That read waits as above and is then answered from the replay register
instead of the system: ``m_rsp_valid_o`` is 1 with the replay's data and
error for one cycle. If its address differs from the replay's, it is not
answered, and the fatal cause ``REPLAY`` is recorded and FAILED entered on
the edge after the one on which a matching read would have been answered. A
device read therefore reaches the system exactly once.

Stop
----

The stop edge P is the edge after the state leaves RUN. At P:

* ``m_run_o`` falls and the delay line and compare valid bits are cleared;
* the request buffer drops every request, including one accepted at P,
  except writes that are both checked and released, which go on into the
  store queue and issue;
* store queue entries that were not both checked and released at ``[P-1]``
  are dropped, and the others keep issuing;
* every read that has left the request buffer (on the system port register
  or outstanding) is marked dropped, so its response does not reach M;
* a request already on the system port stays until the system accepts it.

Recovery
========

States
------

.. list-table::
   :header-rows: 1

   * - code
     - state
     - meaning
   * - 0
     - STOPPED
     - after reset, both cores stopped until software sets ``CTRL.RUN``
   * - 1
     - RUN
     - both cores running, checks committing
   * - 2
     - FROZEN
     - a check failed or a rollback was requested, cores stopped
   * - 3
     - DRAIN
     - waiting for outstanding reads and released writes to finish
   * - 4
     - RESTORE
     - the safe state is written into both cores
   * - 5
     - ACKED
     - ``rb_ack_o`` high, waiting for ``rb_req_i`` low
   * - 6
     - ISOLATED
     - taken out of service, cores stopped until reset
   * - 7
     - FAILED
     - a fatal cause, cores stopped until reset, ``fatal_o`` high

The state register carries a parity bit, checked every cycle. A parity error
is the fatal cause ``STATE_PARITY`` and enters FAILED from any state on the
next edge.

Synchronizers
-------------

``rb_req_i`` (bit 0) and ``pair_isolate_i`` (bit 1) each enter through two
chains of two flops, A and B, and two held copies ``ha`` and ``hb``. Every
flop is cleared by reset. For one bit, chain A and the copies are::

   a1a[t] = port sampled at edge t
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
the level used by the state machine. While the chains agree, the copies take
their sample. In a cycle in which they differ, the copies repeat their last
sample, unless the difference is the opposite of the one in the cycle before
(``swap``). That is a chain one edge late catching up while the other moves
again, and the copies then take the value that the early chain left and the
late chain now shows. When both chains' first flops sample a new value at
edge ``e0``, the level is "seen" on edge ``S = e0 + 3``, the first edge whose
transition uses it. A difference between the chains never makes an edge seen
early.

The same difference on two consecutive cycles (``again``) is a broken chain.
``again``, or copies that differ, in cycle ``t`` set the ``SYNC_ERROR`` event
on edge ``t + 1``. ``SYNC_ERROR`` is not a fatal cause and changes no state.

In silicon an input that changes close to a sampling edge can resolve
differently in the two chains for one cycle. This delays the input by at most
one cycle and is not a fault. A pulse at least one clock period plus the
setup and hold window of the first flops wide is sampled by each chain on at
least one edge. While the two first flops sample less than one period apart,
the chains then never show the same difference on two consecutive cycles, so
such a pulse is seen once, at most one cycle late, and sets no event. The SDC
bounds that skew. ``rb_req_i`` and ``pair_isolate_i`` have a maximum input
delay of half a period, with setup timed to both first flops and the clock
tree between them, so the two flops see an edge less than half a period
apart. A shorter pulse can be missed by one or both chains, and when one chain
captures it on two edges and the other on none it sets SYNC_ERROR.

A synchronizer flop forced to a value ``v`` in cycles ``a`` to ``b`` (see
`Test access`_) reads ``v`` in each of those cycles, and every equation that
uses it sees ``v``. The force is applied after edge ``a`` and released before
edge ``b + 1``, where the flop's own equation resumes. These consequences
follow from the equations:

* A chain flop forced for one cycle against the other chain sets nothing.
  It can delay an edge by one cycle or mask a one-cycle pulse.
* A chain flop forced to one value for two cycles or more, while the other
  chain shows the opposite value, sets ``SYNC_ERROR``.
* A chain one edge late across a pulse is modelled by forcing chain B's first
  flop to the value that chain A's first flop held one cycle earlier. In the
  cycle in which ``a1a`` first shows the pulse, ``a1b`` is forced to the old
  value, and in the next cycle to the pulse value. That edge of the pulse is
  then seen one cycle late, a one-cycle pulse is seen once, and
  nothing is set.
* A forced held copy sets ``SYNC_ERROR`` on the edge after each cycle in which
  it differs from the other copy, and ``s`` holds while the copies differ.
* A forced ``dq``, ``aq`` or level flop has no effect while the chains and the
  copies agree.

Transitions
-----------

Every transition below happens on the named edge ``E``, so ``state[E]`` is
the new state.

* STOPPED to DRAIN: a write of ``CTRL`` with ``RUN`` set, completing at edge
  W, moves to DRAIN on edge ``W + 1``. ``rb_req_i`` is ignored in STOPPED.
* RUN to FROZEN: a check registered as a mismatch on edge X, or ``rb_req_i``
  seen high on edge X.
* FROZEN to DRAIN: ``rb_req_i`` seen high on edge S (an edge after the
  freeze). A freeze caused by ``rb_req_i`` therefore moves on to DRAIN on the
  next edge.
* DRAIN to RESTORE: on the first edge Y after DRAIN was entered at which the
  bus was idle at ``[Y-1]``: no request in the request buffer or on the
  system port register, no read outstanding and the store queue empty. ``D`` is the number of cycles spent
  in DRAIN, at least 1.
* RESTORE to ACKED (rollback) or RUN (start-up): on edge ``R + SW + 3``,
  where R is the edge RESTORE was entered.
* ACKED to RUN: ``rb_req_i`` seen low on edge S.
* any state but ISOLATED and FAILED to ISOLATED: ``pair_isolate_i`` seen high.
  This wins over every other transition of the same edge except FAILED.
* any state but ISOLATED and FAILED to FAILED: a fatal cause. A state parity
  error enters FAILED from every state.

FAILED is left only by reset, and ISOLATED only by reset or a state parity
error. Fatal causes other than the state parity error are recorded in
``STATUS.CAUSE`` in ISOLATED too, but change no state. A fatal cause or
``pair_isolate_i`` that ends RESTORE on edge I lowers ``restore_valid`` on
edge ``I + 1``.

Outputs
-------

* ``m_run_o`` rises on the edge the state becomes RUN and falls on the stop
  edge. ``c_run_o`` follows it ``LAG`` cycles later and falls on the stop
  edge.
* ``mismatch_o`` rises on edge ``X + 1`` after a freeze by a mismatch on edge
  X, unless ``rb_req_i`` was seen high on X too or the state leaves FROZEN on
  ``X + 1``. It falls on the edge the state leaves FROZEN, so it is only ever
  high while the state is FROZEN.
* ``rb_ack_o`` rises on the edge the state becomes ACKED and falls on the edge
  it leaves ACKED.
* ``fatal_o`` rises on the edge the state becomes FAILED and stays high.
* A mismatch on edge X in RUN (whatever else happens on X) increments
  ``MISMATCH_COUNT``, sets the ``MISMATCH`` event and, while
  ``SYNDROME.VALID`` is clear, captures the group flags behind the check into
  ``SYNDROME`` and X into ``MISMATCH_CYCLE``, all on edge ``X + 1``.

Restore
-------

From RESTORE entered at R, the safe state goes to both cores one word a
cycle: ``restore_valid`` is 1 from edge ``R + 2`` to edge ``R + SW + 2``, word
``k`` on edge ``R + 2 + k`` (``restore_pc`` 0, ``restore_idx`` k) and the PC on
edge ``R + SW + 2`` (``restore_pc`` 1, ``restore_idx`` 0), and it falls on
edge ``R + SW + 3``, the edge the state leaves RESTORE.

The restore time, from the edge ``rb_req_i`` is seen high to the edge
``rb_ack_o`` rises, is therefore ``D + SW + 3`` from FROZEN and
``D + SW + 4`` when the request arrives in RUN. From the edge ``e0`` at which
the synchronizer first samples ``rb_req_i`` high it is ``D + SW + 6`` from
FROZEN. With an idle bus ``D`` is 1.

At start-up the restore pass is the same, but it writes zero into each word
as it sends it and sets the PC from ``BOOT_PC``, so the cores start from the
reset safe state (every word 0, the PC at ``BOOT_PC``). The safe state counts
as initialized from the end of the first start-up pass.

Safe state protection
=====================

Each of the ``SW`` words and the PC is kept with an extended Hamming code (32
data bits, 7 check bits). A word with one flipped bit is corrected wherever it
is read, and each correction increments ``ECC_CORRECTED`` and sets the
``ECC_CORRECTED`` event. A word with two flipped bits is the fatal cause
``ECC``. For a read on edge E (a scrub or restore read, or the PC decoded in
cycle E), the event is set and FAILED is entered on edge ``E + 1``. When two
corrections fall on one edge, the counter counts the second one edge
later.

The scrubber reads one word per cycle, word ``p`` on edge E when
``CTRL.SCRUB_EN[E-1]`` is set, the safe state is initialized and the state at
``[E-1]`` is not RESTORE. ``p`` is 0 after reset and steps by one on every
scrub read, wrapping from ``SW - 1`` to 0. A word read on edge E with one
flipped bit is written back corrected on edge ``E + 1``, unless a commit wrote
that word on edge E or a commit writes any word on edge ``E + 1``. Commits have
priority on the write port, and a scrub never puts an older value back. The PC
is decoded every cycle, and a flipped bit in it is corrected on the next edge
unless a commit writes the PC on that edge.

Restore reads correct on the fly but do not write back.

Upset protection
================

Every flop of jf_lsc is covered by the compare, checked, or masked by design.
An upset in a flop covered by the compare makes the check of a cycle fail, so
the pair freezes and rolls back as for a core fault. A checked flop carries
parity or a copy, and an error is a fatal cause. A masked flop is rewritten
before it is used. The microarchitecture document lists every flop group with
its class.

Fatal causes
------------

Each fatal cause sets its bit in ``STATUS`` and enters FAILED, in every state
but ISOLATED and FAILED (see `Transitions`_). A group "checked every edge" is
checked at edge E from its value at ``[E-1]``, and an error is recorded and
FAILED entered on edge ``E + 1``. A value deposited after edge t is therefore
recorded on edge ``t + 2``.

.. list-table::
   :header-rows: 1

   * - code
     - cause
     - ``STATUS`` bit
     - flops
     - check
   * - 0
     - ``ECC``
     - 8
     - safe state
     - see `Safe state protection`_
   * - 1
     - ``QUEUE_PARITY``
     - 9
     - store queue entries
     - see `Store queue`_
   * - 2
     - ``STATE_PARITY``
     - 10
     - recovery state
     - see `States`_
   * - 3
     - ``REPLAY``
     - 11
     - none, a replay address that differs
     - see `Device reads and replay`_
   * - 4
     - ``RESET_SYNC``
     - 24
     - reset synchronizer chains
     - see `Reset`_, FAILED on the edge after the second cycle of difference
   * - 5
     - ``QUEUE_CONTROL``
     - 25
     - store queue valid bits, read and write pointers, entry count, check
       and release counts, the passed-over mark of the head write and the
       drained flag, with an inverted copy of the group, and the write
       response error flag with an inverted copy of its own
     - every edge. A write response error sets ``BUS_ERROR`` only while the
       flag and its copy agree
   * - 6
     - ``REQUEST_PARITY``
     - 26
     - request buffer entries, one parity bit each over direction, address,
       data, strobes and the device flag, and the buffer's control (valid,
       ready and checked bits, same-word masks, count of reads gone
       unchecked), with an inverted copy of the group
     - the control every edge. An entry at the buffer head at edge E when it
       leaves the buffer on E or is a device read waiting for nothing but
       its parity (checked, queue empty, port register empty, no read
       outstanding). A device read whose entry fails does not issue, and a
       normal read whose entry fails is held from the system (see `System
       port`_)
   * - 7
     - ``PORT_PARITY``
     - 27
     - system port register (valid, direction, address, data, strobes), one
       parity bit carried from the entry that loads it
     - every edge, and in the cycle the register drives the port (see
       `System port`_)
   * - 8
     - ``READ_PARITY``
     - 28
     - read tracker (reads in flight, outstanding and dropped, device read
       in flight, replay valid and answer, zero hold) and the replay
       register (address, data, error), one parity bit over the group
     - every edge
   * - 9
     - ``CONFIG_PARITY``
     - 29
     - ``BOOT_PC``, ``DEV0_BASE``, ``DEV0_MASK``, ``DEV1_BASE``,
       ``DEV1_MASK``, one parity bit each, set by every write, one parity
       bit over ``CTRL.SCRUB_EN`` and ``IRQ_ENABLE``, and an inverted copy
       of every status register (``SYNDROME``, ``MISMATCH_CYCLE``,
       ``MISMATCH_COUNT``, ``ECC_CORRECTED``, ``BUS_ERROR``, the self-test
       result, ``IRQ_STATUS``, the cycle counter and its latch, the group
       flags behind the check) and of the interrupt flops. The APB flops:
       the transfer flops (transfer state, read word select, read error
       flag), the response flops (``pready``, ``pslverr``, ``prdata``) and
       the write flops (pending write, word select, data), one parity bit
       each, and the ``CTRL`` and ``SELFTEST`` command flops and start
       pulses, with an inverted copy each. The self-test sequencer (busy
       flag, step, result) with an inverted copy of the group
     - every edge. A start pulse acts only while it and its copy agree, and
       the self-test ends and reports its result only while the sequencer
       and its copy agree. See `APB transfers`_ for the APB flops
   * - 10
     - ``RESTORE_PARITY``
     - 30
     - restore beat register (valid, PC flag, index, data), one parity bit.
       The safe state's control: restore step, scrub pointer, read flags
       (read, scrub read, restore read, zero word, stale) and read address,
       initialized flag and the count of corrections owed, with an inverted
       copy of the group
     - the beat register every edge, but recorded and FAILED entered on edge
       E itself. RESTORE ends on the edge after the PC beat is loaded, so a
       restore that would end on E enters FAILED instead of RUN or ACKED and
       the cores never run on a bad beat. The control group every edge.
       While the group and its copy disagree, no owed correction is reported
       and a word read is not decoded for a correction or ``ECC``
   * - 11
     - ``CONTROL_PARITY``
     - 31
     - the recovery controller's run, stop, restore, freeze, pending,
       ``mismatch_o``, ``fatal_o`` and ``rb_ack_o`` flops and the recorded
       causes, one parity bit, and an inverted copy of the freeze flag
     - every edge. The freeze flag counts and captures a mismatch and sets
       the ``MISMATCH`` event only while it and its copy agree

Every parity bit and copy is loaded with the value its group takes on the
same edge, so no fault-free sequence raises a cause. Two causes on
one edge set both bits.

Upsets before FAILED
--------------------

An upset of a flop checked every edge, after edge t, is recorded and FAILED
entered on edge ``t + 2``. Until then it sets no interrupt event, counts
nothing, captures no syndrome, issues no ``CTRL`` or ``SELFTEST`` start and
writes no register, because every flop that does so acts only while its copy
or parity agrees. What such an upset can still do before ``t + 2``:

.. list-table::
   :header-rows: 1

   * - flops
     - effect before FAILED
   * - ``mismatch_o``, ``fatal_o`` and ``rb_ack_o`` flops
     - the output is inverted from cycle t. ``fatal_o`` stays high, and
       ``mismatch_o`` set in FROZEN stays high until ``t + 2``
   * - pending flag
     - set in FROZEN, ``mismatch_o`` rises on ``t + 1``
   * - run, stop and restore flops
     - ``m_run_o`` is inverted in cycle t, and a run flop set outside RUN
       keeps ``m_run_o`` high until the stop on ``t + 2``. A stop flop set
       acts as a stop on ``t + 1``. A restore flop set reads safe-state word
       0 on ``t + 1`` in place of a scrub read (during a start-up pass it
       writes zero into word 0), and one cleared in RESTORE drops the beat of
       ``t + 1``
   * - freeze flag or its copy
     - none. A mismatch checked on t whose flag or copy is upset is not
       counted or captured and sets no event
   * - recorded causes
     - the ``STATUS`` bit reads inverted from cycle t
   * - safe state's control
     - a restore beat with a wrong index or data on ``t + 1``, or, during a
       start-up pass, zero written into another word. Because a restore that
       would end on ``t + 2`` enters FAILED instead, the cores never run on
       it
   * - command flops and start pulses, or their copies
     - none
   * - self-test sequencer
     - ``SELFTEST.BUSY`` reads the upset busy flag, and patterns are loaded
       into the compare input. The cycles they displace are never committed,
       because the state is FAILED before they are checked
   * - system port register, or the buffer entry of a normal read
     - ``sys_req_valid_o`` is 0 (see `System port`_)
   * - APB transfer, response and write flops
     - the transfer in progress can end with ``pslverr`` or one cycle late.
       A write whose ``pready`` an upset lowers in its response cycle is
       taken again as a new transfer and written again on ``t + 2``. A read
       whose word select an upset turns into ``CYCLE_LO`` latches the upper
       half of the cycle counter
   * - configuration and status registers, each with its copy or parity
     - the register reads the upset value and acts with it, for example an
       ``IRQ_ENABLE`` bit on ``irq_o`` from ``t + 1``. An upset device region
       classifies the requests accepted from ``t + 1`` on

A copy or parity bit is reloaded from the next-state value of its group, so
from ``t + 1`` the upset value runs on as if it were the group's own, and
FAILED does not stop it. After FAILED:

* a self-test sequencer whose busy flag or step was upset runs on, and
  ``SELFTEST`` and the ``SELFTEST_DONE`` event are not specified from
  ``t + 2`` on;
* corrections that an upset of the owed count added are counted in
  ``ECC_CORRECTED``, one per edge from ``t + 2``, with their events, and
  corrections it removed are not counted;
* a write response error flag set by an upset is reloaded on ``t + 1`` and
  sets nothing;
* a read whose transfer state was upset in its wait cycle ends one cycle late
  (state read as idle) or two cycles late (state read as the data cycle),
  with the data of the register and no error. A read whose word select, error
  flag or transfer parity was upset ends in cycle ``S + 1`` with ``pslverr``
  and ``prdata`` 0;
* a request that the port register lost is not sent again, and the register
  takes the next request on the edge it counts the lost one as taken.
  Released writes keep issuing in FAILED.

Covered by the compare
----------------------

The valid and fire bits of the delay line carry a parity bit from the input
of the delay line to the compare input, where it joins the parity already
carried with the compared data. The parity at the input also covers
``m_in_o``, which carries a parity bit of its own. The valid bits of the
compare input, group flag and check registers each have a copy. A stop clears
the valid, fire and parity bits together. In RUN an error makes a check a
mismatch on the edges below, unless a stop clears the cycle first. The
syndrome of such a mismatch can have no group flag set.

.. list-table::
   :header-rows: 1

   * - flops, flipped after edge t
     - mismatch checked on edge
   * - ``m_in_o`` or its parity
     - ``t + LAG + 3`` (the check of M's cycle ``t + 1``)
   * - valid, fire or parity bit of delay stage k (0 to ``LAG - 1``)
     - ``t + LAG - k + 2``
   * - compare input valid bit or its copy
     - ``t + 2``
   * - group flag register valid bit or its copy
     - ``t + 1``
   * - check register valid bit or its copy
     - ``t + 1``, the check at ``[t]`` does not commit

Self-test
=========

A write of ``SELFTEST`` with ``START`` set, completing at edge W, is accepted
only in STOPPED while no self-test is running and no start is pending (a
``CTRL`` start completing at edge W is pending until the state leaves
STOPPED on ``W + 1``), and is rejected with ``pslverr`` otherwise. A start
clears ``DONE`` and ``PASS``. It drives both compare inputs with 33 patterns on
edges ``W + 1`` to ``W + 33``: first no difference, then for each bit ``b``
from 0 to 31 a pattern in which bit ``b`` of every group differs.
``SELFTEST.BUSY`` is 1 from edge W to edge ``W + 34``. On edge ``W + 35``
``BUSY`` clears and ``DONE`` sets, ``PASS`` is set when the first pattern
raised no group flag and each later one raised every group flag, and the
``SELFTEST_DONE`` event is set. The self-test never commits, freezes or
raises ``mismatch_o``. A ``CTRL`` write with ``RUN`` set while a self-test is
running is rejected with ``pslverr``.

Registers
=========

APB transfers
-------------

The register file is an APB4 slave on ``clk`` with a 12-bit byte address.
Edge S is the first edge at which ``psel`` is sampled high while no transfer
is in progress. A write completes at edge ``W = S + 1`` with ``pready`` high
in cycle S, and takes effect at W. A read has one wait state: ``pready`` is
high in cycle ``S + 1``, when ``prdata`` and ``pslverr`` hold the response,
and the read value is the register state at ``[S]``.

The response flops (``pready``, ``pslverr``, ``prdata``) carry a parity bit.
In a cycle in which they fail it, ``pslverr`` is 1 and ``prdata`` is 0, so a
response that an upset changed ends with an error rather than wrong data.
A read whose transfer flops (transfer state, word select, error flag) fail
their parity in its wait cycle gets the same error response. A write takes
effect at W only when the write flops (pending write, word select, data)
pass their parity at W, so an upset of them writes nothing.

A write is rejected with ``pslverr``, and changes nothing, when the address is
unmapped or not word aligned, the register is read-only, ``pstrb`` is not
4'b1111, ``pprot[0]`` is 0, or a rule in the table below refuses it, judged
from the state at ``[S-1]``. A read is rejected only for an unmapped or
misaligned address, and then returns 0. No read has a side effect except
``CYCLE_LO``.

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
     - 0x4A46_4C53
     - identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - build
     - ``LAG`` [3:0], ``MAX_READS`` [7:4], ``STORE_DEPTH`` [12:8],
       ``RETIRE_DIST`` [15:13], ``STATE_WORDS`` [22:16]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``RUN`` [0], ``SCRUB_EN`` [1]. Writing ``RUN`` as 1 in STOPPED starts
       the pair, and in other states it has no effect. ``RUN`` reads 1 in
       every state but STOPPED.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - ``STATE`` [2:0], ``CAUSE`` [11:8] and ``CAUSE_HI`` [31:24] (sticky,
       one bit per fatal cause, codes 0 to 3 and 4 to 11 of `Fatal causes`_),
       ``REPLAY`` [16] (a device read is in flight or its replay is held),
       ``HOLD`` [17] (the zero hold is set: 1 from the stop edge until the
       edge on which the replay is released)
   * - 0x010
     - ``BOOT_PC``
     - RW
     - 0
     - PC at start-up
   * - 0x014, 0x01C
     - ``DEV0_BASE``, ``DEV1_BASE``
     - RW
     - 0
     - device region base. Writable only in STOPPED, FROZEN or ISOLATED
   * - 0x018, 0x020
     - ``DEV0_MASK``, ``DEV1_MASK``
     - RW
     - 0
     - device region mask, 0 disables the region. Writable only in STOPPED,
       FROZEN or ISOLATED
   * - 0x024
     - ``SYNDROME``
     - RW1C
     - 0
     - group flags of the first mismatch since clear [NUM_GROUPS-1:0],
       ``VALID`` [31]. Writing 1 to ``VALID`` clears the register
   * - 0x028, 0x02C
     - ``MISMATCH_CYCLE_LO``, ``_HI``
     - RO
     - 0
     - check edge of that mismatch, 64 bits
   * - 0x030
     - ``MISMATCH_COUNT``
     - RW
     - 0
     - mismatches checked in RUN, saturating. Any write clears it
   * - 0x034
     - ``ECC_CORRECTED``
     - RW
     - 0
     - single-bit corrections, saturating. Any write clears it
   * - 0x038
     - ``BUS_ERROR``
     - RW1C
     - 0
     - ``WRITE`` [0], a write response reported an error
   * - 0x03C
     - ``SELFTEST``
     - RW
     - 0
     - ``START`` [0] (write only), ``BUSY`` [1], ``DONE`` [2], ``PASS`` [3]
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per event [6:0]
   * - 0x044
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - events [6:0]: ``MISMATCH`` 0, ``FATAL`` 1, ``ISOLATED`` 2,
       ``BUS_ERROR`` 3, ``ECC_CORRECTED`` 4, ``SELFTEST_DONE`` 5,
       ``SYNC_ERROR`` 6
   * - 0x048, 0x04C
     - ``CYCLE_LO``, ``CYCLE_HI``
     - RO
     - 0
     - cycle counter. Reading ``CYCLE_LO`` latches the upper half for the
       next ``CYCLE_HI`` read

The cycle counter reads ``t + 1`` at ``[t]``, so ``MISMATCH_CYCLE`` holds the
number of the check edge. ``SYNDROME`` bits above ``NUM_GROUPS - 1`` read 0.

Interrupt
---------

Each event sets its ``IRQ_STATUS`` bit on the edge given above. ``FATAL`` and
``ISOLATED`` are set on the edge after the state becomes FAILED or ISOLATED,
and ``SYNC_ERROR`` on the edge after a cycle with ``again`` or with the
copies apart (see `Synchronizers`_). A set and
a write-1 clear of one bit on the same edge leave it set. ``irq_o[t]`` is the
OR of ``IRQ_STATUS[t-1] & IRQ_ENABLE[t-1]``.

Collisions
==========

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a mismatch checked on the edge ``rb_req_i`` is seen high in RUN
     - FROZEN on that edge, the mismatch is counted and captured, ``mismatch_o``
       does not rise, and DRAIN follows on the next edge
   * - ``rb_req_i`` seen high while a device read is outstanding
     - the read's response fills the replay register, DRAIN waits for it, and
       after the restart the read is answered from the replay, so the device
       sees one read
   * - a commit and a scrub write-back to one word, or on one edge
     - the commit is written, the scrub write-back is dropped
   * - a full store queue with a same-word read waiting
     - the read waits at the request buffer head until the matching write has
       issued, and further requests wait behind it
   * - ``pair_isolate_i`` seen high during RESTORE
     - ISOLATED on that edge, the restore stops, ``rb_ack_o`` stays low
   * - ``pair_isolate_i`` and a fatal cause on one edge
     - FAILED
   * - a ``SELFTEST`` start outside STOPPED
     - rejected with ``pslverr``, no pattern is driven
   * - a ``DEVr`` write in RUN, DRAIN, RESTORE, ACKED or FAILED
     - rejected with ``pslverr``
   * - a ``SYNDROME`` clear on the edge a mismatch is captured
     - the order is free: either the new capture or a clear register
   * - a system response while no read is outstanding
     - ignored

Test access
===========

Tests may force or deposit these flops, named relative to jf_lsc:

.. list-table::
   :header-rows: 1

   * - flops
     - meaning
   * - ``u_ckpt.u_ram.g_flops.mem_q[k]``
     - code word of safe-state word k, 39 bits
   * - ``u_ckpt.pc_code_q``
     - code word of the safe-state PC
   * - ``u_ctrl.state_q``, ``u_ctrl.state_parity_q``
     - recovery state and its parity
   * - ``u_bus.store_parity_q[i]``
     - parity of store queue slot i
   * - ``u_cmp.group_q``
     - group flags, one per group
   * - ``u_ctrl.u_fcu_sync.u_chain_a.stage1_q``, ``stage2_q``, the same in
       ``u_chain_b``, and ``u_ctrl.u_fcu_sync.held_a_q``, ``held_b_q``,
       ``differ_q``, ``last_a_q``, ``level_q``
     - ``a1a``, ``a2a``, ``a1b``, ``a2b``, ``ha``, ``hb``, ``dq``, ``aq`` and
       ``s[t-1]`` of the synchronizers (see `Synchronizers`_), 2 bits each,
       bit 0 ``rb_req_i``
   * - ``u_reset_sync.u_chain_a.stage1_q``, ``stage2_q``, the same in
       ``u_chain_b``
     - first and second flop of each reset chain
   * - ``u_lag.m_in_q``, ``u_lag.m_in_parity_q``
     - ``m_in_o`` and its parity
   * - ``u_lag.g_stage[k].valid_q``, ``fire_q``, ``parity_q``
     - valid, fire and parity bit of delay stage k
   * - ``u_cmp.valid_q``, ``u_cmp.valid_copy_n_q``
     - compare input valid bit and its copy, which is stored inverted
   * - ``u_cmp.flag_valid_q``, ``u_cmp.flag_valid_copy_n_q``
     - group flag register valid bit and its inverted copy
   * - ``u_cmp.chk_valid_q``, ``u_cmp.chk_valid_copy_n_q``
     - check register valid bit and its inverted copy
   * - ``u_bus.store_valid_q``, ``store_rd_q``, ``store_wr_q``,
       ``store_count_q``, ``checked_q``, ``released_q``, ``write_first_q``,
       ``drained_q``, ``control_copy_n_q``
     - store queue control, the passed-over mark, the drained flag and the
       group's inverted copy, which holds the same fields in that order from
       the most significant bit
   * - ``u_bus.u_reqbuf.head_q``, ``u_bus.u_reqbuf.tail_q``
     - request buffer entries, 71 bits: direction [0], address [32:1], data
       [64:33], strobes [68:65], device flag [69], parity [70]
   * - ``u_bus.u_reqbuf.head_valid_q``, ``tail_valid_q``, ``ready_q``,
       ``gone_q``, ``control_copy_n_q``
     - request buffer control and its inverted copy
   * - ``u_bus.sys_valid_q``, ``sys_write_q``, ``sys_addr_q``,
       ``sys_wdata_q``, ``sys_strb_q``, ``sys_parity_q``
     - system port register and its parity
   * - ``u_bus.u_reads.flight_q``, ``out_q``, ``drop_q``, ``dev_q``,
       ``replay_valid_q``, ``replay_addr_q``, ``replay_data_q``,
       ``parity_q``
     - read tracker, replay register and their parity
   * - ``u_regs.boot_pc_q``, ``dev0_base_q``, ``dev0_mask_q``,
       ``dev1_base_q``, ``dev1_mask_q``, ``config_parity_q``
     - configuration registers and their parity bits, in that order from
       bit 0
   * - ``u_regs.scrub_en_q``, ``irq_enable_q``, ``control_parity_q``
     - ``CTRL.SCRUB_EN``, ``IRQ_ENABLE`` and their parity
   * - ``u_regs.<register>_q`` and ``u_regs.<register>_n_q`` for
       ``cycle_lo``, ``cycle_hi``, ``cycle_hi_latch``, ``syndrome_valid``,
       ``syndrome_flags``, ``mismatch_cycle_lo``, ``mismatch_cycle_hi``,
       ``mismatch_count``, ``ecc_corrected``, ``bus_error``,
       ``selftest_done``, ``selftest_pass``, ``irq_status``, ``failed``,
       ``isolated``, ``irq``
     - a status register and its inverted copy
   * - ``u_ctrl.run_q``, ``stop_q``, ``restore_q``, ``freeze_mismatch_q``,
       ``pending_q``, ``mismatch_q``, ``fatal_q``, ``rb_ack_q``,
       ``cause_q``, ``control_parity_q``
     - recovery controller flops covered by ``CONTROL_PARITY``
   * - ``u_ckpt.restore_valid_q``, ``restore_pc_q``, ``restore_idx_q``,
       ``restore_data_q``, ``restore_parity_q``
     - restore beat register and its parity
   * - ``u_ckpt.step_q``, ``scrub_ptr_q``, ``read_valid_q``,
       ``read_scrub_q``, ``read_beat_q``, ``read_zero_q``, ``read_addr_q``,
       ``read_stale_q``, ``initialized_q``, ``owed_q``,
       ``control_copy_n_q``
     - the safe state's control and its inverted copy, which holds the same
       fields in that order from the most significant bit
   * - ``u_ctrl.freeze_mismatch_n_q``
     - inverted copy of the freeze flag
   * - ``u_bus.bus_error_q``, ``u_bus.bus_error_n_q``
     - write response error flag and its inverted copy
   * - ``u_cmp.busy_q``, ``step_q``, ``pass_q``, ``selftest_copy_n_q``
     - self-test sequencer and its inverted copy, in that order from the
       most significant bit
   * - ``u_regs.xfer_q``, ``rd_word_q``, ``read_bad_q``,
       ``xfer_parity_q``
     - APB transfer flops and their parity
   * - ``u_regs.pready_q``, ``pslverr_q``, ``prdata_q``,
       ``response_parity_q``
     - APB response flops and their parity
   * - ``u_regs.wr_q``, ``wr_word_q``, ``wr_data_q``, ``write_parity_q``
     - APB write flops and their parity
   * - ``u_regs.cmd_start_q``, ``cmd_selftest_q``, ``start_q``,
       ``selftest_start_q`` and ``u_regs.<flop>_n_q`` for each
     - ``CTRL`` and ``SELFTEST`` command flops, start pulses and their
       inverted copies
   * - ``u_regs.flags_behind_q``, ``flags_behind_n_q``
     - group flags behind the check and their inverted copy
