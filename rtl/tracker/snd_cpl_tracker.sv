// =============================================================================
// snd_cpl_tracker.sv
// Tags, completion ring, reassembly checks and timers
// =============================================================================

module snd_cpl_tracker
  import snd_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic      clk,
  input  logic      rst_n,

  snd_cfg_if.unit   cfg,
  snd_ctl_if.unit   ctl,

  snd_tag_if.trk    tag,
  snd_rxc_if.dst    rxc,
  snd_txnp_if.dst   txnp,
  snd_fence_if.dst  fence,

  snd_err_if.src    err,
  output logic      idle
);

endmodule
