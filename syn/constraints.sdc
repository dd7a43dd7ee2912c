# Kintamani-MAC timing constraints (ps, fF), for km_top and for any unit laid out alone: clocks from
# the clock ports present, a delay on every other port, resets, and the clock crossings.

# ---------------------------------------------------------------- clocks
# Only the top has clk_core; a unit's core clock port is clk.
set is_top [expr {[llength [get_ports -quiet clk_core]] > 0}]
set core_port [expr {$is_top ? "clk_core" : "clk"}]
set phy_clocks {xgmii_tx_clk_i 6400 xgmii_rx_clk_i 6400 gmii_tx_clk_i 8000 gmii_rx_clk_i 8000
  mii_tx_clk_i 40000 mii_rx_clk_i 40000}
set num_ch [llength [get_ports -quiet xgmii_tx_clk_i*]]
set clock_ports {}

proc add_clock {name period port} {
  create_clock -name $name -period $period $port
  set ::period($name) $period
  lappend ::clock_ports [get_full_name $port]
}

# port of channel c: bit c of a per-channel vector at the top, the scalar in a unit
proc ch_port {name c} {
  if {$::is_top} { return [get_ports "${name}\[$c\]"] }
  return [get_ports $name]
}

# bits [w*c, w*c+w) of a flattened per-channel bus
proc ch_bits {name c w} {
  set ports {}
  for {set b [expr {$w * $c}]} {$b < $w * ($c + 1)} {incr b} {
    lappend ports [get_ports "${name}\[$b\]"]
  }
  return $ports
}

if {[llength [get_ports -quiet $core_port]]} { add_clock clk_core 2000 [get_ports $core_port] }
if {[llength [get_ports -quiet clk_wb]]} { add_clock clk_wb 5000 [get_ports clk_wb] }
for {set c 0} {$c < $num_ch} {incr c} {
  foreach {port clock_period} $phy_clocks { add_clock ${port}_$c $clock_period [ch_port $port $c] }
}

# oscillator jitter plus skew before the tree is built (the layout propagates the real tree)
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# ---------------------------------------------------------------- port delays
# Maximum: chip ports (PHY, Wishbone, Avalon-ST) leave 20 % of the cycle outside, unit-to-unit
# ports 30 % to the neighbour's logic; the whole top's synthesis times the real unit-to-unit
# paths. Minimum: the interface's hold window where a standard gives one, else 0 (an input may
# change at the clock edge, an output must not change before it).
set chip_pct 0.2
set unit_pct 0.3
set_input_transition 20 [all_inputs]
set_load 2 [all_outputs]

# io_delay <in|out> <clock> <maximum, fraction of the period> <minimum, ps> <ports> [reference pin]
proc io_delay {dir clk max_pct min_delay ports {ref_pin {}}} {
  set max_delay [expr {$::period($clk) * $max_pct}]
  set ref [expr {[llength $ref_pin] ? [list -reference_pin $ref_pin] : {}}]
  if {$dir eq "in"} {
    set_input_delay -max $max_delay -clock $clk {*}$ref $ports
    set_input_delay -min $min_delay -clock $clk {*}$ref $ports
  } else {
    set_output_delay -max $max_delay -clock $clk {*}$ref $ports
    set_output_delay -min $min_delay -clock $clk {*}$ref $ports
  }
  foreach p $ports { set ::has_delay([get_full_name $p]) 1 }
}

# A neighbour unit's flops hang on the same balanced clock tree as this unit's, so unit-to-unit
# delays count from the clock at one of the unit's own flops (the first by name), not at its
# clock port; chip ports count from the clock at the pin. A unit input changes no earlier than
# a flop's clock-to-output at the fast corner (34 ps for DFFHQNx1, taken as 30).
set unit_min_in 30
proc tree_pin {clk} {
  set first {}
  foreach pin [all_registers -clock [get_clocks $clk] -clock_pins] {
    set name [get_full_name $pin]
    if {$first eq "" || $name < $first_name} { set first $pin; set first_name $name }
  }
  return $first
}

# IEEE 802.3 Clause 22 (MII): receive data held 10 ns after RX_CLK, capped at the 8 ns maximum
# so that the minimum stays below it; transmit data valid from 0 ns after TX_CLK.
# Clause 35 (GMII): receive hold 0 ns at the MAC; transmit hold 0.5 ns at the PHY.
for {set c 0} {$c < $num_ch} {incr c} {
  set mii_rx_min [expr {min(10000, $period(mii_rx_clk_i_$c) * $chip_pct)}]
  io_delay out xgmii_tx_clk_i_$c $chip_pct 0 [concat [ch_bits xgmii_txd_o $c 64] [ch_bits xgmii_txc_o $c 8]]
  io_delay in xgmii_rx_clk_i_$c $chip_pct 0 [concat [ch_bits xgmii_rxd_i $c 64] [ch_bits xgmii_rxc_i $c 8]]
  io_delay out gmii_tx_clk_i_$c $chip_pct -500 [concat [ch_bits gmii_txd_o $c 8] [ch_port gmii_tx_en_o $c] [ch_port gmii_tx_er_o $c]]
  io_delay in gmii_rx_clk_i_$c $chip_pct 0 [concat [ch_bits gmii_rxd_i $c 8] [ch_port gmii_rx_dv_i $c] [ch_port gmii_rx_er_i $c]]
  io_delay out mii_tx_clk_i_$c $chip_pct 0 [concat [ch_bits mii_txd_o $c 4] [ch_port mii_tx_en_o $c] [ch_port mii_tx_er_o $c]]
  io_delay in mii_rx_clk_i_$c $chip_pct $mii_rx_min [concat [ch_bits mii_rxd_i $c 4] [ch_port mii_rx_dv_i $c] [ch_port mii_rx_er_i $c]]
}
if {[info exists period(clk_wb)]} {
  io_delay in clk_wb $chip_pct 0 [get_ports {wb_cyc_i wb_stb_i wb_we_i wb_adr_i* wb_dat_i* wb_sel_i*}]
  io_delay out clk_wb $chip_pct 0 [get_ports {wb_dat_o* wb_ack_o wb_err_o wb_stall_o irq_o}]
  if {[llength [get_ports -quiet rst_wb_n]]} {
    io_delay in clk_wb $unit_pct [expr {$is_top ? 0 : $unit_min_in}] [get_ports rst_wb_n] \
      [expr {$is_top ? {} : [tree_pin clk_wb]}]
  }
}

