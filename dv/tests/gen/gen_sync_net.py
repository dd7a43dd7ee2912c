#!/usr/bin/env python3
"""Writes the synchronization cases against the network model in dv/tests/cases: faulty and
degraded masters, selection per channel, host corrections, and the 40 ns measurement through
switch queues and compression masters (record format: dv/tests/gen/README.rst)."""
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import Case, common_regs  # noqa: E402

GEN = "dv/tests/gen/gen_sync_net.py"
IC_DUR = 20000
SM_DISPATCH = 1000
GOOD = "020000000021"
FAULTY = "020000000029"
ES_PEER = "020000000031"


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def sc_regs(c, max_tx_delay=10000, expected_pit=None, int_window=None):
    """Synchronization client on both channels at 10 Gbit/s, switches of 800 and 1,100 ns."""
    common_regs(c, ["10G", "10G"], ic_dur=IC_DUR)
    c.reg("role", 2)
    c.reg("max_tx_delay", max_tx_delay)
    c.reg("precision", 40)
    c.reg("sm_dispatch", SM_DISPATCH)
    c.reg("expected_pit", expected_pit or SM_DISPATCH + max_tx_delay)
    c.reg("rx_delay_sfd", 1)
    if int_window is not None:
        c.reg("int_window", int_window)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
        c.lines.append(f"switch {ch} {800 + 300 * ch} 50")


