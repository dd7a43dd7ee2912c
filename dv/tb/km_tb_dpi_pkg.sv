// Top-level testbench: DPI imports of the C side and the block's local time as seen by the PHY
// models (the time-base probe, interpolated between core clock edges).
package km_tb_dpi_pkg;
  timeunit 1ns; timeprecision 1fs;

  import "DPI-C" function real km_tb_clock_ppm(
    input int seed,
    input int id
  );
  import "DPI-C" function real km_tb_clock_phase(
    input int seed,
    input int id
  );
  import "DPI-C" context function int km_tb_init(
    input string test,
    input string case_path,
    input string outdir,
    input int seed,
    input int num_ch,
    input int num_vl,
    input int num_sched,
    input int num_acc,
    input int buf_bytes,
    input int have_probe
  );
  import "DPI-C" context function int km_tb_tick(
    input longint core_cycle,
    input real sim_ns,
    input real dut_ns,
    input int cc_valid,
    input int cc_num,
    input longint cc_start,
    input int ic_valid,
    input int ic_num,
    input longint ic_start,
    input int rst_n
  );
  import "DPI-C" context function int km_tb_final(
    input string meas_name,
    input int meas_rate
  );
  import "DPI-C" function int km_tb_max_cycles();
  import "DPI-C" function int km_tb_bp(input int dir);
  import "DPI-C" function int km_tb_rand_pct(input int pct);
  import "DPI-C" context function void km_tb_wb_done(
    input int tag,
    input int data,
    input int err
  );
  import "DPI-C" function int km_tb_host_tx_poll(
    input  int cls,
    output int channel,
    output int len
  );
  import "DPI-C" function int km_tb_host_tx_byte(
    input int cls,
    input int i
  );
  import "DPI-C" function void km_tb_host_tx_done(
    input int  cls,
    input real dut_ns
  );
  import "DPI-C" function void km_tb_host_tx_abort(input int cls);
  import "DPI-C" function void km_tb_swap_seen(input int sync_ok);
  import "DPI-C" function int km_tb_host_tx_hold(
    input int cls,
    input int pos
  );
  import "DPI-C" function void km_tb_host_rx_byte(
    input int cls,
    input int i,
    input int b
  );
  import "DPI-C" function void km_tb_host_rx_frame(
    input int cls,
    input int ch,
    input int vl,
    input longint ts,
    input int len
  );
  import "DPI-C" function void km_tb_phy_tx_byte(
    input int ch,
    input int rate,
    input int i,
    input int b
  );
  import "DPI-C" function void km_tb_phy_tx_frame(
    input int  ch,
    input int  rate,
    input real sof_sim,
    input real sof_dut,
    input int  err,
    input int  len
  );
  import "DPI-C" function void km_tb_phy_tx_gap(
    input int  ch,
    input int  rate,
    input int  symbols,
    input int  lane,
    input real sof_sim
  );
  import "DPI-C" function int km_tb_phy_rx_poll(
    input  int  ch,
    input  int  rate,
    input  real dut_ns,
    input  real sample_sim,
    output int  lane4,
    output int  err_at
  );
  import "DPI-C" function int km_tb_phy_rx_byte(
    input int ch,
    input int i
  );
  import "DPI-C" function void km_tb_phy_rx_sfd(
    input int  ch,
    input int  rate,
    input real sfd_sim,
    input real sfd_dut
  );
  import "DPI-C" function void km_tb_phy_rx_end(input int ch);
  import "DPI-C" context function void km_tb_irq(
    input int  level,
    input real dut_ns
  );
  import "DPI-C" function int km_tb_clk_gated(input int id);
  import "DPI-C" function int km_tb_clk_stopped(input int id);
  import "DPI-C" function int km_tb_clk_idle(input int id);
  import "DPI-C" function int km_tb_phy_tx_dead(
    input int ch,
    input int rate
  );

  import "DPI-C" function void km_tb_preempt_window(
    input int  ch,
    input int  lower_idx,
    input real t_abort,
    input real t_end,
    input real t_done,
    input real t_miss,
    input real t_shown,
    input real t_due,
    input int  due_cycles,
    input int  decided,
    input int  dec_pick,
    input real t_dec
  );

  // clock ids: core, wishbone, then six per channel (xgmii, gmii, mii; tx, rx)
  localparam int CLK_ID_PHY = 2;
  function automatic int phy_clk_id(input int ch, input int rate, input int rx);
    return CLK_ID_PHY + 6 * ch + 2 * rate + rx;
  endfunction
  bit [63:0] clk_parked = '0;  // set by km_tb_clk when a clock stops for good

  // local time of the block at the last core clock edge, and that edge's simulation time
  real core_edge_ns = 0.0;
  real core_edge_dut = 0.0;
  real core_period_ns = 2.0;

  function automatic real dut_now();
    return core_edge_dut + ($realtime - core_edge_ns) * 2.0 / core_period_ns;
  endfunction
endpackage
