// Assertions for km_sync_tx (simulation and lint only), bound into every instance.
// Slots hold until taken; an IN slot is never handed over for a dispatch already passed.
module km_sync_tx_chk
  import km_pkg::*;
(
    input logic                      clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         [NUM_CH-1:0] ch_en,
    input km_ns_t                    now,
    input logic         [NUM_CH-1:0] slot_vld_o,
    input logic         [NUM_CH-1:0] slot_rdy_i,
    input km_pcf_slot_t [NUM_CH-1:0] slot_o
);

  localparam int LOAD_NS = 4;  // two cycles from the check to the slot

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_vld_o[c] && !slot_rdy_i[c] && ch_en[c] |=> slot_vld_o[c] && $stable(
        slot_o[c]
    ))
    else $error("km_sync_tx: PCF slot of ch%0d changed before it was taken", c);

    a_in_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        slot_vld_o[c]
    ) && slot_o[c].f.pcf_type == PCF_IN |-> km_time_ge(
        slot_o[c].dispatch_ns + km_ns_t'(LOAD_NS), now
    ))
    else $error("km_sync_tx: IN slot of ch%0d handed over after its dispatch", c);
  end

endmodule

bind km_sync_tx km_sync_tx_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ch_en     (regs_i.ch_en),
    .now       (time_i.ns),
    .slot_vld_o(slot_vld_o),
    .slot_rdy_i(slot_rdy_i),
    .slot_o    (slot_o)
);
