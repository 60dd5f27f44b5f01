// =============================================================================
// snd_pnr_regs.sv
// Flat-port layout wrapper of the register file
// =============================================================================

module snd_pnr_regs
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Configuration
    output port_cfg_t [NUM_PORTS-1:0] cfg_port,
    output glb_cfg_t                  cfg_glb,
    output logic                      cfg_tick,

    // Containment status and controls
    input  port_state_e [NUM_PORTS-1:0]                csr_state,
    input  logic        [NUM_PORTS-1:0]                csr_link_up,
    input  err_vec_t    [NUM_PORTS-1:0]                csr_err_status,
    input  logic        [NUM_PORTS-1:0]                csr_log_valid,
    input  err_code_e   [NUM_PORTS-1:0]                csr_log_code,
    input  logic        [NUM_PORTS-1:0][TLP_HDR_W-1:0] csr_log_hdr,
    input  logic        [NUM_PORTS-1:0]                csr_release_pending,
    output err_vec_t    [NUM_PORTS-1:0]                csr_err_mask,
    output err_vec_t    [NUM_PORTS-1:0]                csr_err_clear,
    output logic        [NUM_PORTS-1:0]                csr_log_clear,
    output logic        [NUM_PORTS-1:0]                csr_release_port,

    // Status inputs
    input logic [NUM_PORTS-1:0]      idle,
    input logic [NUM_PORTS-1:0][3:0] intx
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  snd_cfg_if cfg ();
  snd_csr_if csr ();

  assign cfg_port            = cfg.port;
  assign cfg_glb             = cfg.glb;
  assign cfg_tick            = cfg.tick;

  assign csr.state           = csr_state;
  assign csr.link_up         = csr_link_up;
  assign csr.err_status      = csr_err_status;
  assign csr.log_valid       = csr_log_valid;
  assign csr.log_code        = csr_log_code;
  assign csr.log_hdr         = csr_log_hdr;
  assign csr.release_pending = csr_release_pending;
  assign csr_err_mask        = csr.err_mask;
  assign csr_err_clear       = csr.err_clear;
  assign csr_log_clear       = csr.log_clear;
  assign csr_release_port    = csr.release_port;

  // ===========================================================================
  // Unit
  // ===========================================================================
  snd_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg),
      .csr        (csr),
      .idle       (idle),
      .intx       (intx)
  );

endmodule
