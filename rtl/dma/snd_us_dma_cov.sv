// =============================================================================
// snd_us_dma_cov.sv
// Memory port depth, staging and interrupt cover points
// =============================================================================

module snd_us_dma_cov
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Memory port
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic                     m_axi_rlast,
    input logic [              1:0] m_axi_rresp,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [              1:0] m_axi_bresp,
    input logic [OUTSTANDING_W-1:0] writes_outstanding,

    // Staging and requests
    input logic [NUM_PORTS-1:0] slot_room,
    input logic [NUM_PORTS-1:0] ur_error,
    input logic [NUM_PORTS-1:0] ca_error,

    // Interrupts
    input logic                      msi_valid,
    input logic                      msi_ready,
    input logic [NUM_PORTS-1:0][3:0] intx,
    input logic [NUM_PORTS-1:0]      drained
);

  localparam int READS_W = 7;

  // ===========================================================================
  // Memory port depth
  // ===========================================================================
  logic [READS_W-1:0] reads_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= '0;
    end else begin
      reads_outstanding <= reads_outstanding + READS_W'(m_axi_arvalid && m_axi_arready) -
                           READS_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  c_writes_32_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) int'(writes_outstanding) == WRITES_MAX);

  c_reads_32_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) int'(reads_outstanding) == STAGE_SLOTS);

  c_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  c_bresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);

  c_rresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  // ===========================================================================
  // Staging and device read answers
  // ===========================================================================
  c_staging_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_room != '1);

  c_staging_full_both :
  cover property (@(posedge clk) disable iff (!rst_n) slot_room == '0);

  c_ur_completion :
  cover property (@(posedge clk) disable iff (!rst_n) ur_error != '0);

  c_ca_completion :
  cover property (@(posedge clk) disable iff (!rst_n) ca_error != '0);

  // ===========================================================================
  // Interrupts and drain
  // ===========================================================================
  c_msi_sent :
  cover property (@(posedge clk) disable iff (!rst_n) msi_valid && msi_ready);

  c_msi_held :
  cover property (@(posedge clk) disable iff (!rst_n) msi_valid && !msi_ready);

  c_intx_asserted :
  cover property (@(posedge clk) disable iff (!rst_n) intx != '0);

  c_drain_ended :
  cover property (@(posedge clk) disable iff (!rst_n) drained != '0);

endmodule

bind snd_us_dma snd_us_dma_cov u_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_bresp       (m_axi_bresp),
    .writes_outstanding(outstanding),
    .slot_room         ({g_read[1].u_rdq.slot_room, g_read[0].u_rdq.slot_room}),
    .ur_error          (ur_error),
    .ca_error          (ca_error),
    .msi_valid         (msi_valid),
    .msi_ready         (msi_ready),
    .intx              (intx),
    .drained           (drained)
);
