km_stats
========

Per-port counters in two 1r1w RAMs, per-VL counters in one single-port RAM, event FIFOs, the
statistics table-bus target (KM_TBL_STAT) and the diagnostic frame. Addresses are in ``regs.rst``.

::

   all_sta_evt[c] ─► reg ─► deltas ─► sweep ─► km_ram_1r1w (24 × 32 + 2 × 64 per channel) RMW
   all_sta_vlevt[s] ─► km_stats_evq[s] ─► RR ─► issue ─► km_ram_1p (NUM_VL × 9 × 32) RMW
   host_all_tbus ─► decode ─► port | VL | status ─► ack (OR-ed)
   time.ic_pulse ─► km_stats_diag ─► sta_buf_diag (Avalon-ST)

Table-bus word address: bit 15 clear selects VL counter ``16 × vl + k``; set selects port word
``32 × c + k`` (0x8000 + ...) or the status word 0x8100. Any write clears the addressed counter
(or the sticky overflow); a write reads 0. Status bit 8 is READ_CLEAR: while set, a counter
read returns the value and clears the counter in the same read-modify-write. Status requests are acked 3 cycles after the request,
port requests 5, VL requests at most 8.

Per-port counters
-----------------

Every event bit adds to an 8-bit delta in flops, every octet length to a 19-bit one. A sweep
visits one counter per cycle, channel by channel (26 slots each: 24 events, tx and rx octets),
takes its delta (this cycle's event starts the next one) and adds it to the RAM word:

=====  ================================================================================
stage  work
=====  ================================================================================
s0     host op if requested, else the sweep's slot; RAM read; delta taken
s1     RAM data; address compares with the three ops ahead (their writes land after this
       op's read)
s2     base = newest matching op's result, else RAM (0 if never written); 32-bit
       saturating or 64-bit add (carry select); 0 written on a clear
wr     RAM write; the host answer
=====  ================================================================================

A pass takes ``26 × NUM_CH`` cycles plus one per host op: 78 flight, well under the 255 events
a delta holds, so an event on every bit of every channel in every cycle loses nothing
(asserted). A host read is one op: it returns the RAM word plus the delta up to that cycle,
and with READ_CLEAR writes 0, so no event falls between the read and the clear. A read of
``_LO`` latches the high half; ``_HI`` answers the latch. The diagnostic frame's four counters
per channel are copies taken as the sweep writes them (at most one pass, 156 ns, old).

Per-VL counters
---------------

RAM word ``9 × vl + k`` (shift and add). Each source has an 8-entry FIFO holding the RAM
address; a push into a full FIFO sets the sticky overflow (``sta_host_ovf_o``, status bit 0),
never a silent loss. The port alternates a read slot and a write slot:

=====  ==========  ===========================================================
cycle  slot        op n
=====  ==========  ===========================================================
0      write       issue: host request if pending, else round robin over FIFOs
1      read        RAM read
2      write       RAM data registered; op n-1 writes now: compare addresses
3      read        value = forwarded (op n-1) or RAM; +1 saturating, or 0 on clear
4      write       RAM write
=====  ==========  ===========================================================

One read-modify-write every two cycles (250 M/s); the host is served at the next issue slot
[R5]. After reset the write slots zero every word (2 × NUM_VL × 9 cycles: 36.9 µs flight,
2.3 µs bench); events wait in the FIFOs meanwhile and host reads return 0.

Diagnostic frame
----------------

Sent every DIAG_PERIOD integration cycles while CTRL.EN and DIAG_CTRL.EN; a period that ends
while the previous frame is still going out is skipped. Contents are sampled in one cycle.
Destination FF:FF:FF:FF:FF:FF (BE, channel = DIAG_CTRL mask) or CT_MARKER ‖ VL ID (RC, channel =
DIAG_CTRL VL index; the VL ID is snooped from host writes of that VL's word 0 into the shadow bank
and used from the active bank). Source STATION_MAC, Ethertype 0x88B5. Multi-byte fields most
significant byte first; offsets from the start of the payload:

========  ==================================================
bytes     field
========  ==================================================
0         format, 1
1         sync state
2-3       clique events
4-5       integrations
6         NUM_CH
7         0
8-11      membership
12-15     last correction, signed ns
16-23     time, ns
24-27     integration cycle
28+16c    channel c: tx, rx, fcs_err, no_buffer (4 × 32-bit)
========  ==================================================

The payload is 60 bytes bench and 76 flight (at least 46); no FCS (the MAC adds it; an RC frame
gets its SN from the writer). ``sta_host_diag_sent_o`` (DIAG_SENT) pulses once per frame, when the
transmit MACs have reported it sent (done, not aborted) on every channel it goes to: the BE mask,
or the RC VL's transmit mask, as they stood when the frame was built. A frame with a copy
dropped (or the next frame started first) raises nothing. The MACs recognize the frame by its header (source, Ethertype, format
byte), so a host frame built the same way would count too.

Assertions
----------

``km_stats_vl_chk``: reads only in read slots, writes only in write slots, so never two accesses
in one cycle; every RAM write belongs to an op or the zeroing sweep; host answered within 6
cycles. ``km_stats_evq_chk``: no pop from empty, head stable, overflow exactly on push into full.
``km_stats_port_chk``: no delta full when an event arrives, octet deltas below 3/4 of their
range, every host request answered exactly 3 cycles later. ``km_stats_chk``: one ack per statistics request within TBUS_TIMEOUT, equal to the request's
tag, rdata zero without ack,
diagnostic stream stable while stalled, sop on the first beat, the sent pulse after eop.

Known limits: the diagnostic VL ID is snooped only while DIAG_CTRL names that VL, so program
DIAG_CTRL before loading the VL entry; 64-bit octet counters wrap, they do not saturate.
