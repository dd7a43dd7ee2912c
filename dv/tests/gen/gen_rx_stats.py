#!/usr/bin/env python3
"""Writes the receive-path and statistics cases in dv/tests/cases (scapy frames, FCS from
zlib.crc32); helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import (PEER, STATION, Case, Ether, Raw, be_frame, common_regs, fcs,  # noqa: E402
                       vl_wire_frame)
from gen_tx_cases import tx_pools  # noqa: E402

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


def gen_rx_babble_pool():
    """A babbling TT sender (several frames per window and frames outside it) and an RC sender
    at four times its BAG, while the RX TT and RC pools are below one maximum frame so every
    reservation is refused: each frame counts its VL reason (tt_drop, bag_violation) or, when
    the checks accept it, no_buffer."""
    rng = random.Random(74)
    c = new_case("rx_babble_pool", "Receive: babbling TT and RC sender with the RX pools short")
    common_regs(c, ["10G", "1G"])
    for i, cells in enumerate([24, 24, 24, 8, 8, 48]):
        c.reg(f"pool_limit{i}", cells)
    cc = 20000
    c.vl(1, 0x0E01, "tt", flags="tx,rx")
    c.vl(2, 0x0E02, "rc", flags="tx,rx", bag=10000, jit=500)
    for ch in range(2):
        c.acc(ch, 2000, 3500, 1)
    sn = {1: 0, 2: 0}
    for k in range(10):
        for dt in (2100, 2700, 3300, 7000 + 200 * (k % 4)):
            f = vl_wire_frame(0x0E01, sn[1], rng.randrange(60, 160), rng)
            for ch in range(2):
                c.net_frame(ch, k * cc + dt + 300 * ch, f)
            sn[1] = next_sn(sn[1])
    for i in range(4 * 10 * cc // 10000):
        f = vl_wire_frame(0x0E02, sn[2], 200, rng)
        sn[2] = next_sn(sn[2])
        for ch in range(2):
            c.net_frame(ch, 12000 + i * 2500 + 400 * ch, f)
    for k in range(10):  # BE has its pool: delivered
        c.net_frame(1, k * cc + 15000, fcs(be_frame(STATION, PEER, 100, rng)))
    c.write()


def gen_rx_port_drops():
    """GMII and MII frames with a wrong SFD or rx_er in the preamble (sfd_drop), and frames on
    the old adapter after TRANSITION of a rate change (adapter_drop), beside good frames."""
    rng = random.Random(75)
    cc = 100000
    c = new_case("rx_port_drops", "Receive: frames dropped in the PHY adapters and the rate mux")
    common_regs(c, ["1G", "100M"], ic_dur=cc)
    c.reg("commit_lead", 60000)
    c.reg("transition", 20000)
    c.lines.append("# bank 0: the initial tables")
    c.lines.append("bank 1")
    c.reg("rate0", "100M")
    c.reg("rate1", "1G")
    c.lines.append("bank -")
    c.opt("partner_rate", 1)
    b = 3 * cc
    c.lines.append(f"commit {cc + 30000} 1 3 ok")
    for ch, rate0 in enumerate(("1G", "100M")):
        for k, t in enumerate(range(5000 + 1000 * ch, 2 * cc, 16000)):
            f = fcs(be_frame(STATION, PEER, rng.randrange(60, 100), rng))
            c.net_frame(ch, t, f, ("badsfd", "preer", "-")[k % 3])
        for t in range(b + 30000, b + 2 * cc, 16000):
            c.net_frame(ch, t, fcs(be_frame(STATION, PEER, rng.randrange(60, 100), rng)))
        # the partner still on the old rate after TRANSITION: the closed adapter drops it
        c.net_frame(ch, b + 40000 + 4000 * ch, fcs(be_frame(STATION, PEER, 80, rng)), f"rate={rate0}")
    c.opt("max_cycles", (6 * cc + 200000) // 2)
    c.opt("drain", 50000)
    c.write()


def pause_to(dst, quanta, length=64):
    """PAUSE frame to dst, padded to length bytes with its FCS."""
    payload = (1).to_bytes(2, "big") + quanta.to_bytes(2, "big")
    payload += bytes(length - 4 - 14 - len(payload))
    return fcs(bytes(Ether(dst=dst, src=PEER, type=0x8808) / Raw(payload)))


def gen_tx_pause_station():
    """PAUSE to the station's own unicast address, of 64 and of 200 bytes, holds BE on its
    channel as the reserved multicast one does; BE on the other channel goes on."""
    c = new_case("tx_pause_station", "PAUSE to the station address holds BE on its channel")
    common_regs(c, ["1G", "10G"])
    c.peer("es", 3, PEER)
    tx_pools(c, be_cells=96)
    for ch in range(2):
        c.reg(f"ref_limit_be{ch}", 6)
    c.vl(3, 0x0503, "rc", mask=3, prio=0, bag=10000, jit=1000)
    end = 800000
    c.opt("bp_tx", 10)
    c.opt("pause_check", 8000)
    c.opt("be_drop", 1)
    c.opt("max_cycles", (end + 1000000) // 2)
    c.load("rc", 3, 200, 20000, 500, end)
    c.lines.append(f"load be 3 {PEER.replace(':', '')} 64 600 6000 {end}")
    c.net_frame(0, 150000, pause_to(STATION, 390))        # 199.7 us at 1 Gbit/s
    c.net_frame(1, 400000, pause_to(STATION, 3000, 200))  # 153.6 us at 10 Gbit/s
    c.net_frame(0, 600000, pause_to(STATION, 100, 1000))  # 51.2 us
    c.write()


def gen_stats_clear():
    """Minimum frames at 10 Gbit/s both ways on both channels (as stats_load) with READ_CLEAR
    set and two reads always in flight over every VL and port counter: the values read plus
    the final readback equal the model's counts, so no increment is lost to a clear."""
    rng = random.Random(77)
    c = new_case("stats_clear", "Read-and-clear of VL and port counters under line-rate traffic")
    common_regs(c, ["10G", "10G"])
    for i, cells in enumerate([24, 48, 48, 24, 72, 24]):
        c.reg(f"pool_limit{i}", cells)
    end = 100000
    gap = 70  # one 64-byte frame every 70 ns per channel (67.2 ns on the line)
    period = 8 * gap
    for i in range(8):
        c.vl(0x10 + i, 0x0010 + i, "rc", mask=3, flags="tx,rx,int", bag=period - 60, jit=200,
             skew=3000, mcfl=1)
        c.vl(0x20 + i, 0x0020 + i, "rc", mask=3, prio=i % 4, bag=2 * period - 20, jit=100)
        c.load("rc", 0x20 + i, 59, 2 * period, 35 * i, end)
    c.lines.append(f"load be 3 {PEER.replace(':', '')} 60 60 140 {end}")
    sn = [0] * 8
    for k in range(end // gap):
        i = k % 8
        f = vl_wire_frame(0x0010 + i, sn[i], 59, rng)
        sn[i] = next_sn(sn[i])
        for ch in range(2):
            c.net_frame(ch, 1000 + 300 * ch + k * gap, f)
    c.opt("ctr_clear", 2)
    c.opt("bp_tx", 5)
    c.opt("bp_rx", 5)
    c.opt("max_cycles", 600000)
    c.write()


def gen_diag_irq():
    """The diagnostic frame as BE on both channels (1G, 100M) every 5 integration cycles, with
    frames received on both channels so its counters move; interrupts for DIAG_SENT and the
    three commit outcomes (one commit each: ok, late, bad CRC) enabled, RX_AVAIL masked."""
    rng = random.Random(78)
    cc = 20000
    c = new_case("diag_irq", "Diagnostic frame on its period; interrupts of diag and commits")
    common_regs(c, ["1G", "100M"], ic_dur=cc)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    c.vl(2, 0x0F02, "rc", flags="tx,rx", bag=10000, jit=1000)
    c.lines.append("# bank 0: the initial tables")
    c.lines.append("bank 1")
    c.vl(2, 0x0F02, "rc", flags="tx,rx", bag=10000, jit=1000)
    c.lines.append("bank -")
    c.opt("diag", "3 5")
    c.opt("irq", "0x71")  # DIAG_SENT, COMMIT_LATE, COMMIT_ERR, COMMIT_DONE
    c.lines.append(f"commit {10 * cc + 9000} 1 {12} ok")
    c.lines.append(f"commit {20 * cc + 9000} 0 {21} late")
    c.lines.append(f"commit {30 * cc + 9000} 0 {32} crc")
    end = 60 * cc
    sn = 0
    for t in range(3000, end - 20000, 30000):  # one frame per 30 us and channel: MII keeps up
        for ch in range(2):
            if (t // 30000) % 3:
                f = fcs(be_frame(STATION, PEER, rng.randrange(60, 120), rng))
            else:
                f = vl_wire_frame(0x0F02, sn, 80, rng)
                sn = next_sn(sn) if ch else sn
            c.net_frame(ch, t + 2000 * ch, f)
    c.opt("run", 20000)
    c.opt("max_cycles", (end + 400000) // 2)
    c.write()


def gen_irq_sync():
    """Synchronization client behind two peer SMs (as sync_sc, shorter): SYNC_CHANGE and
    RX_AVAIL enabled; the diagnostic frame on ch0 with DIAG_SENT masked, so it must show only
    in IRQ_STATUS."""
    rng = random.Random(79)
    c = new_case("irq_sync", "Interrupts of sync state and RX; DIAG_SENT masked")
    common_regs(c, ["10G", "10G"])
    c.reg("role", 2)
    c.reg("max_tx_delay", 10000)
    c.reg("precision", 40)
    c.reg("sm_dispatch", 1000)
    c.reg("expected_pit", 1000 + 10000)
    c.reg("rx_delay_sfd", 1)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
        c.lines.append(f"switch {ch} {800 + 300 * ch} 50")
    c.lines.append("peer sm 3 020000000021 00000001 5 1000")
    c.lines.append("peer sm 3 020000000022 00000002 4 1010")
    c.opt("diag", "1 10")
    c.opt("irq", "0x0a")  # RX_AVAIL, SYNC_CHANGE
    for k in range(10):
        c.net_frame(k % 2, 300000 + 37000 * k, fcs(be_frame(STATION, PEER, 100, rng)))
    c.opt("run", 40 * 20000)
    c.opt("sync_after", 20)
    c.opt("max_cycles", 1500000)
    c.write()


def main():
    gen_rx_rate_tt()
    gen_rx_frag("rx_frag", ["10G", "1G"])
    gen_rx_frag("rx_frag_mii", ["100M", "100M"])
    gen_rx_babble_pool()
    gen_rx_port_drops()
    gen_tx_pause_station()
    gen_stats_clear()
    gen_diag_irq()
    gen_irq_sync()
    return 0


if __name__ == "__main__":
    sys.exit(main())
