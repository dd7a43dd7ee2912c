#!/usr/bin/env python3
"""Writes the top-level test cases in dv/tests/cases with scapy; FCS from zlib.crc32.
Record format: see dv/tests/gen/README.rst (one record per line, times in ns from the first
traffic cycle)."""
import os
import random
import sys
import zlib

from scapy.all import IP, UDP, Ether, Raw

OUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases")
CT_MARKER = 0x03000000
PCF_VL_ID = 0xFFFF
STATION = "02:00:00:00:00:01"
STATION_INT = 0x020000000001
ECHO = "02:00:00:00:00:02"
PEER = "02:00:00:00:00:10"
VL_PAD = 59  # the writer pads TT/RC frames to 59 bytes before the SN


def vl_mac(vl_id):
    v = CT_MARKER << 16 | vl_id
    return ":".join(f"{(v >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def fcs(frame):
    return frame + zlib.crc32(frame).to_bytes(4, "little")


def vl_host_frame(vl_id, length, rng):
    """Host TT/RC frame: destination through payload, no SN, no FCS."""
    hdr = Ether(dst=vl_mac(vl_id), src=STATION, type=0x88B6)
    body = bytes(rng.randrange(256) for _ in range(max(0, length - 14)))
    return bytes(hdr / Raw(body))


def vl_wire_frame(vl_id, sn, length, rng, src=PEER):
    """Peer TT/RC frame as on the wire: padded to 59, SN, FCS."""
    hdr = Ether(dst=vl_mac(vl_id), src=src, type=0x88B6)
    body = bytes(rng.randrange(256) for _ in range(max(0, length - 14)))
    raw = bytes(hdr / Raw(body))
    raw = raw.ljust(VL_PAD, b"\0") + bytes([sn])
    return fcs(raw)


def be_frame(dst, src, length, rng):
    """BE frame as IPv4/UDP, destination through payload (length without FCS)."""
    pkt = Ether(dst=dst, src=src) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=4000, dport=4001)
    pad = max(0, length - len(pkt))
    return bytes(pkt / Raw(bytes(rng.randrange(256) for _ in range(pad))))


def pcf_frame(ic, membership, prio, domain, ptype, tc_ns, src=PEER):
    payload = (ic.to_bytes(4, "big") + membership.to_bytes(4, "big") + bytes([prio, domain, ptype])
               + bytes(5) + (tc_ns << 16).to_bytes(8, "big") + bytes(22))
    return fcs(bytes(Ether(dst=vl_mac(PCF_VL_ID), src=src, type=0x891D) / Raw(payload)))


def pause_frame(quanta):
    payload = (1).to_bytes(2, "big") + quanta.to_bytes(2, "big") + bytes(42)
    return fcs(bytes(Ether(dst="01:80:c2:00:00:01", src=PEER, type=0x8808) / Raw(payload)))


class Case:
    def __init__(self, name, title):
        self.name = name
        self.lines = [f"# {title}", "# written by dv/tests/gen/gen_cases.py; do not edit"]
        self.host = []
        self.net = []

    def reg(self, name, value):
        self.lines.append(f"reg {name} {value}")

    def opt(self, name, value):
        self.lines.append(f"opt {name} {value}")

    def vl(self, idx, vl_id, cls, mask=3, flags="tx,rx", **kw):
        fields = " ".join(f"{k}={v}" for k, v in kw.items())
        self.lines.append(f"vl {idx} id=0x{vl_id:04x} cls={cls} mask={mask} flags={flags} {fields}".rstrip())

    def disp(self, ch, offset, vl, mode="reserve"):
        self.lines.append(f"disp {ch} {offset} {vl} {mode}")

    def acc(self, ch, open_ns, close_ns, vl):
        self.lines.append(f"acc {ch} {open_ns} {close_ns} {vl}")

    def peer(self, kind, mask, mac, arg=0):
        self.lines.append(f"peer {kind} {mask} {mac.replace(':', '')} {arg}")

    def load(self, cls, vl, length, period, offset, end):
        """Background host frames the testbench draws from its seed."""
        self.lines.append(f"load {cls} {vl} {length} {period} {offset} {end}")

    def host_frame(self, cls, channel, t, frame):
        self.host.append((t, f"host {cls} {channel} {t} {frame.hex()}"))

    def net_frame(self, ch, t, frame, opts="-"):
        self.net.append((t, f"net {ch} {t} {opts} {frame.hex()}"))

    def write(self):
        os.makedirs(OUT, exist_ok=True)
        body = self.lines + [l for _, l in sorted(self.host, key=lambda x: x[0])]
        body += [l for _, l in sorted(self.net, key=lambda x: x[0])]
        with open(os.path.join(OUT, self.name + ".txt"), "w") as fp:
            fp.write("\n".join(body) + "\n")


