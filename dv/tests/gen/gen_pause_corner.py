#!/usr/bin/env python3
"""Writes the PAUSE reaction corner cases: back-to-back BE frames of 1 to 16 bytes met by a swept
PAUSE, a port-rate commit with an old-rate TT frame across the boundary, BE behind it and a PAUSE
ending after the swap, and a return to the old rate one cycle after such a swap (scapy)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import PEER, STATION, pause_frame, vl_host_frame  # noqa: E402
from pause_case import (BOUND_NS, BYTE_NS, IDLE_NS, PAUSE_BYTES, pause_case,  # noqa: E402
                        pause_checks, pause_ports, pause_setup)
from scapy.all import Ether, Raw  # noqa: E402

GEN = "dv/tests/gen/gen_pause_corner.py"
PADDED_WIRE = 8 + 60 + 4 + 12  # a padded frame on the line: preamble, 60 bytes, FCS, IFG


def short_frame(n, index, rng):
    """First n bytes (1 to 16) of a BE frame whose destination carries its index, so frames of one
    length differ from 3 bytes on."""
    dst = f"02:{index >> 8 & 0xFF:02x}:{index & 0xFF:02x}:00:00:10"
    full = bytes(Ether(dst=dst, src=STATION, type=0x88B5) / Raw(bytes(rng.randrange(256)
                                                                       for _ in range(8))))
    return full[:n]


# rate: frames per burst, PAUSE quanta (the hold outlasts the bound), end swept over two frame
# periods from the fourth frame's predicted start less the bound, in steps of ns
SHORT = {"10G": (10, 16, 2), "1G": (10, 3, 16)}


def gen_pause_short(rate):
    rng = random.Random(f"pause_short_{rate}")
    frames, quanta, step = SHORT[rate]
    c = pause_case(f"pause_short_{rate.lower()}", f"PAUSE at {rate} swept across back-to-back "
                   "BE frames of 1 to 16 bytes: last BE start after its end, release after the "
                   "hold", GEN)
    pause_setup(c, rate)
    byte = BYTE_NS[rate]
    period = PADDED_WIRE * byte  # every frame of the burst takes one padded frame of line
    fourth = IDLE_NS[rate] + 3 * period
    offsets = [fourth - BOUND_NS[rate] + d for d in range(0, round(2 * period), step)]
    trial = round(frames * period + quanta * 64 * byte + 2 * BOUND_NS[rate] + 40 * byte)
    lengths = list(range(1, 17))
    t, index = 2000, 0
    for k, off in enumerate(offsets):
        ch = k % 2  # the channels take turns, half a trial apart
        rng.shuffle(lengths)  # ten of the 16 lengths a burst, one- and two-beat frames mixed
        for i in range(frames):
            c.host_frame("be", 1 << ch, t + i, short_frame(lengths[i], index, rng))
            index += 1
        c.net_frame(ch, t + round(off - PAUSE_BYTES * byte), pause_frame(quanta))
        t += trial // 2
    for ch in range(2):  # a frame after the last hold
        c.host_frame("be", 1 << ch, t + trial, short_frame(16, index + ch, rng))
    c.opt("max_cycles", (t + 3 * trial + 100000) // 2)
    c.write()


def be_frame(rng):
    return bytes(Ether(dst=PEER, src=STATION, type=0x88B5)
                 / Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(46, 200)))))


# (old rate, new rate): cycle (ns); TT host frame length in cycles of the old bank and of the new
# one; old-bank dispatch before the boundary; new-bank dispatch (after the old frame's tail, inside
# every hold, and late enough that the first BE frame behind the old one fits before it); PAUSE
# quanta at the new rate (the hold outlasts the old frame's tail); PAUSE end after the boundary:
# first, last, step (ns); whether the run must show its case (opt pause_rate_case). A PAUSE at the
# new rate takes 57.6 / 576 / 5,760 ns on the line, so its first end is that far after the swap.
# The old frame (the writer adds SN and FCS) of 205 bytes at 1G ends 1.2 us after the boundary,
# of 65 bytes at 100M 4.8 us after it, of 1,205 bytes at 10G 0.87 us and at 1G 7.7 us after it.
# 10G to 100M has no such case: a 100M PAUSE ends 5.8 us after the swap at the earliest, and the BE
# frame behind the old 10G frame starts within about 1 us of it.
RATE = {
    ("1G", "10G"): (10000, (200, 200), 600, 2500, 60, (60, 1800, 60), False),
    ("100M", "10G"): (20000, (60, 60), 2000, 6000, 200, (60, 5460, 300), False),
    ("10G", "1G"): (10000, (1200, 60), 100, 3500, 10, (600, 1400, 40), True),
    ("1G", "100M"): (40000, (1200, 60), 2000, 30000, 7, (5800, 9000, 100), True),
    ("100M", "1G"): (20000, (60, 60), 2000, 8000, 20, (2400, 5400, 50), True),
}
COMMIT_AT = 5000  # COMMIT written this far into a cycle, after the previous commit's DONE


def rate_tables(c, rate, cc, offset):
    """One TT VL on both channels at the bank's rate; ch1 40 ns after ch0."""
    for ch in range(2):
        c.reg(f"rate{ch}", rate)
        c.disp(ch, offset + 40 * ch, 1)
    c.vl(1, 0x0D01, "tt", mask=3, flags="tx")


