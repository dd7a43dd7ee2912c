#!/usr/bin/env python3
"""Writes the dead-PHY-clock and receive rate-change cases in dv/tests/cases (scapy frames, FCS
from zlib.crc32); helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import PEER, STATION, Case, be_frame, common_regs, fcs, vl_wire_frame  # noqa: E402
from gen_tx_cases import tx_pools  # noqa: E402

GEN = "dv/tests/gen/gen_phy_dead.py"
CC = 100000  # communication cycle, ns
PEER_HEX = PEER.replace(":", "")
RX_VL = {0: 0x0816, 1: 0x0815}  # one RC VL per receiving channel: no redundancy between them


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def next_sn(sn):
    return 1 if sn >= 255 else sn + 1


def tt_tables(c, rates, acc=()):
    """Both channels dispatch VL 1 and 2; 'acc' lists (ch, open, close, vl) windows."""
    for ch, r in enumerate(rates):
        c.reg(f"rate{ch}", r)
    for ch in range(2):
        c.disp(ch, 40 * ch, 1)
        c.disp(ch, CC // 2 + 40 * ch, 2)
    for ch, lo, hi, vl in acc:
        c.acc(ch, lo, hi, vl)
    c.vl(1, 0x0801, "tt", mask=3)
    c.vl(2, 0x0802, "tt", mask=3)
    c.vl(6, 0x0806, "tt", mask=3, flags="tx,rx")
    c.vl(20, 0x0814, "rc", mask=3, bag=50000, jit=5000)
    c.vl(21, 0x0815, "rc", mask=3, flags="rx", bag=100, jit=100)  # received on ch1
    c.vl(22, 0x0816, "rc", mask=3, flags="rx", bag=100, jit=100)  # received on ch0
    c.vl(23, 0x0817, "rc", mask=3, flags="rx", bag=100, jit=100)  # from a peer behind the switch


def banks(c, rate_sets, acc=()):
    c.lines.append("# bank 0: the initial tables")
    tt_tables(c, rate_sets[0], acc)
    for b, rates in enumerate(rate_sets[1:], start=1):
        c.lines.append(f"bank {b}")
        tt_tables(c, rates, acc)
    c.lines.append("bank -")


def gen_phy_dead_tx():
    """ch1 on MII sends TT, RC and BE; its transmit clock stops inside a TT frame; a commit moves
    ch1 to GMII; the clock returns while GMII is active; a second commit moves ch1 back to MII,
    where the clock stops once more and returns with no commit."""
    c = new_case("phy_dead_tx", "Transmit: MII clock stops mid-frame, commit to GMII and back")
    common_regs(c, ["10G", "100M"], ic_dur=CC)
    tx_pools(c, be_cells=120)
    c.reg("commit_lead", 60000)  # LEAD, prefetch and a 400-byte frame at 100 Mbit/s
    c.reg("transition", 10000)
    banks(c, [["10G", "100M"], ["10G", "1G"]])
    # ch1's VL 2 frame of cycle 2 leaves at 250040 and lasts 17 us at 100 Mbit/s
    c.opt("clk_stop", f"1 mii tx {2 * CC + CC // 2 + 40 + 8000} {4 * CC + CC // 2}")
    c.lines.append(f"commit {2 * CC + 80000} 1 4 ok")  # after the stop; ch1 to 1G at 400 us
    c.lines.append(f"commit {5 * CC + 20000} 0 7 ok")  # clock back at 450 us; ch1 to 100M
    # again inside the VL 2 frame of cycle 7, now without a commit: MII resumes on its return
    c.opt("clk_stop", f"1 mii tx {7 * CC + CC // 2 + 40 + 8000} {7 * CC + 90000}")
    end = 9 * CC
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)
    c.opt("max_cycles", (end + 600000) // 2)
    c.load("tt", 1, 100, CC, 1000, end)
    c.load("tt", 2, 200, CC, 3000, end)
    c.load("rc", 20, 200, 50000, 500, end)
    c.lines.append(f"load be 2 {PEER_HEX} 64 400 60000 {end}")
    c.lines.append(f"load be 3 {PEER_HEX} 64 400 100000 {end}")
    c.lines.append(f"load be 1 {PEER_HEX} 64 1514 5000 {end}")
    c.write()


def be_wire(rng, length):
    """BE frame to the station as on the wire (FCS included)."""
    return fcs(be_frame(STATION, PEER, length, rng))


def gen_phy_dead_rx():
    """A commit moves ch1 from GMII to XGMII at 400 us; ch1's GMII receive clock stops 14 us
    before that, inside a 1500-byte frame; XGMII frames follow the boundary closely (well
    inside twice a maximum frame at 1G, the mux's stuck-frame limit). The clock returns and a
    second commit moves ch1 back to GMII."""
    rng = random.Random(52)
    c = new_case("phy_dead_rx", "Receive: GMII clock stops mid-frame, commit to XGMII and back")
    common_regs(c, ["10G", "1G"], ic_dur=CC)
    c.reg("commit_lead", 60000)
    c.reg("transition", 10000)
    banks(c, [["10G", "1G"], ["10G", "10G"]])
    b = 4 * CC
    cut_at = b - 20000
    c.opt("clk_stop", f"1 gmii rx {cut_at + 6000} {5 * CC}")
    c.lines.append(f"commit {b - 80000} 1 4 ok")  # ch1 to 10G at the boundary
    c.lines.append(f"commit {5 * CC + 20000} 0 7 ok")  # ch1 back to 1G at 700 us
    end = 9 * CC
    c.opt("max_cycles", (end + 600000) // 2)
    c.opt("drain", 50000)
    c.load("tt", 1, 100, CC, 1000, end)
    sn = {0: 0, 1: 0}
    # (channel, from, to, gap, longest): 1G before the stop, 10G from just after the boundary,
    # 1G after the second; ch0 throughout
    for ch, lo, hi, gap, max_len in ((1, 5000, cut_at - 4000, 16000, 1000),
                                     (1, b + 500, b + 10000, 2000, 1500),
                                     (1, b + 10000, 7 * CC - 2000, 8000, 1500),
                                     (1, 7 * CC + 2000, end - 10000, 16000, 1000),
                                     (0, 5000, end - 10000, 20000, 1500)):
        t = lo
        k = 0
        while t < hi:
            if k % 2:
                f = vl_wire_frame(RX_VL[ch], sn[ch], rng.randrange(46, max_len - 14), rng)
                sn[ch] = next_sn(sn[ch])
            else:
                f = be_wire(rng, rng.randrange(60, max_len - 4))
            c.net_frame(ch, t, f)
            t += gap
            k += 1
    c.net_frame(1, cut_at, be_wire(rng, 1496))  # 12 us at 1 Gbit/s; the clock stops 6 us in
    c.write()


def gen_rx_rate_cable(name, link):
    """ch1 and its partner change from 10G to 1G at the 400 us boundary over 'link' ns of cable;
    the partner sends a 64-byte RC frame ending 2.4 ns before the boundary, a TT frame (windows
    in both banks) before it and frames on both sides; a peer behind the switch sends RC every
    13 us; one 10G frame after TRANSITION (not received) and, with cable, one inside it."""
    rng = random.Random(53 + link)
    c = new_case(name, f"Receive rate change 10G to 1G with partner over {link} ns of cable")
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.reg("commit_lead", 60000)
    c.reg("transition", 20000)  # above the cable delay and a maximum frame at 1 Gbit/s
    acc = [(ch, lo, hi, 6) for ch in range(2) for lo, hi in ((0, 3000), (CC - 3000, CC - 1))]
    banks(c, [["10G", "10G"], ["10G", "1G"]], acc)
    c.lines.append(f"switch 1 1000 {link}")
    # a peer end system behind the switch: network-model frames follow the partner's rate too
    c.lines.append("peer es 2 020000000020 0817 13000 700 100")
    c.opt("partner_rate", 1)
    c.opt("ts_tol", 4)
    b = 4 * CC
    c.lines.append(f"commit {CC + 50000} 1 4 ok")
    c.load("tt", 1, 100, CC, 1000, 6 * CC)
    sn = {0: 0, 1: 0}
    sn_tt = 0

    def rc(ch, t, length=46):
        c.net_frame(ch, t, vl_wire_frame(RX_VL[ch], sn[ch], length, rng))
        sn[ch] = next_sn(sn[ch])

    def mix(t):
        if t % 10000:
            rc(1, t, rng.randrange(46, 400))
        else:
            c.net_frame(1, t, be_wire(rng, rng.randrange(60, 400)))

    for t in range(2 * CC, b - 10000, 5000):
        mix(t)
    for t in range(2 * CC, 6 * CC, 10000):
        rc(0, t, rng.randrange(46, 400))
    c.net_frame(1, b - 5000, be_wire(rng, 200))
    rc(1, b - 2000)
    rc(1, b - 1000)
    c.net_frame(1, b - 200, vl_wire_frame(0x0806, sn_tt, 46, rng))  # 64 bytes, ends b - 142
    sn_tt = next_sn(sn_tt)
    rc(1, b - 60)  # 64 bytes: 57.6 ns at 10G, ends 2.4 ns before the boundary
    rc(1, b + 100)  # 1G from here
    c.net_frame(1, b + 1000, be_wire(rng, 200))
    rc(1, b + 3000)
    c.net_frame(1, b + 25000, be_wire(rng, 100), "rate=10G")  # old adapter after TRANSITION
    if link:
        c.net_frame(1, b + 7000, be_wire(rng, 100), "rate=10G")  # old adapter inside TRANSITION
    for t in range(b + 5000, b + 60000, 5000):
        mix(t)
    c.net_frame(1, b + CC + 500, vl_wire_frame(0x0806, sn_tt, 46, rng))
    c.opt("max_cycles", (7 * CC + 200000) // 2)
    c.opt("drain", 50000)
    c.write()


def main():
    gen_phy_dead_tx()
    gen_phy_dead_rx()
    gen_rx_rate_cable("rx_rate_cable", 500)
    gen_rx_rate_cable("rx_rate_cable0", 0)
    return 0


if __name__ == "__main__":
    sys.exit(main())
