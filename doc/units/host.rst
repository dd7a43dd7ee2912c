km_host_if
==========

Wishbone slave, register file, table-bus master, bank and port-rate control with the bank
commit, interrupts and the Avalon-ST stages. The register map is ``regs.rst``.

::

   clk_wb                      │ clk_core
   WB ─► km_host_wb ─ req FIFO ─┼─► km_host_ctl ─ decode ─┬─► km_host_regs ─► host_all_regs/bank/rate
      ◄─ ack/err ◄─── rsp FIFO ◄┼── rsp stage ◄───────────┤
   irq_o ◄─ 2ff ◄───────────────┼── km_host_irq ◄─ src     └─► km_host_tbus ─► host_all_tbus
                                │                               ▲ image reads
                                │   km_host_commit ─────────────┘ ─► host_all_bank, lock, irq
                                │   Avalon-ST tx/rx: km_host_skid ×6

==================  ===============================================================================
sub-module          role
==================  ===============================================================================
km_host_wb          WB B4 pipelined slave; two ``km_async_fifo`` (8 deep) for requests
                    {we, adr, dat, sel} and responses {err, dat}; STALL = request FIFO full, or
                    the Wishbone reset held (and its first cycle out);
                    registered ACK/ERR/DAT; ``irq_o`` through ``km_sync_2ff``
km_host_ctl         request stage: window decode and range checks, one table-bus request at a time,
                    none before the buffer's VL-table clear after reset is done (no owner answers
                    late into a later request), response register; ERR without a bus cycle for
                    anything refused locally; a shadow VL write waits while ``vlt_old_busy`` is high
                    (below)
km_host_regs        every ``km_regs_t`` field, RO status, port-rate banks, BANK, TIME_HI latch
km_host_tbus        table-bus master: ``vld`` pulse of the one-hot tag, ack equal to that tag or
                    timeout after TBUS_TIMEOUT (16) cycles; the tag rotates after each timeout, so
                    a late answer (the old tag) is ignored
km_host_irq         status set on source rising edges, W1C, enable, registered level
km_host_skid        registered two-entry skid stage, full throughput, readyLatency 0
km_host_commit      bank commit: lock, image walk and CRC, checks, steps, status and interrupts
km_host_commit_seq  commit sequencer: reach tracker, arming and moves, point of no return, swap,
                    TRANSITION, release of the retired bank, active bank
km_host_imgchk      image checks on the word stream: dispatch order and range, acceptance order,
                    window-register occupancy
==================  ===============================================================================

Requests and responses
----------------------

Responses leave in request order. A register access takes two core cycles in the request stage:
the read mux is registered, then the write merges byte selects into that value (one access every
two cycles, 250 M/s, above the Wishbone rate). A window access holds the stage until the owner's
ack or the timeout. When ``wb_cyc_i`` drops, everything in flight is counted as stale and its
responses are drained without ACK, so a new cycle never receives an old answer.

Table bus
---------

Every word the request stage sends has exactly one owner; the range checks refuse the rest
(ERR, no bus cycle). Owners answer in a fixed few cycles, behind at most one lookup or walk read
of their RAM, so in the block no request times out and no answer comes late. Units that copy a
word snoop its write in the request cycle, into the shadow bank as the owner does; neither
refuses a word the range checks passed, and no bank changes between a write's request and its
answer (a BANK write is a later host request; a swap needs the lock, which refuses writes).

=====================  ===========================================  ============================
table, words           owner (answers)                              snooped by
=====================  ===========================================  ============================
VL 8v + 0, 1           km_buf_vltab                                 km_ing_vltab,
                                                                    redundancy, shaper
                                                                    (rc_depth), diagnosis
VL 8v + 2 (BAG)        km_rcs_tbl                                   km_ing_vltab
VL 8v + 3 (jitter)     km_ing_vltab (one, shared)                   –
VL 8v + 4 (SKEW_MAX)   km_red_vltab                                 –
DISP, channel c        km_sch_walk of c                             –
ACC, channel c         km_ing_acc of c                              –
STAT                   km_stats                                     –
SYNC                   km_sync_log (every word; writes ignored)     –
=====================  ===========================================  ============================