# launch lead per rate (units/sched.rst, launch compensation): the Gray step reaches /S/ after
# two to three PHY cycles, so the mean latency of 2.5 PHY cycles plus 1 ns for the core edge
PHY_CYCLE_NS = (6.4, 8.0, 40.0)
LAUNCH_COMP = tuple(round(2.5 * t) + 1 for t in PHY_CYCLE_NS)  # 17, 21, 101 ns


def common_regs(c, rates, cc_log2=0, ic_dur=20000):
    c.reg("ct_marker", f"0x{CT_MARKER:08x}")
    for r, ns in enumerate(LAUNCH_COMP):
        c.reg(f"launch_comp{r}", ns)
    c.reg("pcf_vl_id", f"0x{PCF_VL_ID:04x}")
    c.reg("station_mac", f"0x{STATION_INT:012x}")
    c.reg("role", 0)
    c.reg("sync_domain", 1)
    c.reg("ic_dur", ic_dur)
    c.reg("cc_log2", cc_log2)
    for ch, r in enumerate(rates):
        c.reg(f"rate{ch}", r)


def gen_be_loop(name, seed, reset_at=0, frames=160, reset_regs=False):
    """BE host -> both channels at 10G -> echo peer -> back into the block -> host."""
    rng = random.Random(seed)
    title = "BE loop through an echo peer on both channels at 10 Gbit/s"
    if reset_regs:
        title += ", register reset values read first"
    c = Case(name, title)
    common_regs(c, ["10G", "10G"])
    c.peer("echo", 3, ECHO, 300)
    # BE only: most of the 256 bench cells to BE; RX BE holds four maximum frames, so echoes
    # arriving on both channels at once never find the pool short
    for i, cells in enumerate([24, 24, 64, 24, 24, 96]):
        c.reg(f"pool_limit{i}", cells)
    c.opt("bp_tx", 20)
    c.opt("bp_rx", 20)
    if reset_at:
        c.opt("reset_at", reset_at)
    if reset_regs:
        c.opt("reset_regs", 1)
    t = 0
    for i in range(frames):
        length = rng.choice([60, 64, 128, 512, 1000, 1514, rng.randrange(60, 1515)])
        mask = rng.choice([1, 2, 3])
        c.host_frame("be", mask, t, be_frame(ECHO, STATION, length, rng))
        t += rng.randrange(200, 2500)
    c.write()


