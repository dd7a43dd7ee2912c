# Testbench findings: simulation speed of the top-level tests

Profiles (perf, tb_sync_sc, main): plain build (-O1) eval_sample 11.1 %, assertCtlGet and
assertOnMask 8.7 %, the rest clk_core logic; coverage build (-O2, runtime -O1) assertCtlGet and
assertOnMask 15.8 %, eval_sample 5.6 %. Coverage builds now link with -flto, which inlines the
runtime's assertion-control query (no call left in the binary).

## Core-domain logic in Verilator's 'act' region

With km_tb_top, Verilator 5.052 puts most of the clk_core sequential logic in the 'act'
region: in the plain bench build the act_sequent functions hold 88,943 lines of C++, 2,237 of
them on km_tx_mac state (act_sequent__TOP__74 and __75, triggered by posedge clk_core or
negedge u_rst_core.u_sync.sync_out_q, hold tx_mac, rx_mac align, stats, ingress, buffer). Their
NBAs go through __Vdly shadows: each flop with an enable is copied to its shadow before the
edge ("pre" functions on the ext triggers) and back in the 'nba' region (nba_sequent__TOP__0/2/3).
It costs no extra evaluation: each act body runs once per edge, the trigger loop ends after one
more pass. What it costs is the copies: eval_body__act's own time 7.7 %, the pre functions
about 4 % in perf of tb_sync_sc (plain build), plus the copies back among the nba_sequent
functions (17 % together, not split); with the logic in 'nba' Verilator orders readers before
writers and drops most shadows (seen in the small designs below). Not measured: the speed with
the logic in 'nba'.

Verilations run to find the cause (C++ not compiled, act_sequent lines counted):

| build                                                            | act lines | tx_mac refs |
|------------------------------------------------------------------|-----------|-------------|
| km_tb_top, bench (as built by tb.mk)                             | 88,943    | 2,237       |
| km_tb_top, no DPI exports, no context imports                    | 88,849    | 2,237       |
| km_tb_top, no hierarchical references into u_dut                 | 88,732    | 2,237       |
| km_top alone, bench, --assert                                    | 0         | 0           |
| km_top alone, bench, --assert --timing                           | 0         | 0           |

So the placement comes from the testbench, not from the RTL: neither the DPI export calls, nor
the context imports, nor the probes into u_dut cause it. Small designs that have a flop driving
an asynchronous reset in another domain, a reset counted down with blocking assignments in a
clocked testbench block, or concurrent assertions with disable iff and $past keep their flops
in 'nba'. Not yet isolated: the PHY models' and host models' processes (blocking writes and DPI
calls in clocked blocks, the gated-clock loop with its DPI call, the negedge core block that
dut_now() reads). The next step is the same count with those removed one at a time.

## dut_now() interpolates at half rate

km_tb_top's negedge clk_core block sets core_period_ns to twice the negedge-to-negedge time
(4 ns for a 2 ns clock) and core_edge_ns to the previous negedge, so dut_now() advances 1 ns per
2 ns between core edges and jumps at each negedge: its error against the block's local time is
0 at a falling edge and -1 ns just before the next one. Every PHY-side time stamp that uses it
(start of frame at the transmit pins, SFD at the receive pins) carries that error, uniform in
[-1, 0] ns. Not changed here: it moves measured figures (TT start-of-frame error, receive
stamps) by up to 1 ns, so the fix needs its own run of the whole suite.
