// =============================================================================
// snd_ds_sched.sv
// Downstream P, NP and Cpl queues, ordering and credits
// =============================================================================

module snd_ds_sched
  import snd_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                 clk,
  input  logic                 rst_n,

  snd_cfg_if.unit              cfg,
  snd_ctl_if.unit              ctl,

  // Request and completion sources
  snd_tlp_if.dst               p_req,
  snd_tlp_if.dst               np_req,
  snd_tlp_if.dst               cpl,

  // Transmit stream
  snd_tlp_if.src               tx,

  // Partner credit limits
  input  logic [FC_TYPES-1:0]  fc_inf,
  input  logic [FC_HDR_W-1:0]  fc_ph_limit,
  input  logic [FC_DATA_W-1:0] fc_pd_limit,
  input  logic [FC_HDR_W-1:0]  fc_nph_limit,
  input  logic [FC_DATA_W-1:0] fc_npd_limit,
  input  logic [FC_HDR_W-1:0]  fc_cplh_limit,
  input  logic [FC_DATA_W-1:0] fc_cpld_limit,

  snd_txnp_if.src              txnp,
  snd_err_if.src               err,
  output logic                 idle
);

endmodule
