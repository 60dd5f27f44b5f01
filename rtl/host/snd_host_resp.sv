// =============================================================================
// snd_host_resp.sv
// Host R and B channels and local answers
// =============================================================================

module snd_host_resp
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] flushing,

    // Local read answers
    input  logic                   lrd_alloc_valid,
    input  logic   [HOST_ID_W-1:0] lrd_alloc_id,
    input  logic   [AXI_LEN_W-1:0] lrd_alloc_len,
    input  rkind_e                 lrd_alloc_kind,
    output logic                   lrd_ready,

    // Local write answers
    input  logic                 lwr_alloc_valid,
    input  logic [HOST_ID_W-1:0] lwr_alloc_id,
    input  logic [          1:0] lwr_alloc_resp,
    output logic                 lwr_ready,
    input  logic                 lwr_wdone,

    // ID lookups, bit NUM_PORTS is the local destination
    input  logic [HOST_ID_W-1:0] ar_query_id,
    output logic [  NUM_PORTS:0] ar_busy,
    input  logic [HOST_ID_W-1:0] aw_query_id,
    output logic [  NUM_PORTS:0] aw_busy,

    // Port R beats
    input  logic   [NUM_PORTS-1:0]                 beat_valid,
    input  rbeat_t [NUM_PORTS-1:0]                 beat,
    output logic   [NUM_PORTS-1:0]                 beat_take,
    output logic   [NUM_PORTS-1:0]                 beat_done,
    input  logic   [NUM_PORTS-1:0][TLP_DATA_W-1:0] ring_data,

    // Port B heads
    input  logic [NUM_PORTS-1:0]                b_head_valid,
    input  logic [NUM_PORTS-1:0][HOST_ID_W-1:0] b_head_id,
    input  logic [NUM_PORTS-1:0][          1:0] b_head_resp,
    output logic [NUM_PORTS-1:0]                b_take,

    // Host read data
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    output logic [  HOST_ID_W-1:0] s_axi_rid,
    output logic [HOST_DATA_W-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,

    // Host write response
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    output logic [HOST_ID_W-1:0] s_axi_bid,
    output logic [          1:0] s_axi_bresp,

    output logic [NUM_PORTS-1:0] port_busy
);

  localparam int SRC = NUM_PORTS + 1;
  localparam int SRC_W = 2;
  localparam int LOCAL = NUM_PORTS;
  localparam int LPTR_W = LOCAL_IDX_W + 1;

  // ===========================================================================
  // Local read answers
  // ===========================================================================
  logic   [  HOST_ID_W-1:0] lrd_id     [LOCAL_DEPTH];
  logic   [  AXI_LEN_W-1:0] lrd_len    [LOCAL_DEPTH];
  rkind_e                   lrd_kind   [LOCAL_DEPTH];
  logic   [     LPTR_W-1:0] lrd_tail_q;
  logic   [     LPTR_W-1:0] lrd_head_q;
  logic   [     LPTR_W-1:0] lrd_count;
  logic   [  AXI_LEN_W-1:0] lrd_beat_q;
  logic   [LOCAL_IDX_W-1:0] lrd_h;
  logic                     lrd_fire;
  rbeat_t                   lrd_beat;
  logic                     lrd_take;

  assign lrd_count = lrd_tail_q - lrd_head_q;
  assign lrd_ready = (lrd_count != LPTR_W'($unsigned(LOCAL_DEPTH)));
  assign lrd_fire  = lrd_alloc_valid && lrd_ready;
  assign lrd_h     = lrd_head_q[LOCAL_IDX_W-1:0];

  always_comb begin
    lrd_beat             = '0;
    lrd_beat.id          = lrd_id[lrd_h];
    lrd_beat.last        = (lrd_beat_q == lrd_len[lrd_h]);
    lrd_beat.short_burst = (lrd_len[lrd_h] <= AXI_LEN_W'(1'b1));
    lrd_beat.kind        = lrd_kind[lrd_h];
  end

  always_ff @(posedge clk) begin
    if (lrd_fire) begin
      lrd_id[lrd_tail_q[LOCAL_IDX_W-1:0]]   <= lrd_alloc_id;
      lrd_len[lrd_tail_q[LOCAL_IDX_W-1:0]]  <= lrd_alloc_len;
      lrd_kind[lrd_tail_q[LOCAL_IDX_W-1:0]] <= lrd_alloc_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lrd_tail_q <= '0;
      lrd_head_q <= '0;
      lrd_beat_q <= '0;
    end else begin
      if (lrd_fire) begin
        lrd_tail_q <= lrd_tail_q + 1'b1;
      end
      if (lrd_take) begin
        if (lrd_beat.last) begin
          lrd_head_q <= lrd_head_q + 1'b1;
          lrd_beat_q <= '0;
        end else begin
          lrd_beat_q <= lrd_beat_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Local write answers, B only after the burst's W data is taken
  // ===========================================================================
  logic [HOST_ID_W-1:0] lwr_id      [LOCAL_DEPTH];
  logic [          1:0] lwr_resp    [LOCAL_DEPTH];
  logic [   LPTR_W-1:0] lwr_tail_q;
  logic [   LPTR_W-1:0] lwr_wptr_q;
  logic [   LPTR_W-1:0] lwr_head_q;
  logic [   LPTR_W-1:0] lwr_count;
  logic                 lwr_fire;
  logic                 lwr_b_valid;
  logic                 lwr_take;

  assign lwr_count   = lwr_tail_q - lwr_head_q;
  assign lwr_ready   = (lwr_count != LPTR_W'($unsigned(LOCAL_DEPTH)));
  assign lwr_fire    = lwr_alloc_valid && lwr_ready;
  assign lwr_b_valid = (lwr_head_q != lwr_wptr_q);

  always_ff @(posedge clk) begin
    if (lwr_fire) begin
      lwr_id[lwr_tail_q[LOCAL_IDX_W-1:0]]   <= lwr_alloc_id;
      lwr_resp[lwr_tail_q[LOCAL_IDX_W-1:0]] <= lwr_alloc_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lwr_tail_q <= '0;
      lwr_wptr_q <= '0;
      lwr_head_q <= '0;
    end else begin
      if (lwr_fire) begin
        lwr_tail_q <= lwr_tail_q + 1'b1;
      end
      if (lwr_wdone) begin
        lwr_wptr_q <= lwr_wptr_q + 1'b1;
      end
      if (lwr_take) begin
        lwr_head_q <= lwr_head_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // R arbitration
  // ===========================================================================
  // Two sides alternate, port 0 and port 1. Local answers ride on the side of
  // a port that is not being flushed, so a flushed port keeps half the beats.
  logic   [      SRC-1:0] req;
  rbeat_t [      SRC-1:0] offer;
  logic                   r_load;
  logic   [      SRC-1:0] grant;
  logic   [    SRC_W-1:0] grant_src;
  logic                   grant_any;
  logic                   local_side;
  logic                   last_side_q;
  logic                   local_toggle_q;
  logic   [NUM_PORTS-1:0] local_last_q;
  logic                   hold_q;
  logic   [    SRC_W-1:0] hold_src_q;
  logic                   fresh_turn;

  assign req = {lrd_count != '0, beat_valid};
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer[p] = beat[p];
    end
    offer[LOCAL] = lrd_beat;
  end

  always_comb begin
    if (flushing[0] && !flushing[1]) begin
      local_side = 1'b1;
    end else if (flushing[1] && !flushing[0]) begin
      local_side = 1'b0;
    end else begin
      local_side = local_toggle_q;
    end
  end

  always_comb begin
    logic [SRC_W-1:0] side;
    logic             found;
    side       = '0;
    grant      = '0;
    fresh_turn = 1'b0;
    found      = 1'b0;
    if (hold_q && req[hold_src_q]) begin
      grant[hold_src_q] = 1'b1;
    end else begin
      fresh_turn = 1'b1;
      for (int k = 0; k < NUM_PORTS; k++) begin
        side = {1'b0, (k == 0) ? !last_side_q : last_side_q};
        if (!found) begin
          if (req[side] && req[LOCAL] && (local_side == side[0])) begin
            found = 1'b1;
            if (local_last_q[side[0]]) begin
              grant[side] = 1'b1;
            end else begin
              grant[LOCAL] = 1'b1;
            end
          end else if (req[side]) begin
            found       = 1'b1;
            grant[side] = 1'b1;
          end else if (req[LOCAL] && (local_side == side[0])) begin
            found        = 1'b1;
            grant[LOCAL] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    grant_src = '0;
    for (int s = 0; s < SRC; s++) begin
      if (grant[s]) begin
        grant_src = SRC_W'($unsigned(s));
      end
    end
  end

  assign r_load    = !s_axi_rvalid || s_axi_rready;
  assign grant_any = r_load && (grant != '0);
  assign beat_take = grant_any ? grant[NUM_PORTS-1:0] : '0;
  assign lrd_take  = grant_any && grant[LOCAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_side_q    <= 1'b1;
      local_toggle_q <= 1'b0;
      local_last_q   <= '0;
      hold_q         <= 1'b0;
      hold_src_q     <= '0;
    end else if (grant_any) begin
      hold_src_q <= grant_src;
      // A short burst keeps the channel, a flushed port takes two beats
      hold_q <= !offer[grant_src].last &&
                (offer[grant_src].short_burst ||
                 (fresh_turn && (grant_src != SRC_W'($unsigned(
          LOCAL
      ))) && flushing[grant_src[0]]));
      if (fresh_turn) begin
        if (grant[LOCAL]) begin
          last_side_q              <= local_side;
          local_toggle_q           <= !local_toggle_q;
          local_last_q[local_side] <= 1'b1;
        end else begin
          last_side_q                <= grant_src[0];
          local_last_q[grant_src[0]] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // R output register
  // ===========================================================================
  logic   [  HOST_ID_W-1:0] r_id_q;
  logic                     r_last_q;
  logic   [      SRC_W-1:0] r_src_q;
  rkind_e                   r_kind_q;
  logic                     r_half_q;
  logic                     r_cfg_q;
  logic                     r_fresh_q;
  logic                     r_valid_q;
  logic   [HOST_DATA_W-1:0] r_hold_q;
  logic   [ TLP_DATA_W-1:0] r_ring;
  logic   [HOST_DATA_W-1:0] r_ring_beat;

  // Ring data arrives in the first cycle of the beat and is kept after it
  assign r_ring      = ring_data[r_src_q[0]];
  assign r_ring_beat = r_cfg_q ? {2{r_ring[31:0]}} : r_half_q ? r_ring[127:64] : r_ring[63:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_fresh_q <= 1'b0;
      r_id_q    <= '0;
      r_last_q  <= 1'b0;
      r_src_q   <= '0;
      r_kind_q  <= RK_DATA;
      r_half_q  <= 1'b0;
      r_cfg_q   <= 1'b0;
    end else if (r_load) begin
      r_valid_q <= grant_any;
      if (grant_any) begin
        r_id_q    <= offer[grant_src].id;
        r_last_q  <= offer[grant_src].last;
        r_src_q   <= grant_src;
        r_kind_q  <= offer[grant_src].kind;
        r_half_q  <= offer[grant_src].half;
        r_cfg_q   <= offer[grant_src].cfg;
        r_fresh_q <= 1'b1;
      end
    end else begin
      r_fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q && r_fresh_q) begin
      r_hold_q <= r_ring_beat;
    end
  end

  assign s_axi_rvalid = r_valid_q;
  assign s_axi_rid    = r_id_q;
  assign s_axi_rlast  = r_last_q;

  always_comb begin
    case (r_kind_q)
      RK_DATA:   s_axi_rdata = r_fresh_q ? r_ring_beat : r_hold_q;
      RK_ONES:   s_axi_rdata = '1;
      RK_SLVERR: s_axi_rdata = '0;
      RK_DECERR: s_axi_rdata = '0;
      default:   s_axi_rdata = '0;
    endcase
    case (r_kind_q)
      RK_DATA:   s_axi_rresp = AXI_OKAY;
      RK_ONES:   s_axi_rresp = AXI_OKAY;
      RK_SLVERR: s_axi_rresp = AXI_SLVERR;
      RK_DECERR: s_axi_rresp = AXI_DECERR;
      default:   s_axi_rresp = AXI_OKAY;
    endcase
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat_done[p] = r_valid_q && s_axi_rready && (r_src_q == SRC_W'($unsigned(p)));
    end
  end

  // ===========================================================================
  // B arbitration and output register
  // ===========================================================================
  logic [      SRC-1:0] b_req;
  logic [      SRC-1:0] b_grant;
  logic                 b_load;
  logic                 b_any;
  logic                 b_valid_q;
  logic [HOST_ID_W-1:0] b_id_q;
  logic [          1:0] b_resp_q;
  logic [    SRC_W-1:0] b_src_q;

  assign b_req  = {lwr_b_valid, b_head_valid};
  assign b_load = !b_valid_q || s_axi_bready;
  assign b_any  = b_load && (b_req != '0);

  snd_rr_arb #(
      .N(SRC)
  ) u_b_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (b_req),
      .advance(b_load),
      .grant  (b_grant)
  );

  assign b_take   = b_any ? b_grant[NUM_PORTS-1:0] : '0;
  assign lwr_take = b_any && b_grant[LOCAL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= AXI_OKAY;
      b_src_q   <= '0;
    end else if (b_load) begin
      b_valid_q <= b_any;
      if (b_grant[LOCAL]) begin
        b_id_q   <= lwr_id[lwr_head_q[LOCAL_IDX_W-1:0]];
        b_resp_q <= lwr_resp[lwr_head_q[LOCAL_IDX_W-1:0]];
        b_src_q  <= SRC_W'($unsigned(LOCAL));
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (b_grant[p]) begin
            b_id_q   <= b_head_id[p];
            b_resp_q <= b_head_resp[p];
            b_src_q  <= SRC_W'($unsigned(p));
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_busy[p] = (r_valid_q && (r_src_q == SRC_W'($unsigned(p)))) ||
          (b_valid_q && (b_src_q == SRC_W'($unsigned(p))));
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid    = b_id_q;
  assign s_axi_bresp  = b_resp_q;

  // ===========================================================================
  // IDs held by the output registers and local answers
  // ===========================================================================
  always_comb begin
    ar_busy = '0;
    aw_busy = '0;
    if (r_valid_q && (r_id_q == ar_query_id)) begin
      ar_busy[r_src_q] = 1'b1;
    end
    if (b_valid_q && (b_id_q == aw_query_id)) begin
      aw_busy[b_src_q] = 1'b1;
    end
    for (int i = 0; i < LOCAL_DEPTH; i++) begin
      logic [LOCAL_IDX_W-1:0] offset;
      offset = LOCAL_IDX_W'($unsigned(i)) - lrd_head_q[LOCAL_IDX_W-1:0];
      if (({1'b0, offset} < lrd_count) && (lrd_id[i] == ar_query_id)) begin
        ar_busy[LOCAL] = 1'b1;
      end
      offset = LOCAL_IDX_W'($unsigned(i)) - lwr_head_q[LOCAL_IDX_W-1:0];
      if (({1'b0, offset} < lwr_count) && (lwr_id[i] == aw_query_id)) begin
        aw_busy[LOCAL] = 1'b1;
      end
    end
  end

endmodule
