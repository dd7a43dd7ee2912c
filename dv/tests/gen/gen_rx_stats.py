#!/usr/bin/env python3
"""Writes the receive-path and statistics cases in dv/tests/cases (scapy frames, FCS from
zlib.crc32); helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import PEER, STATION, Case, be_frame, common_regs, fcs, vl_wire_frame  # noqa: E402

GEN = "dv/tests/gen/gen_rx_stats.py"
BYTE_NS = {"10G": 0.8, "1G": 8.0, "100M": 80.0}


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def next_sn(sn):
    return 1 if sn >= 255 else sn + 1


def sfd_at(t_sfd, rate):
    """Start of frame that puts the SFD (preamble byte 8) at t_sfd."""
    return int(t_sfd - 7 * BYTE_NS[rate])


def gen_rx_rate_tt():
    """Both channels walk all six rate pairs, one commit every three cycles. On ch1 the first
    frame after each boundary is TT at the centre of a +/-1 us window (inside TRANSITION); on
    ch0 it is TT 200 ns before its window closes. Every cycle also has the other TT frame. ch0
    is at 100 Mbit/s from reset and its first frame is TT at the centre of a +/-1 us window."""
    rng = random.Random(71)
    cc = 100000
    c = new_case("rx_rate_tt", "Receive: first TT frame after each rate change and after reset")
    chains = (["100M", "10G", "1G", "100M", "1G", "10G", "100M"],  # every ordered pair once
              ["10G", "100M", "1G", "10G", "1G", "100M", "10G"])
    common_regs(c, [chains[0][0], chains[1][0]], ic_dur=cc)
    c.reg("commit_lead", 60000)
    c.reg("transition", 20000)
    centre, late, half = 10000, 41800, 1000
    vls = (7, 6)  # ch0, ch1

    def tables(step):
        for ch in range(2):
            c.reg(f"rate{ch}", chains[ch][step])
        c.vl(6, 0x0906, "tt", mask=3, flags="rx")
        c.vl(7, 0x0907, "tt", mask=3, flags="rx")
        for ch, vl in enumerate(vls):
            c.acc(ch, centre - half, centre + half, vl)
            c.acc(ch, 40000, late + 200, vl)

    c.lines.append("# bank 0: the initial tables")
    tables(0)
    for b in range(1, len(chains[0])):
        c.lines.append(f"bank {b}")
        tables(b)
    c.lines.append("bank -")
    c.opt("partner_rate", 1)
    step = 3
    for b in range(1, len(chains[0])):
        c.lines.append(f"commit {(b * step - 2) * cc + 30000} {b} {b * step} ok")
    cycles = len(chains[0]) * step
    sn = {6: 0, 7: 0}
    for k in range(cycles):
        for ch, vl in enumerate(vls):
            rate = chains[ch][min(k // step, len(chains[ch]) - 1)]
            times = (late,) if ch == 0 and k % step == 0 and k else (centre, late)
            for t in times:
                f = vl_wire_frame(0x0900 + vl, sn[vl], rng.randrange(46, 120), rng)
                c.net_frame(ch, k * cc + sfd_at(t, rate), f)
                sn[vl] = next_sn(sn[vl])
            # BE after the windows, so the cycle does not end on a TT frame
            c.net_frame(ch, k * cc + 60000, fcs(be_frame(STATION, PEER, rng.randrange(60, 300), rng)))
    c.opt("max_cycles", (cycles * cc + 300000) // 2)
    c.opt("drain", 50000)
    c.write()


def gen_rx_frag(name, rates):
    """Fragments of 1 to 5 bytes after the SFD and runts with good and bad FCS, to the station,
    to a foreign address and to a VL, each followed by a good frame, on both channels."""
    rng = random.Random(72 + len(name))
    c = new_case(name, f"Receive: fragments and runts at {rates[0]} and {rates[1]}")
    common_regs(c, rates, ic_dur=200000)
    c.vl(2, 0x0D02, "rc", flags="tx,rx", bag=1000, jit=1000)
    c.opt("bp_rx", 20)
    station = bytes.fromhex(STATION.replace(":", ""))
    foreign = "02:00:00:00:00:77"
    for ch, rate in enumerate(rates):
        t = 5000 + 700 * ch
        frames = []
        for n in (1, 2, 3, 4, 5):
            frames.append((station + bytes(rng.randrange(256) for _ in range(8)))[:n])
        for dst in (STATION, foreign):
            good = fcs(be_frame(dst, PEER, 40, rng))           # 44 bytes
            bad = bytearray(fcs(be_frame(dst, PEER, 59, rng)))  # 63 bytes
            bad[-1] ^= 0x40
            frames += [good, bytes(bad)]
        runt_vl = bytearray(vl_wire_frame(0x0D02, 0, 46, rng))[:40]
        frames.append(fcs(bytes(runt_vl)))                       # 44-byte VL frame, FCS good
        bad = bytearray(fcs(bytes(runt_vl)))
        bad[-1] ^= 0x40
        frames.append(bytes(bad))                                # same, FCS bad
        sn = 1
        for f in frames:
            c.net_frame(ch, t, f)
            t += int((len(f) + 20) * BYTE_NS[rate]) + 3000
            c.net_frame(ch, t, vl_wire_frame(0x0D02, sn, 60, rng) if sn % 2 else
                        fcs(be_frame(STATION, PEER, 100, rng)))
            sn = next_sn(sn)
            t += int(200 * BYTE_NS[rate]) + 3000
    c.write()


def main():
    gen_rx_rate_tt()
    gen_rx_frag("rx_frag", ["10G", "1G"])
    gen_rx_frag("rx_frag_mii", ["100M", "100M"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