# every other port belongs to the core clock: Avalon-ST and rst_n at the top, unit to unit below
set core_pct [expr {$is_top ? $chip_pct : $unit_pct}]
foreach p $clock_ports { set has_delay($p) 1 }
set core_in {}
set core_out {}
foreach p [all_inputs] {
  if {![info exists has_delay([get_full_name $p])]} { lappend core_in $p }
}
foreach p [all_outputs] {
  if {![info exists has_delay([get_full_name $p])]} { lappend core_out $p }
}
set core_ref [expr {$is_top ? {} : [tree_pin clk_core]}]
set core_min_in [expr {$is_top ? 0 : $unit_min_in}]
if {[llength $core_in]} { io_delay in clk_core $core_pct $core_min_in $core_in $core_ref }
if {[llength $core_out]} { io_delay out clk_core $core_pct 0 $core_out $core_ref }

# ---------------------------------------------------------------- resets
# Recovery and removal are timed on every flop. The one exception is the asynchronous assertion
# into a reset synchronizer (km_rst_sync): its release there is retimed by the synchronizer's two
# flops, so the raw reset (the top's rst_n, km_phy_if's rst_async_n) and the core-clock flush
# request into a PHY-clock flush synchronizer have no clock relation to meet.
set raw_reset [get_ports -quiet [expr {$is_top ? "rst_n" : "rst_async_n"}]]
set reset_syncs [get_cells -quiet {u_rst_core.u_sync.* u_rst_wb.u_sync.* *_rst.u_sync.*}]
if {[llength $raw_reset] && [llength $reset_syncs]} {
  set_false_path -from $raw_reset -to $reset_syncs
}
set flush_syncs [get_cells -quiet *u_flush_sync.u_sync.*]
if {[info exists period(clk_core)] && [llength $flush_syncs]} {
  set_false_path -from [get_clocks clk_core] -to $flush_syncs
}

# ---------------------------------------------------------------- clock crossings
# Every crossing lands on a synchronizer's first flop (km_sync_2ff sync_meta_q): Gray pointers of
# the async FIFOs, the launch and skip counts (Gray), and single-bit levels and toggles. A Gray
# bus must arrive within one period of the faster clock so that no two of its bits skew by a
# step; the same bound keeps the single-bit latencies that the designs count on. An async
# FIFO's word (mem_q, write clock) is read into the read clock only after its write pointer has
# crossed, so that path gets the same bound rather than a clock relation. Clock latency is left
# out (the clocks are unrelated), and hold is not checked on these paths: the first flop takes
# metastability, and the FIFO word is stable for two read cycles before it is sampled.
proc clock_of {cell} {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    set clocks [get_property $pin clocks]
    if {[llength $clocks]} { return [get_name [lindex $clocks 0]] }
  }
  return ""
}

# first flops by their clock; FIFO words by their write clock
foreach cell [get_cells -quiet *sync_meta_q*] {
  set clk [clock_of $cell]
  if {$clk ne ""} { lappend sync_first($clk) $cell }
}
foreach cell [get_cells -quiet *_fifo.mem_q*] {
  set clk [clock_of $cell]
  if {$clk ne ""} { lappend fifo_word($clk) $cell }
}
proc crossing_bound {a b} { return [expr {min($::period($a), $::period($b))}] }
foreach to_clock [array names sync_first] {
  foreach from_clock [array names period] {
    if {$from_clock eq $to_clock} { continue }
    set_max_delay [crossing_bound $from_clock $to_clock] -ignore_clock_latency \
      -from [get_clocks $from_clock] -to $sync_first($to_clock)
    set_false_path -hold -from [get_clocks $from_clock] -to $sync_first($to_clock)
  }
}
foreach from_clock [array names fifo_word] {
  foreach to_clock [array names period] {
    if {$from_clock eq $to_clock} { continue }
    set_max_delay [crossing_bound $from_clock $to_clock] -ignore_clock_latency \
      -from $fifo_word($from_clock) -to [get_clocks $to_clock]
    set_false_path -hold -from $fifo_word($from_clock) -to [get_clocks $to_clock]
  }
}
