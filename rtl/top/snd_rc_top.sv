// =============================================================================
// snd_rc_top.sv
// Two-port root complex transaction layer top level
// =============================================================================

module snd_rc_top
  import snd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host write address
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [  HOST_ID_W-1:0] s_axi_awid,
    input  logic [HOST_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,

    // Host write data
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    input  logic [HOST_DATA_W-1:0] s_axi_wdata,
    input  logic [HOST_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,

    // Host write response
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    output logic [HOST_ID_W-1:0] s_axi_bid,
    output logic [          1:0] s_axi_bresp,

    // Host read address
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [  HOST_ID_W-1:0] s_axi_arid,
    input  logic [HOST_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,

    // Host read data
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    output logic [  HOST_ID_W-1:0] s_axi_rid,
    output logic [HOST_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,

    // Memory write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  MEM_ID_W-1:0] m_axi_awid,
    output logic [MEM_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,

    // Memory write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [MEM_DATA_W-1:0] m_axi_wdata,
    output logic [MEM_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // Memory write response
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [MEM_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    // Memory read address
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  MEM_ID_W-1:0] m_axi_arid,
    output logic [MEM_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,

    // Memory read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  MEM_ID_W-1:0] m_axi_rid,
    input  logic [MEM_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Interrupt messages and levels
    output logic              msi_valid,
    input  logic              msi_ready,
    output logic [PORT_W-1:0] msi_port,
    output logic [      15:0] msi_rid,
    output logic [      31:0] msi_offset,
    output logic [      31:0] msi_data,
    output logic              irq_err,
    output logic [       3:0] pcie0_intx,
    output logic [       3:0] pcie1_intx,

    // PCIe port 0 transmit
    output logic                  pcie0_tx_valid,
    input  logic                  pcie0_tx_ready,
    output logic                  pcie0_tx_sop,
    output logic                  pcie0_tx_eop,
    output logic [ TLP_HDR_W-1:0] pcie0_tx_hdr,
    output logic [TLP_DATA_W-1:0] pcie0_tx_data,
    output logic [TLP_KEEP_W-1:0] pcie0_tx_keep,

    // PCIe port 0 receive
    input  logic                  pcie0_rx_valid,
    output logic                  pcie0_rx_ready,
    input  logic                  pcie0_rx_sop,
    input  logic                  pcie0_rx_eop,
    input  logic [ TLP_HDR_W-1:0] pcie0_rx_hdr,
    input  logic [TLP_DATA_W-1:0] pcie0_rx_data,
    input  logic [TLP_KEEP_W-1:0] pcie0_rx_keep,

    // PCIe port 0 partner credit limits
    input logic [ FC_TYPES-1:0] pcie0_fc_inf,
    input logic [ FC_HDR_W-1:0] pcie0_fc_ph_limit,
    input logic [FC_DATA_W-1:0] pcie0_fc_pd_limit,
    input logic [ FC_HDR_W-1:0] pcie0_fc_nph_limit,
    input logic [FC_DATA_W-1:0] pcie0_fc_npd_limit,
    input logic [ FC_HDR_W-1:0] pcie0_fc_cplh_limit,
    input logic [FC_DATA_W-1:0] pcie0_fc_cpld_limit,

    // PCIe port 0 own credits
    output logic [ FC_HDR_W-1:0] pcie0_fc_ph_adv,
    output logic [FC_DATA_W-1:0] pcie0_fc_pd_adv,
    output logic [ FC_HDR_W-1:0] pcie0_fc_nph_adv,
    output logic [FC_DATA_W-1:0] pcie0_fc_npd_adv,
    output logic [ FC_HDR_W-1:0] pcie0_fc_cplh_adv,
    output logic [FC_DATA_W-1:0] pcie0_fc_cpld_adv,
    output logic [ FC_HDR_W-1:0] pcie0_fc_ph_alloc,
    output logic [FC_DATA_W-1:0] pcie0_fc_pd_alloc,
    output logic [ FC_HDR_W-1:0] pcie0_fc_nph_alloc,
    output logic [FC_DATA_W-1:0] pcie0_fc_npd_alloc,

    // PCIe port 0 link
    input  logic pcie0_dl_up,
    output logic pcie0_link_disable,

    // PCIe port 1 transmit
    output logic                  pcie1_tx_valid,
    input  logic                  pcie1_tx_ready,
    output logic                  pcie1_tx_sop,
    output logic                  pcie1_tx_eop,
    output logic [ TLP_HDR_W-1:0] pcie1_tx_hdr,
    output logic [TLP_DATA_W-1:0] pcie1_tx_data,
    output logic [TLP_KEEP_W-1:0] pcie1_tx_keep,

    // PCIe port 1 receive
    input  logic                  pcie1_rx_valid,
    output logic                  pcie1_rx_ready,
    input  logic                  pcie1_rx_sop,
    input  logic                  pcie1_rx_eop,
    input  logic [ TLP_HDR_W-1:0] pcie1_rx_hdr,
    input  logic [TLP_DATA_W-1:0] pcie1_rx_data,
    input  logic [TLP_KEEP_W-1:0] pcie1_rx_keep,

    // PCIe port 1 partner credit limits
    input logic [ FC_TYPES-1:0] pcie1_fc_inf,
    input logic [ FC_HDR_W-1:0] pcie1_fc_ph_limit,
    input logic [FC_DATA_W-1:0] pcie1_fc_pd_limit,
    input logic [ FC_HDR_W-1:0] pcie1_fc_nph_limit,
    input logic [FC_DATA_W-1:0] pcie1_fc_npd_limit,
    input logic [ FC_HDR_W-1:0] pcie1_fc_cplh_limit,
    input logic [FC_DATA_W-1:0] pcie1_fc_cpld_limit,

    // PCIe port 1 own credits
    output logic [ FC_HDR_W-1:0] pcie1_fc_ph_adv,
    output logic [FC_DATA_W-1:0] pcie1_fc_pd_adv,
    output logic [ FC_HDR_W-1:0] pcie1_fc_nph_adv,
    output logic [FC_DATA_W-1:0] pcie1_fc_npd_adv,
    output logic [ FC_HDR_W-1:0] pcie1_fc_cplh_adv,
    output logic [FC_DATA_W-1:0] pcie1_fc_cpld_adv,
    output logic [ FC_HDR_W-1:0] pcie1_fc_ph_alloc,
    output logic [FC_DATA_W-1:0] pcie1_fc_pd_alloc,
    output logic [ FC_HDR_W-1:0] pcie1_fc_nph_alloc,
    output logic [FC_DATA_W-1:0] pcie1_fc_npd_alloc,

    // PCIe port 1 link
    input  logic pcie1_dl_up,
    output logic pcie1_link_disable
);

  // ===========================================================================
  // Connections
  // ===========================================================================
  snd_cfg_if cfg ();
  snd_csr_if csr ();
  snd_ctl_if ctl[NUM_PORTS] ();
  snd_tlp_if tx[NUM_PORTS] ();
  snd_tlp_if rx[NUM_PORTS] ();
  snd_tlp_if p_req[NUM_PORTS] ();
  snd_tlp_if np_req[NUM_PORTS] ();
  snd_tlp_if cpl[NUM_PORTS] ();
  snd_tag_if tag[NUM_PORTS] ();
  snd_txnp_if txnp[NUM_PORTS] ();
  snd_rxc_if rxc[NUM_PORTS] ();
  snd_np_if np[NUM_PORTS] ();
  snd_post_if post[NUM_PORTS] ();
  snd_fence_if fence[NUM_PORTS] ();
  snd_err_if err_rx[NUM_PORTS] ();
  snd_err_if err_trk[NUM_PORTS] ();
  snd_err_if err_sched[NUM_PORTS] ();
  snd_err_if err_host[NUM_PORTS] ();
  snd_err_if err_dma[NUM_PORTS] ();

  logic [NUM_PORTS-1:0][ FC_TYPES-1:0] fc_inf;
  logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_ph_limit;
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_pd_limit;
  logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_nph_limit;
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_npd_limit;
  logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_cplh_limit;
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_cpld_limit;
  logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_ph_alloc;
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_pd_alloc;
  logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_nph_alloc;
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_npd_alloc;
  logic [NUM_PORTS-1:0]                dl_up;
  logic [NUM_PORTS-1:0]                link_disable;
  logic [NUM_PORTS-1:0][          3:0] intx;

  logic [NUM_PORTS-1:0]                host_idle;
  logic [NUM_PORTS-1:0]                sched_idle;
  logic [NUM_PORTS-1:0]                trk_idle;
  logic [NUM_PORTS-1:0]                rx_idle;
  logic [NUM_PORTS-1:0]                dma_idle;
  logic [NUM_PORTS-1:0]                port_idle;

  assign port_idle          = host_idle & sched_idle & trk_idle & rx_idle & dma_idle;

  // ===========================================================================
  // Port 0 pins
  // ===========================================================================
  assign pcie0_tx_valid     = tx[0].valid;
  assign tx[0].ready        = pcie0_tx_ready;
  assign pcie0_tx_sop       = tx[0].sop;
  assign pcie0_tx_eop       = tx[0].eop;
  assign pcie0_tx_hdr       = tx[0].hdr;
  assign pcie0_tx_data      = tx[0].data;
  assign pcie0_tx_keep      = tx[0].keep;

  assign rx[0].valid        = pcie0_rx_valid;
  assign pcie0_rx_ready     = rx[0].ready;
  assign rx[0].sop          = pcie0_rx_sop;
  assign rx[0].eop          = pcie0_rx_eop;
  assign rx[0].hdr          = pcie0_rx_hdr;
  assign rx[0].data         = pcie0_rx_data;
  assign rx[0].keep         = pcie0_rx_keep;

  assign fc_inf[0]          = pcie0_fc_inf;
  assign fc_ph_limit[0]     = pcie0_fc_ph_limit;
  assign fc_pd_limit[0]     = pcie0_fc_pd_limit;
  assign fc_nph_limit[0]    = pcie0_fc_nph_limit;
  assign fc_npd_limit[0]    = pcie0_fc_npd_limit;
  assign fc_cplh_limit[0]   = pcie0_fc_cplh_limit;
  assign fc_cpld_limit[0]   = pcie0_fc_cpld_limit;

  assign pcie0_fc_ph_adv    = ADV_PH;
  assign pcie0_fc_pd_adv    = ADV_PD;
  assign pcie0_fc_nph_adv   = ADV_NPH;
  assign pcie0_fc_npd_adv   = ADV_NPD;
  assign pcie0_fc_cplh_adv  = ADV_CPLH;
  assign pcie0_fc_cpld_adv  = ADV_CPLD;
  assign pcie0_fc_ph_alloc  = fc_ph_alloc[0];
  assign pcie0_fc_pd_alloc  = fc_pd_alloc[0];
  assign pcie0_fc_nph_alloc = fc_nph_alloc[0];
  assign pcie0_fc_npd_alloc = fc_npd_alloc[0];

  assign dl_up[0]           = pcie0_dl_up;
  assign pcie0_link_disable = link_disable[0];
  assign pcie0_intx         = intx[0];

  // ===========================================================================
  // Port 1 pins
  // ===========================================================================
  assign pcie1_tx_valid     = tx[1].valid;
  assign tx[1].ready        = pcie1_tx_ready;
  assign pcie1_tx_sop       = tx[1].sop;
  assign pcie1_tx_eop       = tx[1].eop;
  assign pcie1_tx_hdr       = tx[1].hdr;
  assign pcie1_tx_data      = tx[1].data;
  assign pcie1_tx_keep      = tx[1].keep;

  assign rx[1].valid        = pcie1_rx_valid;
  assign pcie1_rx_ready     = rx[1].ready;
  assign rx[1].sop          = pcie1_rx_sop;
  assign rx[1].eop          = pcie1_rx_eop;
  assign rx[1].hdr          = pcie1_rx_hdr;
  assign rx[1].data         = pcie1_rx_data;
  assign rx[1].keep         = pcie1_rx_keep;

  assign fc_inf[1]          = pcie1_fc_inf;
  assign fc_ph_limit[1]     = pcie1_fc_ph_limit;
  assign fc_pd_limit[1]     = pcie1_fc_pd_limit;
  assign fc_nph_limit[1]    = pcie1_fc_nph_limit;
  assign fc_npd_limit[1]    = pcie1_fc_npd_limit;
  assign fc_cplh_limit[1]   = pcie1_fc_cplh_limit;
  assign fc_cpld_limit[1]   = pcie1_fc_cpld_limit;

  assign pcie1_fc_ph_adv    = ADV_PH;
  assign pcie1_fc_pd_adv    = ADV_PD;
  assign pcie1_fc_nph_adv   = ADV_NPH;
  assign pcie1_fc_npd_adv   = ADV_NPD;
  assign pcie1_fc_cplh_adv  = ADV_CPLH;
  assign pcie1_fc_cpld_adv  = ADV_CPLD;
  assign pcie1_fc_ph_alloc  = fc_ph_alloc[1];
  assign pcie1_fc_pd_alloc  = fc_pd_alloc[1];
  assign pcie1_fc_nph_alloc = fc_nph_alloc[1];
  assign pcie1_fc_npd_alloc = fc_npd_alloc[1];

  assign dl_up[1]           = pcie1_dl_up;
  assign pcie1_link_disable = link_disable[1];
  assign pcie1_intx         = intx[1];

  // ===========================================================================
  // Units shared by both ports
  // ===========================================================================
  snd_host_bridge u_host_bridge (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .cfg          (cfg),
      .ctl          (ctl),
      .p_req        (p_req),
      .np_req       (np_req),
      .tag          (tag),
      .err          (err_host),
      .idle         (host_idle)
  );

  snd_us_dma u_us_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ctl          (ctl),
      .post         (post),
      .np           (np),
      .fence        (fence),
      .cpl          (cpl),
      .err          (err_dma),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .msi_valid    (msi_valid),
      .msi_ready    (msi_ready),
      .msi_port     (msi_port),
      .msi_rid      (msi_rid),
      .msi_offset   (msi_offset),
      .msi_data     (msi_data),
      .intx         (intx),
      .idle         (dma_idle)
  );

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
      .idle       (port_idle),
      .intx       (intx)
  );

  // ===========================================================================
  // Per-port units
  // ===========================================================================
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    snd_ds_sched #(
        .PORT(port)
    ) u_ds_sched (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .ctl          (ctl[port]),
        .p_req        (p_req[port]),
        .np_req       (np_req[port]),
        .cpl          (cpl[port]),
        .tx           (tx[port]),
        .fc_inf       (fc_inf[port]),
        .fc_ph_limit  (fc_ph_limit[port]),
        .fc_pd_limit  (fc_pd_limit[port]),
        .fc_nph_limit (fc_nph_limit[port]),
        .fc_npd_limit (fc_npd_limit[port]),
        .fc_cplh_limit(fc_cplh_limit[port]),
        .fc_cpld_limit(fc_cpld_limit[port]),
        .txnp         (txnp[port]),
        .err          (err_sched[port]),
        .idle         (sched_idle[port])
    );

    snd_cpl_tracker #(
        .PORT(port)
    ) u_cpl_tracker (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .ctl  (ctl[port]),
        .tag  (tag[port]),
        .rxc  (rxc[port]),
        .txnp (txnp[port]),
        .fence(fence[port]),
        .err  (err_trk[port]),
        .idle (trk_idle[port])
    );

    snd_rx_check #(
        .PORT(port)
    ) u_rx_check (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg         (cfg),
        .ctl         (ctl[port]),
        .rx          (rx[port]),
        .rxc         (rxc[port]),
        .np          (np[port]),
        .post        (post[port]),
        .fence       (fence[port]),
        .fc_ph_alloc (fc_ph_alloc[port]),
        .fc_pd_alloc (fc_pd_alloc[port]),
        .fc_nph_alloc(fc_nph_alloc[port]),
        .fc_npd_alloc(fc_npd_alloc[port]),
        .err         (err_rx[port]),
        .idle        (rx_idle[port])
    );
  end

endmodule