def gen_rx_vl():
    """TT and RC frames from peers on both channels: first-valid-wins, deliver-all and every
    receive drop reason."""
    rng = random.Random(12)
    c = Case("rx_vl", "Receive: VL frames on both channels, redundancy and every drop reason")
    common_regs(c, ["10G", "10G"])
    cc = 20000
    c.vl(1, 0x0101, "tt", flags="tx,rx,int", mcfl=2, skew=4000)
    c.vl(2, 0x0202, "rc", flags="tx,rx,int", bag=10000, jit=500, mcfl=2, skew=4000)
    c.vl(3, 0x0303, "rc", flags="tx,rx,da", bag=5000, jit=500)
    c.vl(4, 0x0404, "tt", flags="tx,rx,da")
    c.vl(5, 0x0505, "rc", flags="tx,rx", bag=1000, jit=100, mfs=100)
    for ch in range(2):
        c.acc(ch, 2000, 3000, 1)
        c.acc(ch, 8000, 9000, 4)
    c.opt("bp_rx", 30)
    sn = {1: 0, 4: 0}
    for k in range(12):
        base = k * cc
        # TT VL 1: copy on ch0 first, then ch1 (redundant); cycle 5 is lost on ch0 only
        f = vl_wire_frame(0x0101, sn[1], rng.randrange(60, 200), rng)
        if k != 5:
            c.net_frame(0, base + 2300, f, "lane4" if k % 3 == 0 else "-")
        c.net_frame(1, base + 2500, f)
        sn[1] = 1 if sn[1] == 255 else sn[1] + 1
        # TT VL 4, deliver-all: both copies go to the host
        f = vl_wire_frame(0x0404, sn[4], 100, rng)
        c.net_frame(0, base + 8300, f)
        c.net_frame(1, base + 8400, f)
        sn[4] = 1 if sn[4] == 255 else sn[4] + 1
    # babbling TT sender: outside any window, and a second frame in an already used window
    c.net_frame(0, 3 * cc + 5000, vl_wire_frame(0x0101, 99, 80, rng))
    c.net_frame(1, 4 * cc + 2800, vl_wire_frame(0x0101, 98, 80, rng))
    # RC VL 2 across the SN wrap, SN 255 lost on ch1 only, BAG 10 us
    t = 0
    seq = [250, 251, 252, 253, 254, 255, 1, 2, 3, 4]
    for i, s in enumerate(seq):
        f = vl_wire_frame(0x0202, s, 300, rng)
        c.net_frame(0, 11000 + i * 10000, f)
        if s != 255:
            c.net_frame(1, 11000 + i * 10000 + 700, f)
    # babbling RC sender: a frame 2 us after the previous one breaks the GCRA contract (ch0)
    c.net_frame(0, 11000 + 9 * 10000 + 2000, vl_wire_frame(0x0202, 5, 300, rng))
    # SN integrity: ch1 jumps from 4 to 9 (more than MCFL + 1)
    c.net_frame(1, 11000 + 10 * 10000 + 700, vl_wire_frame(0x0202, 9, 300, rng))
    # RC VL 3, deliver-all
    for i in range(6):
        f = vl_wire_frame(0x0303, i, 400, rng)
        c.net_frame(0, 15000 + i * 6000, f)
        c.net_frame(1, 15000 + i * 6000 + 500, f)
    # MFS: VL 5 allows 100 bytes
    c.net_frame(0, 16000, vl_wire_frame(0x0505, 0, 60, rng))
    c.net_frame(1, 17000, vl_wire_frame(0x0505, 0, 200, rng))
    # VL lookup: unknown VL, and the index of VL 1 with another VL ID
    c.net_frame(0, 18000, vl_wire_frame(0x0707, 0, 80, rng))
    c.net_frame(1, 19000, vl_wire_frame(0x4001, 0, 80, rng))
    # MAC checks
    good = vl_wire_frame(0x0303, 50, 200, rng)
    bad = bytearray(good)
    bad[40] ^= 0x10
    c.net_frame(0, 26000, bytes(bad))                                   # FCS error
    c.net_frame(1, 27000, fcs(be_frame(STATION, PEER, 56, rng)))        # runt: 60 bytes
    c.net_frame(0, 28000, fcs(be_frame(STATION, PEER, 1530, rng)))      # oversize: 1534 bytes
    c.net_frame(1, 29000, good, "err=30")                               # PHY error
    c.net_frame(0, 30000, pause_frame(2))                               # PAUSE, consumed
    # BE station filter
    c.net_frame(0, 31000, fcs(be_frame(STATION, PEER, 200, rng)))
    c.net_frame(1, 32000, fcs(be_frame("ff:ff:ff:ff:ff:ff", PEER, 100, rng)))
    c.net_frame(0, 33000, fcs(be_frame("02:00:00:00:00:99", PEER, 100, rng)))
    # PCF of another sync domain: refused
    c.net_frame(1, 34000, pcf_frame(1, 1, 1, 7, 1, 100))
    c.write()


