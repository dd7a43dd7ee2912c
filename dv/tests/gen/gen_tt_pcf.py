#!/usr/bin/env python3
"""Writes the cases for a TT VL moving at a commit (tt_move) and for the block as
synchronization master (pcf_rc_jitter, sm_dispatch); helpers as gen_cases.py."""
import random
import sys

from gen_cases import PEER, Case, common_regs, vl_host_frame

GEN = "dv/tests/gen/gen_tt_pcf.py"
PEER_HEX = PEER.replace(":", "")


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


# tt_move: VL 5 moves ch0 -> ch1, VL 6 goes TT -> RC (ch1 only, level 1), VL 9 widens from ch0
# to both channels; VL 7 stays TT on both
MOVE_CC = 20000
MOVE_VL5, MOVE_VL6, MOVE_VL7, MOVE_VL8, MOVE_VL9 = 0x0E05, 0x0E06, 0x0E07, 0x0E08, 0x0E09


def move_tables(c, moved):
    if moved:
        c.disp(1, 5000, 5)
    else:
        c.disp(0, 5000, 5)
        c.disp(0, 9000, 6)
        c.disp(1, 9040, 6)
    c.disp(0, 14000, 7)
    c.disp(1, 14040, 7)
    c.disp(0, 16000, 9)
    if moved:
        c.disp(1, 16040, 9)
    c.vl(5, MOVE_VL5, "tt", mask=2 if moved else 1)
    if moved:
        c.vl(6, MOVE_VL6, "rc", mask=2, prio=1, bag=5000, jit=500)
    else:
        c.vl(6, MOVE_VL6, "tt", mask=3)
    c.vl(7, MOVE_VL7, "tt", mask=3)
    c.vl(8, MOVE_VL8, "rc", mask=3, bag=4000, jit=400)
    c.vl(9, MOVE_VL9, "tt", mask=3 if moved else 1)


