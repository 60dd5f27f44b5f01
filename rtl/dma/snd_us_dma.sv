// =============================================================================
// snd_us_dma.sv
// Upstream DMA bridge, memory master and completion generator
// =============================================================================

module snd_us_dma
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    snd_cfg_if.unit cfg,
    snd_ctl_if.dma  ctl[NUM_PORTS],

    snd_post_if.dst  post [NUM_PORTS],
    snd_np_if.dst    np   [NUM_PORTS],
    snd_fence_if.src fence[NUM_PORTS],
    snd_tlp_if.src   cpl  [NUM_PORTS],
    snd_err_if.src   err  [NUM_PORTS],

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

    // Interrupt messages
    output logic                      msi_valid,
    input  logic                      msi_ready,
    output logic [   PORT_W-1:0]      msi_port,
    output logic [         15:0]      msi_rid,
    output logic [         31:0]      msi_offset,
    output logic [         31:0]      msi_data,
    output logic [NUM_PORTS-1:0][3:0] intx,

    output logic [NUM_PORTS-1:0] idle
);

  // ===========================================================================
  // Port signals
  // ===========================================================================
  logic     [    NUM_PORTS-1:0]                  gate;
  logic     [    NUM_PORTS-1:0]                  contained;
  logic     [    NUM_PORTS-1:0]                  flush;
  logic     [    NUM_PORTS-1:0]                  active;

  logic     [    NUM_PORTS-1:0]                  post_valid;
  logic     [    NUM_PORTS-1:0]                  post_ready;
  logic     [    NUM_PORTS-1:0][  TLP_HDR_W-1:0] post_hdr;
  logic     [    NUM_PORTS-1:0][ PRX_HALF_W-1:0] post_base;
  logic     [    NUM_PORTS-1:0]                  post_free;
  logic     [    NUM_PORTS-1:0]                  post_rd_en;
  logic     [    NUM_PORTS-1:0][ PRX_HALF_W-1:0] post_rd_half;
  logic     [    NUM_PORTS-1:0][ MEM_DATA_W-1:0] post_rd_data;

  logic     [    NUM_PORTS-1:0]                  np_valid;
  logic     [    NUM_PORTS-1:0][  TLP_HDR_W-1:0] np_hdr;
  logic     [    NUM_PORTS-1:0][      SEQ_W-1:0] np_stamp;
  logic     [    NUM_PORTS-1:0]                  np_unsup;
  logic     [    NUM_PORTS-1:0]                  np_free;

  logic     [    NUM_PORTS-1:0]                  cpl_valid;
  logic     [    NUM_PORTS-1:0]                  cpl_ready;
  logic     [    NUM_PORTS-1:0]                  cpl_sop;
  logic     [    NUM_PORTS-1:0]                  cpl_eop;
  logic     [    NUM_PORTS-1:0][  TLP_HDR_W-1:0] cpl_hdr;
  logic     [    NUM_PORTS-1:0][ TLP_DATA_W-1:0] cpl_data;
  logic     [    NUM_PORTS-1:0][ TLP_KEEP_W-1:0] cpl_keep;

  logic     [    NUM_PORTS-1:0][      SEQ_W-1:0] retired;
  logic     [    NUM_PORTS-1:0]                  drained;

  // Posted path
  logic     [    NUM_PORTS-1:0]                  wr_cmd_valid;
  wr_cmd_t  [    NUM_PORTS-1:0]                  wr_cmd;
  logic     [    NUM_PORTS-1:0]                  wr_cmd_taken;
  logic     [    NUM_PORTS-1:0]                  wr_rd_en;
  logic     [    NUM_PORTS-1:0][ PRX_HALF_W-1:0] wr_rd_half;
  logic     [    NUM_PORTS-1:0]                  readout_valid;
  logic     [   POST_IDX_W-1:0]                  readout_entry;
  logic     [    NUM_PORTS-1:0]                  resp_valid;
  logic     [    NUM_PORTS-1:0]                  resp_error;
  logic     [OUTSTANDING_W-1:0]                  outstanding;
  logic     [    NUM_PORTS-1:0]                  msi_rd_en;
  logic     [    NUM_PORTS-1:0][ PRX_HALF_W-1:0] msi_rd_half;
  logic     [    NUM_PORTS-1:0]                  msi_req;
  logic     [    NUM_PORTS-1:0][           15:0] msi_req_rid;
  logic     [    NUM_PORTS-1:0][           31:0] msi_req_offset;
  logic     [    NUM_PORTS-1:0][           31:0] msi_req_data;
  logic     [    NUM_PORTS-1:0]                  msi_load;
  logic     [    NUM_PORTS-1:0]                  msi_done;
  logic     [    NUM_PORTS-1:0]                  post_idle;

  // Read path
  logic     [    NUM_PORTS-1:0]                  ar_req;
  logic     [    NUM_PORTS-1:0][ MEM_ADDR_W-1:0] ar_addr;
  logic     [    NUM_PORTS-1:0][   AR_LEN_W-1:0] ar_len;
  logic     [    NUM_PORTS-1:0][     SLOT_W-1:0] ar_slot;
  logic     [    NUM_PORTS-1:0]                  ar_grant;
  logic     [    NUM_PORTS-1:0]                  r_valid;
  logic     [       SLOT_W-1:0]                  r_slot;
  logic                                          r_last;
  logic                                          r_error;
  logic     [    NUM_PORTS-1:0][SLOT_LINE_W-1:0] r_line;
  logic                                          stage_rd_en;
  logic     [ STAGE_LINE_W-1:0]                  stage_rd_line;
  logic     [   MEM_DATA_W-1:0]                  stage_rd_data;
  logic     [    NUM_PORTS-1:0]                  plan_valid;
  cpl_cmd_t [    NUM_PORTS-1:0]                  plan_cmd;
  logic     [    NUM_PORTS-1:0]                  plan_grant;
  logic     [    NUM_PORTS-1:0]                  slot_release;
  logic     [              1:0]                  slot_release_count;
  logic     [    NUM_PORTS-1:0]                  hdr_push;
  logic     [    TLP_HDR_W-1:0]                  hdr_data;
  logic     [    NUM_PORTS-1:0]                  beat_push;
  cbeat_t                                        beat_data;
  logic     [    NUM_PORTS-1:0]                  hdr_pop;
  logic     [    NUM_PORTS-1:0]                  beat_pop;
  logic     [    NUM_PORTS-1:0]                  engine_busy;
  logic     [    NUM_PORTS-1:0]                  ur_error;
  logic     [    NUM_PORTS-1:0]                  ca_error;
  logic     [    NUM_PORTS-1:0][  TLP_HDR_W-1:0] ca_hdr;
  logic     [    NUM_PORTS-1:0]                  rdq_idle;
  logic     [    NUM_PORTS-1:0]                  out_idle;

  logic                                          msi_open;
  logic                                          msi_pick;
  logic                                          msi_turn;

  // ===========================================================================
  // Interface arrays
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_if
    assign gate[p]          = ctl[p].gate;
    assign contained[p]     = ctl[p].contained;
    assign flush[p]         = ctl[p].flush;
    assign active[p]        = ctl[p].active;
    assign ctl[p].drained   = drained[p];

    assign post_valid[p]    = post[p].valid;
    assign post_hdr[p]      = post[p].hdr;
    assign post_base[p]     = post[p].base;
    assign post_rd_data[p]  = post[p].rd_data;
    assign post[p].ready    = post_ready[p];
    assign post[p].rd_en    = post_rd_en[p];
    assign post[p].rd_half  = post_rd_half[p];
    assign post[p].free     = post_free[p];

    assign np_valid[p]      = np[p].valid;
    assign np_hdr[p]        = np[p].hdr;
    assign np_stamp[p]      = np[p].stamp;
    assign np_unsup[p]      = np[p].unsup;
    assign np[p].free       = np_free[p];

    assign fence[p].retired = retired[p];

    assign cpl[p].valid     = cpl_valid[p];
    assign cpl[p].sop       = cpl_sop[p];
    assign cpl[p].eop       = cpl_eop[p];
    assign cpl[p].hdr       = cpl_hdr[p];
    assign cpl[p].data      = cpl_data[p];
    assign cpl[p].keep      = cpl_keep[p];
    assign cpl_ready[p]     = cpl[p].ready;
  end

  // ===========================================================================
  // Posted queues
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_post
    snd_dma_post u_post (
        .clk          (clk),
        .rst_n        (rst_n),
        .db_enable    (cfg.glb.db_enable),
        .db_base      (cfg.glb.db_base),
        .db_limit     (cfg.glb.db_limit),
        .gate         (gate[p]),
        .flush        (flush[p]),
        .post_valid   (post_valid[p]),
        .post_ready   (post_ready[p]),
        .post_hdr     (post_hdr[p]),
        .post_base    (post_base[p]),
        .post_free    (post_free[p]),
        .msi_rd_en    (msi_rd_en[p]),
        .msi_rd_half  (msi_rd_half[p]),
        .rd_word      (post_rd_data[p][31:0]),
        .cmd_valid    (wr_cmd_valid[p]),
        .cmd_taken    (wr_cmd_taken[p]),
        .cmd          (wr_cmd[p]),
        .readout_valid(readout_valid[p]),
        .readout_entry(readout_entry),
        .resp_valid   (resp_valid[p]),
        .msi_req      (msi_req[p]),
        .msi_rid      (msi_req_rid[p]),
        .msi_offset   (msi_req_offset[p]),
        .msi_data     (msi_req_data[p]),
        .msi_load     (msi_load[p]),
        .msi_done     (msi_done[p]),
        .intx         (intx[p]),
        .retired      (retired[p]),
        .idle         (post_idle[p])
    );

    // The MSI read and the W path never want the same port's buffer at once
    assign post_rd_en[p]   = wr_rd_en[p] || msi_rd_en[p];
    assign post_rd_half[p] = msi_rd_en[p] ? msi_rd_half[p] : wr_rd_half[p];
  end

  snd_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .gate         (gate),
      .contained    (contained),
      .cmd_valid    (wr_cmd_valid),
      .cmd          (wr_cmd),
      .cmd_taken    (wr_cmd_taken),
      .rd_en        (wr_rd_en),
      .rd_half      (wr_rd_half),
      .rd_data      (post_rd_data),
      .readout_valid(readout_valid),
      .readout_entry(readout_entry),
      .resp_valid   (resp_valid),
      .resp_error   (resp_error),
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
      .m_axi_bid    (m_axi_bid[PORT_W-1:0]),
      .m_axi_bresp  (m_axi_bresp),
      .outstanding  (outstanding)
  );

  // ===========================================================================
  // Interrupt message register
  // ===========================================================================
  // Ports take turns when both hold an MSI, and a gated port loads nothing
  assign msi_open = !msi_valid || msi_ready;
  assign msi_pick = (msi_req[1] && !gate[1]) && (msi_turn || !(msi_req[0] && !gate[0]));

  always_comb begin
    msi_load = '0;
    if (msi_open) begin
      if (msi_pick) begin
        msi_load[1] = 1'b1;
      end else begin
        msi_load[0] = msi_req[0] && !gate[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_valid  <= 1'b0;
      msi_port   <= '0;
      msi_rid    <= '0;
      msi_offset <= '0;
      msi_data   <= '0;
      msi_turn   <= 1'b0;
    end else if (msi_load != '0) begin
      msi_valid  <= 1'b1;
      msi_port   <= msi_pick;
      msi_rid    <= msi_req_rid[msi_pick];
      msi_offset <= msi_req_offset[msi_pick];
      msi_data   <= msi_req_data[msi_pick];
      msi_turn   <= !msi_pick;
    end else if (msi_ready) begin
      msi_valid <= 1'b0;
    end
  end

  always_comb begin
    msi_done           = '0;
    msi_done[msi_port] = msi_valid && msi_ready;
  end

  // ===========================================================================
  // Device reads
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_read
    snd_dma_rdq u_rdq (
        .clk               (clk),
        .rst_n             (rst_n),
        .mps               (cfg.port[p].mps),
        .rcb               (cfg.port[p].rcb),
        .req_id            (cfg.port[p].req_id),
        .db_enable         (cfg.glb.db_enable),
        .db_base           (cfg.glb.db_base),
        .db_limit          (cfg.glb.db_limit),
        .gate              (gate[p]),
        .retired           (retired[p]),
        .np_valid          (np_valid[p]),
        .np_hdr            (np_hdr[p]),
        .np_stamp          (np_stamp[p]),
        .np_unsup          (np_unsup[p]),
        .ar_req            (ar_req[p]),
        .ar_addr           (ar_addr[p]),
        .ar_len            (ar_len[p]),
        .ar_slot           (ar_slot[p]),
        .ar_grant          (ar_grant[p]),
        .r_valid           (r_valid[p]),
        .r_slot            (r_slot),
        .r_last            (r_last),
        .r_error           (r_error),
        .r_line            (r_line[p]),
        .cpl_valid         (plan_valid[p]),
        .cpl_cmd           (plan_cmd[p]),
        .cpl_grant         (plan_grant[p]),
        .slot_release      (slot_release[p]),
        .slot_release_count(slot_release_count),
        .ur_error          (ur_error[p]),
        .ca_error          (ca_error[p]),
        .ca_hdr            (ca_hdr[p]),
        .idle              (rdq_idle[p])
    );

    snd_dma_cplout u_cplout (
        .clk      (clk),
        .rst_n    (rst_n),
        .drop     (gate[p] || !active[p]),
        .hdr_push (hdr_push[p]),
        .hdr_in   (hdr_data),
        .beat_push(beat_push[p]),
        .beat_in  (beat_data),
        .hdr_pop  (hdr_pop[p]),
        .beat_pop (beat_pop[p]),
        .cpl_valid(cpl_valid[p]),
        .cpl_ready(cpl_ready[p]),
        .cpl_sop  (cpl_sop[p]),
        .cpl_eop  (cpl_eop[p]),
        .cpl_hdr  (cpl_hdr[p]),
        .cpl_data (cpl_data[p]),
        .cpl_keep (cpl_keep[p]),
        .np_free  (np_free[p]),
        .idle     (out_idle[p])
    );
  end

  snd_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .gate         (gate),
      .ar_req       (ar_req),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .ar_slot      (ar_slot),
      .ar_grant     (ar_grant),
      .r_valid      (r_valid),
      .r_slot       (r_slot),
      .r_last       (r_last),
      .r_error      (r_error),
      .r_line       (r_line),
      .stage_rd_en  (stage_rd_en),
      .stage_rd_line(stage_rd_line),
      .stage_rd_data(stage_rd_data),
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
      .m_axi_rlast  (m_axi_rlast)
  );

  snd_dma_cplgen u_cplgen (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_valid         (plan_valid),
      .cpl_cmd           (plan_cmd),
      .cpl_grant         (plan_grant),
      .slot_release      (slot_release),
      .slot_release_count(slot_release_count),
      .stage_rd_en       (stage_rd_en),
      .stage_rd_line     (stage_rd_line),
      .stage_rd_data     (stage_rd_data),
      .hdr_push          (hdr_push),
      .hdr_data          (hdr_data),
      .beat_push         (beat_push),
      .beat_data         (beat_data),
      .hdr_pop           (hdr_pop),
      .beat_pop          (beat_pop),
      .busy              (engine_busy)
  );

  // ===========================================================================
  // Errors and status
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_status
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err[p].err       <= '0;
        err[p].hdr_valid <= 1'b0;
        err[p].hdr       <= '0;
      end else begin
        err[p].err                <= '0;
        err[p].err[ERR_MEM_WRITE] <= resp_error[p];
        err[p].err[ERR_UNSUP_REQ] <= ur_error[p];
        err[p].err[ERR_CPL_ABORT] <= ca_error[p];
        err[p].hdr_valid          <= ur_error[p] || ca_error[p];
        err[p].hdr                <= ur_error[p] ? np_hdr[p] : ca_hdr[p];
      end
    end

    assign idle[p]    = post_idle[p] && rdq_idle[p] && !engine_busy[p] && out_idle[p];

    // A request offered by the receive checker lands in its queue only at the
    // end of the cycle, so the drain cannot end while one is offered.
    assign drained[p] = idle[p] && !np_valid[p] && !post_valid[p];
  end

endmodule
