km_sync_engine
==============

PCF acceptance, permanence, the permanence log, PCF transmit slots and the synchronization
protocol: SM startup, integration, selection and correction, the rate loop and clique detection.

::

  ing[c] ─► pcf_rx[c] ─┐                          ┌─► log (KM_TBL_SYNC)
  (one per channel)    ├─► perm queue ─► eval ────┤
                       │   3 x NUM_CH, sorted     └─► proto ─┬─ select ─► corr ─┬─► time control
                       │                                │    └─ state machine   └─ rate (PI) ─┘
                       │                                │ IN each IC (SM), CS/CA requests
                       │                                ▼
  sch[c] line_free ────┴──────────────────────────► tx ─► PCF slot per enabled channel ─► sch[c]

Sub-modules
-----------

============== ==============================================================================
module         does
============== ==============================================================================
km_sync_pcf_rx acceptance and permanence point of one channel, result held for the queue
km_sync_perm   permanence queue: sorted registers, one entry per channel and type [S5]
km_sync_eval   position in the integration cycle, deviation, in-schedule test
km_sync_log    last PERM_LOG released PCFs for the host
km_sync_tx     dispatch time, tc per port and rate, slots to the schedulers
km_sync_select per-cycle selection, 1/2/3 correction, clique membership counts
km_sync_rate   PI rate loop, INC trim
km_sync_proto  state machine, protocol timer, CA origin, status (below)
km_sync_integ  integration window, best candidate, origin with one-cycle catch-up
km_sync_cfg    configuration checks (SYNC_CFG) and the clamped integration window
============== ==============================================================================

Acceptance and permanence
-------------------------

A PCF from ingress (destination, Ethertype, 64 bytes, FCS good) is accepted with our sync
domain, type 1 (IN), 2 (CS) or 3 (CA), and ``tc >> 16 <= max_tx_delay`` (the fraction is
dropped here too) [S10]; counted ``pcf_rx`` or ``pcf_drop`` per channel. Then, in integer ns
(the tc fraction is dropped)::

  perm = rx_ns + max_tx_delay − (tc + wire_delay[ch] + rx_delay[ch][rate])
  count = bits set in (membership & ~memb_ignore)

computed over four stages, the 64-bit add in two halves; the count (0-32) rides with the PCF.
The permanence point must follow the PCF's arrival in the queue: SYNC_CFG.FRAME checks
``max_tx_delay >= frame(rate) + wire_delay + rx_delay + 200`` on each enabled channel
(``regs.rst``). That bound holds for tc = 0; a PCF whose tc leaves less than that margin is
released as soon as it is queued, still with its own permanence point.

The queue takes one candidate per cycle, channels in rotation. A candidate whose channel and
type are already queued replaces the entry only if it wins (IN: higher key, below; CS, CA:
earlier permanence point), as a remove and an insert in two cycles; otherwise it is dropped.
Entries stay sorted by permanence point; the head is released when local time reaches it, one
per cycle, before any insert. At most 3 x NUM_CH entries exist, so the queue cannot overflow.

Each release gets ``position = perm − ic_start`` and ``deviation = position − expected_pit``
(signed ns). In schedule: IN, cycle number = current ic_num, ``|deviation| <= precision``.
Needs ``precision + 64 <= expected_pit`` (SYNC_CFG.PIT_LOW): an IN up to precision early then
has its permanence point after its own cycle start.

Key of an IN, used by the queue, integration and the per-channel slot alike:
``{count, sync priority}``, compared as one number; on equal keys the earlier-released IN
stays (the queue releases one PCF per cycle, so release order is total).

Permanence log (KM_TBL_SYNC)
----------------------------

Read only (writes are acked and ignored). Entry n of the log is at word ``4 (n mod 16)``.

======== ===========================================================================
word     contents
======== ===========================================================================
4e + 0   [31:28] type, [27] in schedule, [25:24] channel, [23:0] integration cycle
4e + 1   membership
4e + 2   position, signed ns
4e + 3   deviation, signed ns
64       write index: PCFs logged since reset (the newest is at (index − 1) mod 16)
======== ===========================================================================

Transmit
--------

A PCF goes on every enabled channel at once; the next one waits until every slot was taken (a
channel disabled meanwhile drops its slot). The dispatch time is fixed first, then the slot
is built: ic, own_membership, sync_priority, sync_domain, type and
``tc = tx_delay[ch][rate of ch] << 16``.

* IN (SM in SYNC): requested at each ic_pulse, dispatch = ic_start + sm_dispatch, ic = that
  cycle's number. sm_dispatch must exceed the scheduler's lead. An IN whose dispatch time has
  passed when it is built (integration set the origin back) is not sent. The schedulers count
  the next IN in front of their TT guards before its slot arrives (see km_tt_sched).
