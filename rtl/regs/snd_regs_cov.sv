// =============================================================================
// snd_regs_cov.sv
// Register access and mode change cover points
// =============================================================================

module snd_regs_cov
  import snd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic                      apb_pslverr,
    input port_cfg_t [NUM_PORTS-1:0] port_cfg,
    input logic      [NUM_PORTS-1:0] idle,
    input logic      [NUM_PORTS-1:0] release_port,
    input logic      [NUM_PORTS-1:0] log_clear
);

  logic                 access;
  mps_e [NUM_PORTS-1:0] mps_q;
  logic [NUM_PORTS-1:0] mps_changed;

  assign access = apb_psel && apb_penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mps_q <= {NUM_PORTS{MPS_128}};
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        mps_q[p] <= port_cfg[p].mps;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      mps_changed[p] = (mps_q[p] != port_cfg[p].mps) && idle[p];
    end
  end

  // ===========================================================================
  // Accesses
  // ===========================================================================
  c_apb_write :
  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pwrite && !apb_pslverr);

  c_apb_read :
  cover property (@(posedge clk) disable iff (!rst_n) access && !apb_pwrite && !apb_pslverr);

  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pslverr);

  // ===========================================================================
  // Modes and control
  // ===========================================================================
  c_mps_change_idle :
  cover property (@(posedge clk) disable iff (!rst_n) mps_changed != '0);

  c_release_written :
  cover property (@(posedge clk) disable iff (!rst_n) release_port != '0);

  c_log_clear_written :
  cover property (@(posedge clk) disable iff (!rst_n) log_clear != '0);

endmodule

bind snd_regs snd_regs_cov u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_pslverr (apb_pslverr),
    .port_cfg    (cfg.port),
    .idle        (idle),
    .release_port(csr.release_port),
    .log_clear   (csr.log_clear)
);
