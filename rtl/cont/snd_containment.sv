// =============================================================================
// snd_containment.sv
// Error classes, first-error log and per-port containment
// =============================================================================

module snd_containment
  import snd_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  snd_cfg_if.unit              cfg,
  snd_ctl_if.cont              ctl       [NUM_PORTS],

  // Error sources
  snd_err_if.dst               err_rx    [NUM_PORTS],
  snd_err_if.dst               err_trk   [NUM_PORTS],
  snd_err_if.dst               err_sched [NUM_PORTS],
  snd_err_if.dst               err_host  [NUM_PORTS],
  snd_err_if.dst               err_dma   [NUM_PORTS],

  snd_csr_if.cont              csr,

  // Link control
  input  logic [NUM_PORTS-1:0] dl_up,
  output logic [NUM_PORTS-1:0] link_disable,

  output logic                 irq_err
);

endmodule