* CS, CA: requested by the protocol (``uns_req``), dispatch = max(now + lead, line_free[c] of
  every enabled channel), one compare per cycle.

Protocol
--------

States and transitions (checked in this order each cycle; any state goes back to the role's
first state when ``en`` is low or the role changes)::

  SM:  LISTEN ──timeout: CS, or a CS──► CS_WAIT ──CSO──► CA_WAIT ──CA, CAO──► SYNC ──4──► STABLE
  SM:  LISTEN, CS_WAIT, CA_WAIT ──IN─────────────────────────────────────────► SYNC
  SC:  INTEGRATE ──IN────────────────────────────────────────────────────────► SYNC ──4──► STABLE
  cycle end, clique: SYNC ──► LISTEN (SM) or INTEGRATE (SC);  STABLE ──sync count low──► SYNC

================ ===============================================================================
state / event    behaviour
================ ===============================================================================
LISTEN (SM)      timer = now + coldstart_timeout (own value per SM [S9]); a released CA restarts
                 it (not silence). Timeout: CS request, CS_WAIT. CS: CS_WAIT, CSO from that CS
                 (the SM answers with CA at the same time as the sender). IN: integrate.
                 While the integration window is open (in LISTEN, CS_WAIT, CA_WAIT) CS and CA are
                 dropped and timeouts are ignored: an IN takes precedence.
CS_WAIT (SM)     the first CS released in the wait (own echo or foreign; permanence order makes
                 it the earliest) sets CSO end = its permanence point + cs_offset. Until a CS is
                 seen the deadline is now + lead + max_tx_delay + cs_offset (own CS not echoed).
                 CSO over: CA request, CA_WAIT. IN: integrate.
CA_WAIT (SM)     the first CA released sets CAO end = its permanence point + ca_offset; CAO over:
                 origin ic 0 at that deadline, SYNC. No CA within listen_timeout: LISTEN. IN:
                 integrate.
INTEGRATE (SC)   IN: integrate. CS and CA are ignored.
integrate        integration window (below); origin from the best IN [S6]; SYNC
SYNC, STABLE     SM sends IN every cycle; selection and correction below; clique detection
FREE             nothing sent, no time control
================ ===============================================================================