# rate: cycle, TT VLs (all on both channels), TT spacing, TT length, RC (VLs, BAG, length),
# BE (length range, mean gap) twice, cycles. TT dispatches sit in one cluster of the cycle and
# leave room after it for maximum-length RC and BE frames, which the reservation guard holds
# back before the cluster; offered load (TT, RC at BAG, BE) is above the line rate, so the line
# stays busy but for the guard's idle time.
TX_TT = {
    "10g": ("10G", 20000, 32, 80, 59, (4, 40000, 1513), [((1514, 1514), 1800), ((64, 1514), 10000)],
            160),
    "1g": ("1G", 40000, 32, 720, 59, (2, 200000, 1513), [((1514, 1514), 60000), ((64, 1514), 60000)],
           160),
    "100m": ("100M", 400000, 4, 15000, 80, (2, 200000, 100), [((64, 200), 80000)], 8),
}


def gen_tx_tt(key):
    """TT at dispatch times in the free-running role, reservation mode, under RC and BE load."""
    rate, cc, n_tt, spacing, tt_len, (n_rc, bag, rc_len), be_loads, cycles = TX_TT[key]
    c = Case(f"tx_tt_{key}", f"TT dispatch at {rate} under RC and BE load, reservation mode")
    common_regs(c, [rate, rate], ic_dur=cc)
    c.peer("es", 3, PEER)
    # TX-heavy: nothing is received; RC and BE pools hold a few maximum frames
    pools = [64, 48, 48, 32, 32, 32] if key == "100m" else [64, 72, 72, 16, 16, 16]
    for i, cells in enumerate(pools):
        c.reg(f"pool_limit{i}", cells)
    first = cc // 10 if key != "100m" else cc // 4
    for v in range(n_tt):
        c.vl(1 + v, 0x0100 + 1 + v, "tt", mask=3)
    for ch in range(2):
        for v in range(n_tt):
            c.disp(ch, first + v * spacing + ch * 40, 1 + v, "reserve")
    rc_base = 20 if n_tt < 20 else 40  # RC VL indices above the TT ones
    for r in range(n_rc):
        c.vl(rc_base + r, 0x0200 + rc_base + r, "rc", mask=3, prio=r % 4, bag=bag, jit=bag // 10)
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)
    end = cycles * cc
    c.opt("max_cycles", (end + 4000000) // 2)
    if key != "100m":
        c.reg("hol_timeout", 0)  # a backlog of maximum frames waits out the guards
        c.opt("measure_min", 10000)
        c.opt("load_min", 90)
        c.opt("drain", 400000)
    # TT: one frame per VL per cycle, before its staging time; RC at its BAG; BE random
    for v in range(n_tt):  # 1 us before staging (lead 2 us), so a ring holds one frame
        offset = 100 + 100 * v if key == "100m" else (first + v * spacing - 3000) % cc
        c.load("tt", 1 + v, tt_len, cc, offset, end)
    for r in range(n_rc):
        spread = 0 if key == "100m" else bag // n_rc * r  # maximum RC frames apart
        c.load("rc", rc_base + r, rc_len, bag, 37 * r + spread, end)
    for (be_lo, be_hi), be_gap in be_loads:
        c.lines.append(f"load be 3 {PEER.replace(':', '')} {be_lo} {be_hi} {be_gap} {end}")
    c.write()


def gen_flight_smoke():
    """Flight: three channels at 10G; TT, RC and BE out on every channel, VL frames in."""
    rng = random.Random(16)
    c = Case("flight_smoke", "Flight configuration: three channels, every class both ways")
    common_regs(c, ["10G", "10G", "10G"])
    c.reg("ch_en", 7)
    c.peer("echo", 7, ECHO, 300)
    cc = 20000
    c.vl(1, 0x0001, "tt", mask=7, skew=3000)
    c.vl(513, 0x0201, "rc", mask=7, bag=5000, jit=500)
    c.vl(1000, 0x03E8, "rc", mask=7, flags="tx,rx,int", bag=4000, jit=400, mcfl=1, skew=3000)
    for ch in range(3):
        c.disp(ch, 6000 + 100 * ch, 1)
        c.acc(ch, 2000, 3000, 1)
    for k in range(10):
        base = k * cc
        c.host_frame("tt", 1, base + 200, vl_host_frame(0x0001, 120, rng))
        c.host_frame("rc", 513, base + 500, vl_host_frame(0x0201, 300, rng))
        c.host_frame("be", 7, base + 1000, be_frame(ECHO, STATION, rng.randrange(60, 800), rng))
        f = vl_wire_frame(0x0001, k, 90, rng)
        for ch in range(3):
            c.net_frame(ch, base + 2200 + 150 * ch, f)
        f = vl_wire_frame(0x03E8, k, 200, rng)
        for ch in range(3):
            c.net_frame(ch, base + 12000 + 100 * ch, f)
    c.write()


def gen_pcap_mix():
    """Mixed traffic with channel 0 at 1G and channel 1 at 100M, for the tshark decode check."""
    rng = random.Random(17)
    c = Case("pcap_mix", "Mixed traffic at 1G and 100M for the pcap decode check")
    common_regs(c, ["1G", "100M"], ic_dur=200000)
    c.peer("echo", 3, ECHO, 300)
    c.vl(1, 0x0C01, "tt", mask=3)
    c.vl(2, 0x0C02, "rc", mask=3, bag=50000, jit=5000)
    c.vl(3, 0x0C03, "rc", mask=3, bag=20000, jit=2000)
    for ch in range(2):
        c.disp(ch, 100000, 1)
    cc = 200000
    for k in range(4):
        base = k * cc
        c.host_frame("tt", 1, base + 1000, vl_host_frame(0x0C01, 100, rng))
        c.host_frame("rc", 2, base + 5000, vl_host_frame(0x0C02, 200, rng))
        c.host_frame("be", 3, base + 20000, be_frame(ECHO, STATION, rng.randrange(60, 300), rng))
        f = vl_wire_frame(0x0C03, k, 100, rng)
        c.net_frame(0, base + 40000, f)
        c.net_frame(1, base + 60000, f)  # apart: each RX pool holds one maximum frame per channel
    bad = bytearray(vl_wire_frame(0x0C03, 9, 100, rng))
    bad[-1] ^= 0xFF
    c.net_frame(0, 150000, bytes(bad))
    c.write()


def gen_sync_sc():
    """Synchronization client on both channels: two peer SMs send IN every integration cycle
    through the switches; synchronized time against global time after 100 cycles."""
    c = Case("sync_sc", "Synchronization client: two peer SMs, both channels at 10 Gbit/s")
    common_regs(c, ["10G", "10G"])
    c.reg("role", 2)
    c.reg("max_tx_delay", 10000)
    c.reg("precision", 40)
    c.reg("sm_dispatch", 1000)
    c.reg("expected_pit", 1000 + 10000)  # dispatch + MAX_TX_DELAY
    c.reg("rx_delay_sfd", 1)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)  # the switch model's cable
        c.lines.append(f"switch {ch} {800 + 300 * ch} 50")
    c.lines.append("peer sm 3 020000000021 00000001 5 1000")
    c.lines.append("peer sm 3 020000000022 00000002 4 1010")
    c.opt("run", 130 * 20000)
    c.opt("sync_after", 100)
    c.opt("max_cycles", 2000000)
    c.write()


def main():
    gen_be_loop("be_loop", 11)
    gen_be_loop("be_reset", 18, reset_at=150000)
    gen_be_loop("reg_reset", 21, frames=20, reset_regs=True)
    gen_rx_vl()
    for key in TX_TT:
        gen_tx_tt(key)
    gen_flight_smoke()
    gen_pcap_mix()
    gen_sync_sc()
    return 0


if __name__ == "__main__":
    sys.exit(main())
