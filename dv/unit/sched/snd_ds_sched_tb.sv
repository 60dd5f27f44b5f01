// =============================================================================
// snd_ds_sched_tb.sv
// Flat-port harness of one downstream scheduler
// =============================================================================

module snd_ds_sched_tb
  import snd_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Modes and port state
  input  logic                  tick,
  input  logic                  ro_en,
  input  logic [CTO_W-1:0]      cto_us,
  input  logic                  link_up,
  input  logic                  active,
  input  logic                  flush,

  // Posted requests
  input  logic                  p_valid,
  output logic                  p_ready,
  input  logic                  p_sop,
  input  logic                  p_eop,
  input  logic [TLP_HDR_W-1:0]  p_hdr,
  input  logic [TLP_DATA_W-1:0] p_data,
  input  logic [TLP_KEEP_W-1:0] p_keep,

  // Non-posted requests
  input  logic                  np_valid,
  output logic                  np_ready,
  input  logic                  np_sop,
  input  logic                  np_eop,
  input  logic [TLP_HDR_W-1:0]  np_hdr,
  input  logic [TLP_DATA_W-1:0] np_data,
  input  logic [TLP_KEEP_W-1:0] np_keep,

  // Completions
  input  logic                  cpl_valid,
  output logic                  cpl_ready,
  input  logic                  cpl_sop,
  input  logic                  cpl_eop,
  input  logic [TLP_HDR_W-1:0]  cpl_hdr,
  input  logic [TLP_DATA_W-1:0] cpl_data,
  input  logic [TLP_KEEP_W-1:0] cpl_keep,

  // Transmit stream
  output logic                  tx_valid,
  input  logic                  tx_ready,
  output logic                  tx_sop,
  output logic                  tx_eop,
  output logic [TLP_HDR_W-1:0]  tx_hdr,
  output logic [TLP_DATA_W-1:0] tx_data,
  output logic [TLP_KEEP_W-1:0] tx_keep,

  // Partner credit limits
  input  logic [FC_TYPES-1:0]   fc_inf,
  input  logic [FC_HDR_W-1:0]   fc_ph_limit,
  input  logic [FC_DATA_W-1:0]  fc_pd_limit,
  input  logic [FC_HDR_W-1:0]   fc_nph_limit,
  input  logic [FC_DATA_W-1:0]  fc_npd_limit,
  input  logic [FC_HDR_W-1:0]   fc_cplh_limit,
  input  logic [FC_DATA_W-1:0]  fc_cpld_limit,

  output logic                  txnp_valid,
  output logic [TAG_W-1:0]      txnp_tag,
  output logic                  stall_err,
  output logic                  idle
);

  localparam int PORT = 1;

  snd_cfg_if  cfg ();
  snd_ctl_if  ctl ();
  snd_tlp_if  p_req ();
  snd_tlp_if  np_req ();
  snd_tlp_if  cpl ();
  snd_tlp_if  tx ();
  snd_txnp_if txnp ();
  snd_err_if  err ();

  // Modes
  always_comb begin
    cfg.port               = '0;
    cfg.port[PORT].ro_en   = ro_en;
    cfg.port[PORT].cto_us  = cto_us;
    cfg.glb                = '0;
    cfg.tick               = tick;
  end

  assign ctl.link_up = link_up;
  assign ctl.active  = active;
  assign ctl.gate    = !active;
  assign ctl.flush   = flush;

  // Sources
  assign p_req.valid  = p_valid;
  assign p_req.sop    = p_sop;
  assign p_req.eop    = p_eop;
  assign p_req.hdr    = p_hdr;
  assign p_req.data   = p_data;
  assign p_req.keep   = p_keep;
  assign p_ready      = p_req.ready;

  assign np_req.valid = np_valid;
  assign np_req.sop   = np_sop;
  assign np_req.eop   = np_eop;
  assign np_req.hdr   = np_hdr;
  assign np_req.data  = np_data;
  assign np_req.keep  = np_keep;
  assign np_ready     = np_req.ready;

  assign cpl.valid    = cpl_valid;
  assign cpl.sop      = cpl_sop;
  assign cpl.eop      = cpl_eop;
  assign cpl.hdr      = cpl_hdr;
  assign cpl.data     = cpl_data;
  assign cpl.keep     = cpl_keep;
  assign cpl_ready    = cpl.ready;

  // Transmit
  assign tx_valid     = tx.valid;
  assign tx.ready     = tx_ready;
  assign tx_sop       = tx.sop;
  assign tx_eop       = tx.eop;
  assign tx_hdr       = tx.hdr;
  assign tx_data      = tx.data;
  assign tx_keep      = tx.keep;

  assign txnp_valid   = txnp.valid;
  assign txnp_tag     = txnp.tag;
  assign stall_err    = err.err[ERR_TX_STALL];

  snd_ds_sched #(
    .PORT (PORT)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .ctl           (ctl),
    .p_req         (p_req),
    .np_req        (np_req),
    .cpl           (cpl),
    .tx            (tx),
    .fc_inf        (fc_inf),
    .fc_ph_limit   (fc_ph_limit),
    .fc_pd_limit   (fc_pd_limit),
    .fc_nph_limit  (fc_nph_limit),
    .fc_npd_limit  (fc_npd_limit),
    .fc_cplh_limit (fc_cplh_limit),
    .fc_cpld_limit (fc_cpld_limit),
    .txnp          (txnp),
    .err           (err),
    .idle          (idle)
  );

endmodule
