#!/usr/bin/env python3
"""Writes the transmit-side top-level cases in dv/tests/cases (RC jitter, priorities and ties,
PAUSE, conflict modes, HOL timeout) with the helpers of gen_cases.py."""
import random
import sys

from gen_cases import (ECHO, PEER, STATION, Case, be_frame, common_regs, pause_frame,
                       vl_host_frame)

PEER_HEX = PEER.replace(":", "")


class TxCase(Case):
    def __init__(self, name, title):
        super().__init__(name, title)
        self.lines[1] = "# written by dv/tests/gen/gen_tx_cases.py; do not edit"

    def load_be(self, mask, lo, hi, gap, end):
        self.lines.append(f"load be {mask} {PEER_HEX} {lo} {hi} {gap} {end}")


def tx_pools(c, be_cells=40):
    """Transmit-heavy split of the 256 bench cells; RX pools keep one maximum frame each."""
    rest = 256 - 24 * 3 - be_cells
    for i, cells in enumerate([rest // 2, rest - rest // 2, be_cells, 24, 24, 24]):
        c.reg(f"pool_limit{i}", cells)


def gen_rc_jitter():
    """Six RC VLs at 1 Gbit/s, BAGs 50-250 us, MFS 128-1518, host sending at BAG, under BE
    load: every VL's start after eligibility against 40 us + sum (20 + MFS) x 8 ns."""
    c = TxCase("rc_jitter", "RC output jitter per VL at 1 Gbit/s under BE load")
    common_regs(c, ["1G", "1G"], ic_dur=50000)
    c.peer("es", 3, PEER)
    tx_pools(c)
    vls = [(2, 50000, 128, 0), (3, 64000, 300, 1), (4, 100000, 600, 2), (5, 128000, 1000, 3),
           (6, 200000, 1518, 1), (7, 250000, 200, 3)]  # index, BAG, MFS, priority
    end = 3000000
    for idx, bag, mfs, prio in vls:
        c.vl(idx, 0x0300 + idx, "rc", mask=3, prio=prio, bag=bag, jit=bag // 10, mfs=mfs)
    c.opt("bp_tx", 10)
    c.opt("jitter_bound", 1)
    c.opt("max_cycles", (end + 2000000) // 2)
    for idx, bag, mfs, prio in vls:
        c.load("rc", idx, mfs - 5, bag, 0, end)  # longest frame the MFS allows (SN and FCS added)
    c.load_be(3, 64, 1514, 10000, end)
    c.write()


def gen_rc_prio():
    """RC levels and BE at 1 Gbit/s without TT: a long BE frame on the line while RC frames of
    every level queue behind it, lower levels first; bursts of one level in descending VL
    order for the same-pass tie order."""
    rng = random.Random(31)
    c = TxCase("rc_prio", "RC priority levels over BE and same-pass ties in VL order")
    common_regs(c, ["1G", "1G"], ic_dur=40000)
    c.peer("es", 3, PEER)
    tx_pools(c)
    cc = 40000
    level_vls = {0: [2], 1: [3, 5, 7, 9], 2: [4, 6, 8, 10], 3: [11, 13]}
    for prio, vls in level_vls.items():
        for idx in vls:
            c.vl(idx, 0x0400 + idx, "rc", mask=3, prio=prio, bag=20000, jit=2000)
    c.opt("bp_tx", 10)
    c.opt("prio_check", 3000)
    c.opt("tie_check", 4 * 64)  # one pass: 64 VLs, one every two 2 ns cycles
    cycles = 50
    c.opt("max_cycles", (cycles * cc + 1000000) // 2)
    for k in range(cycles):
        base = k * cc
        c.host_frame("be", 3, base, be_frame(PEER, STATION, 1514, rng))
        t = base + 1500
        for prio in (3, 2, 1, 0):  # lowest level first: it must still leave last
            for idx in sorted(level_vls[prio], reverse=True):
                frame = vl_host_frame(0x0400 + idx, rng.choice([59, 80, 120]), rng)
                c.host_frame("rc", idx, t, frame)
                t += 1
            t += rng.randrange(200, 1500)
        for i in range(3):
            c.host_frame("be", 3, base + 20000 + i * 3000,
                         be_frame(PEER, STATION, rng.randrange(60, 1000), rng))
    c.write()


def gen_tx_pause():
    """PAUSE on one channel holds only that channel's BE for quanta x 512 bit times at its
    rate (ch0 1 Gbit/s, ch1 10 Gbit/s); TT and RC go on, BE on the other channel goes on,
    and per-channel reference limits keep the shared BE pool from starving it [T9]."""
    c = TxCase("tx_pause", "PAUSE holds BE on its own channel only")
    common_regs(c, ["1G", "10G"])
    c.peer("es", 3, PEER)
    tx_pools(c, be_cells=96)
    for ch in range(2):
        c.reg(f"ref_limit_be{ch}", 6)  # replicas waiting per channel
    cc = 20000
    c.vl(1, 0x0501, "tt", mask=3)
    c.vl(2, 0x0502, "tt", mask=3)
    c.vl(3, 0x0503, "rc", mask=3, prio=0, bag=10000, jit=1000)
    c.vl(4, 0x0504, "rc", mask=3, prio=2, bag=10000, jit=1000)
    for ch in range(2):
        c.disp(ch, 5000, 1)
        c.disp(ch, 13000, 2)
    end = 1100000
    c.opt("bp_tx", 10)
    c.opt("pause_check", 8000)
    c.opt("be_drop", 1)
    c.opt("max_cycles", (end + 1000000) // 2)
    c.load("tt", 1, 100, cc, 100, end)
    c.load("tt", 2, 200, cc, 300, end)
    # about 85 % of 1 Gbit/s with TT and BE, so the drops are PAUSE's
    c.load("rc", 3, 200, 20000, 500, end)
    c.load("rc", 4, 300, 20000, 700, end)
    c.load_be(3, 64, 600, 6000, end)
    c.net_frame(0, 150000, pause_frame(390))   # 199.7 us at 1 Gbit/s
    c.net_frame(1, 400000, pause_frame(3000))  # 153.6 us at 10 Gbit/s
    c.net_frame(0, 600000, pause_frame(100))   # 51.2 us
    c.write()


def gen_tx_modes():
    """Reservation, shuffling and preemption entries on ch0 at 10 Gbit/s and ch1 at 1 Gbit/s
    under back-to-back BE of mostly maximum length: TT on time (reservation, preemption) or
    behind the frame on the line (shuffling); aborted frames end in /E/ or TX_ER and are sent
    again complete [T8]."""
    c = TxCase("tx_modes", "Conflict modes: reservation, shuffling, preemption")
    common_regs(c, ["10G", "1G"], ic_dur=40000)
    c.peer("es", 3, PEER)
    tx_pools(c)
    cc = 40000
    # a SHUFFLE frame may trail a maximum frame (12.3 us at 1 Gbit/s): the next entry is far off
    modes = [("preempt", 3000), ("reserve", 8000), ("preempt", 12000), ("shuffle", 17000),
             ("preempt", 34000)]
    for i in range(len(modes)):
        c.vl(1 + i, 0x0600 + 1 + i, "tt", mask=3)
    for ch in range(2):
        for i, (mode, off) in enumerate(modes):
            c.disp(ch, off + 40 * ch, 1 + i, mode)
    c.vl(10, 0x060A, "rc", mask=3, prio=1, bag=20000, jit=2000)
    cycles = 40
    end = cycles * cc
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)
    c.opt("max_cycles", (end + 2000000) // 2)
    for i in range(len(modes)):
        c.load("tt", 1 + i, 100 + 40 * i, cc, 200 + 100 * i, end)
    c.load("rc", 10, 300, 20000, 900, end)
    c.opt("expect_abort", 3)
    c.load_be(3, 1514, 1514, 30000, end)  # maximum-length frames at every phase of the cycle
    c.load_be(3, 64, 1514, 30000, end)
    c.load_be(1, 1514, 1514, 2000, end)  # and back to back on the 10 Gbit/s channel
    c.write()


def gen_tx_hol():
    """1 Gbit/s, dispatch slots 9.3 us apart: a maximum-length BE frame (12.3 us) never fits
    under reservation (ch0) and, once cut, restarts only under the reservation rule
    (preemption, ch1); after HOL_TIMEOUT it is dropped for that channel and counted, and the
    BE frames behind it go on [T8]."""
    c = TxCase("tx_hol", "HOL timeout drops a BE head that cannot fit")
    cc = 37200
    common_regs(c, ["1G", "1G"], ic_dur=cc)
    c.peer("es", 3, PEER)
    tx_pools(c)
    c.reg("hol_timeout", 100000)
    for i in range(4):
        c.vl(1 + i, 0x0700 + 1 + i, "tt", mask=3)
        c.disp(0, i * 9300, 1 + i, "reserve")
        c.disp(1, i * 9300 + 40, 1 + i, "preempt")
    end = 1500000
    c.opt("bp_tx", 10)
    c.opt("be_drop", 2)
    c.opt("be_drop_len", 1500)  # only frames that cannot fit a 9.3 us gap may be missing
    c.opt("expect_abort", 2)
    c.opt("max_cycles", (end + 1500000) // 2)
    for i in range(4):
        c.load("tt", 1 + i, 100, cc, 300 + 100 * i, end)
    c.load_be(3, 64, 700, 12000, end)
    c.load_be(3, 1514, 1514, 300000, end)
    c.write()


# port-rate test: ch1's rate per table set; ch0 stays at 10 Gbit/s
RATE_CC = 200000
RATE_BANKS = {0: "1G", 1: "100M", 2: "10G"}


def rate_tables(c, bank):
    c.reg("rate0", "10G")
    c.reg("rate1", RATE_BANKS[bank])
    for ch in range(2):
        c.disp(ch, 40 * ch, 1)          # offset 0: the first frame at the new rate
        c.disp(ch, 100000 + 40 * ch, 2)
    c.vl(1, 0x0801, "tt", mask=3)
    c.vl(2, 0x0802, "tt", mask=3)
    c.vl(20, 0x0814, "rc", mask=3, bag=50000, jit=5000)


def gen_tx_rate():
    """ch1 changes rate at commits (1G, 100M, 10G, 1G, 100M) while it drains long BE frames;
    each switch cycle dispatches TT at offset 0 at the new rate [T7]. At 100 Mbit/s a BE frame
    over about 1,100 bytes never fits the 100 us between reservation dispatches: it waits at the
    head for HOL_TIMEOUT and drops, counted hol_drop [T8]; the model follows the BE queues."""
    c = TxCase("tx_rate", "Port-rate changes at commits while the port drains")
    common_regs(c, ["10G", "1G"], ic_dur=RATE_CC)
    c.peer("es", 3, PEER)
    tx_pools(c, be_cells=120)
    for ch in range(2):
        c.reg(f"ref_limit_be{ch}", 2)  # 100 Mbit/s cannot keep up: its replicas drop, counted
    c.reg("commit_lead", 150000)  # covers a maximum frame at 100 Mbit/s (123 us)
    # HOL_TIMEOUT above the longest legitimate wait (a 100 Mbit/s period, about 415 us); the
    # drain outlasts a queue of blocked heads (the reference limit, 2), so each is dropped and
    # counted before the readback; set before the table sets, which copy the registers
    c.reg("hol_timeout", 500000)
    c.opt("drain", 1200000)
    c.reg("transition", 10000)
    c.lines.append("# bank 0: the initial tables")
    rate_tables(c, 0)
    for b in (1, 2):
        c.lines.append(f"bank {b}")
        rate_tables(c, b)
    c.lines.append("bank -")
    for k, b in enumerate([1, 2, 0, 1]):
        c.lines.append(f"commit {(2 * k + 1) * RATE_CC + 50000} {b} {2 * k + 3} ok")
    cycles = 11
    end = cycles * RATE_CC
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)
    c.opt("be_drop", 3)
    c.opt("max_cycles", (end + 3000000) // 2)
    c.load("tt", 1, 100, RATE_CC, 1000, end)
    c.load("tt", 2, 100, RATE_CC, 3000, end)
    c.load("rc", 20, 200, 50000, 500, end)
    c.load_be(3, 1000, 1514, 80000, end)
    c.load_be(1, 64, 1514, 5000, end)
    c.write()


def main():
    gen_rc_jitter()
    gen_rc_prio()
    gen_tx_pause()
    gen_tx_modes()
    gen_tx_hol()
    gen_tx_rate()
    return 0


if __name__ == "__main__":
    sys.exit(main())
