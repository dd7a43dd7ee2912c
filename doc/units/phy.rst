km_phy_if
=========

PHY interface of one channel: an XGMII, a GMII and an MII adapter, each with its own FIFO per
direction, the transmit rate routing, the receive rate mux, launch hold, the SFD mark and
stopped-clock handling. ``km_phy_if`` holds the PHY-clock resets and clock monitors;
``km_phy_if_tx`` the transmit half (routing, gates, gearboxes, FIFOs, adapters, fill, underrun
and dead-clock events), ``km_phy_if_rx`` the receive half (collectors, FIFOs, gearboxes, rate
mux, SFD and adapter drop events).

::

  clk_core                                        | PHY clocks
                                                  |
  txm words ─┬─ rate 10G ─ gate ─────────── [FIFO 8 x 73] ─► xgmii_tx: hold, idle, underrun ─► XGMII
   + rate    ├─ rate 1G ── gate ─ gearbox ─ [FIFO 8 x 10] ─► byte_tx:  hold, idle, underrun ─► GMII
   tag       └─ rate 100M─ gate ─ gearbox ─ [FIFO 8 x 10] ─► byte_tx (nibbles)              ─► MII
  sch launch Gray[3] ──────────────────────────── km_sync_gray ─► each tx adapter
  gate skip Gray, flush req ───────────── km_sync_gray, km_rst_sync ─► each tx adapter
  gate flush ack ◄─ 2ff ◄─────────────────────────────────── flush level per tx adapter
  underrun event ◄─ 2ff ◄──────────────────────────────── toggle per tx adapter
  dead[6] ◄─ clk_mon ◄─ 2ff ◄─────────────────────── clock toggle per PHY clock
                                                  |
  rxm words ◄─ rx mux ◄──────────── [FIFO 8 x 72] ◄─ xgmii_rx (every word)   ◄─ XGMII
   + rate     (rate,  ◄─ gearbox ◄─ [FIFO 8 x 10] ◄─ gmii_rx: SFD, bytes, END ◄─ GMII
   + sfd       trans- ◄─ gearbox ◄─ [FIFO 8 x 10] ◄─ mii_rx:  SFD, bytes, END ◄─ MII
               ition, hold ─► FIFO read / gearbox)
  phy_rxm_sfd_o ◄─ rx mux ◄─ 2ff ◄────────────────────────── SFD toggle per rx adapter

Every crossing is a ``km_async_fifo``, ``km_sync_gray``, ``km_sync_2ff`` or ``km_rst_sync``.
Each PHY clock gets its reset from a ``km_rst_sync`` on ``rst_async_n``; a transmit adapter's flush
request crosses through one too, so it asserts without a PHY clock.

FIFOs
-----

==========  ===================  ===================================  =======
FIFO        clocks               entry                                depth
==========  ===================  ===================================  =======
XGMII tx    core → xgmii_tx      km_xgmii_t {hold, c, d}              8 words
GMII tx     core → gmii_tx       {hold, ctrl, data}, one lane         8 bytes
MII tx      core → mii_tx        {hold, ctrl, data}, one lane         8 bytes
XGMII rx    xgmii_rx → core      {c, d} as received                   8 words
GMII rx     gmii_rx → core       {kind, data}, START/DATA/ERROR/END   8
MII rx      mii_rx → core        {kind, data}                         8
==========  ===================  ===================================  =======

Receive FIFOs are read every core cycle except while a start word waits its turn at the mux;
it waits only while the read-side fill is below ``RX_WAIT_FILL_MAX`` = 4, so they never fill
(asserted).

``phy_sch_fill_o`` is the write-side fill of the adapter of the current tag, registered: XGMII
words (0-8), GMII/MII (gearbox bytes + FIFO bytes) >> 3 (0-2), saturating at ``FIFO_FILL_W``.

Transmit
--------

Each word goes to the adapter of its ``txm_phy_rate_i`` tag; ``phy_txm_rdy_o`` is that
adapter's room, through its gate (below). The tag changes only between frames (asserted); an
adapter left behind drains its own FIFO.

The GMII/MII gearbox sends every lane of a word as a byte, lane 0 first, one per core cycle;
idle lanes are kept, so the MAC's IFG is exact. Only lane 0 of a held word carries hold.

==================  =========================  ========================
FIFO head           XGMII                      GMII / MII
==================  =========================  ========================
empty, gap          idle word (0x07, c = FF)   tx_en 0
idle lane           as is                      tx_en 0
/S/ 0xFB            as is                      0x55, tx_en 1
data                as is                      data, tx_en 1
/T/ 0xFD            as is                      tx_en 0
/E/ 0xFE            as is                      tx_en 1, tx_er 1
==================  =========================  ========================

