#!/usr/bin/env python3
"""Writes the held-frame cases of the sync roles: launch across a loss of synchronization and a
port-rate change (sync_loss_launch), and PCF slots beside RESERVE TT entries (pcf_tt_order)."""
import sys

from gen_cases import PEER, Case, common_regs

GEN = "dv/tests/gen/gen_held_order.py"
PEER_HEX = PEER.replace(":", "")
IC = 20000


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def sync_regs(c, role, sm_dispatch=1000, max_tx_delay=10000):
    c.reg("role", role)
    if role == 1:
        c.reg("own_membership", 4)
        c.reg("sync_priority", 6)
    c.reg("max_tx_delay", max_tx_delay)
    c.reg("precision", 40)
    c.reg("sm_dispatch", sm_dispatch)
    c.reg("expected_pit", sm_dispatch + max_tx_delay)
    c.reg("rx_delay_sfd", 1)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
    c.lines.append("switch 0 800 50")
    c.lines.append("switch 1 1100 50")


# sync_loss_launch: (VL, ch0 offset, ch1 offset, host write phase in the cycle before)
LOSS_TT = [(1, 20, 60, 14000), (2, 1000, 1100, 15000), (3, 5000, 5040, 500),
           (4, 13000, 13040, 8000)]
LOSS_GAP, LOSS_RESUME, LOSS_CYCLES = 14, 20, 38


def loss_tables(c, rate1):
    c.reg("rate0", "10G")
    c.reg("rate1", rate1)
    for vl, off0, off1, _ in LOSS_TT:
        c.disp(0, off0, vl)
        c.disp(1, off1, vl)
        c.vl(vl, 0x0900 + vl, "tt", mask=3)
    c.vl(10, 0x090A, "rc", mask=3, bag=10000, jit=1000)


def gen_sync_loss_launch():
    """SC on ch0 (10G) and ch1 (1G). The peer SMs send no IN for cycles 14..19: the block
    leaves sync at the end of cycle 15 (STABLE rides over one cycle), with the offset-20/60
    frames in the PHY FIFOs and the offset-1000 frames staged; each leaves once at its dispatch
    time, later entries are not staged, BE goes on. The INs return in cycle 20, TT from cycle
    21 with the frames left in the rings; then ch1 goes to 10G (cycle 26) and back (cycle 32):
    the first frames at the new rate leave on time [T1]."""
    c = new_case("sync_loss_launch", "SC: held TT frames across a loss of sync and a rate change")
    common_regs(c, ["10G", "1G"], ic_dur=IC)
    sync_regs(c, 2)
    c.lines.append("peer sm 3 020000000021 00000001 5 1000")
    c.lines.append("peer sm 3 020000000022 00000002 4 1010")
    c.peer("es", 3, PEER)
    c.reg("commit_lead", 30000)
    c.reg("transition", 10000)
    c.lines.append("# bank 0: the initial tables")
    loss_tables(c, "1G")
    c.lines.append("bank 1")
    loss_tables(c, "10G")
    c.lines.append("bank -")
    c.lines.append(f"commit {24 * IC} 1 26 ok")  # 40 us ahead: the image walk and COMMIT_LEAD
    c.lines.append(f"commit {30 * IC} 0 32 ok")
    c.opt("bp_tx", 10)
    c.opt("host_sync", 4)
    c.opt("sync_after", 10)
    c.opt("sync_tt", 1)
    c.opt("sync_gap", LOSS_GAP)
    c.opt("sync_resume", LOSS_RESUME)
    c.opt("other_rate_tt", 2)
    end = LOSS_CYCLES * IC
    for vl, _, _, phase in LOSS_TT:
        # up to the cycle whose end loses sync, then none until the INs are back
        c.load("tt", vl, 60 + 8 * vl, IC, phase, (LOSS_GAP + 2) * IC)
        c.load("tt", vl, 60 + 8 * vl, IC, LOSS_RESUME * IC + phase, end)
    c.load("rc", 10, 200, 10000, 3000, end)
    c.lines.append(f"load be 3 {PEER_HEX} 64 400 6000 {end}")
    c.opt("run", 2 * IC)
    c.opt("max_cycles", (end + 600000) // 2)
    c.write()


# pcf_tt_order: one communication cycle of four integration cycles, a PCF slot at 1,000 ns of
# each; per integration cycle the TT entries beside it (VL, ch0 at 10G, ch1 at 1G): after, before,
# equal, and before and after with room for a short lower frame to push the PCF back. A 64-byte
# frame is 67 ns at 10G, 672 ns at 1G.
ORDER_TT = [(1, 1100, 1800), (2, IC + 900, IC + 200), (3, 2 * IC + 1000, 2 * IC + 1000),
            (4, 3 * IC + 900, 3 * IC + 200), (5, 3 * IC + 1250, 3 * IC + 3000)]
ORDER_CC = 4 * IC


def gen_pcf_tt_order():
    """SM on ch0 (10G) and ch1 (1G) with a peer SM per channel; RESERVE TT entries 100 ns
    (10G) or 800 ns (1G) before and after the PCF slots and on them, under RC and BE of random
    lengths: every held frame leaves in dispatch-time order (TT first on equal times), TT on
    time, each PCF at the later of its slot and the line-free time with the wait in its
    transparent clock, and in schedule at the peers [T4]."""
    c = new_case("pcf_tt_order", "SM: PCF slots beside RESERVE TT entries at 10G and 1G")
    common_regs(c, ["10G", "1G"], cc_log2=2, ic_dur=IC)
    sync_regs(c, 1)
    c.lines.append("peer sm 1 020000000021 00000001 5 1000")
    c.lines.append("peer sm 2 020000000022 00000002 4 1000")
    c.peer("es", 3, PEER)
    for vl, off0, off1 in ORDER_TT:
        c.disp(0, off0, vl)
        c.disp(1, off1, vl)
        c.vl(vl, 0x0A00 + vl, "tt", mask=3)
    c.vl(10, 0x0A0A, "rc", mask=3, prio=0, bag=8000, jit=800)
    c.vl(11, 0x0A0B, "rc", mask=3, prio=2, bag=12000, jit=1200)
    c.opt("bp_tx", 10)
    c.opt("host_sync", 4)
    c.opt("sync_after", 20)
    c.opt("sync_tt", 1)
    c.opt("pcf_check", 1)
    c.opt("pcf_wait_min", 10)
    c.opt("order_check", 8)
    cycles = 12
    end = cycles * ORDER_CC
    for vl, off0, off1 in ORDER_TT:
        # written 3 us before the earlier staging time (dispatch - LEAD), in the cycle before
        phase = (min(off0, off1) - 2000 - 3000) % ORDER_CC
        c.load("tt", vl, 60, ORDER_CC, phase, end)
    c.load("rc", 10, 150, 8000, 700, end)
    c.load("rc", 11, 420, 12000, 4100, end)
    # BE of random lengths, on both channels: some are on the line at the slots
    c.lines.append(f"load be 3 {PEER_HEX} 64 600 4000 {end}")
    c.lines.append(f"load be 1 {PEER_HEX} 64 1514 3000 {end}")
    c.lines.append(f"load be 1 {PEER_HEX} 64 160 600 {end}")
    c.opt("run", 2 * ORDER_CC)
    c.opt("max_cycles", (end + 1000000) // 2)
    c.write()


def main():
    gen_sync_loss_launch()
    gen_pcf_tt_order()
    return 0


if __name__ == "__main__":
    sys.exit(main())
