#!/usr/bin/env python3
"""Writes the synchronization-client commit and cycle-start cases and the statistics load case
in dv/tests/cases (helpers and record format as gen_cases.py, dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import PEER, Case, common_regs, vl_wire_frame  # noqa: E402

GEN = "dv/tests/gen/gen_sync_stats.py"
IC_DUR = 20000
SM_MAC = "020000000021"


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def sc_regs(c, cc_log2):
    """Synchronization client on both channels at 10 Gbit/s behind one peer SM, as tb_sync_sc."""
    common_regs(c, ["10G", "10G"], cc_log2=cc_log2, ic_dur=IC_DUR)
    c.reg("role", 2)
    c.reg("max_tx_delay", 10000)
    c.reg("precision", 40)
    c.reg("sm_dispatch", 1000)
    c.reg("expected_pit", 1000 + 10000)
    c.reg("rx_delay_sfd", 1)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
        c.lines.append(f"switch {ch} {800 + 300 * ch} 50")
    c.opt("sc_cycles", 1)


def tt_tables(c, offsets, windows=()):
    for ch in range(2):
        for vl, off in offsets:
            c.disp(ch, off + 40 * ch, vl)
        for o, cl in windows:
            c.acc(ch, o, cl, 3)
    c.vl(1, 0x0D01, "tt", mask=3)
    c.vl(2, 0x0D02, "tt", mask=3)
    c.vl(3, 0x0D03, "tt", flags="tx,rx", skew=3000)


def gen_commit_cycle_load():
    """A commit armed for a communication cycle; the peer SM then jumps its cycle number by
    1,000,000, the client loses sync and integrates on the far number: the commit ends with the
    late error of the re-check (code 11), the shadow unlocks, and a later commit switches on its
    named cycle [S4]."""
    c = new_case("commit_cycle_load", "Commit armed while an integration loads a far cycle number")
    sc_regs(c, 0)
    jump_at = 200000  # global ns: the SM's INs from then on carry ic + 1,000,000
    c.lines.append(f"peer sm 3 {SM_MAC} 00000001 5 1000 jump=1000000 jump_at={jump_at}")
    c.reg("commit_lead", 100000)
    c.lines.append("# bank 0: the initial tables")
    tt_tables(c, [(1, 5000), (2, 12000)])
    c.lines.append("bank 1")
    tt_tables(c, [(1, 3000), (2, 17000)])
    c.lines.append("bank -")
    # times from enable (about 3 us local): commit 0 arms about 20 cycles ahead, the jump comes
    # at 200 us and is judged at 380 us; commit 1 in the new numbering, 12 cycles ahead
    c.lines.append("commit 80000 1 20 recheck 380000")
    c.lines.append("commit 450000 1 12 ok")
    # TT host frames mid-cycle, none queued across the loss and the new integration
    for vl, off in ((1, 10000), (2, 10600)):
        c.load("tt", vl, 100, IC_DUR, off, 110000)
        c.load("tt", vl, 100, IC_DUR, 420000 + off, 960000)
    c.opt("bp_tx", 10)
    c.opt("sync_after", 30)
    c.opt("max_cycles", 1200000)
    c.write()


def gen_sync_cc_start():
    """Integration on integration cycle 13 with CC_LOG2 = 3: the communication cycle starts at
    integration cycle 16; no TT frame leaves, no window accepts and no commit arms before it;
    TT dispatch starts with the cycle after it, at the scheduled times, and a commit lands on
    its named cycle [S7]."""
    rng = random.Random(52)
    c = new_case("sync_cc_start",
                 "Integration off a communication-cycle boundary (IC 13, CC_LOG2 3)")
    sc_regs(c, 3)
    cc = IC_DUR << 3
    c.lines.append(f"peer sm 3 {SM_MAC} 00000001 5 1000")
    c.opt("enable_at", 250000)  # global ns: the first IN the client sees is cycle 13's
    c.opt("expect_ic", 13)
    c.lines.append("# bank 0: the initial tables")
    tt_tables(c, [(1, 3000), (2, 90000)], [(120000, 130000)])
    c.lines.append("bank 1")
    tt_tables(c, [(1, 20000), (2, 110000)], [(60000, 70000)])
    c.lines.append("bank -")
    # times from enable (local ~250 us): integration ~271 us on IC 13 (start 260 us), first
    # boundary 320 us (cycle 2), dispatch from cycle 3 (480 us)
    c.lines.append("commit 40000 1 5 nocycle")  # 290 us: integrated, no cycle origin yet
    c.lines.append("commit 300000 1 2 ok")      # 550 us in cycle 3, for cycle 5 (800 us)
    end = 900000
    for vl, off in ((1, 1000), (2, 5000)):
        c.load("tt", vl, 100, cc, off, end)
    # VL 3 into the windows: before integration, between integration and the boundary (dropped),
    # then cycles 2-4 (bank 0) and 5-6 (bank 1)
    sn = 0
    for t in (10000, 35000, 195000, 355000, 515000, 615000, 775000):
        f = vl_wire_frame(0x0D03, sn, 90, rng)
        sn = 1 if sn == 255 else sn + 1
        c.net_frame(0, t, f)
        c.net_frame(1, t + 300, f)
    c.opt("bp_tx", 10)
    c.opt("sync_after", 30)
    c.opt("max_cycles", 1400000)
    c.write()


def gen_stats_load(name, num_ch):
    """Minimum frames at 10 Gbit/s both ways on every channel: eight RC VLs in (each later
    channel's copy 300 ns behind), eight RC VLs and BE out; two per-VL counter reads always in
    flight. Every read is answered within the statistics unit's bound and no event is lost: all
    counters equal the model's [R5]. Frames in come from the case file: peers would put
    thousands of frames into the network model's event list at once."""
    rng = random.Random(53)
    c = new_case(name, f"Per-VL counter reads under line-rate minimum frames both ways, "
                 f"{num_ch} channels")
    common_regs(c, ["10G"] * num_ch)
    mask = (1 << num_ch) - 1
    if num_ch == 2:
        for i, cells in enumerate([24, 48, 48, 24, 72, 24]):
            c.reg(f"pool_limit{i}", cells)
    else:
        c.reg("ch_en", mask)
    end = 100000
    gap = 70  # each channel: one 64-byte frame every 70 ns (67.2 ns on the line)
    period = 8 * gap
    # transmit: RC at its BAG, which must not be below the shaper's sweep period (256 ns bench,
    # 4.1 us flight), and BE filling the line
    tx_period, be_gap = (2 * period, 140) if num_ch == 2 else (16 * period, 80)
    for i in range(8):  # VL IDs below 64: the same index in both configurations
        c.vl(0x10 + i, 0x0010 + i, "rc", mask=mask, flags="tx,rx,int", bag=period - 60, jit=200,
             skew=3000, mcfl=1)
        c.vl(0x20 + i, 0x0020 + i, "rc", mask=mask, prio=i % 4, bag=tx_period - 20, jit=100)
        c.load("rc", 0x20 + i, 59, tx_period, 35 * i, end)
    c.lines.append(f"load be {mask} {PEER.replace(':', '')} 60 60 {be_gap} {end}")
    sn = [0] * 8
    for k in range(end // gap):
        i = k % 8
        f = vl_wire_frame(0x0010 + i, sn[i], 59, rng)
        sn[i] = 1 if sn[i] == 255 else sn[i] + 1
        for ch in range(num_ch):
            c.net_frame(ch, 1000 + 300 * ch + k * gap, f)
    c.opt("ctr_poll", 2)
    c.opt("bp_tx", 5)
    c.opt("bp_rx", 5)
    c.opt("max_cycles", 600000)
    c.write()


def main():
    gen_commit_cycle_load()
    gen_sync_cc_start()
    gen_stats_load("stats_load", 2)
    gen_stats_load("stats_load_flight", 3)
    return 0


if __name__ == "__main__":
    sys.exit(main())