MII sends each byte as two nibbles, low first. A slot that takes nothing from the FIFO outside
a frame lasts one MII cycle, so a released frame is not delayed by the nibble phase.

Launch hold: a head entry with hold waits (idle on the line) while the synchronized launch
count equals the adapter's own count; when they differ it goes and the own count steps. At
10G the held word's /S/ is on lane 0 or 4 (the scheduler steps a lane-4 launch earlier); at 1G
and 100M on lane 0. Counts
are 4-bit, one per adapter (index = ``km_rate_e``); at most ``LAUNCH_AHEAD_MAX`` = 2 launches
may be outstanding (asserted).

Underrun: an empty FIFO inside a frame (after /S/, before /T/) sends one /E/ /T/ word
(XGMII: /E/ lane 0, /T/ lane 1) or one TX_ER byte, ends the frame, drops the rest of that frame
up to its /T/ (or up to a new /S/), and flips a toggle that becomes ``phy_sta_evt_o.underrun``.

Receive
-------

XGMII words enter the FIFO unchanged; /S/ is on lane 0 or 4 and km_rx_mac realigns.

GMII/MII: the collector finds the SFD after any number of 0x55 bytes (MII: 0x5 nibbles, SFD =
0x5 then 0xD) and writes START, the bytes (MII: nibble pairs, low first; a dribble nibble is
dropped) and END when rx_dv falls. A frame without SFD, with another preamble value, or with
rx_er before the SFD is dropped. The core gearbox emits:

=========================  ==============================================================
word                       lanes
=========================  ==============================================================
start                      /S/ 0xFB (c), 0x55 x 6, 0xD5; always the first word of a frame
data                       frame bytes from the destination on, lane 0 first
last                       remaining bytes, /T/ 0xFD (c) after the last byte, idle 0x07 (c)
=========================  ==============================================================

A byte received with rx_er (MII: either nibble) is /E/ 0xFE (c) in its lane. If the last byte
fills lane 7, /T/ is on lane 0 of a word of its own.

Rate mux: forwards whole frames, one at a time, from the *open* adapters, each frame with its
own adapter's rate tag (so km_rx_mac stamps it with that adapter's constants):

==========================  ======================================================
open                        when
==========================  ======================================================
adapter of the port rate    always
adapter of the old rate     while ``host_phy_transition_i`` (TRANSITION after a swap)
==========================  ======================================================

The first start word of an open adapter takes the output; its frame goes out whole, to its /T/.
A start word of the other open adapter meanwhile waits at the head of its FIFO (XGMII) or in
its gearbox output (GMII/MII); if it would wait past ``RX_WAIT_FILL_MAX`` it is dropped. Words
outside a taken frame (idles, frames of closed adapters) are dropped; every FIFO keeps draining.
During TRANSITION a new-rate frame is kept if it starts at the pins far enough behind the end of
an old-rate frame; a closer one counts ``adapter_drop``. From the PHY edge sampling the old
frame's end (rx_dv low; XGMII: its /T/ word) to the edge sampling the new frame's first symbol
(XGMII: its /S/ word), XGMII behind MII is kept from 61 ns and dropped under 54 ns; every other
rate pair is kept at any gap of 0 ns or more. By the cycle counts: the mux is free 8 ns after the
first core edge past an old MII frame's END write (80 ns after its edge), a waiting XGMII start
word is dropped 4 ns after the first core edge past its fourth word's write (25.6 ns after the
/S/ word's edge), and either synchronizer may take a cycle more. No test measures these gaps.

SFD pulses of open adapters go out as they come (two in one cycle: one a cycle later, 2 ns on
the stamp). Per adapter the mux counts pulses minus start words; an adapter opens or closes
only while that count is zero and it holds no frame, so every forwarded start word has exactly
one forwarded SFD pulse, in frame order (asserted). A start word dropped after its pulse went
out is replaced, when the output is free, by a start word and an error end (below), so the
MAC's stamp queue stays in step; a start word dropped before its pulse has that pulse
swallowed.

A frame that outlasts twice the longest frame at its rate (rx_dv stuck high) is ended with an
error end, so the mux cannot hang. The error end word is /E/ on lane 0, /T/ on lane 1; km_rx_mac
counts the frame as ``phy_err`` (and ``fcs_err``, ``runt`` as they apply) and ingress drops it.

Stopped PHY clocks
------------------