Integration (``km_sync_integ``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An IN with count 0 is never a candidate. The first candidate released in an integrating state
(SC INTEGRATE; SM LISTEN, CS_WAIT, CA_WAIT) opens a window of W ns; each candidate released in
it replaces the held one if its key is higher. The window closes on the first cycle whose local
time, taken at the comparison stage (a fixed delay after release), is past the first
candidate's + W; then the node integrates on the held candidate::

  start = perm − expected_pit;  ic = PCF ic
  if now − start >= ic_dur: start += ic_dur, ic += 1      (one compare, one add: the cycle
                                                           wholly passed during the window)

Then SYNC, as before: the IN of a passed dispatch is not sent, and the first judged cycle end is
the third pulse after the origin.

* W = min(INT_WINDOW, ic_dur − precision − 64), registered from the registers. At the bound the
  window spans a whole cycle less the margin, so every master's IN of one cycle is seen once
  and no master's next one is. INT_WINDOW 0 integrates on the first candidate.
* After an async clique restart (INs of another timeline seen) the next window is always the
  bound: a faulty master that leads the good ones by more than INT_WINDOW captures the node
  only once. After a sync clique restart (sources lost) INT_WINDOW applies, so the node rejoins
  on the first cycle back.
* Window and candidate are cleared on reset, disable, role change, integration, a CA start and
  any exit from the integrating states.

Why: the reference document (TTEthernet: Theory, Concepts and Applications, Clock
Synchronization Principles, "Membership – Clock Quality") has a node select the best source as
the PCF with the maximum membership of all PCFs received; sync priority only orders masters of
equal membership. Integration and the per-cycle slot use the same key.

Fault hypothesis: masters and compression masters are fail-silent or timing-faulty with no more
counted membership bits than the good source. A master that claims more bits than the good
one (masking with MEMB_IGNORE counts only configured SMs, but a plausible lie wins), or a
timing-faulty one with equal bits in a two-channel system, cannot be told from one vote and is
listed in ``known_issues.rst``. Clique detection restarts on a minority source unless
``async_threshold`` exceeds its bits: set it above half the configured SMs
(SYNC_CFG.ASYNC_MINORITY flags it).

CS and CA go through the CS/CA request port of the transmit path (dispatch at the first time at
least ``lead`` ahead at which every enabled channel's line is free). All SMs that see the same
CA start cycle 0 at the same CAO deadline; set ``expected_pit = sm_dispatch + max_tx_delay``.

Selection and correction (``km_sync_select``)

* An IN released in SYNC/STABLE that is in schedule (eval) takes its channel's slot if the slot
  is empty or its key is higher (count first, then sync priority): at most one IN per channel
  enters selection [S10].
  Slots clear at every cycle start.
* At the window close, ``ic_start + expected_pit + precision + 64 ns`` (release and pipeline
  latency), the slots with the most membership bits are selected; with ``c = −deviation``:
  one: c; two: ``(c1 + c2) >>> 1``; three: median from three pairwise compares. The result
  overwrites the time base's sync pending term (``corr_vld``, ns × 2^16) [S3], once per cycle.
  Needs ``expected_pit + precision + 64 < ic_dur``.
* Pipeline: popcount in two stages, slot update, then snapshot, max count, selected set and
  compares, pick, mean: one add or compare per stage.

Rate loop (``km_sync_rate``): on each correction c (ns),
``I += (c << 10) >>> pi_ki_shift`` and ``rate_adj = clamp(I + ((c << 10) >>> pi_kp_shift))`` in
2^-24 ns per core cycle, clamped to the 24-bit trim range (the integrator too: no wind-up). The
trim is absolute (INC = 2 ns + rate_adj). A shift of 31 switches its term off; with both off no
trim is sent. A disable or role change clears the integrator and sends a zero trim once if a trim
was sent; a clique restart keeps the trim (the oscillator has not changed).

Gains for an integration cycle of T ns, as fractions of the deadbeat gain (2^25 / T per ns):
``i = 2^(10 − pi_ki_shift) · T / 2^25``, ``p = 2^(10 − pi_kp_shift) · T / 2^25``; the loop with
the per-cycle offset correction has poles at the roots of ``λ² − (1 − i − p)λ − p``, so keep
``i ≤ 1`` and ``p`` well below 1. The reset values (kp 2, ki 4) give p = 0.15, i = 0.04 at 20 µs:
stable, settling in about 30 cycles; ki 0 with the P term off settles in a few. Corrections are
whole ns, so the trim dithers by one integral step, 2^(10 − ki) units.

Clique detection at each cycle end, from the third ic pulse after an origin (the origin's own
pulse and the end of the partly seen cycle integrated into are not judged):

* sync count = bits set (MEMB_IGNORE masked off) in the OR of the memberships of the cycle's in-schedule INs; async count
  = the same over INs released out of schedule (wrong cycle number or outside the window).
* ``async_threshold != 0`` and async count ≥ ``async_threshold``: restart (SM: LISTEN, SC:
  INTEGRATE), ``origin_clear`` (the time base's cycles coast on local time until the next
  origin, ``units/time.rst``). 0 switches the test off.
* sync count < ``sync_threshold``: from SYNC restart as above; from STABLE back to SYNC (one
  cycle below threshold is ridden over).
* SYNC → STABLE after 4 judged cycles in a row with neither clique.

TT staging (``sync_ok``) is high in SYNC and STABLE only. ``time_ns`` is never stepped.

Status: state, membership (OR of the selected INs of the last correction), last correction (ns),
clique events (both kinds, including STABLE → SYNC), integrations (IN integrations and CA starts).
``sync_host_irq_change_o`` pulses, registered, on every state change.

Assertions (``km_sync_proto_chk``): state encoding, one interrupt pulse per state change,
``sync_ok`` from the state, SC states, nothing from FREE, corrections only in SYNC/STABLE, one
per cycle and within ± precision, CS only from LISTEN to CS_WAIT and CA only from CS_WAIT to
CA_WAIT (one-cycle requests), IN requests only from an SM in sync, origin and clear exclusive,
trim range. ``km_sync_tx_chk``: PCF slots stable until taken, no IN slot for a passed dispatch.

Verification
------------

The unit bench (dv/unit/sync_engine, bench and flight builds) checks the frame path and the
protocol: per-cycle selection by membership with value, mean or median, the PI loop, clique
detection, STABLE, SM startup through CS/CA with own and foreign CS [S9].

The top-level test tb_sync_sc (SC, two peer SMs, +100 ppm) exercises integration, selection,
correction and the rate loop at the register reset values: synchronized time within 2.5 ns of
global time after 100 integration cycles. The tests of ``dv/tb/sync_net.mk``
(``verification.rst``) add a faulty master early or late on either channel, a degraded
high-priority master, selection across channels, host corrections, the 40 ns target through
switch queues and compression masters with peers on their own oscillators, an SC joining a
running cluster, a clique and its recovery, and the block as SM in a cold start.

Not built: reaction to CS or CA in SYNC/STABLE (ignored); STABLE behaviour beyond riding over
one cycle below threshold; sub-ns correction resolution; voting across three channels.