def case_name(old, new):
    """pause_rate_<old> for a commit to 10G, else pause_rate_<old>_<new>"""
    pair = old if new == "10G" else f"{old}_{new}"
    return f"pause_rate_{pair.lower()}"


def gen_pause_rate(old, new):
    """Commits alternate the port rate between old and new every two cycles. At each swap to new
    the old bank's TT frame, dispatched before the boundary, is still on the line; BE frames
    written behind it wait out the armed boundary; a PAUSE at the new rate ends delta after the
    swap, delta swept across the old frame's tail (ch1 half a step later)."""
    rng = random.Random(f"pause_rate_{old}" if new == "10G" else f"pause_rate_{old}_{new}")
    cc, tt_len, before, new_off, quanta, (first, last, step), reach = RATE[old, new]
    c = pause_case(case_name(old, new), f"Commit {old} to {new} with a {old} TT frame across "
                   "the boundary, BE behind it and a PAUSE ending after the swap", GEN)
    pause_ports(c, old, ic_dur=cc)
    c.reg("commit_lead", 6000)
    c.reg("transition", 1000)
    c.lines.append("# bank 0: the initial tables")
    rate_tables(c, old, cc, cc - before)  # its frame crosses the next boundary
    c.lines.append("bank 1")
    rate_tables(c, new, cc, new_off)
    c.lines.append("bank -")
    pause_checks(c, new)
    if reach:
        c.opt("pause_rate_case", 1)
    deltas = list(range(first, last + 1, step))
    n_cycles = 4 * len(deltas) + 6
    byte = BYTE_NS[new]
    for k, delta in enumerate(deltas):
        up = 4 + 4 * k  # target cycle of the swap to new; back to old two cycles on
        c.lines.append(f"commit {(up - 2) * cc + COMMIT_AT} 1 {up} ok")
        c.lines.append(f"commit {up * cc + COMMIT_AT} 0 {up + 2} ok")
        swap = up * cc
        for ch in range(2):
            # behind the old frame (on the line since swap - before), so held by the armed
            # boundary until the swap
            for i in range(3):
                c.host_frame("be", 1 << ch, swap - before // 2 + 10 * ch + i, be_frame(rng))
            end = swap + delta + step // 2 * ch
            c.net_frame(ch, round(end - PAUSE_BYTES * byte), pause_frame(quanta), f"rate={new}")
            # written inside the hold, so one frame waits for its end whatever delta is
            c.host_frame("be", 1 << ch, end + round(quanta * 64 * byte) // 2, be_frame(rng))

    def new_bank(cycle):
        return cycle >= 4 and (cycle - 4) % 4 < 2 and (cycle - 4) // 4 < len(deltas)

    # one TT frame a cycle, for the next cycle's dispatch (its bank's length), written after the
    # old bank's staging (LEAD 2 us) and before the next cycle's staging of either bank
    for x in range(1, n_cycles - 1):
        length = tt_len[new_bank(x + 1)]
        c.host_frame("tt", 1, x * cc + cc - before - 1000, vl_host_frame(0x0D01, length, rng))
    c.opt("max_cycles", (n_cycles * cc + 400000) // 2)
    c.opt("pin_ifg", len(c.host) // 2)
    c.write()


# The return case: 100M to 10G at B1, back to 100M at B2 one cycle later. The old bank's 100M TT
# frame, RESERVE 1 us before B1, ends on the MII pins before B2, its host length swept so that
# the end moves in 80 ns steps; a 10G BE frame waits from B1 + 5 us for the MAC to let go of the
# old frame, so it is decided behind that frame's /T/ word, and sent before B2 when it fits there
# (the scheduler projects the old frame's line with its 100M IFG, units/sched.rst); a 100M BE
# frame written just before B2, too long for the 10G line before it, is held by the armed
# boundary and decided at B2.
BACK_CC = 40000
BACK_BEFORE = 1000               # old-bank dispatch before B1
BACK_END = range(-1960, -599, 80)  # old frame's end at the MII pins after B2, ns (whole bytes)


def back_len(end):
    """Host length of a TT frame (SN and FCS added by the writer) that, dispatched BACK_BEFORE
    before B1, ends on the MII pins end ns after B2: preamble, frame and SN + FCS at 80 ns a byte."""
    return (BACK_CC + BACK_BEFORE + end) // BYTE_NS["100M"] - 8 - 5


def short_be(rng, n):
    return bytes(Ether(dst=PEER, src=STATION, type=0x88B5)
                 / Raw(bytes(rng.randrange(256) for _ in range(n - 14))))


def gen_pause_back():
    rng = random.Random("pause_rate_back")
    cc = BACK_CC
    c = pause_case("pause_rate_back", "Commit 100M to 10G and back one cycle later, with the old "
                   "100M TT frame ending on the MII pins near the return and BE at both rates", GEN)
    pause_ports(c, "100M", ic_dur=cc)
    c.reg("commit_lead", 6000)
    c.reg("transition", 1000)
    c.lines.append("# bank 0: the initial tables")
    for ch in range(2):
        c.reg(f"rate{ch}", "100M")
        c.disp(ch, cc - BACK_BEFORE + 40 * ch, 1)
    c.vl(1, 0x0D01, "tt", mask=3, flags="tx")
    c.lines.append("bank 1")  # 10G, no TT: the old frame holds the MAC for most of the cycle
    for ch in range(2):
        c.reg(f"rate{ch}", "10G")
    c.vl(1, 0x0D01, "tt", mask=3, flags="tx")
    c.lines.append("bank -")
    trials = list(BACK_END)
    n_cycles = 4 * len(trials) + 6
    ups = [4 + 4 * k for k in range(len(trials))]  # B1 at up, B2 at up + 1
    tt_len = {up - 1: back_len(end) for up, end in zip(ups, trials)}
    for up in ups:
        c.lines.append(f"commit {(up - 2) * cc + 5000} 1 {up} ok")
        c.lines.append(f"commit {up * cc + 10000} 0 {up + 1} ok")
        for ch in range(2):
            c.host_frame("be", 1 << ch, up * cc + 5000 + 10 * ch, short_be(rng, 60))
            c.host_frame("be", 1 << ch, (up + 1) * cc - 300 + 10 * ch, short_be(rng, 400))
    # one TT frame for each bank-0 dispatch, written after the staging before it (LEAD 2 us); the
    # one after B2 once the swap's settle is over
    for y in range(1, n_cycles - 1):
        if y in ups:
            continue
        t = (y - 1) * cc + cc - BACK_BEFORE - 1000 if y - 1 not in ups else y * cc + 5000
        c.host_frame("tt", 1, t, vl_host_frame(0x0D01, tt_len.get(y, 100), rng))
    c.opt("rate_back", 4)
    c.opt("max_cycles", (n_cycles * cc + 400000) // 2)
    c.opt("pin_ifg", len(c.host) // 2)
    c.write()


if __name__ == "__main__":
    for r in SHORT:
        gen_pause_short(r)
    for pair in RATE:
        gen_pause_rate(*pair)
    gen_pause_back()
