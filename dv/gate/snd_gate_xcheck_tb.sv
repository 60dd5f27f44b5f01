// =============================================================================
// snd_gate_xcheck_tb.sv
// Netlist reset from X, control outputs known
// =============================================================================

`timescale 1ns / 10ps

module snd_gate_xcheck_tb;
  import snd_pkg::*;

  localparam real CLOCK_NS = 12.5;
  localparam int RESET_CYCLES = 8;
  localparam int AFTER_CYCLES = 16;
  localparam int CONTROL_COUNT = 22;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;

  logic                   s_axi_awvalid;
  logic [  HOST_ID_W-1:0] s_axi_awid;
  logic [HOST_ADDR_W-1:0] s_axi_awaddr;
  logic [  AXI_LEN_W-1:0] s_axi_awlen;
  logic [            2:0] s_axi_awsize;
  logic [            1:0] s_axi_awburst;
  logic                   s_axi_wvalid;
  logic [HOST_DATA_W-1:0] s_axi_wdata;
  logic [HOST_STRB_W-1:0] s_axi_wstrb;
  logic                   s_axi_wlast;
  logic                   s_axi_bready;
  logic                   s_axi_arvalid;
  logic [  HOST_ID_W-1:0] s_axi_arid;
  logic [HOST_ADDR_W-1:0] s_axi_araddr;
  logic [  AXI_LEN_W-1:0] s_axi_arlen;
  logic [            2:0] s_axi_arsize;
  logic [            1:0] s_axi_arburst;
  logic                   s_axi_rready;

  logic                   m_axi_awready;
  logic                   m_axi_wready;
  logic                   m_axi_bvalid;
  logic [   MEM_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_arready;
  logic                   m_axi_rvalid;
  logic [   MEM_ID_W-1:0] m_axi_rid;
  logic [ MEM_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic [ APB_ADDR_W-1:0] apb_paddr;
  logic [ APB_DATA_W-1:0] apb_pwdata;
  logic [            3:0] apb_pstrb;
  logic [            2:0] apb_pprot;

  logic                   msi_ready;

  logic [  NUM_PORTS-1:0] tx_ready;
  logic [  NUM_PORTS-1:0] rx_valid;
  logic [  NUM_PORTS-1:0] rx_sop;
  logic [  NUM_PORTS-1:0] rx_eop;
  logic [  TLP_HDR_W-1:0] rx_hdr;
  logic [ TLP_DATA_W-1:0] rx_data;
  logic [ TLP_KEEP_W-1:0] rx_keep;
  logic [   FC_TYPES-1:0] fc_inf;
  logic [   FC_HDR_W-1:0] fc_hdr_limit;
  logic [  FC_DATA_W-1:0] fc_data_limit;
  logic [  NUM_PORTS-1:0] dl_up;

  // ---------------------------------------------------------------------------
  // Observed outputs
  // ---------------------------------------------------------------------------
  logic                   s_axi_awready;
  logic                   s_axi_wready;
  logic                   s_axi_bvalid;
  logic [  HOST_ID_W-1:0] s_axi_bid;
  logic [            1:0] s_axi_bresp;
  logic                   s_axi_arready;
  logic                   s_axi_rvalid;
  logic [  HOST_ID_W-1:0] s_axi_rid;
  logic [HOST_DATA_W-1:0] s_axi_rdata;
  logic [            1:0] s_axi_rresp;
  logic                   s_axi_rlast;

  logic                   m_axi_awvalid;
  logic [   MEM_ID_W-1:0] m_axi_awid;
  logic [ MEM_ADDR_W-1:0] m_axi_awaddr;
  logic [  AXI_LEN_W-1:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_wvalid;
  logic [ MEM_DATA_W-1:0] m_axi_wdata;
  logic [ MEM_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bready;
  logic                   m_axi_arvalid;
  logic [   MEM_ID_W-1:0] m_axi_arid;
  logic [ MEM_ADDR_W-1:0] m_axi_araddr;
  logic [  AXI_LEN_W-1:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_rready;

  logic [ APB_DATA_W-1:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;

  logic                   msi_valid;
  logic [     PORT_W-1:0] msi_port;
  logic [           15:0] msi_rid;
  logic [           31:0] msi_offset;
  logic [           31:0] msi_data;
  logic                   irq_err;
  logic [            3:0] pcie0_intx;
  logic [            3:0] pcie1_intx;

  logic                   pcie0_tx_valid;
  logic                   pcie0_tx_sop;
  logic                   pcie0_tx_eop;
  logic [  TLP_HDR_W-1:0] pcie0_tx_hdr;
  logic [ TLP_DATA_W-1:0] pcie0_tx_data;
  logic [ TLP_KEEP_W-1:0] pcie0_tx_keep;
  logic                   pcie0_rx_ready;
  logic [   FC_HDR_W-1:0] pcie0_fc_ph_adv;
  logic [  FC_DATA_W-1:0] pcie0_fc_pd_adv;
  logic [   FC_HDR_W-1:0] pcie0_fc_nph_adv;
  logic [  FC_DATA_W-1:0] pcie0_fc_npd_adv;
  logic [   FC_HDR_W-1:0] pcie0_fc_cplh_adv;
  logic [  FC_DATA_W-1:0] pcie0_fc_cpld_adv;
  logic [   FC_HDR_W-1:0] pcie0_fc_ph_alloc;
  logic [  FC_DATA_W-1:0] pcie0_fc_pd_alloc;
  logic [   FC_HDR_W-1:0] pcie0_fc_nph_alloc;
  logic [  FC_DATA_W-1:0] pcie0_fc_npd_alloc;
  logic                   pcie0_link_disable;

  logic                   pcie1_tx_valid;
  logic                   pcie1_tx_sop;
  logic                   pcie1_tx_eop;
  logic [  TLP_HDR_W-1:0] pcie1_tx_hdr;
  logic [ TLP_DATA_W-1:0] pcie1_tx_data;
  logic [ TLP_KEEP_W-1:0] pcie1_tx_keep;
  logic                   pcie1_rx_ready;
  logic [   FC_HDR_W-1:0] pcie1_fc_ph_adv;
  logic [  FC_DATA_W-1:0] pcie1_fc_pd_adv;
  logic [   FC_HDR_W-1:0] pcie1_fc_nph_adv;
  logic [  FC_DATA_W-1:0] pcie1_fc_npd_adv;
  logic [   FC_HDR_W-1:0] pcie1_fc_cplh_adv;
  logic [  FC_DATA_W-1:0] pcie1_fc_cpld_adv;
  logic [   FC_HDR_W-1:0] pcie1_fc_ph_alloc;
  logic [  FC_DATA_W-1:0] pcie1_fc_pd_alloc;
  logic [   FC_HDR_W-1:0] pcie1_fc_nph_alloc;
  logic [  FC_DATA_W-1:0] pcie1_fc_npd_alloc;
  logic                   pcie1_link_disable;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  snd_rc_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wlast        (s_axi_wlast),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_rvalid       (s_axi_rvalid),
      .s_axi_rready       (s_axi_rready),
      .s_axi_rid          (s_axi_rid),
      .s_axi_rdata        (s_axi_rdata),
      .s_axi_rresp        (s_axi_rresp),
      .s_axi_rlast        (s_axi_rlast),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .msi_valid          (msi_valid),
      .msi_ready          (msi_ready),
      .msi_port           (msi_port),
      .msi_rid            (msi_rid),
      .msi_offset         (msi_offset),
      .msi_data           (msi_data),
      .irq_err            (irq_err),
      .pcie0_intx         (pcie0_intx),
      .pcie1_intx         (pcie1_intx),
      .pcie0_tx_valid     (pcie0_tx_valid),
      .pcie0_tx_ready     (tx_ready[0]),
      .pcie0_tx_sop       (pcie0_tx_sop),
      .pcie0_tx_eop       (pcie0_tx_eop),
      .pcie0_tx_hdr       (pcie0_tx_hdr),
      .pcie0_tx_data      (pcie0_tx_data),
      .pcie0_tx_keep      (pcie0_tx_keep),
      .pcie0_rx_valid     (rx_valid[0]),
      .pcie0_rx_ready     (pcie0_rx_ready),
      .pcie0_rx_sop       (rx_sop[0]),
      .pcie0_rx_eop       (rx_eop[0]),
      .pcie0_rx_hdr       (rx_hdr),
      .pcie0_rx_data      (rx_data),
      .pcie0_rx_keep      (rx_keep),
      .pcie0_fc_inf       (fc_inf),
      .pcie0_fc_ph_limit  (fc_hdr_limit),
      .pcie0_fc_pd_limit  (fc_data_limit),
      .pcie0_fc_nph_limit (fc_hdr_limit),
      .pcie0_fc_npd_limit (fc_data_limit),
      .pcie0_fc_cplh_limit(fc_hdr_limit),
      .pcie0_fc_cpld_limit(fc_data_limit),
      .pcie0_fc_ph_adv    (pcie0_fc_ph_adv),
      .pcie0_fc_pd_adv    (pcie0_fc_pd_adv),
      .pcie0_fc_nph_adv   (pcie0_fc_nph_adv),
      .pcie0_fc_npd_adv   (pcie0_fc_npd_adv),
      .pcie0_fc_cplh_adv  (pcie0_fc_cplh_adv),
      .pcie0_fc_cpld_adv  (pcie0_fc_cpld_adv),
      .pcie0_fc_ph_alloc  (pcie0_fc_ph_alloc),
      .pcie0_fc_pd_alloc  (pcie0_fc_pd_alloc),
      .pcie0_fc_nph_alloc (pcie0_fc_nph_alloc),
      .pcie0_fc_npd_alloc (pcie0_fc_npd_alloc),
      .pcie0_dl_up        (dl_up[0]),
      .pcie0_link_disable (pcie0_link_disable),
      .pcie1_tx_valid     (pcie1_tx_valid),
      .pcie1_tx_ready     (tx_ready[1]),
      .pcie1_tx_sop       (pcie1_tx_sop),
      .pcie1_tx_eop       (pcie1_tx_eop),
      .pcie1_tx_hdr       (pcie1_tx_hdr),
      .pcie1_tx_data      (pcie1_tx_data),
      .pcie1_tx_keep      (pcie1_tx_keep),
      .pcie1_rx_valid     (rx_valid[1]),
      .pcie1_rx_ready     (pcie1_rx_ready),
      .pcie1_rx_sop       (rx_sop[1]),
      .pcie1_rx_eop       (rx_eop[1]),
      .pcie1_rx_hdr       (rx_hdr),
      .pcie1_rx_data      (rx_data),
      .pcie1_rx_keep      (rx_keep),
      .pcie1_fc_inf       (fc_inf),
      .pcie1_fc_ph_limit  (fc_hdr_limit),
      .pcie1_fc_pd_limit  (fc_data_limit),
      .pcie1_fc_nph_limit (fc_hdr_limit),
      .pcie1_fc_npd_limit (fc_data_limit),
      .pcie1_fc_cplh_limit(fc_hdr_limit),
      .pcie1_fc_cpld_limit(fc_data_limit),
      .pcie1_fc_ph_adv    (pcie1_fc_ph_adv),
      .pcie1_fc_pd_adv    (pcie1_fc_pd_adv),
      .pcie1_fc_nph_adv   (pcie1_fc_nph_adv),
      .pcie1_fc_npd_adv   (pcie1_fc_npd_adv),
      .pcie1_fc_cplh_adv  (pcie1_fc_cplh_adv),
      .pcie1_fc_cpld_adv  (pcie1_fc_cpld_adv),
      .pcie1_fc_ph_alloc  (pcie1_fc_ph_alloc),
      .pcie1_fc_pd_alloc  (pcie1_fc_pd_alloc),
      .pcie1_fc_nph_alloc (pcie1_fc_nph_alloc),
      .pcie1_fc_npd_alloc (pcie1_fc_npd_alloc),
      .pcie1_dl_up        (dl_up[1]),
      .pcie1_link_disable (pcie1_link_disable)
  );

  // ---------------------------------------------------------------------------
  // Watched outputs
  // ---------------------------------------------------------------------------
  // Control outputs come first, then the credit outputs of both ports.
  localparam int WATCHED = CONTROL_COUNT + 20;

  logic  [WATCHED-1:0] unknown;
  string               watched_name[WATCHED];
  string               reset_value [WATCHED];

  assign unknown[0]  = $isunknown(s_axi_awready);
  assign unknown[1]  = $isunknown(s_axi_wready);
  assign unknown[2]  = $isunknown(s_axi_bvalid);
  assign unknown[3]  = $isunknown(s_axi_arready);
  assign unknown[4]  = $isunknown(s_axi_rvalid);
  assign unknown[5]  = $isunknown(m_axi_awvalid);
  assign unknown[6]  = $isunknown(m_axi_wvalid);
  assign unknown[7]  = $isunknown(m_axi_bready);
  assign unknown[8]  = $isunknown(m_axi_arvalid);
  assign unknown[9]  = $isunknown(m_axi_rready);
  assign unknown[10] = $isunknown(apb_pready);
  assign unknown[11] = $isunknown(apb_pslverr);
  assign unknown[12] = $isunknown(msi_valid);
  assign unknown[13] = $isunknown(irq_err);
  assign unknown[14] = $isunknown(pcie0_intx);
  assign unknown[15] = $isunknown(pcie1_intx);
  assign unknown[16] = $isunknown(pcie0_tx_valid);
  assign unknown[17] = $isunknown(pcie0_rx_ready);
  assign unknown[18] = $isunknown(pcie0_link_disable);
  assign unknown[19] = $isunknown(pcie1_tx_valid);
  assign unknown[20] = $isunknown(pcie1_rx_ready);
  assign unknown[21] = $isunknown(pcie1_link_disable);
  assign unknown[22] = $isunknown(pcie0_fc_ph_adv);
  assign unknown[23] = $isunknown(pcie0_fc_pd_adv);
  assign unknown[24] = $isunknown(pcie0_fc_nph_adv);
  assign unknown[25] = $isunknown(pcie0_fc_npd_adv);
  assign unknown[26] = $isunknown(pcie0_fc_cplh_adv);
  assign unknown[27] = $isunknown(pcie0_fc_cpld_adv);
  assign unknown[28] = $isunknown(pcie0_fc_ph_alloc);
  assign unknown[29] = $isunknown(pcie0_fc_pd_alloc);
  assign unknown[30] = $isunknown(pcie0_fc_nph_alloc);
  assign unknown[31] = $isunknown(pcie0_fc_npd_alloc);
  assign unknown[32] = $isunknown(pcie1_fc_ph_adv);
  assign unknown[33] = $isunknown(pcie1_fc_pd_adv);
  assign unknown[34] = $isunknown(pcie1_fc_nph_adv);
  assign unknown[35] = $isunknown(pcie1_fc_npd_adv);
  assign unknown[36] = $isunknown(pcie1_fc_cplh_adv);
  assign unknown[37] = $isunknown(pcie1_fc_cpld_adv);
  assign unknown[38] = $isunknown(pcie1_fc_ph_alloc);
  assign unknown[39] = $isunknown(pcie1_fc_pd_alloc);
  assign unknown[40] = $isunknown(pcie1_fc_nph_alloc);
  assign unknown[41] = $isunknown(pcie1_fc_npd_alloc);

  initial begin
    watched_name[0]  = "s_axi_awready";
    watched_name[1]  = "s_axi_wready";
    watched_name[2]  = "s_axi_bvalid";
    watched_name[3]  = "s_axi_arready";
    watched_name[4]  = "s_axi_rvalid";
    watched_name[5]  = "m_axi_awvalid";
    watched_name[6]  = "m_axi_wvalid";
    watched_name[7]  = "m_axi_bready";
    watched_name[8]  = "m_axi_arvalid";
    watched_name[9]  = "m_axi_rready";
    watched_name[10] = "apb_pready";
    watched_name[11] = "apb_pslverr";
    watched_name[12] = "msi_valid";
    watched_name[13] = "irq_err";
    watched_name[14] = "pcie0_intx";
    watched_name[15] = "pcie1_intx";
    watched_name[16] = "pcie0_tx_valid";
    watched_name[17] = "pcie0_rx_ready";
    watched_name[18] = "pcie0_link_disable";
    watched_name[19] = "pcie1_tx_valid";
    watched_name[20] = "pcie1_rx_ready";
    watched_name[21] = "pcie1_link_disable";
    watched_name[22] = "pcie0_fc_ph_adv";
    watched_name[23] = "pcie0_fc_pd_adv";
    watched_name[24] = "pcie0_fc_nph_adv";
    watched_name[25] = "pcie0_fc_npd_adv";
    watched_name[26] = "pcie0_fc_cplh_adv";
    watched_name[27] = "pcie0_fc_cpld_adv";
    watched_name[28] = "pcie0_fc_ph_alloc";
    watched_name[29] = "pcie0_fc_pd_alloc";
    watched_name[30] = "pcie0_fc_nph_alloc";
    watched_name[31] = "pcie0_fc_npd_alloc";
    watched_name[32] = "pcie1_fc_ph_adv";
    watched_name[33] = "pcie1_fc_pd_adv";
    watched_name[34] = "pcie1_fc_nph_adv";
    watched_name[35] = "pcie1_fc_npd_adv";
    watched_name[36] = "pcie1_fc_cplh_adv";
    watched_name[37] = "pcie1_fc_cpld_adv";
    watched_name[38] = "pcie1_fc_ph_alloc";
    watched_name[39] = "pcie1_fc_pd_alloc";
    watched_name[40] = "pcie1_fc_nph_alloc";
    watched_name[41] = "pcie1_fc_npd_alloc";
  end

  // Printed values at the end of reset
  function automatic string value_text(input int index);
    case (index)
      0:       return $sformatf("%0b", s_axi_awready);
      1:       return $sformatf("%0b", s_axi_wready);
      2:       return $sformatf("%0b", s_axi_bvalid);
      3:       return $sformatf("%0b", s_axi_arready);
      4:       return $sformatf("%0b", s_axi_rvalid);
      5:       return $sformatf("%0b", m_axi_awvalid);
      6:       return $sformatf("%0b", m_axi_wvalid);
      7:       return $sformatf("%0b", m_axi_bready);
      8:       return $sformatf("%0b", m_axi_arvalid);
      9:       return $sformatf("%0b", m_axi_rready);
      10:      return $sformatf("%0b", apb_pready);
      11:      return $sformatf("%0b", apb_pslverr);
      12:      return $sformatf("%0b", msi_valid);
      13:      return $sformatf("%0b", irq_err);
      14:      return $sformatf("%0b", pcie0_intx);
      15:      return $sformatf("%0b", pcie1_intx);
      16:      return $sformatf("%0b", pcie0_tx_valid);
      17:      return $sformatf("%0b", pcie0_rx_ready);
      18:      return $sformatf("%0b", pcie0_link_disable);
      19:      return $sformatf("%0b", pcie1_tx_valid);
      20:      return $sformatf("%0b", pcie1_rx_ready);
      21:      return $sformatf("%0b", pcie1_link_disable);
      22:      return $sformatf("%0b", pcie0_fc_ph_adv);
      23:      return $sformatf("%0b", pcie0_fc_pd_adv);
      24:      return $sformatf("%0b", pcie0_fc_nph_adv);
      25:      return $sformatf("%0b", pcie0_fc_npd_adv);
      26:      return $sformatf("%0b", pcie0_fc_cplh_adv);
      27:      return $sformatf("%0b", pcie0_fc_cpld_adv);
      28:      return $sformatf("%0b", pcie0_fc_ph_alloc);
      29:      return $sformatf("%0b", pcie0_fc_pd_alloc);
      30:      return $sformatf("%0b", pcie0_fc_nph_alloc);
      31:      return $sformatf("%0b", pcie0_fc_npd_alloc);
      32:      return $sformatf("%0b", pcie1_fc_ph_adv);
      33:      return $sformatf("%0b", pcie1_fc_pd_adv);
      34:      return $sformatf("%0b", pcie1_fc_nph_adv);
      35:      return $sformatf("%0b", pcie1_fc_npd_adv);
      36:      return $sformatf("%0b", pcie1_fc_cplh_adv);
      37:      return $sformatf("%0b", pcie1_fc_cpld_adv);
      38:      return $sformatf("%0b", pcie1_fc_ph_alloc);
      39:      return $sformatf("%0b", pcie1_fc_pd_alloc);
      40:      return $sformatf("%0b", pcie1_fc_nph_alloc);
      41:      return $sformatf("%0b", pcie1_fc_npd_alloc);
      default: return "";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors;
  int samples;
  int first_unknown[WATCHED];

  // One sample point, every watched output
  task automatic sample (input string phase, input int cycle);
    samples++;
    for (int i = 0; i < WATCHED; i++) begin
      if (unknown[i] !== 1'b0) begin
        errors++;
        if (first_unknown[i] < 0) first_unknown[i] = cycle;
        $display("FAIL %s cycle %0d: %s is %s", phase, cycle, watched_name[i], value_text(i));
      end
    end
  endtask

  // Reset values of the specification, taken once at the end of reset
  task automatic expect_value(input string name, input logic value, input logic expected);
    if (value !== expected) begin
      errors++;
      $display("FAIL end of reset: %s is %b, reset value %b", name, value, expected);
    end
  endtask

  task automatic check_reset_values;
    expect_value("s_axi_awready", s_axi_awready, 1'b0);
    expect_value("s_axi_wready", s_axi_wready, 1'b0);
    expect_value("s_axi_bvalid", s_axi_bvalid, 1'b0);
    expect_value("s_axi_arready", s_axi_arready, 1'b0);
    expect_value("s_axi_rvalid", s_axi_rvalid, 1'b0);
    expect_value("m_axi_awvalid", m_axi_awvalid, 1'b0);
    expect_value("m_axi_wvalid", m_axi_wvalid, 1'b0);
    expect_value("m_axi_bready", m_axi_bready, 1'b0);
    expect_value("m_axi_arvalid", m_axi_arvalid, 1'b0);
    expect_value("m_axi_rready", m_axi_rready, 1'b0);
    expect_value("apb_pready", apb_pready, 1'b0);
    expect_value("msi_valid", msi_valid, 1'b0);
    expect_value("pcie0_tx_valid", pcie0_tx_valid, 1'b0);
    expect_value("pcie0_rx_ready", pcie0_rx_ready, 1'b0);
    expect_value("pcie0_link_disable", pcie0_link_disable, 1'b1);
    expect_value("pcie1_tx_valid", pcie1_tx_valid, 1'b0);
    expect_value("pcie1_rx_ready", pcie1_rx_ready, 1'b0);
    expect_value("pcie1_link_disable", pcie1_link_disable, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2.0) clk = ~clk;
  end

  // Idle inputs: no request, every sink ready, links down, no credits
  initial begin
    rst_n         = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_awid    = '0;
    s_axi_awaddr  = '0;
    s_axi_awlen   = '0;
    s_axi_awsize  = 3'd3;
    s_axi_awburst = 2'd1;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_wlast   = 1'b0;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = 3'd3;
    s_axi_arburst = 2'd1;
    s_axi_rready  = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bvalid  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_arready = 1'b1;
    m_axi_rvalid  = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    apb_pwrite    = 1'b0;
    apb_paddr     = '0;
    apb_pwdata    = '0;
    apb_pstrb     = '0;
    apb_pprot     = '0;
    msi_ready     = 1'b1;
    tx_ready      = '1;
    rx_valid      = '0;
    rx_sop        = '0;
    rx_eop        = '0;
    rx_hdr        = '0;
    rx_data       = '0;
    rx_keep       = '0;
    fc_inf        = '0;
    fc_hdr_limit  = '0;
    fc_data_limit = '0;
    dl_up         = '0;
  end

  initial begin
    string known;
    string group;
    errors  = 0;
    samples = 0;
    for (int i = 0; i < WATCHED; i++) first_unknown[i] = -1;

    // Reset held from time zero, no register initialized
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    for (int i = 0; i < WATCHED; i++) reset_value[i] = value_text(i);
    sample ("end of reset", 0);
    check_reset_values();

    // First cycles after reset, sampled between edges
    @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      sample ("after reset", cycle);
      @(posedge clk);
    end

    $display("");
    $display("Reset held %0d cycles from X, outputs sampled at the end of reset and %0d cycles after",
             RESET_CYCLES, AFTER_CYCLES);
    $display("%-20s %-8s %-14s %s", "Output", "Group", "End of reset", "Known in every sample");
    for (int i = 0; i < WATCHED; i++) begin
      if (first_unknown[i] < 0) known = "yes";
      else known = $sformatf("no, first X at cycle %0d", first_unknown[i]);
      if (i < CONTROL_COUNT) group = "control";
      else group = "credit";
      $display("%-20s %-8s %-14s %s", watched_name[i], group, reset_value[i], known);
    end
    $display("%0d outputs checked at %0d sample points, %0d failures", WATCHED, samples, errors);
    if (errors != 0) $fatal(1, "xcheck: FAILED");
    $display("xcheck: PASSED");
    $finish;
  end

endmodule