Answers the master gives:

* timeout (no ack in TBUS_TIMEOUT cycles after ``vld``): the host gets ERR with zero data; an
  image read gets commit code 9 (the walk stops, COMMIT_ERR). The tag moves on.
* an ack in the last wait cycle is the answer, not a timeout; the tag stays.
* a read with a side effect (a counter read with READ_CLEAR set) that timed out would have
  cleared the counter with its value lost; the statistics unit answers in fixed time, well
  inside TBUS_TIMEOUT, so it does not time out.
* the tag's protection ends after four timeouts (a late answer then ends a later request), and
  a late answer in the cycle of the current one ORs two tags and the current request times out.
  Both need an owner that breaks the bus contract; ``km_host_if_chk`` asserts that none does.

Reset: ``rst_n`` and ``rst_wb_n`` are asserted together. km_top takes both from one reset through
a ``km_rst_sync`` each (asynchronous assert), so both FIFO sides, the Wishbone-side counts,
km_host_ctl, the master and every owner clear in the same instant and no request survives. The
release differs by a few cycles of each clock: the request FIFO is empty (STALL is high in the
Wishbone reset and the cycle after), and pointers count from zero on both sides, so either side
may leave reset first.

Shared VL table: after a BANK write (disabled, unlocked) its lookups still queued or in their
slot may read the retired bank, now the shadow; ``vlt_old_busy`` is high until they have, at most
VLT_LAT cycles. A shadow VL write waits in the request stage while it is high; other requests and
commit reads do not (a locked shadow refuses the write at once).

Bank and rates
--------------

``settle_busy`` (from km_buf_mgr) is high while the buffer settles TT frames across a commit: its
pass after a swap, or its undo pass after a commit that failed or moved its target while armed.
Its settle marks carry a commit epoch, so a new epoch (arming or a target move) waits for it, and
the retired bank is not released before it ends. The buffer raises it in the epoch step's own
cycle (same core clock), so no second step slips in.

``km_host_commit`` keeps the active bank and drives ``host_all_bank``; ``swap`` pulses in the first
cycle of the new active bank. BANK writes (only while CTRL.EN = 0 and unlocked) set it directly.
The port-rate table is two banks of flops in ``km_host_regs``: RATE writes the shadow bank,
``host_all_rate_o`` is the active one, so rates switch with ``active``; ``host_all_rate_next_o`` is
the shadow one while armed, else the active one (the rate of TT frames staged for the commit
target). The table bus always addresses the shadow bank; the owners pick the bank. ``km_host_regs``
still has its own ``bank_o`` (the BANK register alone, checked by its checker); nothing uses it.

Commit
------

::

  COMMIT ─► lock ─► image walk (table bus) ─► CRC, checks ─► arm ─► cc_pulse of target ─► swap
   │         │        one read at a time        │ fail:        │ late:        │
   │         │                                  │ COMMIT_ERR   │ COMMIT_LATE  └─► TRANSITION ns
   │         └──────────────── unlock ◄─────────┴──────────────┘                   │
   │                           unlock, COMMIT_DONE ◄───────────────────────────────┘

======================  ===========================================================================
step                    what happens
======================  ===========================================================================
COMMIT (START = 1)      refused (ERR) while locked; clears DONE, FAILED and the code; locks
locked                  shadow-table writes (windows 1-3), RATE, BANK and COMMIT answer ERR; reads
                        of the shadow are served
image walk              the words of the specification's commit image, in its order (below), one
                        table-bus read at a time, alternating with host requests when both wait
CRC                     ``km_crc32_64``, four byte lanes per word; ``~crc`` compared with
                        COMMIT_CRC after the last word
checks                  dispatch count ≤ NUM_SCHED, offsets strictly rising and below
                        ``IC_DUR << CC_LOG2``; acceptance count ≤ NUM_ACC, open offsets not
                        falling, open < close, at most NUM_WIN windows occupying registers at any
                        open time, also across the cycle boundary; the first failure stops the
                        walk
arm                     waits for ``settle_busy`` low; the target must be at or after the first
                        cycle that starts at or after ``now + COMMIT_LEAD``; no cycle origin or
                        too close is a late error
