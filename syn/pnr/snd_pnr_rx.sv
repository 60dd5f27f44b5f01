// =============================================================================
// snd_pnr_rx.sv
// Flat-port layout wrapper of the receive checker
// =============================================================================

module snd_pnr_rx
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

    // Receive stream
    input  logic                  rx_valid,
    output logic                  rx_ready,
    input  logic                  rx_sop,
    input  logic                  rx_eop,
    input  logic [ TLP_HDR_W-1:0] rx_hdr,
    input  logic [TLP_DATA_W-1:0] rx_data,
    input  logic [TLP_KEEP_W-1:0] rx_keep,

    // Classified completions
    output logic                  rxc_valid,
    output logic                  rxc_sop,
    output logic                  rxc_eop,
    output logic [ TLP_HDR_W-1:0] rxc_hdr,
    output logic [TLP_DATA_W-1:0] rxc_data,
    output logic [TLP_KEEP_W-1:0] rxc_keep,
    output logic                  rxc_bad,
    output logic                  rxc_poison,
    output logic [     SEQ_W-1:0] rxc_stamp,
    output logic                  rxc_no_wait,
    output logic                  rxc_busy,

    // Non-posted requests
    output logic                 np_valid,
    output logic [TLP_HDR_W-1:0] np_hdr,
    output logic [    SEQ_W-1:0] np_stamp,
    output logic                 np_unsup,
    input  logic                 np_free,

    // Posted requests and their payload
    output logic                  post_valid,
    input  logic                  post_ready,
    output logic [ TLP_HDR_W-1:0] post_hdr,
    output logic [PRX_HALF_W-1:0] post_base,
    input  logic                  post_rd_en,
    input  logic [PRX_HALF_W-1:0] post_rd_half,
    output logic [MEM_DATA_W-1:0] post_rd_data,
    input  logic                  post_free,

    // Retired device writes
    input logic [SEQ_W-1:0] fence_retired,

    // Credits allocated to the partner
    output logic [ FC_HDR_W-1:0] fc_ph_alloc,
    output logic [FC_DATA_W-1:0] fc_pd_alloc,
    output logic [ FC_HDR_W-1:0] fc_nph_alloc,
    output logic [FC_DATA_W-1:0] fc_npd_alloc,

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
  snd_tlp_if rx ();
  snd_rxc_if rxc ();
  snd_np_if np ();
  snd_post_if post ();
  snd_fence_if fence ();
  snd_err_if err ();

  assign cfg.port      = cfg_port;
  assign cfg.glb       = cfg_glb;
  assign cfg.tick      = cfg_tick;

  assign ctl.link_up   = ctl_link_up;
  assign ctl.active    = ctl_active;
  assign ctl.gate      = ctl_gate;
  assign ctl.flush     = ctl_flush;

  assign rx.valid      = rx_valid;
  assign rx_ready      = rx.ready;
  assign rx.sop        = rx_sop;
  assign rx.eop        = rx_eop;
  assign rx.hdr        = rx_hdr;
  assign rx.data       = rx_data;
  assign rx.keep       = rx_keep;

  assign rxc_valid     = rxc.valid;
  assign rxc_sop       = rxc.sop;
  assign rxc_eop       = rxc.eop;
  assign rxc_hdr       = rxc.hdr;
  assign rxc_data      = rxc.data;
  assign rxc_keep      = rxc.keep;
  assign rxc_bad       = rxc.bad;
  assign rxc_poison    = rxc.poison;
  assign rxc_stamp     = rxc.stamp;
  assign rxc_no_wait   = rxc.no_wait;
  assign rxc_busy      = rxc.busy;

  assign np_valid      = np.valid;
  assign np_hdr        = np.hdr;
  assign np_stamp      = np.stamp;
  assign np_unsup      = np.unsup;
  assign np.free       = np_free;

  assign post_valid    = post.valid;
  assign post.ready    = post_ready;
  assign post_hdr      = post.hdr;
  assign post_base     = post.base;
  assign post.rd_en    = post_rd_en;
  assign post.rd_half  = post_rd_half;
  assign post_rd_data  = post.rd_data;
  assign post.free     = post_free;

  assign fence.retired = fence_retired;

  assign err_err       = err.err;
  assign err_hdr_valid = err.hdr_valid;
  assign err_hdr       = err.hdr;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_rx_check #(
      .PORT(0)
  ) u_rx_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .ctl         (ctl),
      .rx          (rx),
      .rxc         (rxc),
      .np          (np),
      .post        (post),
      .fence       (fence),
      .fc_ph_alloc (fc_ph_alloc),
      .fc_pd_alloc (fc_pd_alloc),
      .fc_nph_alloc(fc_nph_alloc),
      .fc_npd_alloc(fc_npd_alloc),
      .err         (err),
      .idle        (idle)
  );

endmodule