def measure(c, cycles=100, extra=20):
    c.opt("run", (cycles + extra) * IC_DUR)
    c.opt("sync_after", cycles)
    c.opt("max_cycles", (cycles + extra) * IC_DUR // 2 + 300000)  # enable, drain


def gen_faulty(lead, faulty_ch):
    """A good SM on one channel with three membership bits, a faulty SM on the other with one,
    |lead| ns early (lead > 0) or late: the client must integrate on the good one and stay
    there, with no clique restart and no loss of its cycles."""
    kind = "early" if lead > 0 else "late"
    name = f"sync_faulty_{kind}_ch{faulty_ch}"
    c = new_case(name, f"Faulty SM {abs(lead)} ns {kind} with one membership bit on ch{faulty_ch}")
    sc_regs(c, int_window=2 * abs(lead))
    good_ch = 1 - faulty_ch
    c.lines.append(f"peer sm {1 << good_ch} {GOOD} 00000007 5 {SM_DISPATCH}")
    c.lines.append(f"peer sm {1 << faulty_ch} {FAULTY} 00000008 5 {SM_DISPATCH - lead} faulty=1")
    c.opt("expect_membership", "0x7")
    c.opt("expect_integrations", 1)
    c.opt("expect_cliques", 0)
    c.opt("max_ic_losses", 0)
    measure(c)
    c.write()


def gen_prio_degraded():
    """Within a channel: a degraded SM of sync priority 7 with one membership bit, 30 ns late
    (inside the precision), against a healthy SM of priority 3 with three bits, both on both
    channels. Membership decides, priority only breaks ties: the client follows the healthy
    one."""
    c = new_case("sync_prio_degraded", "Degraded high-priority SM against a healthy lower one")
    sc_regs(c)
    c.lines.append(f"peer sm 3 {GOOD} 00000007 3 {SM_DISPATCH}")
    c.lines.append(f"peer sm 3 {FAULTY} 00000008 7 {SM_DISPATCH + 30} faulty=1")
    c.opt("expect_membership", "0x7")
    c.opt("expect_cliques", 0)
    c.opt("sync_tol", 8)
    measure(c)
    c.write()


def gen_sel_member():
    """Different SMs per channel with different memberships: two bits on ch0 on time, one bit on
    ch1 25 ns late. Only ch0's IN is selected, so no mean with the late one."""
    c = new_case("sync_sel_member", "SMs per channel: the IN with the most bits is selected")
    sc_regs(c)
    c.lines.append(f"peer sm 1 {GOOD} 00000003 5 {SM_DISPATCH}")
    c.lines.append(f"peer sm 2 {FAULTY} 00000004 5 {SM_DISPATCH + 25} faulty=1")
    c.opt("expect_membership", "0x3")
    c.opt("expect_cliques", 0)
    c.opt("sync_tol", 8)
    measure(c)
    c.write()


def gen_sel_mean():
    """Different SMs per channel with equal membership counts, 10 ns early and 10 ns late: both
    are selected, the correction is their mean and the membership their OR."""
    c = new_case("sync_sel_mean", "SMs per channel with equal counts: the mean of both")
    sc_regs(c)
    c.lines.append(f"peer sm 1 {GOOD} 00000003 5 {SM_DISPATCH - 10}")
    c.lines.append(f"peer sm 2 {FAULTY} 0000000c 4 {SM_DISPATCH + 10}")
    c.opt("expect_membership", "0xf")
    c.opt("expect_cliques", 0)
    c.opt("sync_tol", 5)
    measure(c)
    c.write()


def gen_host_corr():
    """Free role: host corrections, positive and negative, small and large, each written when
    the previous one is done; time moves by exactly each, at most SLEW_MAX per core cycle."""
    c = new_case("host_corr", "Host corrections: exact, slewed, never backward")
    common_regs(c, ["10G", "10G"], ic_dur=IC_DUR)
    c.reg("slew_max", "0x400000")  # 0.25 ns per core cycle
    at = 10000
    for ns in (1, -1, -5, 5, 37, -1000, 1000, 40000, -123457, 3):
        c.opt("host_corr", f"{ns} {at}")
        at += int(abs(ns) / 0.25 * 2) + 10000  # its slew time plus 10 us
    c.opt("run", 20000)
    c.opt("max_cycles", at // 2 + 200000)
    c.write()


def gen_net(name, title, cm_delay=0):
    """Three synchronizing peer SMs on both channels, each with its own oscillator (+-100 ppm
    from the seed); a peer ES sends 1,505-byte RC frames on both channels every 19,980 ns so
    the INs queue behind them at the switch egress ports. With cm_delay a compression master on
    each channel (own oscillator) compresses the SMs' INs and sends at the compressed point plus
    its delay; the client's acceptance window is then SM_DISPATCH + 2 MAX_TX_DELAY + delay."""
    c = new_case(name, title)
    mtd = 5000 if cm_delay else 10000
    sc_regs(c, max_tx_delay=mtd,
            expected_pit=SM_DISPATCH + (2 * mtd + cm_delay if cm_delay else mtd))
    c.vl(7, 0x0E07, "rc", mask=3, flags="rx", bag=10000, jit=2000)
    for i, (bits, prio) in enumerate(((1, 5), (2, 4), (4, 3))):
        c.lines.append(f"peer sm 3 0200000000{0x21 + i:02x} {bits:08x} {prio} {SM_DISPATCH} "
                       "ppm=seed sync=1")
    if cm_delay:
        for ch in range(2):
            c.lines.append(f"peer cm {1 << ch} 0200000000{0x41 + ch:02x} 200 {7 - ch} "
                           f"delay={cm_delay} ppm=seed")
    c.lines.append(f"peer es 3 {ES_PEER} 0e07 19980 300 1500")
    c.opt("switch_fifo", 1)  # INs wait behind the ES frames at the egress ports
    c.opt("expect_cliques", 0)
    c.opt("max_ic_losses", 0)
    measure(c)
    c.write()


def gen_join():
    """The block as SC joining a running cluster: three synchronizing SMs with their own clocks
    run from time 0; the block is enabled 500 us later and integrates once."""
    c = new_case("sync_join", "SC joins a running cluster of three SMs")
    sc_regs(c, int_window=IC_DUR)
    for i, (bits, prio) in enumerate(((1, 5), (2, 4), (4, 3))):
        c.lines.append(f"peer sm 3 0200000000{0x21 + i:02x} {bits:08x} {prio} {SM_DISPATCH} "
                       "ppm=seed sync=1")
    c.opt("enable_at", 500000)
    c.opt("expect_integrations", 1)
    c.opt("expect_cliques", 0)
    c.opt("max_ic_losses", 0)
    measure(c)
    c.opt("max_cycles", 1800000)  # the run counts from the enable
    c.write()


def gen_clique():
    """A clique: two synchronizing SMs step their clocks 500 ns ahead together at 600 us (a
    cluster that restarted without the block). The block's INs are then all out of schedule:
    clique detection must restart it (async count 2 >= ASYNC_THRESHOLD 2) and it integrates
    again on the cluster's new timing; measured from cycle 100."""
    c = new_case("sync_clique", "SC left in a clique of its own: detected and recovered")
    sc_regs(c, int_window=IC_DUR)
    for i, (bits, prio) in enumerate(((1, 5), (2, 4))):
        c.lines.append(f"peer sm 3 0200000000{0x21 + i:02x} {bits:08x} {prio} {SM_DISPATCH} "
                       "ppm=seed sync=1 step=500 step_at=600000")
    c.opt("min_cliques", 1)
    c.opt("expect_integrations", 2)
    c.opt("max_ic_losses", 1)
    measure(c)
    c.write()


def gen_cold_sm():
    """The block as SM in a cold start with two peer SMs and a compression master per channel,
    all with their own clocks. Nobody sends INs; the block's listen timeout sends the CS, the
    peers answer with CA at CSO end, and everyone starts cycle 0 at the first CA's permanence
    point + CAO. Then the INs go through the compression masters (EXPECTED_PIT = SM_DISPATCH +
    2 MAX_TX_DELAY + delay) and the compressed membership includes the block's bit."""
    c = new_case("sync_cold_sm", "SM cold start with peer SMs and compression masters")
    mtd, delay = 5000, 1000
    sc_regs(c, max_tx_delay=mtd, expected_pit=SM_DISPATCH + 2 * mtd + delay)
    c.reg("role", 1)
    c.reg("own_membership", "0x4")
    c.reg("sync_priority", 2)
    for i, (bits, prio) in enumerate(((1, 5), (2, 4))):
        c.lines.append(f"peer sm 3 0200000000{0x21 + i:02x} {bits:08x} {prio} {SM_DISPATCH} "
                       "ppm=seed cold=1 cso=5000 cao=5000 lead=2000")
    for ch in range(2):
        c.lines.append(f"peer cm {1 << ch} 0200000000{0x41 + ch:02x} 200 {7 - ch} "
                       f"delay={delay} ppm=seed")
    c.opt("expect_coldstart", 1)
    c.opt("expect_integrations", 1)
    c.opt("expect_cliques", 0)
    c.opt("expect_membership", "0x7")
    c.opt("max_ic_losses", 0)
    measure(c)
    c.write()


def main():
    for lead in (100, -100):
        for ch in (0, 1):
            gen_faulty(lead, ch)
    gen_prio_degraded()
    gen_sel_member()
    gen_sel_mean()
    gen_host_corr()
    gen_net("sync_net_queue", "SC: three SMs with their own clocks through switch queues")
    gen_net("sync_net_cm", "SC: three SMs through a compression master per channel", 1000)
    gen_join()
    gen_clique()
    gen_cold_sm()
    return 0


if __name__ == "__main__":
    sys.exit(main())