armed                   ``armed = 1``, ``target_cc``; a COMMIT_CYCLE write or a jump of ``cc_num``
                        (not +1, or cc_valid rising) re-checks the lead against the current
                        COMMIT_CYCLE (a move waits for ``settle_busy`` low); failing it is a late
                        error
point of no return      at ``target start − LEAD − 128 ns`` (from arming if COMMIT_LEAD is below
                        LEAD + 128 ns): FROZEN; COMMIT_CYCLE, IC_DUR and CC_LOG2 writes answer
                        ERR. Go or no-go is taken here: a write taken before it is decided first
                        (code 11 or 13), a move still waiting for ``settle_busy`` is code 11, no
                        ``sync_ok`` is code 14. After it nothing fails but a ``cc_num`` jump
swap                    on ``cc_pulse`` with ``cc_num == target_cc``, with ``sync_ok`` or FROZEN:
                        ``swap`` for one cycle (the next), active and the port rates flip,
                        ``armed = 0``
cycle length            IC_DUR or CC_LOG2 differing from its value at COMMIT, before the point of
                        no return: code 13 (the checks and the target used the old length)
sync lost               no swap without ``sync_ok`` unless FROZEN; the cycles coast on local time
                        (``time.rst``), so a FROZEN target swaps at its local start; a new cycle
                        origin when sync returns is a jump (re-check, code 11 if the lead is lost)
transition              ``transition = 1`` from the swap until ``cc_start + TRANSITION``
done                    TRANSITION over, ``settle_busy`` low (buffer, below) and ``old_busy`` low
                        (schedulers, below): the retired bank (now the shadow) unlocks; DONE and
                        COMMIT_DONE
======================  ===========================================================================

Old-bank use at the end of TRANSITION. The release lets the host rewrite the retired bank, so
it waits for every unit that can still need it; the reports are ORed here (each a register but
the shared VL table's, which also counts the cycle's incoming lookups):

==============  ===============================================================================
unit            holds an old-bank operation after the swap?
==============  ===============================================================================
km_buf_mgr      yes: the settle pass of the rings (``settle_busy``)
km_tt_sched     yes: a TT entry of the old bank still walked, popped or held; it goes at the
                next-bank rate (``held.bank`` not active), which the next arming would change.
                ``old_busy``, ORed over the channels, is high while one is, with no commit
                armed. Once the frame starts, its rate is in its stream meta and launch entry
km_rc_shaper    no: BAG and rc_depth are read from the active bank in each access's read cycle
                and the data registered there; no read after the swap addresses the old bank
