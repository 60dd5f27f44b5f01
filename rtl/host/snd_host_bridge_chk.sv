// =============================================================================
// snd_host_bridge_chk.sv
// Host bridge handshake, ordering and queue assertions
// =============================================================================

module snd_host_bridge_chk
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input logic                                       awvalid,
    input logic                                       awready,
    input logic [HOST_ID_W+HOST_ADDR_W+AXI_LEN_W+4:0] aw_payload,
    input logic                                       wvalid,
    input logic                                       wready,
    input logic [          HOST_DATA_W+HOST_STRB_W:0] w_payload,
    input logic                                       bvalid,
    input logic                                       bready,
    input logic [                      HOST_ID_W-1:0] bid,
    input logic [                                1:0] bresp,
    input logic                                       arvalid,
    input logic                                       arready,
    input logic [HOST_ID_W+HOST_ADDR_W+AXI_LEN_W+4:0] ar_payload,
    input logic                                       rvalid,
    input logic                                       rready,
    input logic [                      HOST_ID_W-1:0] rid,
    input logic [                    HOST_DATA_W-1:0] rdata,
    input logic [                                1:0] rresp,
    input logic                                       rlast,

    // Decode results at acceptance
    input logic                   ar_accept,
    input logic   [  NUM_PORTS:0] ar_dest,
    input logic   [HOST_ID_W-1:0] ar_id,
    input logic   [AXI_LEN_W-1:0] ar_len,
    input logic   [          2:0] ar_size,
    input logic                   ar_cfg,
    input logic                   aw_accept,
    input logic   [  NUM_PORTS:0] aw_dest,
    input logic   [HOST_ID_W-1:0] aw_id,
    input logic   [          1:0] r_src,
    input rkind_e                 r_kind,
    input logic   [          1:0] b_src,

    // Per-port tables
    input logic [NUM_PORTS-1:0]                rd_alloc_valid,
    input logic [NUM_PORTS-1:0]                rd_alloc_ready,
    input logic [NUM_PORTS-1:0][   OWED_W-1:0] rd_owed,
    input logic [NUM_PORTS-1:0][RING_LINE_W:0] ring_used,
    input logic [NUM_PORTS-1:0]                wq_alloc_valid,
    input logic [NUM_PORTS-1:0][ WQ_IDX_W-1:0] wq_alloc_idx,
    input logic [NUM_PORTS-1:0]                cfgwr_push,
    input logic [NUM_PORTS-1:0][   WQ_IDX_W:0] cfgwr_count,

    // Read tables
    input logic    [NUM_PORTS-1:0]             cut,
    input logic    [NUM_PORTS-1:0]             resp_ones,
    input logic    [NUM_PORTS-1:0][RT_IDX_W:0] rt_tail,
    input logic    [NUM_PORTS-1:0][RT_IDX_W:0] rt_issue,
    input logic    [NUM_PORTS-1:0][RT_IDX_W:0] rt_head,
    input logic    [NUM_PORTS-1:0]             rt_issue_adv,
    input logic    [NUM_PORTS-1:0]             spl_valid,
    input logic    [NUM_PORTS-1:0][       5:0] spl_lines,
    input np_req_t [NUM_PORTS-1:0]             spl_req,
    input logic    [NUM_PORTS-1:0]             rty_valid,
    input np_req_t [NUM_PORTS-1:0]             rty_req,
    input logic    [NUM_PORTS-1:0]             beat_valid,
    input rbeat_t  [NUM_PORTS-1:0]             beat,
    input logic    [NUM_PORTS-1:0]             beat_take,
    input logic                                r_load_any,
    input logic    [NUM_PORTS-1:0]             rt_empty,

    // Local answers and W path queues
    input logic                         lrd_alloc_valid,
    input logic [        LOCAL_IDX_W:0] lrd_count,
    input logic                         lwr_alloc_valid,
    input logic [        LOCAL_IDX_W:0] lwr_count,
    input logic                         wcmd_valid,
    input logic [ $clog2(WCMD_DEPTH):0] wcmd_count,
    input logic                         desc_push,
    input logic [$clog2(WDESC_DEPTH):0] desc_count,
    input logic [           WSTAGE_W:0] stage_room,

    // Request streams to the scheduler
    input logic [ NUM_PORTS-1:0]                np_valid,
    input logic [ NUM_PORTS-1:0]                np_ready,
    input logic [ NUM_PORTS-1:0][TLP_HDR_W-1:0] np_hdr,
    input logic [ NUM_PORTS-1:0]                p_valid,
    input logic [ NUM_PORTS-1:0]                p_ready,
    input logic                                 p_sop,
    input logic                                 p_eop,
    input logic [ TLP_HDR_W-1:0]                p_hdr,
    input logic [TLP_KEEP_W-1:0]                p_keep,

    // Write entries, W path and CfgWr issue
    input logic [NUM_PORTS-1:0][WQ_DEPTH-1:0] wq_cont,
    input logic [NUM_PORTS-1:0]               wq_b_valid,
    input logic [NUM_PORTS-1:0][         1:0] wq_b_resp,
    input logic [NUM_PORTS-1:0]               wq_b_take,
    input logic [NUM_PORTS-1:0]               wq_np_grant,
    input logic [NUM_PORTS-1:0][RT_IDX_W-1:0] wq_np_entry,
    input logic [NUM_PORTS-1:0]               wq_rel,
    input logic [NUM_PORTS-1:0][RT_IDX_W-1:0] wq_rel_entry,
    input logic [NUM_PORTS-1:0]               cfg_pop,
    input logic [NUM_PORTS-1:0][WQ_IDX_W-1:0] cfg_pop_idx,
    input logic                               fdesc_port,
    input logic [ WQ_IDX_W-1:0]               fdesc_idx,
    input logic                               sdesc_pop,
    input logic                               sdesc_port,
    input logic [ WQ_IDX_W-1:0]               sdesc_idx,
    input logic                               send_load,
    input logic                               cfgwr_push_any,
    input logic                               cfgwr_port,
    input logic [ WQ_IDX_W-1:0]               cfgwr_idx,
    input logic                               o_busy,
    input logic                               o_last,
    input logic                               o_port,
    input logic [ WQ_IDX_W-1:0]               o_idx
);

  localparam int IDS = 1 << HOST_ID_W;
  localparam int RING_USE_MAX = (1 << AXI_LEN_W) / 2 + 1;
  localparam int DESTS = NUM_PORTS + 1;

  // ===========================================================================
  // Host port handshakes
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw_payload
  ));
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(w_payload));
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      ar_payload
  ));
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp}));
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);

  // ===========================================================================
  // Queue contents
  // ===========================================================================
  // Counted from every push and pop offered to a queue, so a push into a full
  // queue or a pop of an empty one leaves the counts apart. The W command
  // queue empties at WLAST, and a local answer leaves at its R or B handshake
  // after a last wait in the output register.
  localparam logic [1:0] SRC_LOCAL = 2'(NUM_PORTS);
  localparam int LOCAL_HELD_W = LOCAL_IDX_W + 2;
  localparam int WCMD_HELD_W = $clog2(WCMD_DEPTH) + 2;
  localparam int DESC_HELD_W = $clog2(WDESC_DEPTH) + 2;
  localparam int CFGWR_HELD_W = WQ_IDX_W + 2;

  logic                    w_last_take;
  logic                    lrd_in_r;
  logic                    lwr_in_b;
  logic [LOCAL_HELD_W-1:0] lrd_held;
  logic [LOCAL_HELD_W-1:0] lwr_held;
  logic [LOCAL_HELD_W-1:0] lrd_queued;
  logic [LOCAL_HELD_W-1:0] lwr_queued;
  logic [ WCMD_HELD_W-1:0] wcmd_held;
  logic [ DESC_HELD_W-1:0] desc_held;

  assign w_last_take = wvalid && wready && w_payload[0];
  assign lrd_in_r    = rvalid && rlast && (r_src == SRC_LOCAL);
  assign lwr_in_b    = bvalid && (b_src == SRC_LOCAL);
  assign lrd_queued  = lrd_held - LOCAL_HELD_W'(lrd_in_r);
  assign lwr_queued  = lwr_held - LOCAL_HELD_W'(lwr_in_b);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lrd_held  <= '0;
      lwr_held  <= '0;
      wcmd_held <= '0;
      desc_held <= '0;
    end else begin
      lrd_held  <= lrd_held + LOCAL_HELD_W'(lrd_alloc_valid) - LOCAL_HELD_W'(lrd_in_r && rready);
      lwr_held  <= lwr_held + LOCAL_HELD_W'(lwr_alloc_valid) - LOCAL_HELD_W'(lwr_in_b && bready);
      wcmd_held <= wcmd_held + WCMD_HELD_W'(wcmd_valid) - WCMD_HELD_W'(w_last_take);
      desc_held <= desc_held + DESC_HELD_W'(desc_push) - DESC_HELD_W'(sdesc_pop);
    end
  end

  a_lrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lrd_queued <= LOCAL_HELD_W'(LOCAL_DEPTH)) && (LOCAL_HELD_W'(lrd_count) == lrd_queued));

  a_lwr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lwr_queued <= LOCAL_HELD_W'(LOCAL_DEPTH)) && (LOCAL_HELD_W'(lwr_count) == lwr_queued));

  a_wcmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wcmd_held <= WCMD_HELD_W'(WCMD_DEPTH)) && (WCMD_HELD_W'(wcmd_count) == wcmd_held));

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (desc_held <= DESC_HELD_W'(WDESC_DEPTH)) && (DESC_HELD_W'(desc_count) == desc_held));

  // Read-table requests as the decoder shapes them, which the read-table
  // proof assumes
  a_rd_alloc_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_alloc_valid != '0) |-> (ar_size <= 3'd3) && (!ar_cfg || ((ar_len == '0) && (ar_size <= 3'd2))));
  assert property (@(posedge clk) disable iff (!rst_n) stage_room <= (WSTAGE_W + 1)'($unsigned(
      WSTAGE_LINES
  )));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) ring_used[p] <= (RING_LINE_W + 1)'($unsigned(
        RING_LINES
    )));

    // The splitter does not wait for ring room, because the AR cap bounds the
    // lines in use. A change of the cap or the read table that breaks the
    // bound fails here before the ring can overflow.
    a_ring_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        spl_valid[p] |-> (ring_used[p] + (RING_LINE_W + 1)'(spl_lines[p])) <=
                         (RING_LINE_W + 1)'($unsigned(
        RING_LINES
    )));

    a_ring_use_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        spl_valid[p] |-> (ring_used[p] + (RING_LINE_W + 1)'(spl_lines[p])) <=
                         (RING_LINE_W + 1)'($unsigned(
        RING_USE_MAX
    )));

    logic [CFGWR_HELD_W-1:0] cfgwr_held;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cfgwr_held <= '0;
      end else begin
        cfgwr_held <= cfgwr_held + CFGWR_HELD_W'(cfgwr_push[p]) - CFGWR_HELD_W'(cfg_pop[p]);
      end
    end

    a_cfgwr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cfgwr_held <= CFGWR_HELD_W'(WQ_DEPTH)) && (CFGWR_HELD_W'(cfgwr_count[p]) == cfgwr_held));

    // NP and P streams hold their beat until it is taken
    assert property (@(posedge clk) disable iff (!rst_n)
      np_valid[p] && !np_ready[p] |=> np_valid[p] && $stable(
        np_hdr[p]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) p_valid[p] && !p_ready[p] |=> p_valid[p] && $stable(
        {p_sop, p_eop, p_hdr, p_keep}
    ));
    assert property (@(posedge clk) disable iff (!rst_n) p_valid[p] && p_ready[p] && !p_eop |=> p_valid[p]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(p_valid));

  // ===========================================================================
  // No completion data of a cut port first presented on R
  // ===========================================================================
  // The R register loads from the port state of the cycle before, so a data
  // beat first presented in cycle t needs the port usable in cycle t-1. A
  // beat of a cut port carries the contained response instead.
  logic r_shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_shown <= 1'b0;
    end else begin
      r_shown <= rvalid && !rready;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gate
    a_gate_r_data :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid && !r_shown && (r_src == 2'($unsigned(
        p
    ))) && $past(
        cut[p]
    ) |-> (r_kind != RK_DATA));
  end

  // ===========================================================================
  // Short bursts keep R
  // ===========================================================================
  logic                 pair_open_q;
  logic [NUM_PORTS-1:0] pair_port_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
      pair_port_q <= '0;
    end else if (r_load_any) begin
      pair_open_q <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (beat_take[p] && beat[p].short_burst && !beat[p].last) begin
          pair_open_q <= 1'b1;
          pair_port_q <= NUM_PORTS'(1) << p;
        end
      end
    end
  end

  a_short_burst_keeps_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_open_q && r_load_any |-> ((beat_take & pair_port_q) != '0));

  // ===========================================================================
  // Owed-beat cap
  // ===========================================================================
  logic [NUM_PORTS-1:0][AXI_LEN_W:0] bursts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bursts_q[p] <= bursts_q[p] + (AXI_LEN_W + 1)'(rd_alloc_valid[p]) -
                       (AXI_LEN_W + 1)'(rvalid && rready && rlast && (r_src == 2'($unsigned(p))));
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_owed
    // Integer sum, so that the check does not share a wrap of the design
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_alloc_valid[p] |-> (rd_owed[p] == '0) ||
                            ((int'(rd_owed[p]) + int'(ar_len) + 1) <= OWED_BEATS_MAX));
    assert property (@(posedge clk) disable iff (!rst_n) (rd_owed[p] > OWED_W'($unsigned(
        OWED_BEATS_MAX
    ))) |-> (bursts_q[p] == (AXI_LEN_W + 1)'(1'b1)));
  end

  // ===========================================================================
  // B order per port
  // ===========================================================================
  // A B taken from the write-order queue can wait in the output register, so
  // a port can owe one more B than the queue holds. The shadow is twice the
  // queue with one more pointer bit, and its fill is checked.
  localparam int B_SHADOW_DEPTH = 2 * WQ_DEPTH;
  localparam int B_PTR_W = WQ_IDX_W + 1;

  logic [NUM_PORTS-1:0][HOST_ID_W-1:0] b_shadow[B_SHADOW_DEPTH];
  logic [NUM_PORTS-1:0][  B_PTR_W-1:0] b_wr_q;
  logic [NUM_PORTS-1:0][  B_PTR_W-1:0] b_rd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wr_q <= '0;
      b_rd_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wq_alloc_valid[p]) begin
          b_shadow[b_wr_q[p]][p] <= aw_id;
          b_wr_q[p]              <= b_wr_q[p] + 1'b1;
        end
        if (bvalid && bready && (b_src == 2'($unsigned(p)))) begin
          b_rd_q[p] <= b_rd_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_border
    assert property (@(posedge clk) disable iff (!rst_n) bvalid && (b_src == 2'($unsigned(
        p
    ))) |-> (bid == b_shadow[b_rd_q[p]][p]));
    assert property (@(posedge clk) disable iff (!rst_n) ((b_wr_q[p] - b_rd_q[p]) <= B_PTR_W'(WQ_DEPTH + 1)));
  end

  // ===========================================================================
  // Write entries met by containment
  // ===========================================================================
  // Each entry keeps whether containment met it, how many of its descriptors
  // wait before the sender, whether its CfgWr waits in the issue queue, and
  // whether a CfgWr of it is at the device. A contained entry is never sent,
  // and a slot is freed only once nothing of its entry is left, so no later
  // report can reach a new entry in the same slot.
  localparam int DESC_CNT_W = $clog2(WDESC_DEPTH) + 1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wcont
    logic [  WQ_IDX_W-1:0] tail;
    logic [  WQ_IDX_W-1:0] head_q;
    logic [  WQ_DEPTH-1:0] live;
    logic [  WQ_DEPTH-1:0] met_cut;
    logic [  WQ_DEPTH-1:0] queued;
    logic [  WQ_DEPTH-1:0] at_device;
    logic [DESC_CNT_W-1:0] descs          [WQ_DEPTH];
    logic                  desc_in;
    logic                  desc_out;
    logic                  cfg_in;
    logic                  last_in_sender;
    logic [  WQ_IDX_W-1:0] grant_entry;
    logic [  WQ_IDX_W-1:0] rel_entry;
    logic [           1:0] contained;

    assign tail           = b_wr_q[p][WQ_IDX_W-1:0];
    assign desc_in        = desc_push && (fdesc_port == p[0]);
    assign desc_out       = sdesc_pop && (sdesc_port == p[0]);
    assign cfg_in         = cfgwr_push_any && (cfgwr_port == p[0]);
    assign last_in_sender = o_busy && o_last && (o_port == p[0]) && (o_idx == head_q);
    assign grant_entry    = wq_np_entry[p][WQ_IDX_W-1:0];
    assign rel_entry      = wq_rel_entry[p][WQ_IDX_W-1:0];
    assign contained      = resp_ones[p] ? AXI_OKAY : AXI_SLVERR;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q    <= '0;
        live      <= '0;
        met_cut   <= '0;
        queued    <= '0;
        at_device <= '0;
        for (int i = 0; i < WQ_DEPTH; i++) begin
          descs[i] <= '0;
        end
      end else begin
        if (cut[p]) begin
          met_cut   <= met_cut | live;
          at_device <= '0;
        end else begin
          if (wq_rel[p]) begin
            at_device[rel_entry] <= 1'b0;
          end
          if (wq_np_grant[p]) begin
            at_device[grant_entry] <= 1'b1;
          end
        end
        if (cfg_in) begin
          queued[cfgwr_idx] <= 1'b1;
        end
        if (cfg_pop[p]) begin
          queued[cfg_pop_idx[p]] <= 1'b0;
        end
        for (int i = 0; i < WQ_DEPTH; i++) begin
          descs[i] <= descs[i] + DESC_CNT_W'(desc_in && (fdesc_idx == WQ_IDX_W'($unsigned(i)))) -
              DESC_CNT_W'(desc_out && (sdesc_idx == WQ_IDX_W'($unsigned(i))));
        end
        if (wq_b_take[p]) begin
          live[head_q] <= 1'b0;
          head_q       <= head_q + 1'b1;
        end
        if (wq_alloc_valid[p]) begin
          live[tail]    <= 1'b1;
          met_cut[tail] <= 1'b0;
        end
      end
    end

    // Slots taken in order and free of any earlier entry's work
    a_wq_alloc_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      wq_alloc_valid[p] |-> (wq_alloc_idx[p] == tail) && !live[tail] && (descs[tail] == '0) &&
                            !queued[tail] && !at_device[tail]);

    // A CfgWr at the device ends with the flush in the first cut cycle, so
    // its entry may be answered in that cycle
    a_wq_free_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      wq_b_take[p] |-> live[head_q] && (descs[head_q] == '0) && !queued[head_q] &&
                       (!at_device[head_q] || cut[p]) && !last_in_sender);

    // Work of the W path always names a live entry
    a_wq_desc_live :
    assert property (@(posedge clk) disable iff (!rst_n) desc_out |-> live[sdesc_idx]);

    a_wq_mark :
    assert property (@(posedge clk) disable iff (!rst_n) (live & (wq_cont[p] ^ met_cut)) == '0);

    // Nothing of a contained entry goes out, on the old link or a new one
    a_wq_no_send_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      send_load && (sdesc_port == p[0]) |-> !cut[p] && !met_cut[sdesc_idx]);

    a_wq_no_cfgwr_queued_contained :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_in |-> !cut[p] && !met_cut[cfgwr_idx]);

    a_wq_no_cfgwr_issued_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      wq_np_grant[p] |-> !cut[p] && live[grant_entry] && !met_cut[grant_entry]);

    // A release reaches only the entry whose CfgWr is at the device
    a_wq_rel_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      wq_rel[p] && !cut[p] |-> at_device[rel_entry] && live[rel_entry] && !met_cut[rel_entry]);

    a_wq_b_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      wq_b_valid[p] && (met_cut[head_q] || cut[p]) |-> (wq_b_resp[p] == contained));
  end

  // ===========================================================================
  // An ID is outstanding to one destination only
  // ===========================================================================
  logic [AXI_LEN_W:0] rd_ids [IDS];
  logic [  DESTS-1:0] rd_dest[IDS];
  logic [AXI_LEN_W:0] wr_ids [IDS];
  logic [  DESTS-1:0] wr_dest[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        rd_ids[i]  <= '0;
        rd_dest[i] <= '0;
        wr_ids[i]  <= '0;
        wr_dest[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IDS; i++) begin
        rd_ids[i] <= rd_ids[i] + (AXI_LEN_W + 1)'(ar_accept && (ar_id == HOST_ID_W'($unsigned(
            i
        )))) - (AXI_LEN_W + 1)'(rvalid && rready && rlast && (rid == HOST_ID_W'($unsigned(
            i
        ))));
        wr_ids[i] <= wr_ids[i] + (AXI_LEN_W + 1)'(aw_accept && (aw_id == HOST_ID_W'($unsigned(
            i
        )))) - (AXI_LEN_W + 1)'(bvalid && bready && (bid == HOST_ID_W'($unsigned(
            i
        ))));
      end
      if (ar_accept) begin
        rd_dest[ar_id] <= ar_dest;
      end
      if (aw_accept) begin
        wr_dest[aw_id] <= aw_dest;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    ar_accept |-> (rd_ids[ar_id] == '0) || (rd_dest[ar_id] == ar_dest));
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_accept |-> (wr_ids[aw_id] == '0) || (wr_dest[aw_id] == aw_dest));
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rlast |-> (rd_ids[rid] != '0));
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> (wr_ids[bid] != '0));

  // ===========================================================================
  // Every read table entry answered exactly once, in order
  // ===========================================================================
  // Each entry keeps the ID, length and allocation number it was taken with,
  // whether its requests are all issued, and whether containment met it.
  localparam int STAMP_W = RT_IDX_W + 2;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_table
    logic   [ RT_IDX_W-1:0] tail;
    logic   [ RT_IDX_W-1:0] head;
    logic   [ RT_IDX_W-1:0] issue;
    logic                   retire;
    logic   [ RT_DEPTH-1:0] live;
    logic   [ RT_DEPTH-1:0] issued;
    logic   [ RT_DEPTH-1:0] met_cut;
    logic   [HOST_ID_W-1:0] id        [RT_DEPTH];
    logic   [AXI_LEN_W-1:0] len       [RT_DEPTH];
    logic   [  STAMP_W-1:0] stamp     [RT_DEPTH];
    logic   [  STAMP_W-1:0] next_in;
    logic   [  STAMP_W-1:0] next_out;
    logic   [AXI_LEN_W-1:0] beats;
    rkind_e                 contained;

    assign tail      = rt_tail[p][RT_IDX_W-1:0];
    assign head      = rt_head[p][RT_IDX_W-1:0];
    assign issue     = rt_issue[p][RT_IDX_W-1:0];
    assign retire    = beat_take[p] && beat[p].last;
    assign contained = resp_ones[p] ? RK_ONES : RK_SLVERR;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live     <= '0;
        issued   <= '0;
        met_cut  <= '0;
        next_in  <= '0;
        next_out <= '0;
        beats    <= '0;
      end else begin
        if (cut[p]) begin
          met_cut <= met_cut | live;
        end
        if (rt_issue_adv[p]) begin
          issued[issue] <= 1'b1;
        end
        if (beat_take[p]) begin
          beats <= beats + 1'b1;
        end
        if (retire) begin
          live[head] <= 1'b0;
          next_out   <= next_out + 1'b1;
          beats      <= '0;
        end
        if (rd_alloc_valid[p]) begin
          live[tail]    <= 1'b1;
          issued[tail]  <= 1'b0;
          met_cut[tail] <= 1'b0;
          id[tail]      <= ar_id;
          len[tail]     <= ar_len;
          stamp[tail]   <= next_in;
          next_in       <= next_in + 1'b1;
        end
      end
    end

    a_rt_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_valid[p] |-> !live[tail]);

    a_rt_beat_live :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[p] |-> live[head]);

    a_rt_beat_id :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[p] |-> (beat[p].id == id[head]));

    a_rt_beat_last :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[p] |-> (beat[p].last == (beats == len[head])));

    a_rt_order :
    assert property (@(posedge clk) disable iff (!rst_n) retire |-> (stamp[head] == next_out));

    // A head entry retires before it is fully issued only while contained,
    // and the splitter skips it in the same cycle, so the issue pointer never
    // falls behind the head
    a_issue_not_behind :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rt_issue[p] - rt_head[p]) <= (rt_tail[p] - rt_head[p]));

    // The scheduler's NP queue holds as many requests as there are tags in
    // flight, and a tag ends only after its request was sent, so a request
    // never waits in the NP register
    a_np_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) np_valid[p] |-> np_ready[p]);

    a_rt_issue_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      spl_valid[p] |-> live[issue] && !issued[issue] && !met_cut[issue] && !cut[p] &&
                       (spl_req[p].entry == issue));

    a_rt_retry_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      rty_valid[p] |-> live[head] && !met_cut[head] && (rty_req[p].entry == head));

    // Free and empty as the record has them, so no entry is lost
    a_rt_ready :
    assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_ready[p] == (live != '1));

    a_rt_empty :
    assert property (@(posedge clk) disable iff (!rst_n) rt_empty[p] == (live == '0));

    a_rt_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid[p] && (met_cut[head] || cut[p]) |-> (beat[p].kind == contained));
  end

endmodule

bind snd_host_bridge snd_host_bridge_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .aw_payload({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .w_payload({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .bid(s_axi_bid),
    .bresp(s_axi_bresp),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .ar_payload({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready),
    .rid(s_axi_rid),
    .rdata(s_axi_rdata),
    .rresp(s_axi_rresp),
    .rlast(s_axi_rlast),
    .ar_accept(ar_accept),
    .ar_dest(ar_dest),
    .ar_id(ar_id_q),
    .ar_len(ar_len_q),
    .ar_size(ar_size_q),
    .ar_cfg(ar_dec.is_cfg),
    .aw_accept(aw_accept),
    .aw_dest(aw_dest),
    .aw_id(aw_id_q),
    .r_src(u_resp.r_src_q),
    .r_kind(u_resp.r_kind_q),
    .b_src(u_resp.b_src_q),
    .rd_alloc_valid(rd_alloc_valid),
    .rd_alloc_ready(rd_alloc_ready),
    .rd_owed(rd_owed),
    .ring_used({
      g_port[1].u_rd.ring_alloc_q - g_port[1].u_rd.ring_free_q,
      g_port[0].u_rd.ring_alloc_q - g_port[0].u_rd.ring_free_q
    }),
    .wq_alloc_valid(wq_alloc_valid),
    .wq_alloc_idx(wq_alloc_idx),
    .cfgwr_push({g_port[1].u_wq.cfgwr_valid, g_port[0].u_wq.cfgwr_valid}),
    .cfgwr_count({g_port[1].u_wq.u_cfg_fifo.count, g_port[0].u_wq.u_cfg_fifo.count}),
    .cut(cut),
    .resp_ones({port_cfg[1].resp_ones, port_cfg[0].resp_ones}),
    .rt_tail({g_port[1].u_rd.tail_q, g_port[0].u_rd.tail_q}),
    .rt_issue({g_port[1].u_rd.issue_q, g_port[0].u_rd.issue_q}),
    .rt_head({g_port[1].u_rd.head_q, g_port[0].u_rd.head_q}),
    .rt_issue_adv({g_port[1].u_rd.issue_adv, g_port[0].u_rd.issue_adv}),
    .spl_valid(spl_valid),
    .spl_lines({g_port[1].u_rd.spl_nlines, g_port[0].u_rd.spl_nlines}),
    .spl_req(spl_req),
    .rty_valid(rty_valid),
    .rty_req(rty_req),
    .beat_valid(beat_valid),
    .beat(beat),
    .beat_take(beat_take),
    .r_load_any(u_resp.grant_any),
    .rt_empty(rd_empty),
    .lrd_alloc_valid(lrd_alloc_valid),
    .lrd_count(u_resp.lrd_count),
    .lwr_alloc_valid(lwr_alloc_valid),
    .lwr_count(u_resp.lwr_count),
    .wcmd_valid(wcmd_valid),
    .wcmd_count(u_wr.u_cmd_fifo.count),
    .desc_push(u_wr.fdesc_valid),
    .desc_count(u_wr.u_desc_fifo.count),
    .stage_room(u_wr.stage_room),
    .np_valid({np_req[1].valid, np_req[0].valid}),
    .np_ready({np_req[1].ready, np_req[0].ready}),
    .np_hdr({np_req[1].hdr, np_req[0].hdr}),
    .p_valid(p_valid),
    .p_ready(p_ready),
    .p_sop(p_sop),
    .p_eop(p_eop),
    .p_hdr(p_hdr),
    .p_keep(p_keep),
    .wq_cont(wq_cont),
    .wq_b_valid(b_head_valid),
    .wq_b_resp(b_head_resp),
    .wq_b_take(b_take),
    .wq_np_grant(wq_np_grant),
    .wq_np_entry({wq_np_req[1].entry, wq_np_req[0].entry}),
    .wq_rel({g_port[1].rel_write, g_port[0].rel_write}),
    .wq_rel_entry({g_port[1].u_wq.rel_entry, g_port[0].u_wq.rel_entry}),
    .cfg_pop({g_port[1].u_wq.cfg_fifo_pop, g_port[0].u_wq.cfg_fifo_pop}),
    .cfg_pop_idx({g_port[1].u_wq.cfg_fifo_idx, g_port[0].u_wq.cfg_fifo_idx}),
    .fdesc_port(u_wr.fdesc.port),
    .fdesc_idx(u_wr.fdesc.idx),
    .sdesc_pop(u_wr.sdesc_pop),
    .sdesc_port(u_wr.sdesc.port),
    .sdesc_idx(u_wr.sdesc.idx),
    .send_load(u_wr.u_wsend.load_first),
    .cfgwr_push_any(cfgwr_valid),
    .cfgwr_port(cfgwr_port),
    .cfgwr_idx(cfgwr_idx),
    .o_busy(u_wr.u_wsend.o_valid_q),
    .o_last(u_wr.u_wsend.o_last_q),
    .o_port(u_wr.u_wsend.o_port_q),
    .o_idx(u_wr.u_wsend.o_idx_q)
);