def gen_tt_move():
    """Commit to bank 1 for cycle N, back to bank 0 for cycle M. In each cycle before a switch
    the host writes VL 5 once before its last old dispatch (it leaves there) and once after it
    (it must leave at the first new dispatch, on the other channel); VL 6 written after its
    last TT dispatch must leave as RC of the new bank; VL 9 likewise at its first dispatches on
    the new mask, and a VL 9 frame already sent never again on a channel the new bank adds.
    VL 7 and VL 8 keep class and mask."""
    rng = random.Random(51)
    c = new_case("tt_move", "TT VL moved to another channel and TT -> RC at a commit")
    common_regs(c, ["10G", "10G"], ic_dur=MOVE_CC)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    c.opt("bp_tx", 0)
    c.opt("prio_check", 3000)  # the rebound VL 6 at level 1 of the new bank, VL 8 at level 0
    c.lines.append("# bank 0: the initial tables")
    move_tables(c, False)
    c.lines.append("bank 1")
    move_tables(c, True)
    c.lines.append("bank -")
    n_new, n_back, cycles = 8, 14, 18
    c.lines.append(f"commit {(n_new - 2) * MOVE_CC + 9000} 1 {n_new} ok")
    c.lines.append(f"commit {(n_back - 2) * MOVE_CC + 9000} 0 {n_back} ok")
    end = cycles * MOVE_CC
    c.opt("max_cycles", (end + 1000000) // 2)
    c.load("rc", 8, 200, 8000, 300, end)
    for k in range(cycles):
        base = k * MOVE_CC
        moved = n_new <= k < n_back
        c.host_frame("tt", 7, base + 1000, vl_host_frame(MOVE_VL7, rng.randrange(60, 300), rng))
        # the first cycle of each bank takes the frame written after the last old dispatch
        if k not in (n_new, n_back):
            c.host_frame("tt", 5, base + 1000, vl_host_frame(MOVE_VL5, rng.randrange(60, 300), rng))
        if k in (n_new - 1, n_back - 1):
            frame = vl_host_frame(MOVE_VL5, rng.randrange(60, 300), rng)
            c.host_frame("tt", 5, base + 12000, frame)
        if k not in (n_new, n_back):
            c.host_frame("tt", 9, base + 1500, vl_host_frame(MOVE_VL9, rng.randrange(60, 200), rng))
        if k in (n_new - 1, n_back - 1):  # after VL 9's last old dispatch (16000, 16040)
            c.host_frame("tt", 9, base + 17000, vl_host_frame(MOVE_VL9, 150, rng))
        if not moved:
            if k != n_back - 1:
                c.host_frame("tt", 6, base + 2000, vl_host_frame(MOVE_VL6, 120, rng))
            if k == n_new - 1:  # after VL 6's last TT dispatch (9040 on ch1)
                c.host_frame("tt", 6, base + 12000, vl_host_frame(MOVE_VL6, 140, rng))
        elif k < n_back - 1:  # RC under bank 1, none left queued at the switch back
            c.host_frame("rc", 6, base + 3000, vl_host_frame(MOVE_VL6, 100, rng))
    c.write()


# the block as synchronization master (role 1)
def sm_regs(c, sm_dispatch=1000, max_tx_delay=10000):
    c.reg("role", 1)
    c.reg("own_membership", 4)
    c.reg("sync_priority", 6)
    c.reg("max_tx_delay", max_tx_delay)
    c.reg("precision", 40)
    c.reg("sm_dispatch", sm_dispatch)
    c.reg("expected_pit", sm_dispatch + max_tx_delay)
    c.reg("rx_delay_sfd", 1)


def gen_pcf_rc_jitter():
    """SM at 1 Gbit/s, 20 us integration cycles, ten RC VLs of 1,518-byte frames written just
    after a PCF starts, every 200 us: the frames go back to back across the next PCFs, which
    wait for the frame on the line and carry the wait in their transparent clock."""
    rng = random.Random(52)
    c = new_case("pcf_rc_jitter", "SM: ten maximum RC frames across PCF slots at 1 Gbit/s")
    common_regs(c, ["1G", "1G", "1G"], ic_dur=20000)
    # MAX_TX_DELAY covers a PCF waiting for a maximum frame (12.3 us) and the switch; the
    # window close, EXPECTED_PIT + PRECISION + 64 ns, stays inside the cycle
    sm_regs(c, sm_dispatch=2000, max_tx_delay=16000)
    c.reg("ch_en", 3)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
    c.lines.append("switch 0 800 50")
    c.lines.append("switch 1 1100 50")
    c.lines.append("peer sm 3 020000000021 00000001 5 2000")
    vls = list(range(10, 20))  # VL IDs whose low 10 bits are the flight index
    for idx in vls:
        c.vl(idx, 0x2C00 + idx, "rc", mask=1, bag=100000, jit=10000)
    c.opt("bp_tx", 0)
    c.opt("jitter_bound", 1)
    c.opt("pcf_check", 1)
    c.opt("pcf_wait_min", 10)
    c.opt("host_sync", 6)
    c.opt("sync_after", 10)
    period = 200000
    for r in range(3):
        t = r * period + 2000 + 100  # just after the round's PCF starts
        for idx in vls:
            c.host_frame("rc", idx, t, vl_host_frame(0x2C00 + idx, 1513, rng))
            t += 1
    c.opt("run", 100000)
    c.write()


def gen_sm_dispatch():
    """SM on ch0 (10G) and ch1 (1G) beside two peer SMs, one per channel through switches of
    800 and 1,100 ns, and a compression master per channel: the block's INs leave at their
    dispatch times (BE on ch0 makes some wait), come back compressed and are logged in
    permanence order with the raw INs, which arrive out of send order."""
    c = new_case("sm_dispatch", "SM with compression masters on a 10G and a 1G channel")
    common_regs(c, ["10G", "1G"], ic_dur=20000)
    sm_regs(c)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
    c.lines.append("switch 0 800 50")
    c.lines.append("switch 1 1100 50")
    # 21 sends 60 ns before 22 but over the slower path; the compressed points sit between
    c.lines.append("peer sm 2 020000000021 00000001 5 970")
    c.lines.append("peer sm 1 020000000022 00000002 4 1030")
    c.lines.append("peer cm 1 020000000031 3000 7")
    c.lines.append("peer cm 2 020000000032 3000 7")
    c.peer("es", 3, PEER)
    c.opt("bp_tx", 10)
    c.opt("pcf_check", 1)
    c.opt("pcf_wait_min", 3)
    c.opt("pcf_past_slot", 1)  # no IN for a slot already past when integration sets the origin
    c.opt("host_sync", 4)
    c.opt("sync_after", 20)
    c.opt("perm_log", 16)
    end = 30 * 20000
    c.lines.append(f"load be 1 {PEER_HEX} 64 1514 3000 {end}")
    c.opt("run", 40000)
    c.write()


def main():
    gen_tt_move()
    gen_pcf_rc_jitter()
    gen_sm_dispatch()
    return 0


if __name__ == "__main__":
    sys.exit(main())
