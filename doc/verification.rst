============
Verification
============

The block is verified at the top level against one cycle-exact reference
model, with two unit testbenches for the rollback sequencer and the event log,
assertion checkers bound to every unit, and a check of the C register header
against the RTL include files. The model and the top-level tests were written
from the interface specification alone.

Top-level testbench
===================

``dv/tb/jf_tb_top.sv`` instantiates ``jf_fcu`` with the behavioral models
around it:

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - APB host
     - software: single and back-to-back transfers, random idle gaps,
       transfers abandoned on reset
   * - PMIC
     - external monitor: acknowledges a pin fall after a delay, holds the
       acknowledge until the rise, and checks on its own the minimum
       assertion time, the toggle period and that no release comes without
       its acknowledge
   * - reset controller
     - answers ``rst_req_o`` four-phase after a latency, or never, or holds
       its acknowledge high, and can pulse the block's ``rst_n``
   * - lockstep pair
     - one per pair: rollback latency, acknowledge four-phase, drives the
       pair's fault line with transient, permanent or intermittent
       recurrence and drops it with the acknowledge, or never acknowledges

The reference model (``dv/tb/jf_ref_pkg.sv``) takes the same port values as
the block on every rising edge and predicts every output for the following
cycle. The scoreboard compares ``err_out_n_o``, ``irq_o``, ``rb_req_o``,
``pair_isolate_o``, ``rst_req_o`` and ``pready`` on every cycle, and
``prdata`` and ``pslverr`` on every response. Log entries are checked through
the registers that software reads, and every test ends with an audit that the
model's occurrences equal the entries read back plus ``LOG_OVERFLOW``. A
cycle watchdog fails a test that hangs. Simulation starts from random flop
values (``+verilator+rand+reset+2``) with assertions on.

Tests are listed in ``dv/tests/tests.list`` and run on three builds: min (16
lines, 1 pair, log depth 8), default (256, 8, 32) and max (512, 8, 64). Random
tests use ``$urandom`` on fixed seeds.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``reset_values``, ``apb_rejects``, ``lock_key``
     - reset values, every ``pslverr`` cause, locked writes, an interrupted
       key sequence
   * - ``reset_mid_traffic``
     - ``rst_n`` in mid-traffic and an access on the first cycle after reset
   * - ``fatal_latency_l0``, ``fatal_latency_l15``
     - fault to pin with every line rising, back-to-back APB and every pair
       rolling back
   * - ``fatal_during_rollbacks``
     - a fatal fault while all pairs roll back
   * - ``status_clear_collision``
     - a fault arriving in the cycle its status is cleared
   * - ``unmask_high_line``
     - unmasking a line that is already high, at each severity
   * - ``escalation_leak``, ``level_escalation_held``
     - escalation across leak ticks to recoverable and fatal, and the held
       escalated flag of a level-mode fault
   * - ``alarm_ack_expiry``, ``alarm_pending``
     - acknowledge on and around the expiry edge, a second interrupt while
       armed
   * - ``held_fatal_release`` and the ``release_*`` tests
     - release blocked by each fatal condition, requests while released
   * - ``mismatch_selftest``, ``mismatch_reassert_ack``
     - comparator self-test while fatal and acknowledged, and a mismatch
       that re-asserts a released pin
   * - ``toggle_min_from_start``, ``timers_min``, ``timers_max``
     - minimum time in toggling mode, timers at their smallest and largest
       values
   * - ``rst_handshake``, ``rst_ack_never``, ``rst_ack_stuck_reset``
     - reset request handshake, timeout, acknowledge held across reset
   * - ``rollback_recurrence``, ``retry_limit_1``, ``retry_limit_7``,
       ``spares_0``, ``spares_max``, ``two_pairs_permanent``
     - recurrence during the pair's own rollback, retry limits, spare
       budgets, two pairs permanent on one edge with one spare
   * - ``rb_ack_never``, ``rb_ack_stuck_reset``,
       ``level_recoverable_filter15``
     - acknowledge timeout, acknowledge held across reset, a level-mode
       recoverable fault with filter 15
   * - ``log_all_lines``, ``log_bursts``, ``log_queue_full_writes``
     - every line on one cycle, bursts while software pops, escalation and
       policy writes while the queue is full
   * - ``random_mix_a`` to ``random_mix_c``
     - long random runs mixing faults, software, pairs and resets

Unit testbenches
================

``dv/unit/rollback`` checks ``jf_rollback`` at 1 and 8 pairs and
``dv/unit/log`` checks ``jf_log`` at (16, 8), (256, 32) and (512, 64), each
against its own cycle model written from the specification. The log bench
deposits the timestamp count just below the 32-bit carry and the 64-bit wrap,
and the 64-entry build runs through the behavioral model of the RAM macro.

Formal proofs
=============

``make formal`` runs SymbiYosys on harnesses in ``dv/formal`` at small sizes,
all with the yices engine. Every proof is unbounded (k-induction) except the
log's end-to-end entry check, which is bounded at 20 cycles.

.. list-table::
   :header-rows: 1

   * - unit
     - properties
   * - ``jf_core``
     - no release while a fatal condition is presented, before the minimum
       time or without an acknowledge rise after the assertion start; copies
       equal after a reload; reset handshake order
   * - ``jf_rollback`` (2 pairs)
     - four-phase order per pair, isolated pairs within the spare budget,
       isolation and FAILED permanent, handshake and window end within their
       bounds, with fixed and with changing configuration
   * - ``jf_log`` and its queue, FIFO and overflow blocks
     - timestamp steps by exactly one for every value and the copies agree;
       nothing lost or duplicated; entries in write order and in timestamp
       order; overflow adds exactly the counted amount three edges later
   * - ``jf_input``, ``jf_policy``
     - an occurrence sets status, status is sticky; an interrupt fault never
       requests fatal and escalation raises exactly one level

Measured results
================

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - make target and test
   * - fatal fault to pin, filter 0
     - 6 cycles
     - 6, on every build, under full load
     - ``make test``, ``fatal_latency_l0``
   * - fatal fault to pin, filter 15
     - 21 cycles
     - 21, on every build, under full load
     - ``make test``, ``fatal_latency_l15``
   * - alarm timeout deviation
     - 0 cycles
     - 0 at 1 and at 0xFFFFFF
     - ``make test``, ``timers_min``, ``timers_max``
   * - toggle period deviation
     - 0 cycles
     - 0 at 2 and at 0xFFFFFE
     - ``make test``, ``timers_min``, ``timers_max``
   * - occurrences logged or counted
     - every one
     - every one, with the cycle it was synchronized on
     - ``make test``, ``log_*`` and the audit in every test
   * - masked or reported upsets
     - at least 99% of 2,000
     - 96.10% comparing every flop, 99.50% without unused log-store words
     - manual run of ``dv/campaign``, see known issues
