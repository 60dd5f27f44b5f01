// =============================================================================
// snd_regs_chk.sv
// APB, timebase and timeout range assertions
// =============================================================================

module snd_regs_chk
  import snd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            apb_psel,
    input logic                            apb_penable,
    input logic                            apb_pready,
    input logic                            apb_pslverr,
    input logic                            tick,
    input logic [NUM_PORTS-1:0][CTO_W-1:0] cto_us
);

  // ===========================================================================
  // APB
  // ===========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready && apb_psel && apb_penable);

  // ===========================================================================
  // Timebase
  // ===========================================================================
  a_tick_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !tick);

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n) tick |=> !tick [* TICK_CYCLES - 1] ##1 tick);

  // ===========================================================================
  // Completion timeout range
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_cto_range :
    assert property (@(posedge clk) disable iff (!rst_n) cto_us[p] >= CTO_MIN_US && cto_us[p] <= CTO_MAX_US);
  end

endmodule

bind snd_regs snd_regs_chk u_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .tick       (tick_q),
    .cto_us     (cto_q)
);
