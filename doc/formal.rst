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

The downstream scheduler and the receive checker take their queue sizes as
parameters whose defaults are the package values. Their harnesses set them
small so that induction closes in seconds, except for the scheduler's credit
proof, which runs at the shipped sizes (sections 3.1 and 3.3). The other
units are proved at the package sizes. Where induction did not close within
the time limit, the proof is bounded and its depth is stated.

``make formal`` runs ``formal/run.sh``, which runs every ``formal/*.sby`` in
``build/formal/`` with a limit of 330 seconds each (``FORMAL_ONLY`` selects
proofs by name). It prints one line per proof (name, mode, engine, depth,
result, seconds), then ``N passed, M failed`` with the total time. The depth
is the induction length for ``prove`` (a dash for ``abc pdr``), the bound
for ``bmc`` and the search depth for ``cover``. A proof passes only when sby reports PASS and exits
with zero. A failure, an undecided induction, an error, a missing status, a
time-out or a missing tool fails the run. A failing line shows ``cex@S`` in
place of the depth, with S the step of the first failing assertion.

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
sched_order    ``snd_ds_sched``     Posted TLPs leave in queue order. No        ``a_p_order``, ``a_np_order``,
                                    request, and no completion without the RO   ``a_cpl_order``, ``a_p_enqueued``
                                    exception, is sent while a posted TLP
                                    queued before it is unsent, with RO_EN
                                    and IDO_EN set or clear. Every TLP leaves
                                    with its header unchanged.
sched_credit   ``snd_ds_sched``     Every TLP started on TX while the link is   ``a_credit``
                                    up fits the partner's limits under the
                                    modulo rule, counted from zero at each
                                    port start.
sched_chk      ``snd_ds_sched``     The checker's own immediate forms:          ``a_p_order``, ``a_np_order``,
                                    posted order, ordering, enqueue and         ``a_cpl_order``, ``a_p_enqueued``,
                                    credit, with the two proofs above.          ``a_credit``
sched_reach    ``snd_ds_sched``     Cover: the reduced queues fill and drain,   none
                                    and a followed request or completion is
                                    sent after waiting behind posted TLPs.
tracker_tags   ``snd_cpl_tracker``  A tag is allocated only when not in         ``a_alloc_fresh``,
                                    flight, quarantined or waiting, and         ``a_alloc_not_held``,
                                    released only while in flight. The          ``a_free_owned``,
                                    in-flight set equals the allocation         ``a_shadow_match``,
                                    record, the free list holds each free       ``a_count_match``,
                                    value once, and no value is lost.           ``a_values_kept``,
                                    Includes the checker's immediate forms.     ``a_max_in_flight``
rx_window      ``snd_rx_check``     PH and PD in use never exceed the           ``a_ph_in_use``, ``a_pd_in_use``,
                                    advertised credits. The released-TLP        ``a_push_not_full``,
                                    window and its payload halves match the     ``a_write_in_free_space``
                                    buffer occupancy.
rx_credits     ``snd_rx_check``     Allocated minus received plus held credits  ``a_ph_balance``, ``a_pd_balance``,
                                    equals the advertised value for PH, PD and  ``a_npd_balance``
                                    NPD whenever the link has been up for a
                                    cycle. Includes the checker's immediate
                                    forms.
rx_reach       ``snd_rx_check``     Cover: every header credit is taken, a TLP  none
                                    is refused for lack of credits or space,
                                    and a stored write of several beats is
                                    freed.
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

The scheduler takes the sizes of its queues as parameters. The harness
sets them as given in the following table. Completions are not queued in
the scheduler, so they have no size.

=================  =======  ================  ============================
Parameter          Shipped  ``sched_credit``  ``sched_order``, ``sched_chk``
                                              and ``sched_reach``
=================  =======  ================  ============================
``P_DEPTH``        16       16                2
``P_DATA_LINES``   64       64                4
``NP_DEPTH``       16       16                2
=================  =======  ================  ============================

The parameters change only queue depths, pointer widths and the number of
data lines. The stamps, sticky fence bits and credit checks do not depend
on them. The ordering induction of ``sched_order`` also closed at the
shipped sizes in one run outside ``make formal`` (144 s), which is too long
for CI.

The ordering harness follows one posted TLP, one non-posted request and one
completion, each picked by a free input as it is queued. A posted TLP is
owed from its last beat, unless a flush or an inactive port met it, until
its first beat is taken on TX, a flush discards it or the link goes down.
For each followed TLP the harness records how many owed posted TLPs were
queued before it and counts them down as posted first beats leave. A
followed request, or a completion without the RO exception, must leave with
that count at zero, and a followed posted TLP must be the next posted TLP
to leave once the count is zero. The count of a completion is taken in the
first cycle it is presented, as section 5 of the interface specification
requires. The harness also counts the TLPs of the same class ahead of the
followed one, so the check applies to the right TLP on TX, and compares its
header. RO_EN, IDO_EN and every attribute bit are free, so both modes are
proved in every combination, and IDO never opens an exception downstream.
The counts never exceed the queue sizes, so the property stays exact over
runs in which the 8-bit sequence numbers wrap.

The credit harness counts consumed credits per type at each TX first beat,
restarting at the cycle ``link_up`` rises and counting a TLP taken in that
cycle, and checks the modulo rule of section 3.2 of the interface
specification.

All three proofs run by k-induction. The harness holds the strengthening
invariants and reaches the scheduler by hierarchical reference. They state
the following:

- The harness's link, framing and drop state equal the scheduler's, and a
  TX first beat that waits is a request exactly when ``out_np_q`` is set.
- Every queued descriptor is a posted TLP and every NP entry a request, and
  the header kept at a posted TLP's first beat is the one the harness kept.
- The owed count equals the descriptors not marked for discard plus a
  posted first beat waiting on TX. The request and completion counts equal
  the NP queue plus a waiting request, and a waiting completion. With the
  port inactive no descriptor is live and the NP queue is empty.
- The enqueue count leads the grant count by the descriptors queued.
- A followed TLP sits in the queue slot or the TX register that its count
  points to, with its header.
- For the followed request and for a completion waiting at the input, a
  stamp without its sticky bit leads the grant count by no more than the
  descriptors queued and by no less than those marked for discard. The
  posted TLPs still counted ahead equal that lead, less the descriptors
  marked for discard, plus a posted first beat waiting on TX. With the
  sticky bit set, at most the posted first beat on TX is ahead.
- While the link has been up, the scheduler's consumed counters equal the
  harness's plus the TLP whose first beat waits on TX, and that TLP fits
  the limits of the previous cycle.

Induction starts from any state that meets these invariants, so credit
counters near the wrap of the 8-bit header and 12-bit data counters, and
stamps near the wrap of the 8-bit sequence numbers, are included.

``sched_order`` and ``sched_credit`` remove the checker's formal cells.
``sched_chk`` keeps them and proves the checker's immediate forms with both
sets of invariants and with invariants that tie the checker's shadow queues
to the harness's counts.

``sched_reach`` is a cover run of depth 8 that shows the reduced-size
environment is not vacuous. Both queues are full by step 3, the data lines
by step 5, the queue has drained again by step 4, a followed request and a
followed completion leave after waiting behind a posted TLP by step 6, an
RO completion passes a posted TLP at step 3, and a followed posted TLP
leaves behind another by step 5.

Each proof was also run once against deliberate faults in a scratch copy:
completions always eligible, RO without RO_EN, IDO accepted as an
exception, requests always eligible, the PD check left out, and the
checker's header queue read from the wrong end. Each fault made its proof
fail.

3.2 Completion tracker
----------------------

The harness keeps its own record of the tags in flight from the allocation
handshake and the tracker's release selection, and checks the free list
slot by slot: every live slot holds a value that is not held, and no two
live slots hold the same value. The completion ring carries only payload and
is a black box.

3.3 Receive checker
-------------------

The receive checker takes the size of its posted buffer as parameters
(``POST_HDRS`` and ``POST_HALVES``, 16 and 128 shipped), and the harness
sets 4 headers and 32 payload halves. The buffer then holds two TLPs of the
largest MPS, so both the header and the payload limit are reached. The
advertised PH and PD follow the parameters.

The receive proofs split one inductive argument in two. ``rx_window``
asserts the window invariants: occupancy within the advertised credits, the
released-TLP window and the shown count, the decoded class register, the
framing of the two-stage pipeline, and the space that was checked at a TLP's
first beat. Payload halves are tracked as running totals. Each descriptor
keeps the total pushed up to its end, so a push or a free changes one entry
and the occupancy never has to be summed, which keeps the solver fast.
``rx_window`` proves them by 2-induction. ``rx_credits`` takes the window
invariants as assumptions and proves the credit balances by 1-induction.
Facts of the header decoder that both use are proved in the same runs on a
second decoder driven by a free header. At 8 headers and 64 halves the
window induction did not finish within 400 s.

``rx_reach`` is a cover run of depth 9. Every header credit is taken by
step 6, and the buffer holds four TLPs at the same step. A TLP is refused
for lack of credits or space at step 7, and a stored write of four or more
halves has been freed, with the buffer empty again, at step 8.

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
               flags hold. RO_EN, IDO_EN, the tick and the timeout are free.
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

The results of ``make formal`` are given in the following table. The depth
is the induction length for ``prove`` with ``smtbmc``, the bound for
``bmc`` and the search depth for ``cover``. The times were measured on a
shared 8-thread host under load from other builds (load average above 30),
so they vary from run to run.

=============  =====  ================  ======  ======  ========
Proof          Mode   Engine            Depth   Result  Time (s)
=============  =====  ================  ======  ======  ========
cont_gate      prove  abc pdr           none    pass    2
rx_credits     prove  smtbmc bitwuzla   1       pass    19
rx_reach       cover  smtbmc bitwuzla   9       pass    13
rx_window      prove  smtbmc bitwuzla   2       pass    25
sched_chk      prove  smtbmc bitwuzla   2       pass    52
sched_credit   prove  smtbmc bitwuzla   3       pass    20
sched_order    prove  smtbmc bitwuzla   3       pass    12
sched_reach    cover  smtbmc bitwuzla   8       pass    16
tracker_tags   bmc    smtbmc bitwuzla   7       pass    107
=============  =====  ================  ======  ======  ========

The latest run ends with 9 passed and 0 failed in 267 s, of which the
scheduler and receive proofs take 157 s. Every scheduler and receive proof
is unbounded, and the two cover runs reach every cover point. A bounded
proof of depth D covers every behaviour of the first D cycles after reset.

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

- ``tracker_tags`` is bounded. At its depth the 16 tags in flight are never
  all in use, so that case is covered only by simulation.
- The scheduler and receive proofs are unbounded, but all except
  ``sched_credit`` run at reduced sizes. That the shipped sizes behave the
  same rests on the size parameters changing only depths and widths
  (sections 3.1 and 3.3), on the one ordering run at the shipped sizes, and
  on simulation.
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