Each of the six PHY clocks has a ``km_phy_clk_mon``: a flop toggling on every PHY edge, a
``km_sync_2ff`` into clk_core and a counter of core cycles since the last toggle edge. The
clock is *dead* after ``CLK_DEAD_NS`` = 256 ns (128 core cycles) without an edge: 6.4 periods of
the slowest clock (MII, 40 ns), under a 64-byte frame at 1 Gbit/s (672 ns). A dead clock acts
only where it is used, so an absent clock of an unused adapter costs nothing.

Transmit, per adapter, ``km_phy_tx_gate`` between the routing and the FIFO (or gearbox):

==========  ===============================================  =================================
state       words from the MAC                               next
==========  ===============================================  =================================
LIVE        pass                                             DEAD: dead while offered a word
                                                             or holding words
DEAD        accepted and dropped (the frame in progress and  FLUSH: clock back
            later ones); PHY side flushing
FLUSH       rest of a cut frame dropped; a new frame waits   RESUME: PHY side has flushed and
                                                             the FIFO is empty
RESUME      as FLUSH; flush request released                 LIVE: PHY side out of flush
==========  ===============================================  =================================

The flush request crosses through ``km_rst_sync`` (asynchronous assert), so the first PHY edge
after the clock returns already sees it: the adapter sends /E/ /T/ (TX_ER) if a frame was on
the line, pops the FIFO unsent and sends idle. A word the FIFO (or gearbox) had not taken at the
stop stays offered, so valid never drops; it and the gearbox drain into that flush. The gate
resets into FLUSH, so every adapter passes the handshake once after reset. With a stopped clock
the MAC never stalls before eop and the tag can move to another adapter at the next frame.

Launch counts: a held frame dropped by the gate steps the gate's skip count, Gray-coded into
the PHY clock; one flushed by the adapter counts as taken. The adapter releases a held frame while launches minus (taken + skipped) is positive;
the difference is asserted within −4 (a dropped frame's launch still to come) and +2.

Receive: when an open adapter's clock dies, the frame it is forwarding is ended with the
error end (counted ``phy_err`` by km_rx_mac) and the mux is free for the other adapters; a
start word waiting on it is dropped; pulses and start words it still owes are settled (a
missing pulse is sent, a pulse without its start word gets a start word and an error end), and
its late events are swallowed once the clock returns. Words arriving after the return are
dropped up to the next start word.

Drop counters (``phy_sta_evt_o``; several sources in one cycle queue, one event a cycle):

=============  ==================================================================================
event          counted
=============  ==================================================================================
underrun       an empty transmit FIFO inside a frame
phy_dead       per transmit frame a gate loses: cut when its clock stops inside it, or dropped from
               its start word on while the gate is not live. The tail of a frame already in the
               FIFO when the clock stops, behind a closed frame, is not counted
sfd_drop       per GMII/MII frame the collector drops: rx_er, or a value other than preamble or
               SFD, before the SFD; carrier that ends in the preamble. Only while the adapter is
               open
adapter_drop   per start word the rate mux consumes without forwarding: a closed adapter's, or a
               waiting one past ``RX_WAIT_FILL_MAX``
=============  ==================================================================================

SFD mark and latencies
----------------------

The adapter flips its SFD toggle one PHY cycle after the PHY clock edge E that samples the SFD
at the pins (XGMII: the word holding the SFD position, i.e. the /S/ word for /S/ on lane 0, the
next word for /S/ on lane 4; GMII: the 0xD5 byte; MII: the SFD's second nibble). One toggle per
/S/ or START, whatever the SFD position holds, so pulses and frames always pair.
``phy_rxm_sfd_o`` rises at the third clk_core edge after the toggle (two synchronizer flops,
one edge detect register).

=======  ==============  ======================  ===================
rate     toggle after E  E to pulse edge         mean, subtract
=======  ==============  ======================  ===================
10G      6.4 ns          10.4 to 12.4 ns         11.4 ns
1G       8 ns            12 to 14 ns             13.0 ns
100M     40 ns           44 to 46 ns             45.0 ns
=======  ==============  ======================  ===================

Add 2 ns when the first synchronizer flop resolves late. The pulse leads or trails its start
word on ``phy_rxm_*`` by a few cycles.

Transmit, from the clk_core edge that changes the input to the line pins, empty FIFO: a word
leaves after the fourth PHY edge following its FIFO write (XGMII 19.2 to 25.6 ns, GMII 24 to
32 ns, MII 120 to 160 ns); a held frame's /S/ leaves after the third PHY edge following the
launch Gray change (XGMII 12.8 to 19.2 ns, GMII 16 to 24 ns, MII 80 to 120 ns). The spread is
one PHY cycle.
