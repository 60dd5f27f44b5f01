// =============================================================================
// snd_rx_check.sv
// Receive parse, checks, posted buffer and credit return
// =============================================================================

module snd_rx_check
  import snd_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                  clk,
  input  logic                  rst_n,

  snd_cfg_if.unit               cfg,
  snd_ctl_if.unit               ctl,

  // Receive stream
  snd_tlp_if.dst                rx,

  // Classified traffic
  snd_rxc_if.src                rxc,
  snd_np_if.src                 np,
  snd_post_if.src               post,
  snd_fence_if.dst              fence,

  // Credits allocated to the partner, cumulative
  output logic [FC_HDR_W-1:0]   fc_ph_alloc,
  output logic [FC_DATA_W-1:0]  fc_pd_alloc,
  output logic [FC_HDR_W-1:0]   fc_nph_alloc,
  output logic [FC_DATA_W-1:0]  fc_npd_alloc,

  snd_err_if.src                err,
  output logic                  idle
);

endmodule
