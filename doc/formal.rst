=====================================
Sanderling-RC Formal Proofs
=====================================

1. Proofs
=========

SymbiYosys proves the block invariants that simulation reaches least often:
posted ordering in the downstream scheduler, tag ownership in the completion
tracker, credit limits in both directions, and the containment gate. Each
proof reads one unit, its bound checker and a harness from ``formal/`` with
``read_slang -D FORMAL``. The harness instantiates the unit with its
interfaces, drives every input freely, constrains the environment with
``assume`` as the interface specification describes it, and holds the
immediate assertions together with any auxiliary state they need. Harnesses
reach internal signals by hierarchical reference, so that induction can be
strengthened without touching the RTL.

The units take their sizes from the package and have no parameters to
shrink, so every proof runs at full size: 32 tag values with 16 in flight,
16 posted and 16 non-posted TLPs per downstream queue, and 16 posted RX
headers with 128 data credits. Where induction did not close within the time
limit at that size, the proof is bounded and its depth is stated.

``make formal`` runs ``formal/run.sh``, which runs every ``formal/*.sby`` in
``build/formal/`` with a limit of 330 seconds each. It prints one line per
proof (name, engine, result, depth or ``unbounded``, seconds), then ``N
passed, M failed``, and exits non-zero when any proof fails, is undecided,
errs or times out. A failing line shows ``cex@S`` in place of the depth,
with S the step of the first failing assertion.

Two engines are used: ``abc pdr`` and ``smtbmc bitwuzla``. Yices is not
used, because the installed Yices 2.7.0 returned a wrong model for the
round-robin arbiter's lowest-bit isolation (``x & ~(x - 1)`` on a 64-bit
concatenation) and so reported a false counterexample in the tracker.

2. Proof List
=============

The proofs and what each covers are given in the following table. The
concurrent assertions named in the last column are the bound checkers' SVA
forms of the same rules, which run in every Verilator simulation.

=============  ===================  ==========================================  ====================================
Proof          Unit                 Property                                    Concurrent form
=============  ===================  ==========================================  ====================================
sched_order    ``snd_ds_sched``     A non-posted request, and a completion      ``a_np_order``, ``a_cpl_order``,
                                    without the RO exception, is never sent     ``a_p_enqueued``
                                    while a posted TLP queued before it is
                                    unsent. Requests and completions leave in
                                    order with their headers unchanged.
sched_credit   ``snd_ds_sched``     Every TLP started on TX while the link is   ``a_credit``
                                    up fits the partner's limits, counted from
                                    zero at each port start.
sched_chk      ``snd_ds_sched``     The checker's own immediate forms:          ``a_np_order``, ``a_cpl_order``,
                                    ordering, enqueue and credit.               ``a_p_enqueued``, ``a_credit``
tracker_tags   ``snd_cpl_tracker``  A tag is allocated only when not in         ``a_alloc_fresh``,
                                    flight, quarantined or waiting, and         ``a_alloc_not_held``,
                                    released only while in flight. The          ``a_free_owned``,
                                    in-flight set equals the allocation         ``a_shadow_match``,
                                    record, the free list holds each free       ``a_count_match``,
                                    value once, and no value is lost.           ``a_values_kept``,
                                    Includes the checker's immediate forms.     ``a_max_in_flight``
rx_window      ``snd_rx_check``     PH and PD in use never exceed 16 and 128.   ``a_ph_in_use``, ``a_pd_in_use``,
                                    The released-TLP window and its payload     ``a_push_not_full``,
                                    halves match the buffer occupancy.          ``a_write_in_free_space``
rx_credits     ``snd_rx_check``     Allocated minus received plus held credits  ``a_ph_balance``, ``a_pd_balance``,
                                    equals the advertised value for PH, PD and  ``a_npd_balance``
                                    NPD whenever the link has been up for a
                                    cycle. Includes the checker's immediate
                                    forms.
cont_gate      ``snd_containment``  Gate and inactive in the cycle after a      ``a_gate_after_trigger``,
                                    trigger, contained with ``link_disable``    ``a_gate_is_state``,
                                    after a containing event, flush as one      ``a_flush_pulse``,
                                    pulse on leaving NORMAL, surprise link      ``a_surprise_down``,
                                    down, ``link_disable`` held until the link  ``a_hold_until_low``,
                                    was low, the drain ended and, for a         ``a_hold_until_drained``,
                                    contained port, release was written,        ``a_hold_until_release``,
                                    NORMAL only from DOWN, status bits set and  ``a_normal_from_down``,
                                    sticky.                                     ``a_status_set``,
                                                                                ``a_status_sticky``
=============  ===================  ==========================================  ====================================

3. Method
=========

3.1 Scheduler
-------------

The ordering harness follows one non-posted request and one completion,
each picked by a free input as it is queued. For the followed entry it
records the number of posted TLPs queued before it, where a posted TLP
counts as queued at its last beat unless a flush or an inactive port met it,
and as done when its first beat is taken on TX or a flush discards it. The
stamp of a completion is taken in the first cycle it is presented, as
section 5 of the interface specification requires. The harness counts the
requests and completions ahead of the followed one, so the check applies to
the right TLP on TX, and compares its header.

The credit harness counts consumed credits per type at each TX first beat,
restarting at the cycle ``link_up`` rises and counting a TLP taken in that
cycle, and checks the modulo rule of section 3.2 of the interface
specification.

``sched_order`` and ``sched_credit`` remove the checker's immediate forms,
which ``sched_chk`` proves on its own.

3.2 Completion tracker
----------------------

The harness keeps its own record of the tags in flight from the allocation
handshake and the tracker's release selection, and checks the free list
slot by slot: every live slot holds a value that is not held, and no two
live slots hold the same value. The completion ring carries only payload and
is a black box.

3.3 Receive checker
-------------------

The receive proofs split one inductive argument in two. ``rx_window``
asserts the window invariants: occupancy within the advertised credits, the
released-TLP window and the shown count, the decoded class register, the
framing of the two-stage pipeline, and the space that was checked at a TLP's
first beat. Payload halves are tracked as running totals. Each descriptor
keeps the total pushed up to its end, so a push or a free changes one entry
and the occupancy never has to be summed, which keeps the solver fast.
``rx_credits`` takes the window invariants as assumptions and proves the
credit balances by 1-induction with ``bitwuzla``. Facts of the header
decoder that both use are proved in the same runs on a second decoder driven
by a free header.

3.4 Containment
---------------

The containment unit has no immediate forms in its checker, so the harness
states the properties from sections 9.2 and 9.3 of the interface
specification, with its own record of the hold-down conditions since
``link_disable`` last rose.

4. Environment
==============

The assumptions of each harness are given in the following table. Every
harness starts with one cycle of reset.

=============  ==============================================================
Harness        Assumptions
=============  ==============================================================
scheduler      Flush is high exactly in the cycle ``active`` falls, the port
               is active only with the link up, and the link stays down for
               at least two cycles. Posted TLPs are MemWr of 1 to 64 DWs,
               requests are MRd or configuration requests of at most one
               DW, completions carry at most 64 DWs. Sources frame their
               TLPs and hold a presented beat. While the link is up the
               partner's limits never fall, never stand more than half the
               counter range above the credits received, and the infinite
               flags hold.
tracker        Completion beats are framed, and ``rxc.busy`` is high on every
               beat and while a completion is open. A memory read carries 1
               to 512 bytes (the checker's own assumption).
receive        RX beats are framed (no ``sop`` inside a TLP, no body beat
               outside one). The memory side frees only released TLPs it
               was shown and returns NPH only for requests it was handed.
               Flush and ``active`` behave as for the scheduler, the link
               stays down for at least two cycles, and it comes back only
               after every released TLP and request was freed.
containment    None beyond reset. All error sources, modes, register writes,
               ``dl_up`` and ``drained`` are free.
=============  ==============================================================

5. Results
==========

5.1 Latest run
--------------

The results of ``make formal`` are given in the following table. The times
were measured on a shared 8-thread host under load from other builds, so
they vary from run to run.

=============  ================  ===========  =========  ========
Proof          Engine            Result       Depth      Time (s)
=============  ================  ===========  =========  ========
cont_gate      abc pdr           pass         unbounded  2
rx_credits     smtbmc bitwuzla   pass         unbounded  32
rx_window      smtbmc bitwuzla   pass         14         136
sched_chk      smtbmc bitwuzla   pass         8          19
sched_credit   smtbmc bitwuzla   timeout      12         330
sched_order    smtbmc bitwuzla   pass         10         66
tracker_tags   smtbmc bitwuzla   pass         7          89
=============  ================  ===========  =========  ========

The latest run, made while a synthesis ran on the same host, ends with 6
passed and 1 failed: ``sched_credit`` reached the 330 s limit at depth 12
and counts as failed. An earlier run of the same RTL on a quieter host
passed it in 272 s. A bounded proof of depth D covers every behaviour of the
first D cycles after reset.

5.2 Counterexamples
-------------------

The counterexamples found are given in the following table. Each is stated
as stimulus, expected behaviour and observed behaviour, with its length in
cycles from reset.

=====  =============  ====================================================  =======
ID     Proof          Case                                                  Cycles
=====  =============  ====================================================  =======
F-1    sched_credit   A CplD of 256 bytes is taken into the TX register     6
                      while TX ``ready`` is low. The link goes down for
                      two cycles (the port is flushed) and returns with a
                      CplD limit below 16 credits. Expected: the stale TLP
                      is not sent, or is counted against the new limits.
                      Seen: it is sent in the cycle ``link_up`` rises,
                      beyond the partner's limit, because the consumed
                      counters restart at that cycle and counted it in the
                      old window. The same happens to a request, which
                      then also carries a tag the tracker has ended. It
                      is resolved by the rule of section 11 of the
                      interface specification, under which the TLP on TX
                      and the rest of its beats are discarded at a link
                      down.
F-2    sched_chk      A completion with RO set is taken while RO_EN is      6
                      set, and TX holds it. The port is contained, and a
                      second completion, presented while inactive, is
                      taken and dropped. Expected: the held completion is
                      sent and passes the ordering check. Seen: the
                      checker's ``a_cpl_order`` form fails, because it
                      records the dropped completion as the one on TX.
                      This is a fault of the checker (its concurrent form
                      has the same gap), not of the RTL. ``sched_order``
                      passes the same case to its depth. The checker
                      follows only a completion taken while the port is
                      active and not flushed, which resolves it.
=====  =============  ====================================================  =======

6. Limits
=========

The proofs leave out the following:

- ``sched_order``, ``sched_credit``, ``tracker_tags`` and ``rx_window`` are
  bounded. At their depths the downstream queues, the 16 tags in flight and
  the 16 posted RX headers are never filled, so full-queue cases are covered
  only by simulation. ``rx_credits`` is unbounded but rests on the window
  invariants, which are proved only to the depth of ``rx_window``.
- Liveness is not proved: that every allocated tag is eventually released
  and that a contained port is answered within 128 cycles are checked by
  the concurrent forms and the tests only.
- The scheduler's transmit stall timers, the tracker's completion timers,
  byte-count checks and ring contents, and the receive checker's payload
  data are outside every property.
- The containment proof leaves out the first-error header log and the
  error interrupt.
- Only one port of each per-port unit is instantiated. The ports share no
  state in these units.
