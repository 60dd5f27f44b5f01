// =============================================================================
// snd_host_bridge.sv
// Host AXI4 slave, decode, splitting and response engines
// =============================================================================

module snd_host_bridge
  import snd_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Host write address
  input  logic                   s_axi_awvalid,
  output logic                   s_axi_awready,
  input  logic [HOST_ID_W-1:0]   s_axi_awid,
  input  logic [HOST_ADDR_W-1:0] s_axi_awaddr,
  input  logic [AXI_LEN_W-1:0]   s_axi_awlen,
  input  logic [2:0]             s_axi_awsize,
  input  logic [1:0]             s_axi_awburst,

  // Host write data
  input  logic                   s_axi_wvalid,
  output logic                   s_axi_wready,
  input  logic [HOST_DATA_W-1:0] s_axi_wdata,
  input  logic [HOST_STRB_W-1:0] s_axi_wstrb,
  input  logic                   s_axi_wlast,

  // Host write response
  output logic                   s_axi_bvalid,
  input  logic                   s_axi_bready,
  output logic [HOST_ID_W-1:0]   s_axi_bid,
  output logic [1:0]             s_axi_bresp,

  // Host read address
  input  logic                   s_axi_arvalid,
  output logic                   s_axi_arready,
  input  logic [HOST_ID_W-1:0]   s_axi_arid,
  input  logic [HOST_ADDR_W-1:0] s_axi_araddr,
  input  logic [AXI_LEN_W-1:0]   s_axi_arlen,
  input  logic [2:0]             s_axi_arsize,
  input  logic [1:0]             s_axi_arburst,

  // Host read data
  output logic                   s_axi_rvalid,
  input  logic                   s_axi_rready,
  output logic [HOST_ID_W-1:0]   s_axi_rid,
  output logic [HOST_DATA_W-1:0] s_axi_rdata,
  output logic [1:0]             s_axi_rresp,
  output logic                   s_axi_rlast,

  // Units
  snd_cfg_if.unit                cfg,
  snd_ctl_if.unit                ctl    [NUM_PORTS],
  snd_tlp_if.src                 p_req  [NUM_PORTS],
  snd_tlp_if.src                 np_req [NUM_PORTS],
  snd_tag_if.host                tag    [NUM_PORTS],
  snd_err_if.src                 err    [NUM_PORTS],
  output logic [NUM_PORTS-1:0]   idle
);

endmodule
