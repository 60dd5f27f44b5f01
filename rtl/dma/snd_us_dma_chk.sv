// =============================================================================
// snd_us_dma_chk.sv
// Upstream DMA bridge protocol, fence and FIFO assertions
// =============================================================================

module snd_us_dma_chk
  import snd_pkg::*;
  import snd_dma_pkg::*;
#(
    parameter int RD_IDX_W   = $clog2(DRD_RING),
    parameter int SKID_CNT_W = $clog2(WSKID_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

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
    input logic [  MEM_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  MEM_ID_W-1:0] m_axi_arid,
    input logic [MEM_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,

    // Interrupts
    input logic                      msi_valid,
    input logic                      msi_ready,
    input logic [   PORT_W-1:0]      msi_port,
    input logic [         15:0]      msi_rid,
    input logic [         31:0]      msi_offset,
    input logic [         31:0]      msi_data,
    input logic [NUM_PORTS-1:0][3:0] intx,

    // Port streams
    input logic [NUM_PORTS-1:0]                 port_mps,
    input logic [NUM_PORTS-1:0]                 port_rcb,
    input logic [NUM_PORTS-1:0]                 gate,
    input logic [NUM_PORTS-1:0]                 flush,
    input logic [NUM_PORTS-1:0]                 post_valid,
    input logic [NUM_PORTS-1:0]                 post_ready,
    input logic [NUM_PORTS-1:0]                 post_free,
    input logic [NUM_PORTS-1:0][     SEQ_W-1:0] retired,
    input logic [NUM_PORTS-1:0]                 np_valid,
    input logic [NUM_PORTS-1:0][     SEQ_W-1:0] np_stamp,
    input logic [NUM_PORTS-1:0]                 np_free,
    input logic [NUM_PORTS-1:0]                 cpl_valid,
    input logic [NUM_PORTS-1:0]                 cpl_ready,
    input logic [NUM_PORTS-1:0]                 cpl_sop,
    input logic [NUM_PORTS-1:0]                 cpl_eop,
    input logic [NUM_PORTS-1:0][ TLP_HDR_W-1:0] cpl_hdr,
    input logic [NUM_PORTS-1:0][TLP_DATA_W-1:0] cpl_data,
    input logic [NUM_PORTS-1:0][TLP_KEEP_W-1:0] cpl_keep,

    // Internal
    input logic    [OUTSTANDING_W-1:0]                     outstanding,
    input logic    [    NUM_PORTS-1:0]                     wr_rd_en,
    input logic    [    NUM_PORTS-1:0][    PRX_HALF_W-1:0] wr_rd_half,
    input worder_t                                         wr_order,
    input logic    [    NUM_PORTS-1:0]                     msi_rd_en,
    input logic    [    NUM_PORTS-1:0]                     ar_grant,
    input logic    [    NUM_PORTS-1:0][      RD_IDX_W-1:0] walk_idx,
    input logic    [    NUM_PORTS-1:0]                     cmd_push,
    input logic    [    NUM_PORTS-1:0]                     cmd_pop,
    input logic    [    NUM_PORTS-1:0][               1:0] cmd_count,
    input logic    [    NUM_PORTS-1:0]                     resp_take,
    input logic    [    NUM_PORTS-1:0]                     resp_in_ready,
    input logic    [    NUM_PORTS-1:0]                     resp_out_valid,
    input logic    [    NUM_PORTS-1:0][      POST_IDX_W:0] resp_count,
    input logic    [    NUM_PORTS-1:0]                     resp_push,
    input logic                                            order_push,
    input logic                                            order_pop,
    input logic    [              2:0]                     order_count,
    input logic                                            skid_push,
    input logic                                            skid_in_ready,
    input logic    [   SKID_CNT_W-1:0]                     skid_count,
    input logic                                            skid_read,
    input logic    [    NUM_PORTS-1:0]                     beat_push,
    input logic    [    NUM_PORTS-1:0]                     beat_in_ready,
    input logic    [    NUM_PORTS-1:0]                     beat_pop,
    input logic    [    NUM_PORTS-1:0][CPL_BEAT_CNT_W-1:0] beat_count,
    input logic    [    NUM_PORTS-1:0]                     hdr_push,
    input logic    [    NUM_PORTS-1:0]                     hdr_in_ready,
    input logic    [    NUM_PORTS-1:0]                     hdr_pop,
    input logic    [    NUM_PORTS-1:0]                     hdr_valid,
    input logic    [    NUM_PORTS-1:0][ CPL_HDR_CNT_W-1:0] hdr_count,

    // Registered RAM read data
    input logic [ NUM_PORTS-1:0]                 post_rd_en,
    input logic [ NUM_PORTS-1:0][MEM_DATA_W-1:0] post_rd_data,
    input logic [MEM_DATA_W-1:0]                 stage_rd_data,

    // Staging reads of the beat engine
    input logic              stage_rd_en,
    input logic [PORT_W-1:0] stage_rd_port,
    input logic [SLOT_W-1:0] stage_rd_slot,
    input logic              stage_rd_prime,
    input logic              beat_has_data,

    // Staging slots
    input logic     [NUM_PORTS-1:0][        SLOT_W-1:0] ar_slot,
    input logic     [NUM_PORTS-1:0]                     r_valid,
    input logic     [   SLOT_W-1:0]                     r_slot,
    input logic                                         r_last,
    input logic                                         m_axi_rvalid,
    input logic                                         m_axi_rready,
    input logic     [ MEM_ID_W-1:0]                     m_axi_rid,
    input logic                                         m_axi_rlast,
    input logic     [NUM_PORTS-1:0][          SLOT_W:0] slot_alloc,
    input logic     [NUM_PORTS-1:0][          SLOT_W:0] slot_free,
    input logic     [NUM_PORTS-1:0][          SLOT_W:0] plan_slot,
    input logic     [NUM_PORTS-1:0]                     slot_take,
    input logic     [NUM_PORTS-1:0]                     drain_free,
    input logic     [NUM_PORTS-1:0][SLOTS_PER_PORT-1:0] slot_done,
    input logic     [NUM_PORTS-1:0]                     slot_release,
    input logic     [          1:0]                     slot_release_count,
    input logic     [NUM_PORTS-1:0]                     plan_valid,
    input logic     [NUM_PORTS-1:0]                     plan_grant,
    input cpl_cmd_t [NUM_PORTS-1:0]                     plan_cmd
);

  localparam int AW_QUEUE = 64;

  // Queue counts one bit wider than the queues' own, so that a pop of an
  // empty queue wraps to a value above the depth
  localparam int CMD_DEPTH = 2;
  localparam int CMD_HELD_W = 3;
  localparam int BEAT_HELD_W = CPL_BEAT_CNT_W + 1;
  localparam int HDR_HELD_W = CPL_HDR_CNT_W + 1;
  localparam int ORDER_HELD_W = 4;

  // ===========================================================================
  // Handshake stability
  // ===========================================================================
  a_aw_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_msi_stable :
  assert property (@(posedge clk) disable iff (!rst_n) msi_valid && !msi_ready |=> msi_valid && $stable(
      msi_port
  ) && $stable(
      msi_rid
  ) && $stable(
      msi_offset
  ) && $stable(
      msi_data
  ));

  a_valid_low_in_reset :
  assert property (
    @(posedge clk) !rst_n |=> !rst_n || (!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                                         !msi_valid && !m_axi_bready)
  );

  // ===========================================================================
  // Burst shape
  // ===========================================================================
  a_aw_shape :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01) &&
                      (m_axi_awlen <= 8'd8) && (m_axi_awaddr[4:0] == '0) &&
                      (m_axi_awid < MEM_ID_W'(NUM_PORTS))
  );

  a_ar_shape :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arsize == 3'd5) && (m_axi_arburst == 2'b01) &&
                      (m_axi_arlen <= 8'd15) && (m_axi_araddr[4:0] == '0) &&
                      ((32'(m_axi_araddr[8:5]) + 32'(m_axi_arlen)) < 16)
  );

  a_bid_port :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid < MEM_ID_W'(NUM_PORTS));

  // W beats per burst against AWLEN, bursts in AW order from first presentation
  logic [AXI_LEN_W-1:0] aw_len_q    [AW_QUEUE];
  logic [ MEM_ID_W-1:0] aw_id_q     [AW_QUEUE];
  logic [          6:0] aw_wr;
  logic [          6:0] aw_rd;
  logic                 aw_shown;
  logic [  AXI_LEN_W:0] w_beats;
  logic                 aw_first;
  logic [          6:0] writes_open;

  assign aw_first = m_axi_awvalid && !aw_shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wr       <= '0;
      aw_rd       <= '0;
      aw_shown    <= 1'b0;
      w_beats     <= '0;
      writes_open <= '0;
    end else begin
      aw_shown <= m_axi_awvalid && !m_axi_awready;
      if (aw_first) begin
        aw_len_q[aw_wr[5:0]] <= m_axi_awlen;
        aw_id_q[aw_wr[5:0]]  <= m_axi_awid;
        aw_wr                <= aw_wr + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats <= m_axi_wlast ? '0 : w_beats + 1'b1;
        if (m_axi_wlast) begin
          aw_rd <= aw_rd + 1'b1;
        end
      end
      writes_open <= writes_open + 7'(m_axi_awvalid && m_axi_awready) - 7'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_rd != aw_wr);

  a_w_burst_length :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && m_axi_wready |->
      (m_axi_wlast == (w_beats == (AXI_LEN_W + 1)'(aw_len_q[aw_rd[5:0]])))
  );

  a_writes_max :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (writes_open <= 7'(WRITES_MAX)) && (outstanding <= OUTSTANDING_W'(WRITES_MAX))
  );

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready |-> outstanding != '0);

  // ===========================================================================
  // Nothing of a gated port first presented
  // ===========================================================================
  // Every output register loads from the gate of the cycle before, so a
  // transfer first presented in cycle t needs the gate low in cycle t-1.
  // The containment unit raises the gate in cycle d+1 for a detection in
  // cycle d, which gives the d+2 rule of the port.
  logic ar_shown;
  logic w_shown;
  logic msi_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_shown <= 1'b0;
      w_shown  <= 1'b0;
      msi_held <= 1'b0;
    end else begin
      ar_shown <= m_axi_arvalid && !m_axi_arready;
      w_shown  <= m_axi_wvalid && !m_axi_wready;
      msi_held <= msi_valid && !msi_ready;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gate
    a_gate_aw :
    assert property (@(posedge clk) disable iff (!rst_n) aw_first && (m_axi_awid == MEM_ID_W'(p)) |-> !$past(
        gate[p]
    ));

    a_gate_ar :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !ar_shown && ((m_axi_arid >> SLOT_W) == MEM_ID_W'(p)) |-> !$past(
        gate[p]
    ));

    // W beats still owed to an issued AW go out without strobes
    a_gate_w_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !w_shown && (aw_id_q[aw_rd[5:0]] == MEM_ID_W'(p)) && $past(
        gate[p]
    ) |-> (m_axi_wstrb == '0));

    a_gate_msi :
    assert property (@(posedge clk) disable iff (!rst_n)
      msi_valid && !msi_held && (msi_port == PORT_W'(p)) |-> !$past(
        gate[p]
    ));
  end

  // ===========================================================================
  // Fences
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [   SEQ_W-1:0] accepted;
    logic                msi_shown;
    logic [DRD_RING-1:0] stamp_met;
    logic [   SEQ_W-1:0] stamps    [DRD_RING];
    logic [RD_IDX_W-1:0] np_wr;
    logic [POST_PTR_W:0] unfreed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accepted  <= '0;
        msi_shown <= 1'b0;
        stamp_met <= '0;
        np_wr     <= '0;
        unfreed   <= '0;
      end else begin
        unfreed   <= unfreed + (POST_PTR_W + 1)'(post_valid[p] && post_ready[p]) -
                     (POST_PTR_W + 1)'(post_free[p]);
        accepted <= accepted + SEQ_W'(post_valid[p] && post_ready[p]);
        msi_shown <= msi_valid && !msi_ready && (msi_port == PORT_W'(p));
        if (np_valid[p]) begin
          np_wr <= np_wr + 1'b1;
        end
        for (int i = 0; i < DRD_RING; i++) begin
          if (np_valid[p] && (np_wr == RD_IDX_W'(i))) begin
            stamp_met[i] <= seq_reached(retired[p], np_stamp[p]);
            stamps[i]    <= np_stamp[p];
          end else if (seq_reached(retired[p], stamps[i])) begin
            stamp_met[i] <= 1'b1;
          end
        end
      end
    end

    // An MSI appears only once every older posted TLP of its port retired,
    // and it is itself accepted from the buffer only at its handshake.
    a_msi_fence :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      msi_valid && (msi_port == PORT_W'(p)) && !msi_shown |-> accepted == retired[p]
    );

    // The level cleared by a reset is no message, so the cycle after a
    // reset is left out.
    a_intx_fence :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$stable(
        intx[p]
    ) && !$past(
        flush[p]
    ) |-> $past(
        accepted == retired[p]
    ));

    a_retire_order :
    assert property (@(posedge clk) disable iff (!rst_n) (accepted - retired[p]) <= SEQ_W'(POST_RING));

    a_free_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n) post_free[p] |-> unfreed != '0);

    a_ar_fence :
    assert property (@(posedge clk) disable iff (!rst_n) ar_grant[p] |-> stamp_met[walk_idx[p]] || gate[p]);

    a_buffer_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !(wr_rd_en[p] && msi_rd_en[p]));

    // A W-path read starts at a half that holds payload of the burst's own TLP
    logic [PRX_HALF_W-1:0] wr_read_offset;
    logic [PRX_HALF_W-1:0] wr_tlp_halves;

    assign wr_read_offset = wr_rd_half[p] - wr_order.cmd.base;
    assign wr_tlp_halves  = PRX_HALF_W'(((WR_DW_W + 1)'(wr_order.cmd.dws) + (WR_DW_W + 1)'(3)) >> 2);

    a_wr_read_in_tlp :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_rd_en[p] |-> (wr_order.port == PORT_W'(p)) && (wr_read_offset < wr_tlp_halves));

    // =========================================================================
    // Completion stream
    // =========================================================================
    a_cpl_stable :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      cpl_valid[p] && !cpl_ready[p] |=>
        cpl_valid[p] && $stable(
        cpl_sop[p]
    ) && $stable(
        cpl_eop[p]
    ) && $stable(
        cpl_data[p]
    ) && $stable(
        cpl_keep[p]
    ) && (!cpl_sop[p] || $stable(
        cpl_hdr[p]
    )));

    a_cpl_no_gap :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      cpl_valid[p] && cpl_ready[p] && !cpl_eop[p] |=> cpl_valid[p] && !cpl_sop[p]
    );

    a_cpl_np_free :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      np_free[p] |-> cpl_valid[p] && cpl_ready[p] && cpl_eop[p]
    );

    // Completion size and end against MPS and RCB
    logic [         9:0] cpl_length;
    logic [         6:0] cpl_lower;
    logic [        11:0] cpl_count;
    logic                cpl_has_data;
    logic                cpl_success;
    logic [RD_LEN_W-1:0] cpl_dws;
    logic [RD_LEN_W-1:0] cpl_mps_dws;
    logic [RD_LEN_W-1:0] cpl_rcb_dws;
    logic [RD_LEN_W-1:0] cpl_room_dws;
    logic [    BC_W-1:0] cpl_remaining;
    logic                cpl_request_end;

    assign cpl_length      = hdr_length(cpl_hdr[p]);
    assign cpl_lower       = hdr_cpl_lower_addr(cpl_hdr[p]);
    assign cpl_count       = hdr_cpl_byte_count(cpl_hdr[p]);
    assign cpl_has_data    = hdr_has_data(cpl_hdr[p]);
    assign cpl_success     = hdr_cpl_status(cpl_hdr[p]) == CPL_SC;

    assign cpl_dws         = (cpl_length == '0) ? RD_LEN_W'(1024) : RD_LEN_W'(cpl_length);
    assign cpl_mps_dws     = (port_mps[p] == MPS_256) ? RD_LEN_W'(64) : RD_LEN_W'(32);
    assign cpl_rcb_dws     = (port_rcb[p] == RCB_128) ? RD_LEN_W'(32) : RD_LEN_W'(16);
    assign cpl_room_dws    = cpl_mps_dws - (RD_LEN_W'(cpl_lower[6:2]) & (cpl_rcb_dws - 1'b1));
    assign cpl_remaining   = (cpl_count == '0) ? BC_W'(4096) : BC_W'(cpl_count);

    // The last completion of a request holds every remaining byte
    assign cpl_request_end = (cpl_remaining + BC_W'(cpl_lower[1:0])) <= {cpl_dws, 2'b00};

    // A length field of 0 is 1024 DWs, and a completion without data carries 0
    a_cpl_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid[p] && cpl_sop[p] |-> cpl_has_data ? (cpl_dws <= cpl_mps_dws) : (cpl_length == '0));

    a_cpl_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid[p] && cpl_sop[p] && cpl_has_data && cpl_success |->
        (cpl_dws <= cpl_room_dws) && (cpl_request_end || (cpl_dws == cpl_room_dws)));

    // =========================================================================
    // FIFOs
    // =========================================================================
    // Counted from every push and pop offered to a queue, so a push into a
    // full queue or a pop of an empty one leaves the counts apart
    logic [ CMD_HELD_W-1:0] cmd_held;
    logic [BEAT_HELD_W-1:0] beat_held;
    logic [ HDR_HELD_W-1:0] hdr_held;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cmd_held  <= '0;
        beat_held <= '0;
        hdr_held  <= '0;
      end else begin
        cmd_held  <= cmd_held + CMD_HELD_W'(cmd_push[p]) - CMD_HELD_W'(cmd_pop[p]);
        beat_held <= beat_held + BEAT_HELD_W'(beat_push[p]) - BEAT_HELD_W'(beat_pop[p]);
        hdr_held  <= hdr_held + HDR_HELD_W'(hdr_push[p]) - HDR_HELD_W'(hdr_pop[p]);
      end
    end

    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_held <= CMD_HELD_W'(CMD_DEPTH)) && (CMD_HELD_W'(cmd_count[p]) == cmd_held));

    a_resp_push :
    assert property (@(posedge clk) disable iff (!rst_n) resp_push[p] |-> resp_in_ready[p]);

    a_resp_match :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      resp_take[p] |-> resp_out_valid[p] && (resp_count[p] != '0)
    );

    a_beat_push :
    assert property (@(posedge clk) disable iff (!rst_n) beat_push[p] |-> beat_in_ready[p]);

    a_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (beat_held <= BEAT_HELD_W'(CPL_BEATS)) && (BEAT_HELD_W'(beat_count[p]) == beat_held));

    a_hdr_push :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_push[p] |-> hdr_in_ready[p]);

    a_hdr_with_sop :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_pop[p] |-> hdr_valid[p]);

    a_hdr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (hdr_held <= HDR_HELD_W'(CPL_HDRS)) && (HDR_HELD_W'(hdr_count[p]) == hdr_held));
  end

  // ===========================================================================
  // Staging slots owned by one read and freed exactly once
  // ===========================================================================
  // Memory side, an ARID is reused only after the RLAST of its last read
  logic [(1 << MEM_ID_W)-1:0] axi_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_busy <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        axi_busy[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        axi_busy[m_axi_arid] <= 1'b1;
      end
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && m_axi_arready |-> !axi_busy[m_axi_arid]);

  a_rid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> axi_busy[m_axi_rid]);

  // Slot side, held from the AR or its stand-in until release, in flight
  // from the AR to the RLAST seen by the slot owner
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    typedef logic [SLOTS_PER_PORT-1:0] slot_vec_t;

    logic      [SLOT_W-1:0] alloc_index;
    logic      [SLOT_W-1:0] free_index;
    logic      [SLOT_W-1:0] free_second;
    logic      [  SLOT_W:0] used;
    logic      [  SLOT_W:0] planned;
    logic      [       2:0] pending;
    slot_vec_t              release_hit;
    slot_vec_t              window;
    slot_vec_t              consumed;
    slot_vec_t              held;
    slot_vec_t              in_flight;
    slot_vec_t              owed;
    slot_vec_t              grant_owed;
    logic      [       7:0] grant_span;
    logic      [       7:0] grant_reads;
    logic      [       7:0] reads_left;
    logic                   stage_read;

    assign alloc_index = slot_alloc[p][SLOT_W-1:0];
    assign free_index  = slot_free[p][SLOT_W-1:0];
    assign free_second = free_index + 1'b1;
    assign used        = slot_alloc[p] - slot_free[p];
    assign planned     = plan_slot[p] - slot_free[p];

    always_comb begin
      release_hit = '0;
      if (slot_release[p]) begin
        if (slot_release_count != 2'd0) begin
          release_hit[free_index] = 1'b1;
        end
        if (slot_release_count == 2'd2) begin
          release_hit[free_second] = 1'b1;
        end
      end else if (drain_free[p]) begin
        release_hit[free_index] = 1'b1;
      end

      for (int s = 0; s < SLOTS_PER_PORT; s++) begin
        logic [SLOT_W-1:0] offset;
        offset      = SLOT_W'(s) - free_index;
        window[s]   = {1'b0, offset} < used;
        consumed[s] = {1'b0, offset} < planned;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held      <= '0;
        in_flight <= '0;
        pending   <= '0;
      end else begin
        held <= held & ~release_hit;
        if (slot_take[p]) begin
          held[alloc_index] <= 1'b1;
        end
        if (r_valid[p] && r_last) begin
          in_flight[r_slot] <= 1'b0;
        end
        if (ar_grant[p]) begin
          in_flight[alloc_index] <= 1'b1;
        end
        pending <= pending + ((plan_grant[p] && plan_cmd[p].data) ? 3'(plan_cmd[p].frees) : 3'd0) -
                   (slot_release[p] ? 3'(slot_release_count) : 3'd0);
      end
    end

    a_slot_take_free :
    assert property (@(posedge clk) disable iff (!rst_n) slot_take[p] |-> !held[alloc_index] && !in_flight[alloc_index]);

    a_slot_arid :
    assert property (@(posedge clk) disable iff (!rst_n) ar_grant[p] |-> (ar_slot[p] == alloc_index));

    a_slot_release_held :
    assert property (@(posedge clk) disable iff (!rst_n) (release_hit & ~held) == '0);

    a_slot_release_drained :
    assert property (@(posedge clk) disable iff (!rst_n) (release_hit & in_flight) == '0);

    a_slot_release_single :
    assert property (@(posedge clk) disable iff (!rst_n) !(slot_release[p] && drain_free[p]));

    a_slot_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid[p] && plan_cmd[p].data |-> held[plan_cmd[p].slot] && !in_flight[plan_cmd[p].slot]);

    a_slot_window :
    assert property (@(posedge clk) disable iff (!rst_n) (used <= (SLOT_W + 1)'(SLOTS_PER_PORT)) && (held == window));

    a_slot_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_done[p] & ~held) == '0) && ((slot_done[p] & in_flight) == '0) &&
      (((held & ~in_flight) & ~slot_done[p]) == '0));

    a_slot_consumed :
    assert property (@(posedge clk) disable iff (!rst_n) (planned <= used) && ((consumed & ~slot_done[p]) == '0));

    a_slot_pending :
    assert property (@(posedge clk) disable iff (!rst_n) planned == (SLOT_W + 1)'(pending));

    // Slots a granted data completion has still to read, from its grant to
    // its last staging read (one priming read and one read per beat)
    assign stage_read  = stage_rd_en && (stage_rd_port == PORT_W'(p));
    assign grant_span  = 8'(plan_cmd[p].start[REGION_DW_W-1:0]) + 8'(plan_cmd[p].dws) - 8'd1;
    assign grant_reads = ((8'(plan_cmd[p].dws) + 8'd3) >> 2) + 8'd1;

    always_comb begin
      grant_owed                   = '0;
      grant_owed[plan_cmd[p].slot] = 1'b1;
      if (grant_span[REGION_DW_W]) begin
        grant_owed[plan_cmd[p].slot+1'b1] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed       <= '0;
        reads_left <= '0;
      end else if (plan_grant[p] && plan_cmd[p].data) begin
        owed       <= grant_owed;
        reads_left <= grant_reads;
      end else if (stage_read && (reads_left != '0)) begin
        reads_left <= reads_left - 8'd1;
        if (reads_left == 8'd1) begin
          owed <= '0;
        end
      end
    end

    a_stage_read_owed :
    assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> (reads_left != '0) && owed[stage_rd_slot]);

    a_slot_take_unread :
    assert property (@(posedge clk) disable iff (!rst_n) slot_take[p] |-> !owed[alloc_index]);

    a_slot_release_unread :
    assert property (@(posedge clk) disable iff (!rst_n) (release_hit & owed) == '0);
  end

  // ===========================================================================
  // Staging reads of the beat engine
  // ===========================================================================
  // The staging read data is registered behind the RAM, so a data beat is
  // pushed exactly two cycles after the read of its last line. The priming
  // read of a completion pushes no beat. The reads are delayed in registers
  // that a reset clears, because a reset in between also clears the beat.
  localparam int STAGE_RD_LATENCY = 2;

  logic beat_read;

  assign beat_read = stage_rd_en && !stage_rd_prime;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stage_rd
    logic [STAGE_RD_LATENCY-1:0] read_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_delay <= '0;
      end else begin
        read_delay <= {read_delay[STAGE_RD_LATENCY-2:0], beat_read && (stage_rd_port == PORT_W'(p))};
      end
    end

    a_cpl_beat_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_delay[STAGE_RD_LATENCY-1] |-> beat_push[p] && beat_has_data);

    a_cpl_read_before_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_push[p] && beat_has_data |-> read_delay[STAGE_RD_LATENCY-1]);
  end

  // The posted buffer and the staging RAM register their read data in their
  // own units. New data appears exactly two cycles after a read and is held
  // until the next one, which ties the readers' two-cycle pipelines to the
  // registers behind the RAMs.
  a_stage_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      stage_rd_data
  ) |-> $past(
      stage_rd_en, STAGE_RD_LATENCY
  ));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_post_rd
    a_post_data_held :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        post_rd_data[p]
    ) |-> $past(
        post_rd_en[p], STAGE_RD_LATENCY
    ));
  end

  logic [ORDER_HELD_W-1:0] order_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_held <= '0;
    end else begin
      order_held <= order_held + ORDER_HELD_W'(order_push) - ORDER_HELD_W'(order_pop);
    end
  end

  a_order_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (order_held <= ORDER_HELD_W'(WORDER_DEPTH)) && (ORDER_HELD_W'(order_count) == order_held));

  a_skid_push :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> skid_in_ready);

  // Both buffer reads in flight hold a place in the skid buffer
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(skid_count) + int'(skid_read) + int'(skid_push)) <= WSKID_DEPTH);

  // A burst's payload is whole in the posted buffer before its AW, so its W
  // beats follow each other without a gap
  a_w_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid);

endmodule

bind snd_us_dma snd_us_dma_chk u_us_dma_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awburst     (m_axi_awburst),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arburst     (m_axi_arburst),
    .msi_valid         (msi_valid),
    .msi_ready         (msi_ready),
    .msi_port          (msi_port),
    .msi_rid           (msi_rid),
    .msi_offset        (msi_offset),
    .msi_data          (msi_data),
    .intx              (intx),
    .port_mps          ({g_read[1].u_rdq.mps, g_read[0].u_rdq.mps}),
    .port_rcb          ({g_read[1].u_rdq.rcb, g_read[0].u_rdq.rcb}),
    .gate              (gate),
    .flush             (flush),
    .post_valid        (post_valid),
    .post_ready        (post_ready),
    .post_free         (post_free),
    .retired           (retired),
    .np_valid          (np_valid),
    .np_stamp          (np_stamp),
    .np_free           (np_free),
    .cpl_valid         (cpl_valid),
    .cpl_ready         (cpl_ready),
    .cpl_sop           (cpl_sop),
    .cpl_eop           (cpl_eop),
    .cpl_hdr           (cpl_hdr),
    .cpl_data          (cpl_data),
    .cpl_keep          (cpl_keep),
    .outstanding       (outstanding),
    .wr_rd_en          (wr_rd_en),
    .wr_rd_half        (wr_rd_half),
    .wr_order          (u_wr.order),
    .msi_rd_en         (msi_rd_en),
    .ar_grant          (ar_grant),
    .walk_idx          ({g_read[1].u_rdq.walk_idx, g_read[0].u_rdq.walk_idx}),
    .cmd_push          ({g_post[1].u_post.u_cmd_fifo.in_valid, g_post[0].u_post.u_cmd_fifo.in_valid}),
    .cmd_pop           ({g_post[1].u_post.fifo_pop, g_post[0].u_post.fifo_pop}),
    .cmd_count         ({g_post[1].u_post.cmd_count, g_post[0].u_post.cmd_count}),
    .resp_take         (resp_valid),
    .resp_in_ready     ({g_post[1].u_post.resp_in_ready, g_post[0].u_post.resp_in_ready}),
    .resp_out_valid    ({g_post[1].u_post.resp_out_valid, g_post[0].u_post.resp_out_valid}),
    .resp_count        ({g_post[1].u_post.resp_count, g_post[0].u_post.resp_count}),
    .resp_push         (wr_cmd_taken),
    .order_push        (u_wr.aw_load),
    .order_pop         (u_wr.order_pop),
    .order_count       (u_wr.order_count),
    .skid_push         (u_wr.align_valid),
    .skid_in_ready     (u_wr.skid_in_ready),
    .skid_count        (u_wr.skid_count),
    .skid_read         (u_wr.read_valid),
    .beat_push         (beat_push),
    .beat_in_ready     ({g_read[1].u_cplout.beat_in_ready, g_read[0].u_cplout.beat_in_ready}),
    .beat_pop          (beat_pop),
    .beat_count        ({g_read[1].u_cplout.beat_count, g_read[0].u_cplout.beat_count}),
    .hdr_push          (hdr_push),
    .hdr_in_ready      ({g_read[1].u_cplout.hdr_in_ready, g_read[0].u_cplout.hdr_in_ready}),
    .hdr_pop           (hdr_pop),
    .hdr_valid         ({g_read[1].u_cplout.hdr_valid, g_read[0].u_cplout.hdr_valid}),
    .hdr_count         ({g_read[1].u_cplout.hdr_count, g_read[0].u_cplout.hdr_count}),
    .stage_rd_en       (stage_rd_en),
    .stage_rd_port     (stage_rd_line[STAGE_LINE_W-1-:PORT_W]),
    .stage_rd_slot     (stage_rd_line[STAGE_LINE_W-1-PORT_W-:SLOT_W]),
    .post_rd_en        (post_rd_en),
    .post_rd_data      (post_rd_data),
    .stage_rd_data     (stage_rd_data),
    .stage_rd_prime    (u_cplgen.run_prime),
    .beat_has_data     (u_cplgen.out_data),
    .ar_slot           (ar_slot),
    .r_valid           (r_valid),
    .r_slot            (r_slot),
    .r_last            (r_last),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rlast       (m_axi_rlast),
    .slot_alloc        ({g_read[1].u_rdq.slot_alloc, g_read[0].u_rdq.slot_alloc}),
    .slot_free         ({g_read[1].u_rdq.slot_free, g_read[0].u_rdq.slot_free}),
    .plan_slot         ({g_read[1].u_rdq.plan_slot, g_read[0].u_rdq.plan_slot}),
    .slot_take         ({g_read[1].u_rdq.slot_take, g_read[0].u_rdq.slot_take}),
    .drain_free        ({g_read[1].u_rdq.drain_free, g_read[0].u_rdq.drain_free}),
    .slot_done         ({g_read[1].u_rdq.slot_done, g_read[0].u_rdq.slot_done}),
    .slot_release      (slot_release),
    .slot_release_count(slot_release_count),
    .plan_valid        (plan_valid),
    .plan_grant        (plan_grant),
    .plan_cmd          (plan_cmd)
);
