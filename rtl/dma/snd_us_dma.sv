// =============================================================================
// snd_us_dma.sv
// Upstream DMA bridge, memory master and completion generator
// =============================================================================

module snd_us_dma
  import snd_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  snd_cfg_if.unit                             cfg,
  snd_ctl_if.dma                              ctl   [NUM_PORTS],

  snd_post_if.dst                             post  [NUM_PORTS],
  snd_np_if.dst                               np    [NUM_PORTS],
  snd_fence_if.src                            fence [NUM_PORTS],
  snd_tlp_if.src                              cpl   [NUM_PORTS],
  snd_err_if.src                              err   [NUM_PORTS],

  // Memory write address
  output logic                                m_axi_awvalid,
  input  logic                                m_axi_awready,
  output logic [MEM_ID_W-1:0]                 m_axi_awid,
  output logic [MEM_ADDR_W-1:0]               m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]                m_axi_awlen,
  output logic [2:0]                          m_axi_awsize,
  output logic [1:0]                          m_axi_awburst,

  // Memory write data
  output logic                                m_axi_wvalid,
  input  logic                                m_axi_wready,
  output logic [MEM_DATA_W-1:0]               m_axi_wdata,
  output logic [MEM_STRB_W-1:0]               m_axi_wstrb,
  output logic                                m_axi_wlast,

  // Memory write response
  input  logic                                m_axi_bvalid,
  output logic                                m_axi_bready,
  input  logic [MEM_ID_W-1:0]                 m_axi_bid,
  input  logic [1:0]                          m_axi_bresp,

  // Memory read address
  output logic                                m_axi_arvalid,
  input  logic                                m_axi_arready,
  output logic [MEM_ID_W-1:0]                 m_axi_arid,
  output logic [MEM_ADDR_W-1:0]               m_axi_araddr,
  output logic [AXI_LEN_W-1:0]                m_axi_arlen,
  output logic [2:0]                          m_axi_arsize,
  output logic [1:0]                          m_axi_arburst,

  // Memory read data
  input  logic                                m_axi_rvalid,
  output logic                                m_axi_rready,
  input  logic [MEM_ID_W-1:0]                 m_axi_rid,
  input  logic [MEM_DATA_W-1:0]               m_axi_rdata,
  input  logic [1:0]                          m_axi_rresp,
  input  logic                                m_axi_rlast,

  // Interrupt messages
  output logic                                msi_valid,
  input  logic                                msi_ready,
  output logic [PORT_W-1:0]                   msi_port,
  output logic [15:0]                         msi_rid,
  output logic [31:0]                         msi_offset,
  output logic [31:0]                         msi_data,
  output logic [NUM_PORTS-1:0][3:0]           intx,

  output logic [NUM_PORTS-1:0]                idle
);

endmodule
