// =============================================================================
// snd_pnr_cont.sv
// Flat-port layout wrapper of the containment unit
// =============================================================================

module snd_pnr_cont
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input port_cfg_t [NUM_PORTS-1:0] cfg_port,
    input glb_cfg_t                  cfg_glb,
    input logic                      cfg_tick,

    // Port control
    output logic [NUM_PORTS-1:0] ctl_link_up,
    output logic [NUM_PORTS-1:0] ctl_active,
    output logic [NUM_PORTS-1:0] ctl_gate,
    output logic [NUM_PORTS-1:0] ctl_contained,
    output logic [NUM_PORTS-1:0] ctl_flush,
    input  logic [NUM_PORTS-1:0] ctl_drained,

    // Error sources
    input err_vec_t [NUM_PORTS-1:0]                err_rx_err,
    input logic     [NUM_PORTS-1:0]                err_rx_hdr_valid,
    input logic     [NUM_PORTS-1:0][TLP_HDR_W-1:0] err_rx_hdr,
    input err_vec_t [NUM_PORTS-1:0]                err_trk_err,
    input logic     [NUM_PORTS-1:0]                err_trk_hdr_valid,
    input logic     [NUM_PORTS-1:0][TLP_HDR_W-1:0] err_trk_hdr,
    input err_vec_t [NUM_PORTS-1:0]                err_sched_err,
    input logic     [NUM_PORTS-1:0]                err_sched_hdr_valid,
    input logic     [NUM_PORTS-1:0][TLP_HDR_W-1:0] err_sched_hdr,
    input err_vec_t [NUM_PORTS-1:0]                err_host_err,
    input logic     [NUM_PORTS-1:0]                err_host_hdr_valid,
    input logic     [NUM_PORTS-1:0][TLP_HDR_W-1:0] err_host_hdr,
    input err_vec_t [NUM_PORTS-1:0]                err_dma_err,
    input logic     [NUM_PORTS-1:0]                err_dma_hdr_valid,
    input logic     [NUM_PORTS-1:0][TLP_HDR_W-1:0] err_dma_hdr,

    // Status toward the registers
    output port_state_e [NUM_PORTS-1:0]                csr_state,
    output logic        [NUM_PORTS-1:0]                csr_link_up,
    output err_vec_t    [NUM_PORTS-1:0]                csr_err_status,
    output logic        [NUM_PORTS-1:0]                csr_log_valid,
    output err_code_e   [NUM_PORTS-1:0]                csr_log_code,
    output logic        [NUM_PORTS-1:0][TLP_HDR_W-1:0] csr_log_hdr,
    output logic        [NUM_PORTS-1:0]                csr_release_pending,
    input  err_vec_t    [NUM_PORTS-1:0]                csr_err_mask,
    input  err_vec_t    [NUM_PORTS-1:0]                csr_err_clear,
    input  logic        [NUM_PORTS-1:0]                csr_log_clear,
    input  logic        [NUM_PORTS-1:0]                csr_release_port,

    // Link control
    input  logic [NUM_PORTS-1:0] dl_up,
    output logic [NUM_PORTS-1:0] link_disable,

    output logic irq_err
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_cfg_if cfg ();
  snd_csr_if csr ();
  snd_ctl_if ctl[NUM_PORTS] ();
  snd_err_if err_rx[NUM_PORTS] ();
  snd_err_if err_trk[NUM_PORTS] ();
  snd_err_if err_sched[NUM_PORTS] ();
  snd_err_if err_host[NUM_PORTS] ();
  snd_err_if err_dma[NUM_PORTS] ();

  assign cfg.port            = cfg_port;
  assign cfg.glb             = cfg_glb;
  assign cfg.tick            = cfg_tick;

  assign csr_state           = csr.state;
  assign csr_link_up         = csr.link_up;
  assign csr_err_status      = csr.err_status;
  assign csr_log_valid       = csr.log_valid;
  assign csr_log_code        = csr.log_code;
  assign csr_log_hdr         = csr.log_hdr;
  assign csr_release_pending = csr.release_pending;
  assign csr.err_mask        = csr_err_mask;
  assign csr.err_clear       = csr_err_clear;
  assign csr.log_clear       = csr_log_clear;
  assign csr.release_port    = csr_release_port;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign ctl_link_up[port]         = ctl[port].link_up;
    assign ctl_active[port]          = ctl[port].active;
    assign ctl_gate[port]            = ctl[port].gate;
    assign ctl_contained[port]       = ctl[port].contained;
    assign ctl_flush[port]           = ctl[port].flush;
    assign ctl[port].drained         = ctl_drained[port];

    assign err_rx[port].err          = err_rx_err[port];
    assign err_rx[port].hdr_valid    = err_rx_hdr_valid[port];
    assign err_rx[port].hdr          = err_rx_hdr[port];
    assign err_trk[port].err         = err_trk_err[port];
    assign err_trk[port].hdr_valid   = err_trk_hdr_valid[port];
    assign err_trk[port].hdr         = err_trk_hdr[port];
    assign err_sched[port].err       = err_sched_err[port];
    assign err_sched[port].hdr_valid = err_sched_hdr_valid[port];
    assign err_sched[port].hdr       = err_sched_hdr[port];
    assign err_host[port].err        = err_host_err[port];
    assign err_host[port].hdr_valid  = err_host_hdr_valid[port];
    assign err_host[port].hdr        = err_host_hdr[port];
    assign err_dma[port].err         = err_dma_err[port];
    assign err_dma[port].hdr_valid   = err_dma_hdr_valid[port];
    assign err_dma[port].hdr         = err_dma_hdr[port];
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_containment u_containment (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .ctl         (ctl),
      .err_rx      (err_rx),
      .err_trk     (err_trk),
      .err_sched   (err_sched),
      .err_host    (err_host),
      .err_dma     (err_dma),
      .csr         (csr),
      .dl_up       (dl_up),
      .link_disable(link_disable),
      .irq_err     (irq_err)
  );

endmodule
