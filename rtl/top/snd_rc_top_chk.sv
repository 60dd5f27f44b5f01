// =============================================================================
// snd_rc_top_chk.sv
// Protocol and credit assertions on the top-level pins
// =============================================================================

module snd_rc_top_chk
  import snd_pkg::*;
  import snd_host_pkg::OWED_W;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic [  HOST_ID_W-1:0] s_axi_awid,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic                   s_axi_wlast,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [  HOST_ID_W-1:0] s_axi_bid,
    input logic [            1:0] s_axi_bresp,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [  HOST_ID_W-1:0] s_axi_arid,
    input logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,
    input logic [  HOST_ID_W-1:0] s_axi_rid,
    input logic [HOST_DATA_W-1:0] s_axi_rdata,
    input logic [            1:0] s_axi_rresp,
    input logic                   s_axi_rlast,

    // Memory port
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  MEM_ID_W-1:0] m_axi_awid,
    input logic [MEM_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [MEM_DATA_W-1:0] m_axi_wdata,
    input logic [MEM_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  MEM_ID_W-1:0] m_axi_arid,
    input logic [MEM_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  MEM_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,

    // Register port
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,

    // Interrupt messages
    input logic              msi_valid,
    input logic              msi_ready,
    input logic [PORT_W-1:0] msi_port,
    input logic [      15:0] msi_rid,
    input logic [      31:0] msi_offset,
    input logic [      31:0] msi_data,

    // PCIe port 0
    input logic                  pcie0_tx_valid,
    input logic                  pcie0_tx_ready,
    input logic                  pcie0_tx_sop,
    input logic                  pcie0_tx_eop,
    input logic [ TLP_HDR_W-1:0] pcie0_tx_hdr,
    input logic [TLP_DATA_W-1:0] pcie0_tx_data,
    input logic [TLP_KEEP_W-1:0] pcie0_tx_keep,
    input logic                  pcie0_rx_ready,
    input logic [  FC_TYPES-1:0] pcie0_fc_inf,
    input logic [  FC_HDR_W-1:0] pcie0_fc_ph_limit,
    input logic [ FC_DATA_W-1:0] pcie0_fc_pd_limit,
    input logic [  FC_HDR_W-1:0] pcie0_fc_nph_limit,
    input logic [ FC_DATA_W-1:0] pcie0_fc_npd_limit,
    input logic [  FC_HDR_W-1:0] pcie0_fc_cplh_limit,
    input logic [ FC_DATA_W-1:0] pcie0_fc_cpld_limit,
    input logic [  FC_HDR_W-1:0] pcie0_fc_ph_adv,
    input logic [ FC_DATA_W-1:0] pcie0_fc_pd_adv,
    input logic [  FC_HDR_W-1:0] pcie0_fc_nph_adv,
    input logic [ FC_DATA_W-1:0] pcie0_fc_npd_adv,
    input logic [  FC_HDR_W-1:0] pcie0_fc_cplh_adv,
    input logic [ FC_DATA_W-1:0] pcie0_fc_cpld_adv,
    input logic                  pcie0_dl_up,
    input logic                  pcie0_link_disable,

    // PCIe port 1
    input logic                  pcie1_tx_valid,
    input logic                  pcie1_tx_ready,
    input logic                  pcie1_tx_sop,
    input logic                  pcie1_tx_eop,
    input logic [ TLP_HDR_W-1:0] pcie1_tx_hdr,
    input logic [TLP_DATA_W-1:0] pcie1_tx_data,
    input logic [TLP_KEEP_W-1:0] pcie1_tx_keep,
    input logic                  pcie1_rx_ready,
    input logic [  FC_TYPES-1:0] pcie1_fc_inf,
    input logic [  FC_HDR_W-1:0] pcie1_fc_ph_limit,
    input logic [ FC_DATA_W-1:0] pcie1_fc_pd_limit,
    input logic [  FC_HDR_W-1:0] pcie1_fc_nph_limit,
    input logic [ FC_DATA_W-1:0] pcie1_fc_npd_limit,
    input logic [  FC_HDR_W-1:0] pcie1_fc_cplh_limit,
    input logic [ FC_DATA_W-1:0] pcie1_fc_cpld_limit,
    input logic [  FC_HDR_W-1:0] pcie1_fc_ph_adv,
    input logic [ FC_DATA_W-1:0] pcie1_fc_pd_adv,
    input logic [  FC_HDR_W-1:0] pcie1_fc_nph_adv,
    input logic [ FC_DATA_W-1:0] pcie1_fc_npd_adv,
    input logic [  FC_HDR_W-1:0] pcie1_fc_cplh_adv,
    input logic [ FC_DATA_W-1:0] pcie1_fc_cpld_adv,
    input logic                  pcie1_dl_up,
    input logic                  pcie1_link_disable,

    // Containment and host requests per port
    input port_state_e [NUM_PORTS-1:0]             port_state,
    input logic        [NUM_PORTS-1:0]             port_flush,
    input logic        [NUM_PORTS-1:0]             host_idle,
    input logic        [NUM_PORTS-1:0][OWED_W-1:0] host_owed
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int HOST_IDS = 1 << HOST_ID_W;
  localparam int READ_TRACK = 32;
  localparam int READ_PTR_W = $clog2(READ_TRACK);
  localparam int WRITE_COUNT_W = 8;
  localparam int AW_TRACK = 64;
  localparam int AW_PTR_W = $clog2(AW_TRACK);
  localparam int MEM_IDS = 1 << MEM_ID_W;
  localparam int BURST_TRACK = 64;
  localparam int BURST_PTR_W = $clog2(BURST_TRACK);
  localparam int MEM_LEN_MAX = 8;
  localparam int MEM_ARLEN_MAX = 15;
  localparam int MEM_SIZE = 5;
  localparam int MEM_REGION_W = 9;
  localparam int PAGE_W = 12;
  localparam int PAGE_BEAT_W = PAGE_W - MEM_SIZE;
  localparam int REGION_BEAT_W = MEM_REGION_W - MEM_SIZE;
  localparam int FC_CLASSES = 3;
  localparam int DW_COUNT_W = 11;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] MEM_SIZE_CODE = 3'(unsigned'(MEM_SIZE));
  localparam logic [AXI_LEN_W-1:0] MEM_AWLEN_MAX = AXI_LEN_W'(unsigned'(MEM_LEN_MAX));
  localparam logic [AXI_LEN_W-1:0] MEM_ARLEN_TOP = AXI_LEN_W'(unsigned'(MEM_ARLEN_MAX));
  localparam logic [MEM_ID_W-1:0] MEM_WRITE_IDS = MEM_ID_W'(unsigned'(NUM_PORTS));
  localparam logic [WRITE_COUNT_W-1:0] MEM_WRITES_TOP = WRITE_COUNT_W'(unsigned'(WRITES_MAX));
  localparam logic [READ_PTR_W:0] READ_FULL = (READ_PTR_W + 1)'(unsigned'(READ_TRACK - 1));
  localparam logic [AW_PTR_W:0] AW_FULL = (AW_PTR_W + 1)'(unsigned'(AW_TRACK - 1));
  localparam logic [AXI_LEN_W:0] PAGE_BEATS = (AXI_LEN_W + 1)'(unsigned'(1 << PAGE_BEAT_W));
  localparam logic [AXI_LEN_W:0] REGION_BEATS = (AXI_LEN_W + 1)'(unsigned'(1 << REGION_BEAT_W));
  localparam logic [1:0] CLASS_P = 2'd0;
  localparam logic [1:0] CLASS_NP = 2'd1;
  localparam logic [1:0] CLASS_CPL = 2'd2;
  localparam logic [DW_COUNT_W-1:0] BEAT_DWS = DW_COUNT_W'(unsigned'(TLP_KEEP_W));
  localparam logic [DW_COUNT_W-1:0] DW_ROUND = DW_COUNT_W'(unsigned'(TLP_KEEP_W - 1));
  localparam logic [DW_COUNT_W-1:0] MAX_DWS = DW_COUNT_W'(unsigned'(1024));
  localparam logic [FC_HDR_W-1:0] HDR_ONE = FC_HDR_W'(unsigned'(1));
  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(unsigned'(1 << (FC_HDR_W - 1)));
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(unsigned'(1 << (FC_DATA_W - 1)));

  // ===========================================================================
  // Handshake outputs
  // ===========================================================================
  logic [NUM_PORTS-1:0] tx_valid;
  logic [NUM_PORTS-1:0] rx_ready;
  logic [NUM_PORTS-1:0] link_disable;
  logic                 handshake_outputs;

  assign tx_valid = {pcie1_tx_valid, pcie0_tx_valid};
  assign rx_ready = {pcie1_rx_ready, pcie0_rx_ready};
  assign link_disable = {pcie1_link_disable, pcie0_link_disable};

  assign handshake_outputs = s_axi_awready | s_axi_wready | s_axi_bvalid | s_axi_arready |
                             s_axi_rvalid | m_axi_awvalid | m_axi_wvalid | m_axi_bready |
                             m_axi_arvalid | m_axi_rready | apb_pready | msi_valid |
                             (|tx_valid) | (|rx_ready);

  // ===========================================================================
  // Host port write responses
  // ===========================================================================
  // Every B needs an AW of its ID whose WLAST has been taken. WLAST is paired
  // with AWs in AW order, and a WLAST taken before its AW is counted ahead.
  logic                     host_aw_take;
  logic                     host_wlast_take;
  logic                     host_b_take;
  logic [    HOST_ID_W-1:0] host_aw_ids      [AW_TRACK];
  logic [       AW_PTR_W:0] host_aw_head;
  logic [       AW_PTR_W:0] host_aw_tail;
  logic                     host_aw_empty;
  logic [WRITE_COUNT_W-1:0] host_wlast_ahead;
  logic [WRITE_COUNT_W-1:0] host_writes      [HOST_IDS];
  logic [WRITE_COUNT_W-1:0] host_writes_done [HOST_IDS];

  assign host_aw_take    = s_axi_awvalid & s_axi_awready;
  assign host_wlast_take = s_axi_wvalid & s_axi_wready & s_axi_wlast;
  assign host_b_take     = s_axi_bvalid & s_axi_bready;
  assign host_aw_empty   = host_aw_head == host_aw_tail;

  // At most one write completes its data in a cycle
  logic                 host_done_step;
  logic [HOST_ID_W-1:0] host_done_id;

  assign host_done_step = (host_wlast_take && !host_aw_empty) ||
                          (host_aw_take && (host_wlast_ahead != 0 || (host_wlast_take && host_aw_empty)));
  assign host_done_id = host_aw_empty ? s_axi_awid : host_aw_ids[host_aw_head[AW_PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_aw_head     <= '0;
      host_aw_tail     <= '0;
      host_wlast_ahead <= '0;
      for (int id = 0; id < HOST_IDS; id++) begin
        host_writes[id]      <= '0;
        host_writes_done[id] <= '0;
      end
    end else begin
      // Address queue
      if (host_wlast_take && !host_aw_empty) begin
        host_aw_head <= host_aw_head + 1'b1;
      end
      if (host_aw_take && !host_aw_empty) begin
        host_aw_ids[host_aw_tail[AW_PTR_W-1:0]] <= s_axi_awid;
        host_aw_tail                            <= host_aw_tail + 1'b1;
      end else if (host_aw_take && host_wlast_ahead == 0 && !host_wlast_take) begin
        host_aw_ids[host_aw_tail[AW_PTR_W-1:0]] <= s_axi_awid;
        host_aw_tail                            <= host_aw_tail + 1'b1;
      end

      // Write data ahead of its address
      if (host_wlast_take && host_aw_empty && !host_aw_take) begin
        host_wlast_ahead <= host_wlast_ahead + 1'b1;
      end else if (host_aw_take && !host_wlast_take && host_wlast_ahead != 0) begin
        host_wlast_ahead <= host_wlast_ahead - 1'b1;
      end

      // Per-ID counts
      for (int id = 0; id < HOST_IDS; id++) begin
        host_writes[id] <= host_writes[id] +
          WRITE_COUNT_W'(host_aw_take && s_axi_awid == id[HOST_ID_W-1:0]) -
          WRITE_COUNT_W'(host_b_take && s_axi_bid == id[HOST_ID_W-1:0]);
        host_writes_done[id] <= host_writes_done[id] +
          WRITE_COUNT_W'(host_done_step && host_done_id == id[HOST_ID_W-1:0]) -
          WRITE_COUNT_W'(host_b_take && s_axi_bid == id[HOST_ID_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Host port read data
  // ===========================================================================
  // Reads of one ID are answered in order, so each ID keeps a queue of burst
  // lengths and a beat count for its oldest read.
  logic                 host_ar_take;
  logic                 host_r_take;
  logic [AXI_LEN_W-1:0] host_read_len [HOST_IDS] [READ_TRACK];
  logic [ READ_PTR_W:0] host_read_head[HOST_IDS];
  logic [ READ_PTR_W:0] host_read_tail[HOST_IDS];
  logic [AXI_LEN_W-1:0] host_read_beat[HOST_IDS];
  logic [ READ_PTR_W:0] host_r_count;
  logic [ READ_PTR_W:0] host_ar_count;
  logic [AXI_LEN_W-1:0] host_r_len;
  logic                 host_r_last;

  assign host_ar_take  = s_axi_arvalid & s_axi_arready;
  assign host_r_take   = s_axi_rvalid & s_axi_rready;
  assign host_r_count  = host_read_tail[s_axi_rid] - host_read_head[s_axi_rid];
  assign host_ar_count = host_read_tail[s_axi_arid] - host_read_head[s_axi_arid];
  assign host_r_len    = host_read_len[s_axi_rid][host_read_head[s_axi_rid][READ_PTR_W-1:0]];
  assign host_r_last   = host_read_beat[s_axi_rid] == host_r_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < HOST_IDS; id++) begin
        host_read_head[id] <= '0;
        host_read_tail[id] <= '0;
        host_read_beat[id] <= '0;
      end
    end else begin
      if (host_ar_take) begin
        host_read_len[s_axi_arid][host_read_tail[s_axi_arid][READ_PTR_W-1:0]] <= s_axi_arlen;
        host_read_tail[s_axi_arid] <= host_read_tail[s_axi_arid] + 1'b1;
      end
      if (host_r_take && host_r_count != 0) begin
        if (host_r_last) begin
          host_read_beat[s_axi_rid] <= '0;
          host_read_head[s_axi_rid] <= host_read_head[s_axi_rid] + 1'b1;
        end else begin
          host_read_beat[s_axi_rid] <= host_read_beat[s_axi_rid] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Memory port addresses
  // ===========================================================================
  // Last beat of each burst, counted in beats from its 4 KB page or 512-byte
  // region
  logic [AXI_LEN_W:0] mem_aw_end;
  logic [AXI_LEN_W:0] mem_ar_end;

  assign mem_aw_end = (AXI_LEN_W + 1)'(m_axi_awaddr[PAGE_W-1:MEM_SIZE]) + (AXI_LEN_W + 1)'(m_axi_awlen);
  assign mem_ar_end = (AXI_LEN_W + 1)'(m_axi_araddr[MEM_REGION_W-1:MEM_SIZE]) + (AXI_LEN_W + 1)'(m_axi_arlen);

  // ===========================================================================
  // Memory port staging slots
  // ===========================================================================
  // ARID names a staging slot, which is reused only after its read data ended.
  logic [MEM_IDS-1:0] mem_slot_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_slot_busy <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        mem_slot_busy[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        mem_slot_busy[m_axi_arid] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Memory port write data
  // ===========================================================================
  // AW lengths and completed W burst lengths queue separately and are compared
  // pairwise, so W may run ahead of or behind its AW.
  logic                     mem_aw_take;
  logic                     mem_w_take;
  logic                     mem_b_take;
  logic [ MEM_STRB_W*8-1:0] mem_w_mask;
  logic [    AXI_LEN_W-1:0] mem_aw_lens    [BURST_TRACK];
  logic [    AXI_LEN_W-1:0] mem_w_lens     [BURST_TRACK];
  logic [    BURST_PTR_W:0] mem_aw_head;
  logic [    BURST_PTR_W:0] mem_aw_tail;
  logic [    BURST_PTR_W:0] mem_w_head;
  logic [    BURST_PTR_W:0] mem_w_tail;
  logic [    AXI_LEN_W-1:0] mem_w_beat;
  logic                     mem_burst_pair;
  logic [WRITE_COUNT_W-1:0] mem_writes;

  assign mem_aw_take    = m_axi_awvalid & m_axi_awready;
  assign mem_w_take     = m_axi_wvalid & m_axi_wready;
  assign mem_b_take     = m_axi_bvalid & m_axi_bready;
  assign mem_burst_pair = (mem_aw_head != mem_aw_tail) && (mem_w_head != mem_w_tail);

  always_comb begin
    for (int lane = 0; lane < MEM_STRB_W; lane++) begin
      mem_w_mask[lane*8+:8] = {8{m_axi_wstrb[lane]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_aw_head <= '0;
      mem_aw_tail <= '0;
      mem_w_head  <= '0;
      mem_w_tail  <= '0;
      mem_w_beat  <= '0;
      mem_writes  <= '0;
    end else begin
      if (mem_aw_take) begin
        mem_aw_lens[mem_aw_tail[BURST_PTR_W-1:0]] <= m_axi_awlen;
        mem_aw_tail                               <= mem_aw_tail + 1'b1;
      end
      if (mem_w_take) begin
        if (m_axi_wlast) begin
          mem_w_lens[mem_w_tail[BURST_PTR_W-1:0]] <= mem_w_beat;
          mem_w_tail                              <= mem_w_tail + 1'b1;
          mem_w_beat                              <= '0;
        end else begin
          mem_w_beat <= mem_w_beat + 1'b1;
        end
      end
      if (mem_burst_pair) begin
        mem_aw_head <= mem_aw_head + 1'b1;
        mem_w_head  <= mem_w_head + 1'b1;
      end
      if (mem_aw_take && !mem_b_take) begin
        mem_writes <= mem_writes + 1'b1;
      end else if (mem_b_take && !mem_aw_take && mem_writes != 0) begin
        mem_writes <= mem_writes - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Port-independent assertions
  // ===========================================================================
`ifndef FORMAL
  default clocking check_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset values
  // The reset is synchronous, so outputs are checked from the second sampled
  // edge of a reset onwards, once the first edge has cleared the flops.
  reset_outputs_low :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !handshake_outputs)
  else $error("valid or ready output high in reset");

  reset_link_disabled :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> &link_disable)
  else $error("link_disable low in reset");

  // Host port write responses
  host_b_requested :
  assert property (s_axi_bvalid |-> host_writes[s_axi_bid] != 0)
  else $error("host B for ID %0d with no write outstanding", s_axi_bid);

  host_b_after_wlast :
  assert property (s_axi_bvalid |-> host_writes_done[s_axi_bid] != 0)
  else $error("host B for ID %0d before the WLAST of its write", s_axi_bid);

  host_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("host B changed before BREADY");

  host_aw_capacity :
  assert property (host_aw_take |-> (host_aw_tail - host_aw_head) < AW_FULL)
  else $error("checker AW queue full");

  // Host port read data
  host_r_requested :
  assert property (s_axi_rvalid |-> host_r_count != 0)
  else $error("host R for ID %0d with no read outstanding", s_axi_rid);

  host_r_last_beat :
  assert property (s_axi_rvalid && host_r_count != 0 |-> s_axi_rlast == host_r_last)
  else
    $error(
        "host RLAST %0d on beat %0d of a %0d-beat read, ID %0d",
        s_axi_rlast,
        host_read_beat[s_axi_rid],
        host_r_len + 1,
        s_axi_rid
    );

  host_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ))
  else $error("host R changed before RREADY");

  host_ar_capacity :
  assert property (host_ar_take |-> host_ar_count < READ_FULL)
  else $error("checker read queue of ID %0d full", s_axi_arid);

  // Memory port addresses
  mem_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ))
  else $error("memory AW changed before AWREADY");

  mem_aw_shape :
  assert property (m_axi_awvalid |->
    m_axi_awsize == MEM_SIZE_CODE && m_axi_awburst == BURST_INCR && m_axi_awlen <= MEM_AWLEN_MAX &&
    m_axi_awaddr[MEM_SIZE-1:0] == '0 && m_axi_awid < MEM_WRITE_IDS)
  else
    $error(
        "memory AW id %0d addr %h len %0d size %0d burst %0d out of rule",
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst
    );

  mem_aw_page :
  assert property (m_axi_awvalid |-> mem_aw_end < PAGE_BEATS)
  else $error("memory AW at %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);

  mem_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ))
  else $error("memory AR changed before ARREADY");

  mem_ar_shape :
  assert property (m_axi_arvalid |->
    m_axi_arsize == MEM_SIZE_CODE && m_axi_arburst == BURST_INCR &&
    m_axi_arlen <= MEM_ARLEN_TOP && m_axi_araddr[MEM_SIZE-1:0] == '0)
  else
    $error(
        "memory AR addr %h len %0d size %0d burst %0d out of rule",
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst
    );

  mem_ar_region :
  assert property (m_axi_arvalid |-> mem_ar_end < REGION_BEATS)
  else $error("memory AR at %h len %0d leaves its 512-byte region", m_axi_araddr, m_axi_arlen);

  // Memory port staging slots
  mem_ar_slot_free :
  assert property (m_axi_arvalid |-> !mem_slot_busy[m_axi_arid])
  else $error("memory AR reuses busy slot %0d", m_axi_arid);

  // Memory port write data
  mem_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wdata & mem_w_mask
  ))
  else $error("memory W changed before WREADY");

  mem_w_burst_bound :
  assert property (m_axi_wvalid |-> mem_w_beat <= MEM_AWLEN_MAX)
  else $error("memory W burst longer than %0d beats", MEM_LEN_MAX + 1);

  mem_w_burst_length :
  assert property (mem_burst_pair |->
    mem_aw_lens[mem_aw_head[BURST_PTR_W-1:0]] == mem_w_lens[mem_w_head[BURST_PTR_W-1:0]])
  else
    $error(
        "memory W burst of %0d beats for AWLEN %0d",
        mem_w_lens[mem_w_head[BURST_PTR_W-1:0]] + 1,
        mem_aw_lens[mem_aw_head[BURST_PTR_W-1:0]]
    );

  mem_writes_outstanding :
  assert property (mem_aw_take |-> mem_writes < MEM_WRITES_TOP || mem_b_take)
  else $error("more than %0d memory writes outstanding", WRITES_MAX);

  // Register port
  apb_ready_in_access :
  assert property (apb_psel && apb_penable |-> apb_pready)
  else $error("PREADY low in an access phase");

  apb_error_with_ready :
  assert property (apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  // Interrupt messages
  msi_stable :
  assert property (msi_valid && !msi_ready |=> msi_valid && $stable(
      msi_port
  ) && $stable(
      msi_rid
  ) && $stable(
      msi_offset
  ) && $stable(
      msi_data
  ))
  else $error("MSI changed before msi_ready");
`endif

  // ===========================================================================
  // PCIe ports
  // ===========================================================================
  logic [NUM_PORTS-1:0]                                tx_ready;
  logic [NUM_PORTS-1:0]                                tx_sop;
  logic [NUM_PORTS-1:0]                                tx_eop;
  logic [NUM_PORTS-1:0][ TLP_HDR_W-1:0]                tx_hdr;
  logic [NUM_PORTS-1:0][TLP_DATA_W-1:0]                tx_data;
  logic [NUM_PORTS-1:0][TLP_KEEP_W-1:0]                tx_keep;
  logic [NUM_PORTS-1:0]                                dl_up;
  logic [NUM_PORTS-1:0][  FC_TYPES-1:0]                fc_inf;
  logic [NUM_PORTS-1:0][FC_CLASSES-1:0][ FC_HDR_W-1:0] hdr_limit;
  logic [NUM_PORTS-1:0][FC_CLASSES-1:0][FC_DATA_W-1:0] data_limit;
  logic [NUM_PORTS-1:0][FC_CLASSES-1:0][ FC_HDR_W-1:0] hdr_adv;
  logic [NUM_PORTS-1:0][FC_CLASSES-1:0][FC_DATA_W-1:0] data_adv;

  assign tx_ready      = {pcie1_tx_ready, pcie0_tx_ready};
  assign tx_sop        = {pcie1_tx_sop, pcie0_tx_sop};
  assign tx_eop        = {pcie1_tx_eop, pcie0_tx_eop};
  assign tx_hdr        = {pcie1_tx_hdr, pcie0_tx_hdr};
  assign tx_data       = {pcie1_tx_data, pcie0_tx_data};
  assign tx_keep       = {pcie1_tx_keep, pcie0_tx_keep};
  assign dl_up         = {pcie1_dl_up, pcie0_dl_up};
  assign fc_inf        = {pcie1_fc_inf, pcie0_fc_inf};

  assign hdr_limit[0]  = {pcie0_fc_cplh_limit, pcie0_fc_nph_limit, pcie0_fc_ph_limit};
  assign hdr_limit[1]  = {pcie1_fc_cplh_limit, pcie1_fc_nph_limit, pcie1_fc_ph_limit};
  assign data_limit[0] = {pcie0_fc_cpld_limit, pcie0_fc_npd_limit, pcie0_fc_pd_limit};
  assign data_limit[1] = {pcie1_fc_cpld_limit, pcie1_fc_npd_limit, pcie1_fc_pd_limit};
  assign hdr_adv[0]    = {pcie0_fc_cplh_adv, pcie0_fc_nph_adv, pcie0_fc_ph_adv};
  assign hdr_adv[1]    = {pcie1_fc_cplh_adv, pcie1_fc_nph_adv, pcie1_fc_ph_adv};
  assign data_adv[0]   = {pcie0_fc_cpld_adv, pcie0_fc_npd_adv, pcie0_fc_pd_adv};
  assign data_adv[1]   = {pcie1_fc_cpld_adv, pcie1_fc_npd_adv, pcie1_fc_pd_adv};

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // -------------------------------------------------------------------------
    // Header decode on the sop beat
    // -------------------------------------------------------------------------
    logic [ TLP_HDR_W-1:0] hdr;
    logic [           1:0] fmt;
    logic [           4:0] kind;
    logic                  with_data;
    logic [DW_COUNT_W-1:0] length;
    logic                  is_cpl;
    logic                  is_posted;
    logic [           1:0] class_index;
    logic [ FC_DATA_W-1:0] data_needed;

    assign hdr         = tx_hdr[port];
    assign fmt         = hdr[DW0+29+:2];
    assign kind        = hdr[DW0+24+:5];
    assign with_data   = fmt[1];
    assign length      = (hdr[DW0+:10] == '0) ? MAX_DWS : {1'b0, hdr[DW0+:10]};
    assign is_cpl      = kind[4:1] == 4'b0101;
    assign is_posted   = (kind[4:3] == 2'b10) || (kind == 5'b00000 && with_data);
    assign class_index = is_cpl ? CLASS_CPL : (is_posted ? CLASS_P : CLASS_NP);
    assign data_needed = with_data ? FC_DATA_W'((length + DW_ROUND) >> 2) : '0;

    // -------------------------------------------------------------------------
    // Beat framing
    // -------------------------------------------------------------------------
    logic                  take;
    logic                  in_tlp;
    logic [DW_COUNT_W-1:0] remaining;
    logic [DW_COUNT_W-1:0] left;
    logic [           2:0] beat_dws;
    logic [TLP_KEEP_W-1:0] keep_expected;
    logic [TLP_DATA_W-1:0] kept_data;

    assign take          = tx_valid[port] & tx_ready[port];
    assign left          = tx_sop[port] ? (with_data ? length : '0) : remaining;
    assign beat_dws      = (left >= BEAT_DWS) ? BEAT_DWS[2:0] : left[2:0];
    assign keep_expected = TLP_KEEP_W'((5'b1 << beat_dws) - 5'b1);

    always_comb begin
      for (int lane = 0; lane < TLP_KEEP_W; lane++) begin
        kept_data[lane*32+:32] = tx_keep[port][lane] ? tx_data[port][lane*32+:32] : 32'h0;
      end
    end

    // A TLP cut short by a link down ends where its beats stop
    always_ff @(posedge clk) begin
      if (!rst_n || !tx_valid[port]) begin
        in_tlp    <= 1'b0;
        remaining <= '0;
      end else if (take) begin
        in_tlp    <= !tx_eop[port];
        remaining <= left - DW_COUNT_W'(beat_dws);
      end
    end

    // -------------------------------------------------------------------------
    // Credits at the pins
    // -------------------------------------------------------------------------
    // Consumed counters restart from zero in the cycle dl_up rises, and each
    // TLP is checked with the modulo rule when its sop beat is presented.
    logic                                 dl_up_prev;
    logic                                 start;
    logic [FC_CLASSES-1:0][ FC_HDR_W-1:0] hdr_consumed;
    logic [FC_CLASSES-1:0][FC_DATA_W-1:0] data_consumed;
    logic [  FC_HDR_W-1:0]                hdr_now;
    logic [ FC_DATA_W-1:0]                data_now;
    logic [  FC_HDR_W-1:0]                hdr_room;
    logic [ FC_DATA_W-1:0]                data_room;
    logic                                 hdr_ok;
    logic                                 data_ok;
    logic                                 credit_ok;

    assign start     = dl_up[port] & !dl_up_prev;
    assign hdr_now   = start ? '0 : hdr_consumed[class_index];
    assign data_now  = start ? '0 : data_consumed[class_index];
    assign hdr_room  = hdr_limit[port][class_index] - hdr_now - HDR_ONE;
    assign data_room = data_limit[port][class_index] - data_now - data_needed;
    assign hdr_ok    = fc_inf[port][2*class_index] || hdr_room <= HDR_HALF;
    assign data_ok   = fc_inf[port][2*class_index+1] || data_needed == '0 || data_room <= DATA_HALF;
    assign credit_ok = hdr_ok & data_ok;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dl_up_prev    <= 1'b0;
        hdr_consumed  <= '0;
        data_consumed <= '0;
      end else begin
        dl_up_prev <= dl_up[port];
        if (start) begin
          hdr_consumed  <= '0;
          data_consumed <= '0;
        end
        if (take && tx_sop[port]) begin
          hdr_consumed[class_index]  <= hdr_now + HDR_ONE;
          data_consumed[class_index] <= data_now + data_needed;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Link control
    // -------------------------------------------------------------------------
    // A port is up from the cycle dl_up rises with link_disable low until
    // dl_up falls or the block is reset. A containment keeps it up.
    logic port_up_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !dl_up[port]) begin
        port_up_q <= 1'b0;
      end else if (!link_disable[port]) begin
        port_up_q <= 1'b1;
      end
    end

    // link_disable may fall only after dl_up has been low in or after the
    // cycle that raised it, so each hold-down spans a real retrain. The low of
    // a surprise link down is in the raising cycle itself.
    logic dl_low_seen;
    logic reset_seen;

    always_ff @(posedge clk) begin
      reset_seen <= !rst_n;
      if (!rst_n) begin
        dl_low_seen <= (reset_seen & dl_low_seen) | !dl_up[port];
      end else if (!link_disable[port]) begin
        dl_low_seen <= !dl_up[port];
      end else begin
        dl_low_seen <= dl_low_seen | !dl_up[port];
      end
    end

    // -------------------------------------------------------------------------
    // Port assertions
    // -------------------------------------------------------------------------
`ifdef FORMAL
    always_ff @(posedge clk) begin
      if (rst_n && tx_valid[port] && tx_sop[port] && dl_up[port]) begin
        tx_credit_immediate : assert (credit_ok);
      end
    end
`else
    // Beat framing. The held beat is kept in flops and compared directly,
    // because the simulator misfires $stable of a signal local to a generate
    // block on its second instance. A held beat may be withdrawn only when
    // dl_up was low in one of the two cycles before, because the port's link
    // state lags dl_up by one cycle.
    logic                  held_q;
    logic                  drop_ok_q;
    logic                  held_sop_q;
    logic                  held_eop_q;
    logic [TLP_KEEP_W-1:0] held_keep_q;
    logic [TLP_DATA_W-1:0] held_data_q;
    logic [ TLP_HDR_W-1:0] held_hdr_q;

    always_ff @(posedge clk) begin
      held_q      <= rst_n && tx_valid[port] && !tx_ready[port];
      drop_ok_q   <= !dl_up[port] || !dl_up_prev;
      held_sop_q  <= tx_sop[port];
      held_eop_q  <= tx_eop[port];
      held_keep_q <= tx_keep[port];
      held_data_q <= kept_data;
      held_hdr_q  <= hdr;
    end

    tx_stable :
    assert property (held_q |-> (!tx_valid[port] && drop_ok_q) ||
      (tx_valid[port] && (tx_sop[port] == held_sop_q) && (tx_eop[port] == held_eop_q) &&
      (tx_keep[port] == held_keep_q) && (kept_data == held_data_q)))
    else $error("port %0d: TX beat changed before ready", port);

    tx_header_stable :
    assert property (held_q && held_sop_q |-> (!tx_valid[port] && drop_ok_q) || (hdr == held_hdr_q))
    else $error("port %0d: TX header changed before ready", port);

    tx_no_gap :
    assert property (in_tlp |-> tx_valid[port] || drop_ok_q)
    else $error("port %0d: TX gap inside a TLP", port);

    tx_sop_outside :
    assert property (tx_valid[port] |-> tx_sop[port] == !in_tlp)
    else $error("port %0d: TX sop %0d with a TLP %s", port, tx_sop[port], in_tlp ? "open" : "not open");

    tx_keep_count :
    assert property (tx_valid[port] |-> tx_keep[port] == keep_expected)
    else $error("port %0d: TX keep %b, %0d DWs left", port, tx_keep[port], left);

    tx_eop_count :
    assert property (tx_valid[port] |-> tx_eop[port] == (left <= BEAT_DWS))
    else $error("port %0d: TX eop %0d with %0d DWs left", port, tx_eop[port], left);

    // Header fields sent by the block
    tx_header_clean :
    assert property (tx_valid[port] && tx_sop[port] |->
      !hdr[DW0+15] && !hdr[DW0+14] && (is_cpl || hdr[DW0+20+:3] == 3'b000))
    else $error("port %0d: TX header %h carries TD, EP or a TC on a request", port, hdr);

    tx_header_3dw :
    assert property (tx_valid[port] && tx_sop[port] && !fmt[0] |-> hdr[DW3+:32] == '0)
    else $error("port %0d: TX 3DW header %h with DW3 set", port, hdr);

    tx_header_4dw :
    assert property (tx_valid[port] && tx_sop[port] && fmt[0] && kind == 5'b00000 |-> hdr[DW2+:32] != '0)
    else $error("port %0d: TX 4DW memory request %h below 4 GB", port, hdr);

    // Credits
    tx_credit :
    assert property (tx_valid[port] && tx_sop[port] && dl_up[port] |-> credit_ok)
    else
      $error(
          "port %0d: TX TLP %h beyond partner credits (class %0d, consumed %0d/%0d)",
          port,
          hdr,
          class_index,
          hdr_now,
          data_now
      );

    tx_adv_fixed :
    assert property (
      hdr_adv[port][CLASS_P] == ADV_PH && hdr_adv[port][CLASS_NP] == ADV_NPH &&
      hdr_adv[port][CLASS_CPL] == ADV_CPLH && data_adv[port][CLASS_P] == ADV_PD &&
      data_adv[port][CLASS_NP] == ADV_NPD && data_adv[port][CLASS_CPL] == ADV_CPLD)
    else $error("port %0d: advertised credits changed", port);

    // Link control
    link_release_after_down :
    assert property (link_disable[port] ##1 !link_disable[port] |-> dl_low_seen)
    else $error("port %0d: link_disable fell without dl_up seen low", port);

    rx_ready_while_up :
    assert property (port_up_q ##1 port_up_q |-> rx_ready[port])
    else $error("port %0d: RX ready low while the port is up", port);
`endif

  end

  // ===========================================================================
  // Containment bound
  // ===========================================================================
  // Every host request to a contained port is answered within 128 cycles of
  // detection, which is the cycle before the flush. The check applies while
  // RREADY and BREADY stay high and the port stays out of NORMAL, and only if
  // the W data of every accepted write was in at the flush. A burst above the
  // owed-beat cap, taken while its port owed nothing, adds its own length.
  localparam int BOUND_CYCLES = 128;
  localparam int BOUND_W = 10;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bound
    logic               armed;
    logic [BOUND_W-1:0] elapsed;
    logic [BOUND_W-1:0] limit;
    logic               start;
    logic               holds;

    assign start = port_flush[port] && (port_state[port] == PST_CONTAINED) && host_aw_empty &&
                   s_axi_rready && s_axi_bready;
    assign holds = s_axi_rready && s_axi_bready && (port_state[port] != PST_NORMAL);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed   <= 1'b0;
        elapsed <= '0;
        limit   <= '0;
      end else if (start) begin
        armed <= !host_idle[port];
        elapsed <= BOUND_W'(2);
        limit   <= BOUND_W'(BOUND_CYCLES) +
                   ((host_owed[port] > OWED_W'(OWED_BEATS_MAX)) ? BOUND_W'(host_owed[port]) : '0);
      end else if (armed) begin
        armed   <= holds && !host_idle[port];
        elapsed <= elapsed + 1'b1;
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk) begin
      if (rst_n && armed && holds) begin
        contained_answered_immediate : assert (host_idle[port] || (elapsed <= limit));
      end
    end
`else
    a_contained_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
      armed && holds |-> host_idle[port] || (elapsed <= limit))
    else $error("port %0d: host requests unanswered %0d cycles after containment", port, elapsed);
`endif
  end

endmodule

bind snd_rc_top snd_rc_top_chk u_top_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awid         (s_axi_awid),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wlast        (s_axi_wlast),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bid          (s_axi_bid),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_arid         (s_axi_arid),
    .s_axi_arlen        (s_axi_arlen),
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
    .m_axi_rlast        (m_axi_rlast),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .msi_valid          (msi_valid),
    .msi_ready          (msi_ready),
    .msi_port           (msi_port),
    .msi_rid            (msi_rid),
    .msi_offset         (msi_offset),
    .msi_data           (msi_data),
    .pcie0_tx_valid     (pcie0_tx_valid),
    .pcie0_tx_ready     (pcie0_tx_ready),
    .pcie0_tx_sop       (pcie0_tx_sop),
    .pcie0_tx_eop       (pcie0_tx_eop),
    .pcie0_tx_hdr       (pcie0_tx_hdr),
    .pcie0_tx_data      (pcie0_tx_data),
    .pcie0_tx_keep      (pcie0_tx_keep),
    .pcie0_rx_ready     (pcie0_rx_ready),
    .pcie0_fc_inf       (pcie0_fc_inf),
    .pcie0_fc_ph_limit  (pcie0_fc_ph_limit),
    .pcie0_fc_pd_limit  (pcie0_fc_pd_limit),
    .pcie0_fc_nph_limit (pcie0_fc_nph_limit),
    .pcie0_fc_npd_limit (pcie0_fc_npd_limit),
    .pcie0_fc_cplh_limit(pcie0_fc_cplh_limit),
    .pcie0_fc_cpld_limit(pcie0_fc_cpld_limit),
    .pcie0_fc_ph_adv    (pcie0_fc_ph_adv),
    .pcie0_fc_pd_adv    (pcie0_fc_pd_adv),
    .pcie0_fc_nph_adv   (pcie0_fc_nph_adv),
    .pcie0_fc_npd_adv   (pcie0_fc_npd_adv),
    .pcie0_fc_cplh_adv  (pcie0_fc_cplh_adv),
    .pcie0_fc_cpld_adv  (pcie0_fc_cpld_adv),
    .pcie0_dl_up        (pcie0_dl_up),
    .pcie0_link_disable (pcie0_link_disable),
    .pcie1_tx_valid     (pcie1_tx_valid),
    .pcie1_tx_ready     (pcie1_tx_ready),
    .pcie1_tx_sop       (pcie1_tx_sop),
    .pcie1_tx_eop       (pcie1_tx_eop),
    .pcie1_tx_hdr       (pcie1_tx_hdr),
    .pcie1_tx_data      (pcie1_tx_data),
    .pcie1_tx_keep      (pcie1_tx_keep),
    .pcie1_rx_ready     (pcie1_rx_ready),
    .pcie1_fc_inf       (pcie1_fc_inf),
    .pcie1_fc_ph_limit  (pcie1_fc_ph_limit),
    .pcie1_fc_pd_limit  (pcie1_fc_pd_limit),
    .pcie1_fc_nph_limit (pcie1_fc_nph_limit),
    .pcie1_fc_npd_limit (pcie1_fc_npd_limit),
    .pcie1_fc_cplh_limit(pcie1_fc_cplh_limit),
    .pcie1_fc_cpld_limit(pcie1_fc_cpld_limit),
    .pcie1_fc_ph_adv    (pcie1_fc_ph_adv),
    .pcie1_fc_pd_adv    (pcie1_fc_pd_adv),
    .pcie1_fc_nph_adv   (pcie1_fc_nph_adv),
    .pcie1_fc_npd_adv   (pcie1_fc_npd_adv),
    .pcie1_fc_cplh_adv  (pcie1_fc_cplh_adv),
    .pcie1_fc_cpld_adv  (pcie1_fc_cpld_adv),
    .pcie1_dl_up        (pcie1_dl_up),
    .pcie1_link_disable (pcie1_link_disable),
    .port_state         (csr.state),
    .port_flush         ({ctl[1].flush, ctl[0].flush}),
    .host_idle          (host_idle),
    .host_owed          (u_host_bridge.rd_owed)
);