km_ing_vltab    yes: a queued or incoming lookup that will read the retired bank
                (``vlt_old_busy``, combinational over the cycle's s0 requests)
km_ingress      no: rule sets and window registers are copies that live on after the release
                without reading the bank; its lookups go through km_ing_vltab
km_redundancy   no: reads both banks' rules per descriptor only while ``transition``
km_sch_walk     no RAM read: cycles after the swap read the active bank; an old entry still
                presented is covered by ``old_busy``
==============  ===============================================================================

Image order (each word CRC'd as four bytes, least significant first):

==========================  ===================================================================
for each channel c          dispatch count (0x800), dispatch words 0 .. 4 × count − 1;
                            acceptance count (0x800), for each entry words 0, 1, 2 and a zero
                            for word 3 (not read)
for each VL v               words 8v + 0 .. 8v + 4
for each channel c          shadow port rate of c, one word (0 10G, 1 1G, 2 100M)
==========================  ===================================================================

The window check mirrors the ingress tracker: a window holds a register from its open offset to
close + retire lag (128 / 512 / 4096 ns for the channel's shadow rate 10G / 1G / 100M, the
ingress values); a new window needs a register free at its open offset (a register whose end is
at or after that offset is busy). After a channel's entries a wrap pass keeps only the registers
that reach the next cycle (end ≥ cycle length), shifts them by the cycle length and re-reads the
entries' open and close words (outside the image and the CRC) until a window opens after all of
them; this catches a late window of one cycle overlapping the first windows of the next.

Arming needs no multiply: a tracker keeps the first cycle that starts at or after
``now + COMMIT_LEAD`` by stepping ``start += IC_DUR << CC_LOG2`` once per two core cycles, and is
restarted from ``cc_num, cc_start`` on every jump. The deadline is a few ns stale (two core
cycles). Time compares are wrap-safe on 40 bits, cycle compares on 32.

Timing of the walk: about 7 core cycles per word with an owner answering in 2 cycles (request,
answer, result register, next request); flight has 5,129 fixed words plus the tables, about
72 µs with empty tables; bench about 5 µs. The JIT words come from the shared VL table, which
answers in a slot no lookup takes: under receive traffic up to 4 × NUM_CH − 1 more cycles each
(flight 11, bench 7), so up to 95 µs flight and about 6 µs bench. COMMIT_LEAD counts from the end of the walk, so the
host writes COMMIT early enough for both.

Built and not built
~~~~~~~~~~~~~~~~~~~

Built: everything above. Not built or not covered:

* Old-bank windows that run past the switch are not checked against the new bank's first
  windows; a window longer than a whole cycle is checked against the next cycle only.
* A cycle length of 0 leaves a commit waiting in the arm step (locked).
* No abort: a commit is ended by a late error, e.g. by writing a near COMMIT_CYCLE while armed
  and before FROZEN.
* A ``cc_num`` jump after the point of no return still re-checks and may fail the commit: the
  new bank's frames staged before it are the scheduler's, and the buffer's undo pass cleans
  their copies (the time base moved, so those dispatches are off anyway).
* A TRANSITION shorter than the network delay plus the longest frame at the slowest rate ends
  the old adapter's receive and the old rule sets early (``units/rx.rst``); it is not checked.

No unit test in the suite covers the commit yet. A private smoke run (both configurations, with
assertions) passed: two good commits with the swap on the named cycle, rates switched and
TRANSITION timed; CRC, dispatch order and range, empty window and nine-window failures (within a
cycle and across its end); late arming; a COMMIT_CYCLE write while armed, both failing and
moving the target; a cycle jump past the target; host counter reads during the walk; locked
writes refused; direct BANK writes. The point of no return was run in tb_commit_move_lead,
tb_commit_recheck_lead and tb_commit_cc_len (writes 1 µs before the target answer ERR, the swap
lands on the target, no assertion fires); those tests still expect the rule before it. A loss
of sync while armed is run in tb_commit_sync_lost, _return, _frozen and _frozen_mid. Not run:
table-bus timeouts during the walk, count words above the table size.

Assertions
----------

Bound checkers ``km_host_*_chk``: one WB answer per accepted request and never ACK with ERR; FIFO
outputs stable while not taken; one table-bus request outstanding, exactly one answer per request
within TBUS_TIMEOUT + 1, no ack outside a request, an ack equal to the request's tag, rdata
zero without ack, ``vld`` one-hot or zero; skid stability on both
sides and depth ≤ 2; STALL high in the Wishbone reset; no table-bus request before the clear
is done; on the BANK register view, swap exactly on a change and only while
disabled; irq level equal to OR(status & enable). ``km_host_if_chk``, at the block's table-bus
ports: every request answered within TBUS_TIMEOUT − 1 cycles of ``vld``, and no second answer. ``km_host_commit_chk``: a commit swap only in the cycle after
the armed target's ``cc_pulse``, a direct swap only unlocked and disabled; from FROZEN on no
COMMIT_CYCLE re-check but a jump's, the target unchanged, no code 13, no failure but 11 or 12,
and the target's ``cc_pulse`` swaps; arming and moves only with ``settle_busy`` low; swap exactly when
active changes, armed and transition only while locked, no COMMIT while locked, shadow rates
stable while locked, one CRC step per image word, the whole image (count from the counts read)
before arming, image-read request held until taken and one in flight; ``transition`` rises only
with a commit swap and falls at ``cc_start + TRANSITION`` (within 16 ns), and the release comes
after it with ``settle_busy`` and ``old_busy`` low. ``km_host_ctl_chk``: no
table write reaches VL, DISP or ACC while locked, commit requests are reads, each answer goes to
one requester; a shadow VL write waits at most VLT_LAT cycles for ``vlt_old_busy``, and only
unlocked.
