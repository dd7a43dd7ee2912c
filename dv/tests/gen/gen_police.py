#!/usr/bin/env python3
"""Writes the receive policing and window-register cases in dv/tests/cases with scapy (FCS from
zlib.crc32); helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import ECHO, Case, common_regs, vl_wire_frame  # noqa: E402

GEN = "dv/tests/gen/gen_police.py"
CC = 20000
CH1_SKEW = 300          # ch1 copy after ch0's
WIN_LAG = 128           # retire lag at 10G
WIRE_MIN_NS = 67.2      # 64-byte frame + preamble + IFG at 10 Gbit/s
SFD_NS = 8              # SFD after the frame is due at the PHY (7 bytes and lane alignment)


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def next_sn(sn):
    return 1 if sn >= 255 else sn + 1


def commit_regs(c, pools):
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    # both channels reserve a maximum frame (24 cells) at once: room for that in the RX pools
    for i, cells in enumerate(pools):
        c.reg(f"pool_limit{i}", cells)


def gen_rx_bag_commit():
    """A commit changes RC VL 5's BAG from 128 us to 1 us (JITTER_TOL 0.5 us): the last old-rate
    frame 1 us before the boundary, then one every 1 us on both channels; policing must take the
    new BAG at once. VL 6 goes from 1 us to 64 us and keeps its old rate through TRANSITION."""
    rng = random.Random(41)
    c = new_case("rx_bag_commit", "Receive: BAG 128 us -> 1 us at a commit, sender at the new rate")
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    commit_regs(c, [16, 16, 40, 48, 96, 24])
    c.opt("rx_no_drop", 1)
    c.vl(5, 0x0E05, "rc", flags="tx,rx,int", bag=128000, jit=500, mcfl=1, skew=3000)
    c.vl(6, 0x0E06, "rc", flags="tx,rx,int", bag=1000, jit=500, mcfl=1, skew=3000)
    c.lines.append("bank 1")
    c.vl(5, 0x0E05, "rc", flags="tx,rx,int", bag=1000, jit=500, mcfl=1, skew=3000)
    c.vl(6, 0x0E06, "rc", flags="tx,rx,int", bag=64000, jit=500, mcfl=1, skew=3000)
    c.lines.append("bank -")
    target = 14
    boundary = target * CC
    c.lines.append(f"commit {(target - 2) * CC + 9000} 1 {target} ok")
    end = boundary + 200000
    c.opt("max_cycles", (end + 400000) // 2)
    c.lines.append(f"load be 1 {ECHO.replace(':', '')} 64 600 3000 {end}")
    sn = {5: 0, 6: 0}

    def send(vl_id, idx, t):
        f = vl_wire_frame(vl_id, sn[idx], rng.randrange(60, 200), rng)
        sn[idx] = next_sn(sn[idx])
        c.net_frame(0, t, f)
        c.net_frame(1, t + CH1_SKEW, f)

    # VL 5: three frames at 128 us, the last 1 us before the boundary, then every 1 us
    for k in (2, 1, 0):
        send(0x0E05, 5, boundary - 1000 - k * 128000)
    for i in range(1, 131):
        send(0x0E05, 5, boundary + i * 1000)
    # VL 6: every 1 us up to 5 us into TRANSITION, then at its new BAG of 64 us
    for t in range(boundary - 40000 + 500, boundary + 5001, 1000):
        send(0x0E06, 6, t)
    for t in range(boundary + 5500 + 64000, end, 64000):
        send(0x0E06, 6, t)
    c.write()


# window-register case: VLs 1..12 TT; group A: 12 back-to-back minimum frames with +-135 ns
# windows; group B: 8 windows open at once, each taking one of 8 back-to-back frames (last first)
WIN_A_OFF = {0: 3000, 1: 4000}
WIN_B_OFF = {0: 12000, 1: 13000}
WIN_HALF = 135
WIN_B_LEN = 700
WIN_B_STEP = 10


def win_layout(c, layout, ninth=None):
    """Acceptance tables of one bank on both channels; ninth = open offset of a 9th group-B
    window on ch1 (VL 9), after the 8 of group B."""
    a_off = WIN_A_OFF[layout]
    b_off = WIN_B_OFF[layout]
    for ch in range(2):
        for k in range(12):
            centre = a_off + SFD_NS + round(k * WIRE_MIN_NS)
            c.acc(ch, centre - WIN_HALF, centre + WIN_HALF, k + 1)
        for k in range(8):
            c.acc(ch, b_off + WIN_B_STEP * k, b_off + WIN_B_STEP * k + WIN_B_LEN, k + 1)
        if ch == 1 and ninth is not None:
            c.acc(ch, b_off + ninth, b_off + ninth + 100, 9)


def win_vls(c):
    for k in range(12):
        # deliver-all: both channels' copies arrive together, neither is first
        c.vl(k + 1, 0x0F01 + k, "tt", flags="tx,rx,da", skew=3000)


def gen_rx_win8():
    """[R8] Back-to-back minimum TT frames at 10G into +-135 ns windows (6 registers busy by the
    commit rule), and 8 windows open at once each taking one of 8 back-to-back frames: every frame
    accepted, before and after a commit to such tables. A 9th window open beside the 8 is refused
    by the commit check (code 8 at its channel and entry), also when it opens at the first
    window's close + retire lag; one ns later it is accepted."""
    rng = random.Random(42)
    c = new_case("rx_win8", "Receive: 8 open acceptance windows; commit check refuses a 9th")
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    commit_regs(c, [8, 8, 8, 120, 48, 48])
    c.opt("rx_no_drop", 1)
    win_vls(c)
    win_layout(c, 0)
    # 9th window on ch1: index 20 there (12 of group A, 8 of group B before it)
    lag_edge = WIN_B_LEN + WIN_LAG  # end of the first group-B window's register
    banks = {1: (1, None), 2: (1, 8 * WIN_B_STEP), 3: (1, lag_edge + 1), 4: (1, lag_edge)}
    for b, (layout, ninth) in banks.items():
        c.lines.append(f"bank {b}")
        win_vls(c)
        win_layout(c, layout, ninth)
    c.lines.append("bank -")
    # commits every 4 cycles: ok, refused, ok at the lag edge + 1, refused at the lag edge
    plan = [(4, 1, "ok"), (8, 2, "win1:20"), (12, 3, "ok"), (16, 4, "win1:20")]
    active = {}
    for cyc, b, kind in plan:
        c.lines.append(f"commit {cyc * CC + 9000} {b} {cyc + 2} {kind}")
        if kind == "ok":
            active[cyc + 2] = banks[b][0]
    cycles = 22
    c.opt("max_cycles", (cycles * CC + 400000) // 2)
    layout = 0
    sn = [0] * 13
    for x in range(cycles):
        layout = active.get(x, layout)
        base = x * CC
        # group B in reverse: the first frame needs the last window loaded, so all 8 registers
        # hold a window when it arrives
        groups = ((WIN_A_OFF[layout], list(range(12))),
                  (WIN_B_OFF[layout] + 100, list(range(7, -1, -1))))
        for group_off, order in groups:
            for pos, k in enumerate(order):
                f = vl_wire_frame(0x0F01 + k, sn[k + 1], rng.randrange(14, 46), rng)  # 64 bytes
                sn[k + 1] = next_sn(sn[k + 1])
                for ch in range(2):  # due 1 ns apart: the PHY sends them back to back, in order
                    c.net_frame(ch, base + group_off + pos, f)
    c.write()


def main():
    gen_rx_bag_commit()
    gen_rx_win8()
    return 0


if __name__ == "__main__":
    sys.exit(main())
