// =============================================================================
// snd_pnr_sched.sv
// Flat-port layout wrapper of the downstream scheduler
// =============================================================================

module snd_pnr_sched
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input port_cfg_t [NUM_PORTS-1:0] cfg_port,
    input glb_cfg_t                  cfg_glb,
    input logic                      cfg_tick,

    // Port control
    input logic ctl_link_up,
    input logic ctl_active,
    input logic ctl_gate,
    input logic ctl_flush,

    // Posted requests
    input  logic                  p_req_valid,
    output logic                  p_req_ready,
    input  logic                  p_req_sop,
    input  logic                  p_req_eop,
    input  logic [ TLP_HDR_W-1:0] p_req_hdr,
    input  logic [TLP_DATA_W-1:0] p_req_data,
    input  logic [TLP_KEEP_W-1:0] p_req_keep,

    // Non-posted requests
    input  logic                  np_req_valid,
    output logic                  np_req_ready,
    input  logic                  np_req_sop,
    input  logic                  np_req_eop,
    input  logic [ TLP_HDR_W-1:0] np_req_hdr,
    input  logic [TLP_DATA_W-1:0] np_req_data,
    input  logic [TLP_KEEP_W-1:0] np_req_keep,

    // Completions
    input  logic                  cpl_valid,
    output logic                  cpl_ready,
    input  logic                  cpl_sop,
    input  logic                  cpl_eop,
    input  logic [ TLP_HDR_W-1:0] cpl_hdr,
    input  logic [TLP_DATA_W-1:0] cpl_data,
    input  logic [TLP_KEEP_W-1:0] cpl_keep,

    // Transmit stream
    output logic                  tx_valid,
    input  logic                  tx_ready,
    output logic                  tx_sop,
    output logic                  tx_eop,
    output logic [ TLP_HDR_W-1:0] tx_hdr,
    output logic [TLP_DATA_W-1:0] tx_data,
    output logic [TLP_KEEP_W-1:0] tx_keep,

    // Partner credit limits
    input logic [ FC_TYPES-1:0] fc_inf,
    input logic [ FC_HDR_W-1:0] fc_ph_limit,
    input logic [FC_DATA_W-1:0] fc_pd_limit,
    input logic [ FC_HDR_W-1:0] fc_nph_limit,
    input logic [FC_DATA_W-1:0] fc_npd_limit,
    input logic [ FC_HDR_W-1:0] fc_cplh_limit,
    input logic [FC_DATA_W-1:0] fc_cpld_limit,

    // Issued non-posted tags
    output logic             txnp_valid,
    output logic [TAG_W-1:0] txnp_tag,

    // Errors and status
    output err_vec_t                 err_err,
    output logic                     err_hdr_valid,
    output logic     [TLP_HDR_W-1:0] err_hdr,
    output logic                     idle
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_cfg_if cfg ();
  snd_ctl_if ctl ();
  snd_tlp_if p_req ();
  snd_tlp_if np_req ();
  snd_tlp_if cpl ();
  snd_tlp_if tx ();
  snd_txnp_if txnp ();
  snd_err_if err ();

  assign cfg.port      = cfg_port;
  assign cfg.glb       = cfg_glb;
  assign cfg.tick      = cfg_tick;

  assign ctl.link_up   = ctl_link_up;
  assign ctl.active    = ctl_active;
  assign ctl.gate      = ctl_gate;
  assign ctl.flush     = ctl_flush;

  assign p_req.valid   = p_req_valid;
  assign p_req_ready   = p_req.ready;
  assign p_req.sop     = p_req_sop;
  assign p_req.eop     = p_req_eop;
  assign p_req.hdr     = p_req_hdr;
  assign p_req.data    = p_req_data;
  assign p_req.keep    = p_req_keep;

  assign np_req.valid  = np_req_valid;
  assign np_req_ready  = np_req.ready;
  assign np_req.sop    = np_req_sop;
  assign np_req.eop    = np_req_eop;
  assign np_req.hdr    = np_req_hdr;
  assign np_req.data   = np_req_data;
  assign np_req.keep   = np_req_keep;

  assign cpl.valid     = cpl_valid;
  assign cpl_ready     = cpl.ready;
  assign cpl.sop       = cpl_sop;
  assign cpl.eop       = cpl_eop;
  assign cpl.hdr       = cpl_hdr;
  assign cpl.data      = cpl_data;
  assign cpl.keep      = cpl_keep;

  assign tx_valid      = tx.valid;
  assign tx.ready      = tx_ready;
  assign tx_sop        = tx.sop;
  assign tx_eop        = tx.eop;
  assign tx_hdr        = tx.hdr;
  assign tx_data       = tx.data;
  assign tx_keep       = tx.keep;

  assign txnp_valid    = txnp.valid;
  assign txnp_tag      = txnp.tag;

  assign err_err       = err.err;
  assign err_hdr_valid = err.hdr_valid;
  assign err_hdr       = err.hdr;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_ds_sched #(
      .PORT(0)
  ) u_ds_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ctl          (ctl),
      .p_req        (p_req),
      .np_req       (np_req),
      .cpl          (cpl),
      .tx           (tx),
      .fc_inf       (fc_inf),
      .fc_ph_limit  (fc_ph_limit),
      .fc_pd_limit  (fc_pd_limit),
      .fc_nph_limit (fc_nph_limit),
      .fc_npd_limit (fc_npd_limit),
      .fc_cplh_limit(fc_cplh_limit),
      .fc_cpld_limit(fc_cpld_limit),
      .txnp         (txnp),
      .err          (err),
      .idle         (idle)
  );

endmodule
