km_time_base
============

Local time, slew-limited corrections, and the integration and communication cycle counters.

::

  rate_adj ─► INC ─┐
  sync corr ─► term (overwritten) ─┐ one term drains per cycle,
  host corr ─► term (replaced) ────┴─► slew <= slew_max ─► step = INC ± slew
                                                                │
   lo {ns[7:0], frac24} += step ─ carry ─► hi ns[63:8] += carry │  lo delayed once: consistent
                                                                ▼
  origin (free: now, ic 0 | SM/SC: sync engine) ─► ic_start, ic_num ─► next = start + ic_dur
                                                    cc_start, cc_num ◄─ at ic_num low bits 0

Time. Each cycle ``time += INC + slew``, INC = 2 ns + rate_adj (2^-24 ns). The add is split in
three: the low 32 bits ({ns[7:0], 24-bit fraction}) add the step and register the carry,
ns[31:8] take it a cycle later and register their own, ns[63:32] a cycle after that; the lower
parts are delayed to match, so the broadcast is always consistent, and reset starts the low part
ahead so time still reads 0, 2, 4 ns from reset. slew_max < 1 ns and INC >= 1.5 ns: time never
steps backward.

Corrections. Two pending terms in sign and exact magnitude (2^-24 ns): the sync term (ns ×
2^16), overwritten by every ``corr_vld`` [S3], drains first; the host term drains when the sync
term is idle. A HOST_CORR write (signed ns, the most negative value included) is added exactly to
what is left of the host term, in two cycles during which the term does not drain (writes
come at least two cycles apart). Each cycle a term gives at most ``slew_max``; a 24-bit
subtract per cycle. ``slew_max`` 0 never drains.

Cycles. ``origin_vld`` sets ``ic_num`` and ``ic_start`` without touching time [S6]. The next
start is ``ic_start + ic_dur`` in two cycles (split 64-bit add), so ``ic_dur`` must exceed a few
ns. At each start ``ic_num`` counts up; where its low ``cc_log2`` bits are zero, ``cc_start`` and
``cc_num = ic_num >> cc_log2`` follow and ``cc_valid`` rises [S7]. An origin on a communication
cycle boundary sets the communication cycle at once; another origin clears ``cc_valid`` unless
it repeats the current one.

Loss of sync (SM, SC). ``origin_clear`` does not stop the cycles: they keep counting on local
time from the last origin (coasting), with ``sync_ok`` low. So a FROZEN commit swaps at its
target's start, acceptance windows and the RC and BE traffic keep running, and only TT staging
stops (``units/sched.rst``). The first origin after that drops ``ic_valid`` and ``cc_valid``
for one core cycle and is taken in the next, with its pulses: every unit restarts on the new
timeline as it does after a clear. ``en`` low clears the cycles in every role.

Roles. KM_ROLE_FREE: ``sync_ok`` = 1 whatever ``en``; with ``en`` the first integration cycle
starts now (ic 0, so ``cc_valid`` at once), origin commands are ignored, and ``en`` low clears
the cycles. SM, SC: origin, clear (coasting, above) and ``sync_ok`` come from the sync engine.

Checks: time strictly increasing and stepping at most 4 ns, cc implies ic, cc pulses on ic
pulses with equal starts, consecutive cycle numbers, one correction term per cycle, host writes
at least two cycles apart. A private smoke bench ran the free role, host and sync corrections,
an SC origin off a cc boundary, origin clear and a rate trim (before the exact host add).
Coasting is run at the top level only: tb_commit_sync_frozen_mid (sync lost mid-cycle after a
commit's point of no return, INs back off a cycle boundary) and the sync-loss tests listed in
``verification.rst``.
